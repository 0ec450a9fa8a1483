// Retry, LLR table and ring windows

module ndb_regs_window
  import ndb_pkg::*;
#(
    parameter int NUM_DIES = 16,
    parameter int NUM_ESC_ENTRIES = 16
) (
    input logic clk,
    input logic rst_n,

    // Access held by the bus
    input  logic          [APB_ADDR_W-1:0] addr_q,
    input  logic                           write_q,
    input  logic          [APB_DATA_W-1:0] pwdata,
    input  logic                           decode,
    input  logic                           reg_write,
    input  logic                           llr_commit,
    output logic                           retry_hit,
    output read_offsets_t                  retry_value,
    output logic                           window_hit,
    output logic                           ring_hit,

    // Requests started by the bus
    input logic table_req_valid,
    input logic ring_req_valid,

    // Retry table, LLR table and ring windows
    ndb_retry_if.regs  retry,
    ndb_tbl_if.regs    tbl,
    ndb_esc_rd_if.regs esc_rd
);

  // Window bases, as the address bits above each window
  localparam logic [6:0] RetryPage = 7'h02;
  localparam logic [4:0] TablePage = 5'h01;
  localparam logic [3:0] RingPage = 4'h1;
  localparam logic [3:0] Table4Page = 4'h2;
  localparam logic [4:0] QlcTablePage = 5'h06;
  localparam logic [4:0] QlcTable4Page = 5'h07;
  localparam logic [4:0] NbrTablePage = 5'h08;

  // The 4-level neighbor window starts halfway into a page and runs past it
  localparam logic [APB_ADDR_W-1:0] NbrTable4Base = 16'h4800;
  localparam int NbrTable4Lsb = 5;
  localparam int NbrSlotW = APB_ADDR_W - NbrTable4Lsb;
  localparam logic [NbrSlotW-1:0] NbrTable4Slot = NbrTable4Base[APB_ADDR_W-1:NbrTable4Lsb];

  // Tables of the build's dies in each set
  localparam int NumWideTables = NUM_DIES * PAGE_TYPES;
  localparam int NumTables = NumWideTables * SHORT_TABLE_SENSES;
  localparam int NumQlcWideTables = NUM_DIES * QLC_PAGE_TYPES;
  localparam int NumQlcTables = NumQlcWideTables * SHORT_TABLE_SENSES;
  localparam int NumNbrTables = NUM_DIES * PAGE_KINDS;

  typedef struct packed {
    logic [APB_DATA_W-tbl.TABLE_INDEX_W-4:0] reserved;
    logic                                    nbr;
    cell_type_e                              cell_type;
    logic                                    wide;
    logic [tbl.TABLE_INDEX_W-1:0]            table_index;
  } llr_commit_reg_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of the write data view
  llr_commit_reg_t                           commit_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  page_kind_t                                retry_kind;
  logic            [      RETRY_INDEX_W-1:0] retry_entry;
  logic                                      table_hit;
  logic                                      table4_hit;
  logic                                      qlc_table_hit;
  logic                                      qlc_table4_hit;
  logic                                      nbr_table_hit;
  logic                                      nbr_table4_hit;
  logic            [           NbrSlotW-1:0] nbr_table4_slot;
  cell_type_e                                window_cell;
  logic                                      window_wide;
  logic                                      window_nbr;
  logic            [  tbl.TABLE_INDEX_W-1:0] window_table;
  logic            [   tbl.TABLE_WORD_W-1:0] window_word;

  logic            [  tbl.TABLE_INDEX_W-1:0] tbl_table_q;
  logic                                      tbl_wide_q;
  logic                                      tbl_nbr_q;
  cell_type_e                                tbl_cell_q;
  logic            [   tbl.TABLE_WORD_W-1:0] tbl_word_q;
  logic            [         APB_DATA_W-1:0] tbl_wdata_q;
  logic                                      commit_valid_q;
  logic                                      commit_wide_q;
  logic                                      commit_nbr_q;
  cell_type_e                                commit_cell_q;
  logic                                      commit_in_range;
  logic                                      commit_send;
  logic            [  tbl.TABLE_INDEX_W-1:0] commit_table_q;

  logic            [           ESC_ID_W-1:0] esc_entry_q;
  logic            [esc_rd.WORD_INDEX_W-1:0] esc_word_q;

  // Locate the access in the retry and ring windows
  assign retry_kind = addr_q[8:6];
  assign retry_entry = addr_q[5:2];
  assign retry_hit = (addr_q[15:9] == RetryPage) && (int'(retry_kind) < PAGE_KINDS);
  assign ring_hit = (addr_q[15:12] == RingPage) && (int'(addr_q[11:8]) < NUM_ESC_ENTRIES);

  // Bound each LLR table window by the tables of the build's dies
  assign table_hit = (addr_q[15:11] == TablePage) && (int'(addr_q[10:3]) < NumTables);
  assign table4_hit = (addr_q[15:12] == Table4Page) && (int'(addr_q[11:4]) < NumWideTables);
  assign qlc_table_hit = (addr_q[15:11] == QlcTablePage) && (int'(addr_q[10:3]) < NumQlcTables);
  assign qlc_table4_hit = (addr_q[15:11] == QlcTable4Page)
                       && (int'(addr_q[10:4]) < NumQlcWideTables);
  assign nbr_table_hit = (addr_q[15:11] == NbrTablePage) && (int'(addr_q[10:4]) < NumNbrTables);
  assign nbr_table4_slot = addr_q[APB_ADDR_W-1:NbrTable4Lsb] - NbrTable4Slot;
  assign nbr_table4_hit = (addr_q >= NbrTable4Base) && (int'(nbr_table4_slot) < NumNbrTables);

  // Name the table set, table and word of the window access. A neighbor
  // table names its cell type through the page kind, so it is sent as TLC.
  assign window_nbr = nbr_table_hit || nbr_table4_hit;
  assign window_hit = table_hit || table4_hit || qlc_table_hit || qlc_table4_hit || window_nbr;
  assign window_cell = (qlc_table_hit || qlc_table4_hit) ? CELL_QLC : CELL_TLC;
  assign window_wide = table4_hit || qlc_table4_hit || nbr_table4_hit;

  always_comb begin
    if (nbr_table4_hit) window_word = addr_q[4:2];
    else if (window_wide || nbr_table_hit) window_word = {1'b0, addr_q[3:2]};
    else window_word = {2'b00, addr_q[2]};
  end

  always_comb begin
    if (table4_hit) window_table = addr_q[11:4];
    else if (qlc_table4_hit || nbr_table_hit) window_table = {1'b0, addr_q[10:4]};
    else if (nbr_table4_hit) window_table = nbr_table4_slot[tbl.TABLE_INDEX_W-1:0];
    else window_table = addr_q[10:3];
  end

  // Keep the retry entries and their keys
  ndb_regs_retry u_retry (
      .clk  (clk),
      .rst_n(rst_n),
      .write(reg_write && retry_hit),
      .kind (retry_kind),
      .entry(retry_entry),
      .wdata(pwdata),
      .rdata(retry_value),
      .retry(retry)
  );

  // Latch the window request fields while the address is decoded
  always_ff @(posedge clk) begin
    if (decode) begin
      tbl_wide_q  <= window_wide;
      tbl_nbr_q   <= window_nbr;
      tbl_cell_q  <= window_cell;
      tbl_table_q <= window_table;
      tbl_word_q  <= window_word;
      tbl_wdata_q <= pwdata;
      esc_entry_q <= addr_q[8+:ESC_ID_W];
      esc_word_q  <= addr_q[7:2];
    end
  end

  // View the write data by field
  assign commit_wdata = llr_commit_reg_t'(pwdata);

  // Send a commit of a table in range of the set that bits 10 to 8 name
  always_comb begin
    if (commit_wdata.nbr) begin
      commit_in_range = int'(commit_wdata.table_index) < NumNbrTables;
    end else if (commit_wdata.cell_type == CELL_QLC) begin
      commit_in_range = commit_wdata.wide ? (int'(commit_wdata.table_index) < NumQlcWideTables)
                                          : (int'(commit_wdata.table_index) < NumQlcTables);
    end else begin
      commit_in_range = commit_wdata.wide ? (int'(commit_wdata.table_index) < NumWideTables)
                                          : (int'(commit_wdata.table_index) < NumTables);
    end
  end

  assign commit_send = llr_commit && commit_in_range;

  // Hold the commit fields between commits, and send a neighbor commit as
  // TLC, because bit 9 is ignored with bit 10 set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid_q <= 1'b0;
      commit_wide_q  <= 1'b0;
      commit_nbr_q   <= 1'b0;
      commit_cell_q  <= CELL_TLC;
      commit_table_q <= '0;
    end else begin
      commit_valid_q <= commit_send;
      if (commit_send) begin
        commit_wide_q  <= commit_wdata.wide;
        commit_nbr_q   <= commit_wdata.nbr;
        commit_cell_q  <= commit_wdata.nbr ? CELL_TLC : commit_wdata.cell_type;
        commit_table_q <= commit_wdata.table_index;
      end
    end
  end

  // Drive the table window
  assign tbl.req_valid    = table_req_valid;
  assign tbl.req_write    = write_q;
  assign tbl.req_wide     = tbl_wide_q;
  assign tbl.req_nbr      = tbl_nbr_q;
  assign tbl.req_cell     = tbl_cell_q;
  assign tbl.req_table    = tbl_table_q;
  assign tbl.req_word     = tbl_word_q;
  assign tbl.req_wdata    = tbl_wdata_q;
  assign tbl.commit_valid = commit_valid_q;
  assign tbl.commit_wide  = commit_wide_q;
  assign tbl.commit_nbr   = commit_nbr_q;
  assign tbl.commit_cell  = commit_cell_q;
  assign tbl.commit_table = commit_table_q;

  // Drive the ring window
  assign esc_rd.req_valid = ring_req_valid;
  assign esc_rd.req_entry = esc_entry_q;
  assign esc_rd.req_word  = esc_word_q;

endmodule
