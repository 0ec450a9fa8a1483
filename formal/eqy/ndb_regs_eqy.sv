// Register block with flat ports for equivalence checks

module ndb_regs_eqy
  import ndb_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic          [   APB_ADDR_W-1:0] paddr,
    input  logic          [   APB_DATA_W-1:0] pwdata,
    input  logic          [              3:0] pstrb,
    input  logic          [              2:0] pprot,
    output logic          [   APB_DATA_W-1:0] prdata,
    output logic                              pready,
    output logic                              pslverr,
    output logic                              irq,
    output cfg_t                              cfg,
    input  page_kind_t                        retry_key_kind,
    output retry_key_t    [RETRY_ENTRIES-1:0] retry_keys,
    input  page_kind_t                        retry_rd_kind,
    input  logic          [RETRY_INDEX_W-1:0] retry_rd_entry,
    output read_offsets_t                     retry_rd_offsets,
    output read_offsets_t [   PAGE_KINDS-1:0] retry_first,
    output logic                              tbl_req_valid,
    output logic                              tbl_req_write,
    output logic                              tbl_req_wide,
    output logic                              tbl_req_nbr,
    output cell_type_e                        tbl_req_cell,
    output logic          [              7:0] tbl_req_table,
    output logic          [              2:0] tbl_req_word,
    output logic          [   APB_DATA_W-1:0] tbl_req_wdata,
    output logic                              tbl_commit_valid,
    output logic                              tbl_commit_wide,
    output logic                              tbl_commit_nbr,
    output cell_type_e                        tbl_commit_cell,
    output logic          [              7:0] tbl_commit_table,
    input  logic                              tbl_req_ready,
    input  logic                              tbl_rsp_valid,
    input  logic                              tbl_rsp_error,
    input  logic          [   APB_DATA_W-1:0] tbl_rsp_rdata,
    input  logic                              tbl_commit_room,
    output logic                              esc_req_valid,
    output logic          [     ESC_ID_W-1:0] esc_req_entry,
    output logic          [              5:0] esc_req_word,
    input  logic                              esc_rsp_valid,
    input  logic          [   APB_DATA_W-1:0] esc_rsp_rdata,
    input  logic                              esc_rsp_error,
    input  logic          [ RING_INDEX_W-1:0] cpl_tail,
    input  logic          [       ESC_ID_W:0] esc_tail,
    input  events_t                           events
);

  ndb_retry_if retry ();
  ndb_tbl_if tbl ();
  ndb_esc_rd_if esc_rd ();

  // Wire the retry table and the windows to flat ports
  assign retry.key_kind   = retry_key_kind;
  assign retry_keys       = retry.keys;
  assign retry.rd_kind    = retry_rd_kind;
  assign retry.rd_entry   = retry_rd_entry;
  assign retry_rd_offsets = retry.rd_offsets;
  assign retry_first      = retry.first;
  assign tbl_req_valid    = tbl.req_valid;
  assign tbl_req_write    = tbl.req_write;
  assign tbl_req_wide     = tbl.req_wide;
  assign tbl_req_nbr      = tbl.req_nbr;
  assign tbl_req_cell     = tbl.req_cell;
  assign tbl_req_table    = tbl.req_table;
  assign tbl_req_word     = tbl.req_word;
  assign tbl_req_wdata    = tbl.req_wdata;
  assign tbl_commit_valid = tbl.commit_valid;
  assign tbl_commit_wide  = tbl.commit_wide;
  assign tbl_commit_nbr   = tbl.commit_nbr;
  assign tbl_commit_cell  = tbl.commit_cell;
  assign tbl_commit_table = tbl.commit_table;
  assign tbl.req_ready    = tbl_req_ready;
  assign tbl.rsp_valid    = tbl_rsp_valid;
  assign tbl.rsp_error    = tbl_rsp_error;
  assign tbl.rsp_rdata    = tbl_rsp_rdata;
  assign tbl.commit_room  = tbl_commit_room;
  assign esc_req_valid    = esc_rd.req_valid;
  assign esc_req_entry    = esc_rd.req_entry;
  assign esc_req_word     = esc_rd.req_word;
  assign esc_rd.rsp_valid = esc_rsp_valid;
  assign esc_rd.rsp_rdata = esc_rsp_rdata;
  assign esc_rd.rsp_error = esc_rsp_error;

  ndb_regs u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .irq     (irq),
      .cfg     (cfg),
      .retry   (retry),
      .tbl     (tbl),
      .esc_rd  (esc_rd),
      .cpl_tail(cpl_tail),
      .esc_tail(esc_tail),
      .events  (events)
  );

endmodule
