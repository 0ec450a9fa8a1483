// Rebuild engine proof bench

module ndb_rebuild_formal
  import ndb_pkg::*;
#(
    parameter  int unsigned NUM_JOBS  = 4,
    parameter  int unsigned NUM_DIES  = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     start_valid,
    input job_id_t                  start_job,
    input logic     [    DIE_W-1:0] start_die,
    input logic     [ STRIPE_W-1:0] start_stripe_mask,
    input logic     [    DIE_W-1:0] start_parity_die,
    input logic                     mrd_ready,
    input logic                     mres_valid,
    input job_id_t                  mres_job,
    input logic     [    DIE_W-1:0] mres_die,
    input logic                     mres_pass,
    input core_id_t                 mres_core,
    input bank_id_t                 mres_bank,
    input logic                     rel_ready,
    input logic                     done_ready,
    input logic                     free_valid,
    input job_id_t                  free_job,
    input logic                     hd_req_ready,
    input logic                     hd_rsp_valid,
    input logic     [HD_WORD_W-1:0] hd_rsp_data,
    input crc_t                     hd_rsp_crc,
    input logic                     chk_req_valid,
    input word_addr_t               chk_req_addr,
    input logic                     out_req_valid,
    input word_addr_t               out_req_addr
);

  ndb_rb_if rb ();
  ndb_hd_rd_if hd ();
  ndb_hd_rd_if chk_rd ();
  ndb_hd_rd_if out_rd ();

  events_t                  events;
  logic                     start_fire;
  logic                     mrd_fire;
  logic                     done_fire;
  logic    [  NUM_JOBS-1:0] asked_q;
  logic    [  NUM_JOBS-1:0] held_q;
  logic    [  NUM_DIES-1:0] sent_q;
  logic                     start_asked;
  logic                     mres_sent;

  // The proof starts from an unknown state, so only this flag has an initial
  // value. It forces reset in the first cycle.
  logic                     first_q = 1'b1;

  // Drive the engine's inputs from free ones
  assign rb.start_valid       = start_valid;
  assign rb.start_job         = start_job;
  assign rb.start_die         = start_die;
  assign rb.start_stripe_mask = start_stripe_mask;
  assign rb.start_parity_die  = start_parity_die;
  assign rb.mrd_ready         = mrd_ready;
  assign rb.mres_valid        = mres_valid;
  assign rb.mres_job          = mres_job;
  assign rb.mres_die          = mres_die;
  assign rb.mres_pass         = mres_pass;
  assign rb.mres_core         = mres_core;
  assign rb.mres_bank         = mres_bank;
  assign rb.rel_ready         = rel_ready;
  assign rb.done_ready        = done_ready;
  assign rb.free_valid        = free_valid;
  assign rb.free_job          = free_job;
  assign hd.req_ready         = hd_req_ready;
  assign hd.rsp_valid         = hd_rsp_valid;
  assign hd.rsp_data          = hd_rsp_data;
  assign hd.rsp_crc           = hd_rsp_crc;
  assign chk_rd.req_valid     = chk_req_valid;
  assign chk_rd.req_core      = '0;
  assign chk_rd.req_bank      = '0;
  assign chk_rd.req_addr      = chk_req_addr;
  assign chk_rd.req_source    = SRC_REBUILD;
  assign out_rd.req_valid     = out_req_valid;
  assign out_rd.req_core      = '0;
  assign out_rd.req_bank      = '0;
  assign out_rd.req_addr      = out_req_addr;
  assign out_rd.req_source    = SRC_REBUILD;

  ndb_rebuild #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES)
  ) u_engine (
      .clk   (clk),
      .rst_n (rst_n),
      .rb    (rb),
      .hd    (hd),
      .chk_rd(chk_rd),
      .out_rd(out_rd),
      .events(events)
  );

  // Keep what the sequencer knows of each job and member read
  assign start_fire = rb.start_valid && rb.start_ready;
  assign mrd_fire   = rb.mrd_valid && rb.mrd_ready;
  assign done_fire  = rb.done_valid && rb.done_ready;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    if (!rst_n) begin
      asked_q <= '0;
      held_q  <= '0;
      sent_q  <= '0;
    end else begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (done_fire && (rb.done_job == JOB_ID_W'(j))) begin
          held_q[j] <= rb.done_ok;
          if (!rb.done_ok) asked_q[j] <= 1'b0;
        end
        if (free_valid && (free_job == JOB_ID_W'(j)) && held_q[j]) begin
          held_q[j]  <= 1'b0;
          asked_q[j] <= 1'b0;
        end
        if (start_fire && (start_job == JOB_ID_W'(j))) asked_q[j] <= 1'b1;
      end
      for (int d = 0; d < NUM_DIES; d++) begin
        if (mres_valid && (mres_die == DIE_W'(d))) sent_q[d] <= 1'b0;
        if (mrd_fire && (rb.mrd_die == DIE_W'(d))) sent_q[d] <= 1'b1;
      end
    end
  end

  always_comb begin
    start_asked = 1'b0;
    for (int j = 0; j < NUM_JOBS; j++) begin
      if (start_job == JOB_ID_W'(j)) start_asked = asked_q[j];
    end
    mres_sent = 1'b0;
    for (int d = 0; d < NUM_DIES; d++) begin
      if (mres_die == DIE_W'(d)) mres_sent = sent_q[d];
    end
  end

  // The sequencer, the channel and the banks are free inputs here, under
  // these assumptions:
  // - reset in the first cycle
  // - a job asks for the buffer only with a slot number of the build, and
  //   not again before its rebuild failed or it freed the buffer
  // - a member result answers a read of that die sent in an earlier cycle
  // Data words, their CRCs and every handshake ready are free, and frees
  // are left unconstrained, stray ones included.
  always_comb begin
    if (first_q) a_reset_first : assume (!rst_n);
    if (rst_n) begin
      if (start_valid) a_start_legal : assume ((int'(start_job) < NUM_JOBS) && !start_asked);
      if (mres_valid) a_result_sent : assume (mres_sent);
    end
  end

endmodule
