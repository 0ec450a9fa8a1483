// Nouadhibou-LDPC top level
module ndb_top
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_JOBS = 64,
    parameter int unsigned NUM_DIES = 16,
    parameter int unsigned NUM_READ_CTX = 16,
    parameter int unsigned NUM_PLANE_BUFS = 16,
    parameter int unsigned NUM_ESC_ENTRIES = 16
) (
    input logic clk,
    input logic rst_n,

    // Job port
    input  logic                   job_valid,
    output logic                   job_ready,
    input  logic [ HOST_TAG_W-1:0] job_host_tag,
    input  logic [      DIE_W-1:0] job_die,
    input  logic [      ROW_W-1:0] job_row,
    input  logic [ CW_INDEX_W-1:0] job_cw_index,
    input  logic [PAGE_TYPE_W-1:0] job_page_type,
    input  logic [      LBA_W-1:0] job_lba,
    input  logic [  APP_TAG_W-1:0] job_app_tag,
    input  logic [  APP_TAG_W-1:0] job_app_mask,
    input  logic [HOST_ADDR_W-1:0] job_data_addr,
    input  logic [HOST_ADDR_W-1:0] job_meta_addr,
    input  logic [   STRIPE_W-1:0] job_stripe_mask,
    input  logic [      DIE_W-1:0] job_parity_die,
    input  logic                   job_rebuild_en,

    // Read request, credited
    output logic                   rd_req_valid,
    output logic [      TAG_W-1:0] rd_req_tag,
    output logic [      DIE_W-1:0] rd_req_die,
    output logic [      ROW_W-1:0] rd_req_row,
    output logic [ CW_INDEX_W-1:0] rd_req_cw_index,
    output logic [PAGE_TYPE_W-1:0] rd_req_page_type,
    output logic                   rd_req_qlc,
    output logic [  OFFSETS_W-1:0] rd_req_offsets,
    output logic [    SENSE_W-1:0] rd_req_sense_count,
    output logic                   rd_req_neighbor,
    input  logic                   rd_credit,

    // Read response
    input  logic             rd_rsp_valid,
    output logic             rd_rsp_ready,
    input  logic [TAG_W-1:0] rd_rsp_tag,
    input  logic [      1:0] rd_rsp_status,

    // Sense data stream
    input  logic                   sense_tvalid,
    output logic                   sense_tready,
    input  logic [AXIS_DATA_W-1:0] sense_tdata,
    input  logic                   sense_tlast,
    input  logic [      TAG_W-1:0] sense_tid,
    input  logic [AXIS_USER_W-1:0] sense_tuser,

    // Host write master
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,

    // Register bus
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq
);

  // Unit interconnect
  ndb_rd_ctx_if ctx_if ();
  ndb_pbuf_rd_if map_pbuf_if ();
  ndb_pbuf_rd_if est_pbuf_if ();
  ndb_map_if map_if ();
  ndb_llr_wr_if llr_wr_if ();
  ndb_llr_rd_if #(.NUM_CORES(NUM_CORES)) llr_rd_if ();
  ndb_hd_wr_if #(.NUM_CORES(NUM_CORES)) hd_wr_if ();
  ndb_hd_rd_if chk_hd_if ();
  ndb_hd_rd_if out_hd_if ();
  ndb_hd_rd_if est_hd_if ();
  ndb_hd_rd_if rb_hd_if ();
  ndb_hd_rd_if chk_bank_if ();
  ndb_hd_rd_if out_bank_if ();
  ndb_hd_rd_if chk_buf_if ();
  ndb_hd_rd_if out_buf_if ();
  ndb_rb_if rb_if ();
  ndb_dec_if #(.NUM_CORES(NUM_CORES)) dec_if ();
  ndb_dec_req_if dec_req_if ();
  ndb_chk_if chk_if ();
  ndb_out_if out_if ();
  ndb_esc_if esc_if ();
  ndb_hist_if hist_if ();
  ndb_tbl_if tbl_if ();
  ndb_refit_if refit_if ();
  ndb_est_if est_if ();
  ndb_retry_if retry_if ();
  ndb_esc_rd_if esc_rd_if ();

  cfg_t                            cfg;
  logic         [RING_INDEX_W-1:0] cpl_tail;
  logic         [      ESC_ID_W:0] esc_tail;
  job_desc_t                       job_desc;

  events_t                         seq_events;
  events_t                         ingress_events;
  events_t                         mapper_events;
  events_t                         sched_events;
  events_t                         checker_events;
  events_t                         writer_events;
  events_t                         esc_events;
  events_t                         est_events;
  events_t                         rebuild_events;
  events_t                         all_events;

  // Gather the job descriptor
  assign job_desc = '{
          host_tag: job_host_tag,
          die: job_die,
          row: job_row,
          cw_index: job_cw_index,
          page_type: page_type_e'(job_page_type),
          lba: job_lba,
          app_tag: job_app_tag,
          app_mask: job_app_mask,
          data_addr: job_data_addr,
          meta_addr: job_meta_addr,
          stripe_mask: job_stripe_mask,
          parity_die: job_parity_die,
          rebuild_en: job_rebuild_en
      };

  // Merge single-source event words
  assign all_events = seq_events | ingress_events | mapper_events | sched_events | checker_events
                    | writer_events | esc_events | est_events | rebuild_events;

  ndb_sequencer #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES),
      .NUM_READ_CTX(NUM_READ_CTX),
      .NUM_PLANE_BUFS(NUM_PLANE_BUFS)
  ) u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_desc(job_desc),
      .rd_req_valid(rd_req_valid),
      .rd_req_tag(rd_req_tag),
      .rd_req_die(rd_req_die),
      .rd_req_row(rd_req_row),
      .rd_req_cw_index(rd_req_cw_index),
      .rd_req_page_type(rd_req_page_type),
      .rd_req_qlc(rd_req_qlc),
      .rd_req_offsets(rd_req_offsets),
      .rd_req_sense_count(rd_req_sense_count),
      .rd_req_neighbor(rd_req_neighbor),
      .rd_credit(rd_credit),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_ready(rd_rsp_ready),
      .rd_rsp_tag(rd_rsp_tag),
      .rd_rsp_status(rd_rsp_status),
      .ctx(ctx_if.seq),
      .dec(dec_req_if.seq),
      .chk(chk_if.seq),
      .out(out_if.seq),
      .esc(esc_if.seq),
      .hist(hist_if.seq),
      .est(est_if.seq),
      .rb(rb_if.seq),
      .cfg(cfg),
      .retry(retry_if.seq),
      .events(seq_events)
  );

  ndb_ingress #(
      .NUM_READ_CTX  (NUM_READ_CTX),
      .NUM_PLANE_BUFS(NUM_PLANE_BUFS)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .sense_tvalid(sense_tvalid),
      .sense_tready(sense_tready),
      .sense_tdata(sense_tdata),
      .sense_tlast(sense_tlast),
      .sense_tid(sense_tid),
      .sense_tuser(sense_tuser),
      .ctx(ctx_if.ingress),
      .map_rd(map_pbuf_if.store),
      .est_rd(est_pbuf_if.store),
      .cfg(cfg),
      .events(ingress_events)
  );

  ndb_llr_mapper #(
      .NUM_DIES(NUM_DIES)
  ) u_llr_mapper (
      .clk(clk),
      .rst_n(rst_n),
      .map(map_if.mapper),
      .pbuf(map_pbuf_if.reader),
      .llr_wr(llr_wr_if.writer),
      .tbl(tbl_if.mapper),
      .refit(refit_if.mapper),
      .events(mapper_events)
  );

  ndb_dec_sched #(
      .NUM_CORES(NUM_CORES),
      .NUM_JOBS (NUM_JOBS)
  ) u_dec_sched (
      .clk(clk),
      .rst_n(rst_n),
      .req(dec_req_if.sched),
      .map(map_if.sched),
      .llr_wr(llr_wr_if.banks),
      .llr_rd(llr_rd_if.banks),
      .dec(dec_if.sched),
      .hd_wr(hd_wr_if.banks),
      .chk_rd(chk_bank_if.banks),
      .out_rd(out_bank_if.banks),
      .est_rd(est_hd_if.banks),
      .rb_rd(rb_hd_if.banks),
      .hist(hist_if.store),
      .cfg(cfg),
      .events(sched_events)
  );

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
    ndb_dec_core #(
        .CORE_INDEX(core),
        .NUM_CORES (NUM_CORES)
    ) u_dec_core (
        .clk(clk),
        .rst_n(rst_n),
        .dec(dec_if.core),
        .llr_rd(llr_rd_if.core),
        .hd_wr(hd_wr_if.core)
    );
  end

  // The sequencer asks for full and data checks only
  ndb_checker #(
      .PARITY_CHECKS(1'b0)
  ) u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .chk(chk_if.chk),
      .hd_rd(chk_hd_if.reader),
      .events(checker_events)
  );

  ndb_out_writer u_out_writer (
      .clk(clk),
      .rst_n(rst_n),
      .out(out_if.writer),
      .hd_rd(out_hd_if.reader),
      .cfg(cfg),
      .cpl_tail(cpl_tail),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .events(writer_events)
  );

  // Checker and writer read a bank or the rebuild buffer
  ndb_hd_rd_select u_chk_select (
      .clk   (clk),
      .rst_n (rst_n),
      .reader(chk_hd_if.banks),
      .bank  (chk_bank_if.reader),
      .buffer(chk_buf_if.reader)
  );

  ndb_hd_rd_select u_out_select (
      .clk   (clk),
      .rst_n (rst_n),
      .reader(out_hd_if.banks),
      .bank  (out_bank_if.reader),
      .buffer(out_buf_if.reader)
  );

  ndb_rebuild #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES)
  ) u_rebuild (
      .clk   (clk),
      .rst_n (rst_n),
      .rb    (rb_if.rebuild),
      .hd    (rb_hd_if.reader),
      .chk_rd(chk_buf_if.banks),
      .out_rd(out_buf_if.banks),
      .events(rebuild_events)
  );

  ndb_escalation #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_ESC_ENTRIES(NUM_ESC_ENTRIES)
  ) u_escalation (
      .clk(clk),
      .rst_n(rst_n),
      .esc(esc_if.esc),
      .hist(hist_if.reader),
      .esc_rd(esc_rd_if.esc),
      .cfg(cfg),
      .esc_tail(esc_tail),
      .events(esc_events)
  );

  ndb_regs #(
      .NUM_CORES(NUM_CORES),
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES),
      .NUM_READ_CTX(NUM_READ_CTX),
      .NUM_PLANE_BUFS(NUM_PLANE_BUFS),
      .NUM_ESC_ENTRIES(NUM_ESC_ENTRIES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg),
      .retry(retry_if.regs),
      .tbl(tbl_if.regs),
      .esc_rd(esc_rd_if.regs),
      .cpl_tail(cpl_tail),
      .esc_tail(esc_tail),
      .events(all_events)
  );

  ndb_estimator #(
      .NUM_JOBS(NUM_JOBS)
  ) u_estimator (
      .clk(clk),
      .rst_n(rst_n),
      .est(est_if.est),
      .pbuf(est_pbuf_if.reader),
      .hd(est_hd_if.reader),
      .refit(refit_if.estimator),
      .cfg(cfg),
      .retry(retry_if.est),
      .events(est_events)
  );

endmodule
