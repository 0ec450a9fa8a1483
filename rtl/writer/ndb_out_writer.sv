// Output writer
module ndb_out_writer
  import ndb_pkg::*;
  import ndb_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ndb_out_if.writer   out,
    ndb_hd_rd_if.reader hd_rd,

    input  cfg_t                    cfg,
    output logic [RING_INDEX_W-1:0] cpl_tail,

    // AXI4 write master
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

    output events_t events
);

  localparam int unsigned WordDepth = 16;
  localparam int unsigned WcmdDepth = 8;
  localparam int unsigned BtagDepth = 32;
  localparam int unsigned JobCountW = $clog2(OUT_JOBS + 1);
  localparam int unsigned WcmdCountW = $clog2(WcmdDepth + 1);
  localparam int unsigned BtagCountW = $clog2(BtagDepth + 1);

  // Job acceptance
  logic                           cmd_fire;
  logic                           done_fire;
  logic        [   JobCountW-1:0] jobs;
  out_seq_t                       next_seq;
  out_job_t                       new_job;
  logic                           fetch_idle;

  // Queues between the stages
  logic                           job_valid;
  logic        [   JobCountW-1:0] job_count;
  logic                           job_pop;
  out_job_t                       job_head;
  logic                           verify_push;
  out_verify_t                    verify_result;
  logic        [   JobCountW-1:0] verify_count;
  logic                           verify_valid;
  logic                           verify_pop;
  out_verify_t                    verify_head;
  logic                           word_push;
  logic        [   HD_WORD_W-1:0] word_data;
  logic                           word_empty;
  logic                           word_pop;
  logic        [   HD_WORD_W-1:0] word_head;
  logic                           end_push;
  out_end_t                       end_entry;
  logic                           end_empty;
  logic                           end_pop;
  out_end_t                       end_head;
  logic                           wcmd_push;
  out_wcmd_t                      wcmd;
  logic        [  WcmdCountW-1:0] wcmd_count;
  logic                           wcmd_room;
  logic                           wcmd_empty;
  logic                           wcmd_pop;
  out_wcmd_t                      wcmd_head;
  logic                           btag_push;
  out_btag_t                      btag;
  logic        [  BtagCountW-1:0] btag_count;
  logic                           btag_room;
  logic                           btag_empty;
  logic                           btag_pop;
  out_btag_t                      btag_head;

  // Burst and record requests
  logic                           burst_valid;
  logic                           burst_take;
  logic                           burst_discard;
  logic        [  AXI_ADDR_W-1:0] burst_addr;
  logic        [BEAT_COUNT_W-1:0] burst_beats;
  logic                           burst_short_last;
  out_seq_t                       burst_seq;
  logic                           record_valid;
  logic        [  AXI_ADDR_W-1:0] record_addr;
  logic                           record_take;
  logic        [  AXI_DATA_W-1:0] record_data;
  logic                           dp_error_event;

  // Accept a job while the fetch is free and fewer than OUT_JOBS are open
  assign out.cmd_ready = rst_n && fetch_idle && (jobs < JobCountW'(OUT_JOBS));
  assign cmd_fire = out.cmd_valid && out.cmd_ready;
  assign done_fire = out.done_valid && out.done_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs     <= '0;
      next_seq <= '0;
    end else begin
      jobs <= jobs + JobCountW'(cmd_fire) - JobCountW'(done_fire);
      if (cmd_fire) next_seq <= next_seq + 1'b1;
    end
  end

  assign new_job = '{
          job: out.cmd_job,
          host_tag: out.cmd_host_tag,
          data_addr: out.cmd_data_addr,
          meta_addr: out.cmd_meta_addr,
          lba: out.cmd_lba,
          erased: out.cmd_erased,
          soft_read: out.cmd_soft,
          sense: out.cmd_sense,
          rebuilt: out.cmd_rebuilt,
          rounds: out.cmd_rounds,
          iterations: out.cmd_iterations,
          seq: next_seq
      };

  // Status outputs that a queue's users do not need are left open
  /* verilator lint_off PINCONNECTEMPTY */
  ndb_fifo #(
      .WIDTH($bits(out_job_t)),
      .DEPTH(OUT_JOBS)
  ) u_job_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (cmd_fire),
      .push_data  (new_job),
      .full       (),
      .almost_full(),
      .pop        (job_pop),
      .pop_data   (job_head),
      .empty      (),
      .count      (job_count)
  );

  // Take queue states from the counts, which leave reset out of the burst
  // decision path
  assign job_valid = (job_count != '0);

  // Read and check the words
  ndb_out_fetch #(
      .WORD_DEPTH(WordDepth)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (cmd_fire && !out.cmd_erased),
      .start_core    (out.cmd_core),
      .start_bank    (out.cmd_bank),
      .start_source  (out.cmd_source),
      .idle          (fetch_idle),
      .req_valid     (hd_rd.req_valid),
      .req_ready     (hd_rd.req_ready),
      .req_core      (hd_rd.req_core),
      .req_bank      (hd_rd.req_bank),
      .req_addr      (hd_rd.req_addr),
      .req_source    (hd_rd.req_source),
      .rsp_valid     (hd_rd.rsp_valid),
      .rsp_data      (hd_rd.rsp_data),
      .rsp_crc       (hd_rd.rsp_crc),
      .word_push     (word_push),
      .word_data     (word_data),
      .word_pop      (word_pop),
      .verify_push   (verify_push),
      .verify_result (verify_result),
      .dp_error_event(dp_error_event)
  );

  ndb_fifo #(
      .WIDTH(HD_WORD_W),
      .DEPTH(WordDepth)
  ) u_word_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (word_push),
      .push_data  (word_data),
      .full       (),
      .almost_full(),
      .pop        (word_pop),
      .pop_data   (word_head),
      .empty      (word_empty),
      .count      ()
  );

  ndb_fifo #(
      .WIDTH($bits(out_verify_t)),
      .DEPTH(OUT_JOBS)
  ) u_verify_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (verify_push),
      .push_data  (verify_result),
      .full       (),
      .almost_full(),
      .pop        (verify_pop),
      .pop_data   (verify_head),
      .empty      (),
      .count      (verify_count)
  );

  assign verify_valid = (verify_count != '0);

  // Cut the payload into bursts
  ndb_out_burst u_burst (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (job_valid),
      .job             (job_head),
      .job_pop         (job_pop),
      .verify_valid    (verify_valid),
      .verify          (verify_head),
      .verify_pop      (verify_pop),
      .word_push       (word_push),
      .burst_valid     (burst_valid),
      .burst_take      (burst_take),
      .burst_discard   (burst_discard),
      .burst_addr      (burst_addr),
      .burst_beats     (burst_beats),
      .burst_short_last(burst_short_last),
      .burst_seq       (burst_seq),
      .end_push        (end_push),
      .end_entry       (end_entry)
  );

  ndb_fifo #(
      .WIDTH($bits(out_end_t)),
      .DEPTH(OUT_JOBS)
  ) u_end_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (end_push),
      .push_data  (end_entry),
      .full       (),
      .almost_full(),
      .pop        (end_pop),
      .pop_data   (end_head),
      .empty      (end_empty),
      .count      ()
  );

  assign wcmd_room = (wcmd_count != WcmdCountW'(WcmdDepth));
  assign btag_room = (btag_count != BtagCountW'(BtagDepth));

  // Address channel
  ndb_out_aw u_aw (
      .clk             (clk),
      .rst_n           (rst_n),
      .record_valid    (record_valid),
      .record_addr     (record_addr),
      .record_take     (record_take),
      .burst_valid     (burst_valid),
      .burst_take      (burst_take),
      .burst_discard   (burst_discard),
      .burst_addr      (burst_addr),
      .burst_beats     (burst_beats),
      .burst_short_last(burst_short_last),
      .burst_seq       (burst_seq),
      .wcmd_room       (wcmd_room),
      .wcmd_push       (wcmd_push),
      .wcmd            (wcmd),
      .btag_room       (btag_room),
      .btag_push       (btag_push),
      .btag            (btag),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awcache   (m_axi_awcache)
  );

  ndb_fifo #(
      .WIDTH($bits(out_wcmd_t)),
      .DEPTH(WcmdDepth)
  ) u_wcmd_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (wcmd_push),
      .push_data  (wcmd),
      .full       (),
      .almost_full(),
      .pop        (wcmd_pop),
      .pop_data   (wcmd_head),
      .empty      (wcmd_empty),
      .count      (wcmd_count)
  );

  ndb_fifo #(
      .WIDTH($bits(out_btag_t)),
      .DEPTH(BtagDepth)
  ) u_btag_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (btag_push),
      .push_data  (btag),
      .full       (),
      .almost_full(),
      .pop        (btag_pop),
      .pop_data   (btag_head),
      .empty      (btag_empty),
      .count      (btag_count)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Data channel
  ndb_out_wdata u_wdata (
      .clk         (clk),
      .rst_n       (rst_n),
      .wcmd_valid  (!wcmd_empty),
      .wcmd        (wcmd_head),
      .wcmd_pop    (wcmd_pop),
      .word_valid  (!word_empty),
      .word_data   (word_head),
      .word_pop    (word_pop),
      .record_data (record_data),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata (m_axi_wdata),
      .m_axi_wstrb (m_axi_wstrb),
      .m_axi_wlast (m_axi_wlast)
  );

  // Responses, records and job outcome
  ndb_out_cpl u_cpl (
      .clk         (clk),
      .rst_n       (rst_n),
      .cpl_base    (cfg.cpl_base),
      .cpl_size    (cfg.cpl_size),
      .cpl_head    (cfg.cpl_head),
      .cpl_tail    (cpl_tail),
      .end_valid   (!end_empty),
      .end_entry   (end_head),
      .end_pop     (end_pop),
      .btag_valid  (!btag_empty),
      .btag        (btag_head),
      .btag_pop    (btag_pop),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid   (m_axi_bid),
      .m_axi_bresp (m_axi_bresp),
      .record_valid(record_valid),
      .record_addr (record_addr),
      .record_take (record_take),
      .record_data (record_data),
      .done_valid  (out.done_valid),
      .done_ready  (out.done_ready),
      .done_job    (out.done_job),
      .done_status (out.done_status)
  );

  // The ring registers are the only settings used
  logic unused_inputs;
  assign unused_inputs = ^cfg;

  // Count a word CRC error once per job
  always_comb begin
    events = '0;
    events.dp_error[DP_SRC_WRITER] = dp_error_event;
  end

endmodule
