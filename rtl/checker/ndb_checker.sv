// Post-decode checker
module ndb_checker
  import ndb_pkg::*;
#(
    parameter bit PARITY_CHECKS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ndb_chk_if.chk      chk,
    ndb_hd_rd_if.reader hd_rd,

    output events_t events
);

  localparam int unsigned OpenMax = 4;
  localparam int unsigned OpenW = $clog2(OpenMax + 1);
  localparam word_addr_t LastWord = word_addr_t'(HD_WORDS - 1);

  // Without parity-only checks the kind is full or data, which bit 0 tells
  // apart, so only that bit is queued
  localparam int unsigned KindW = PARITY_CHECKS ? $bits(check_kind_e) : 1;

  // Command fields that the verdict needs
  typedef struct packed {
    job_id_t              job;
    logic [KindW-1:0]     kind;
    logic [REF_TAG_W-1:0] ref_tag;
    logic [APP_TAG_W-1:0] app_tag;
    logic [APP_TAG_W-1:0] app_mask;
    member_t              member;
  } chk_ctx_t;

  typedef struct packed {
    job_id_t       job;
    check_result_e result;
    member_t       member;
  } chk_res_t;

  logic                          cmd_fire;
  logic                          res_fire;
  logic          [    OpenW-1:0] open_count;
  logic                          pending_valid;
  core_id_t                      pending_core;
  bank_id_t                      pending_bank;
  logic                          pending_rebuild;
  logic                          reading;
  logic                          req_rebuild;
  logic                          req_fire;
  logic                          read_done;
  logic                          load;
  word_addr_t                    flight_addr     [HD_RD_LATENCY];
  chk_ctx_t                      new_ctx;
  chk_ctx_t                      ctx;
  check_kind_e                   ctx_kind;
  logic                          ctx_empty;
  logic                          sums_valid;
  logic                          word_error;
  logic                          crc_mismatch;
  logic                          guard_mismatch;
  logic          [REF_TAG_W-1:0] ref_tag;
  logic          [APP_TAG_W-1:0] app_tag;
  logic                          fail_valid;
  logic                          fail_dp;
  logic                          fail_crc;
  logic                          fail_guard;
  logic                          fail_ref;
  logic                          fail_app;
  check_result_e                 verdict;
  chk_res_t                      new_res;
  chk_res_t                      res_head;
  logic                          res_empty;

  // Accept a command while the next-command slot is free and the result
  // queue has room for every open command
  assign chk.cmd_ready = rst_n && !pending_valid && (open_count < OpenW'(OpenMax));
  assign cmd_fire = chk.cmd_valid && chk.cmd_ready;
  assign res_fire = chk.res_valid && chk.res_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_count <= '0;
    end else begin
      open_count <= open_count + OpenW'(cmd_fire) - OpenW'(res_fire);
    end
  end

  // Hold the next command until the reads of the current one are issued
  assign req_fire = hd_rd.req_valid && hd_rd.req_ready;
  assign read_done = req_fire && (hd_rd.req_addr == LastWord);
  assign load = pending_valid && (!reading || read_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid   <= 1'b0;
      pending_core    <= '0;
      pending_bank    <= '0;
      pending_rebuild <= 1'b0;
    end else if (cmd_fire) begin
      pending_valid   <= 1'b1;
      pending_core    <= chk.cmd_core;
      pending_bank    <= chk.cmd_bank;
      pending_rebuild <= (chk.cmd_source == SRC_REBUILD);
    end else if (load) begin
      pending_valid <= 1'b0;
    end
  end

  // Read words 0 to 131 in order, one a cycle while the banks accept
  // The source is held as one flag, because the sources are the banks and
  // the rebuild buffer alone.
  assign hd_rd.req_valid  = rst_n && reading;
  assign hd_rd.req_source = req_rebuild ? SRC_REBUILD : SRC_HD_BANK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading        <= 1'b0;
      hd_rd.req_addr <= '0;
      hd_rd.req_core <= '0;
      hd_rd.req_bank <= '0;
      req_rebuild    <= 1'b0;
    end else if (load) begin
      reading        <= 1'b1;
      hd_rd.req_addr <= '0;
      hd_rd.req_core <= pending_core;
      hd_rd.req_bank <= pending_bank;
      req_rebuild    <= pending_rebuild;
    end else if (req_fire) begin
      hd_rd.req_addr <= hd_rd.req_addr + 1'b1;
      if (read_done) reading <= 1'b0;
    end
  end

  // Carry each read's address through the fixed bank latency
  always_ff @(posedge clk) begin
    flight_addr[0] <= hd_rd.req_addr;
    for (int s = 1; s < HD_RD_LATENCY; s++) flight_addr[s] <= flight_addr[s-1];
  end

  // Queue the command fields for the verdict
  assign new_ctx = '{
          job: chk.cmd_job,
          kind: chk.cmd_kind[KindW-1:0],
          ref_tag: chk.cmd_ref_tag,
          app_tag: chk.cmd_app_tag,
          app_mask: chk.cmd_app_mask,
          member: chk.cmd_member
      };

  /* verilator lint_off PINCONNECTEMPTY */
  // Status outputs that a queue's users do not need are left open
  ndb_fifo #(
      .WIDTH($bits(chk_ctx_t)),
      .DEPTH(OpenMax)
  ) u_ctx_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (cmd_fire),
      .push_data  (new_ctx),
      .full       (),
      .almost_full(),
      .pop        (fail_valid),
      .pop_data   (ctx),
      .empty      (ctx_empty),
      .count      ()
  );

  // Sum and compare the payload
  ndb_chk_payload u_payload (
      .clk           (clk),
      .rst_n         (rst_n),
      .rsp_valid     (hd_rd.rsp_valid),
      .rsp_data      (hd_rd.rsp_data),
      .rsp_crc       (hd_rd.rsp_crc),
      .rsp_addr      (flight_addr[HD_RD_LATENCY-1]),
      .sums_valid    (sums_valid),
      .word_error    (word_error),
      .crc_mismatch  (crc_mismatch),
      .guard_mismatch(guard_mismatch),
      .ref_tag       (ref_tag),
      .app_tag       (app_tag)
  );

  // Register the comparisons that the command's kind asks for
  assign ctx_kind = check_kind_e'($bits(check_kind_e)'(ctx.kind));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_valid <= 1'b0;
    end else begin
      fail_valid <= sums_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sums_valid) begin
      fail_dp    <= word_error;
      fail_crc   <= (ctx_kind != CHECK_PARITY) && crc_mismatch;
      fail_guard <= (ctx_kind != CHECK_PARITY) && guard_mismatch;
      fail_ref   <= (ctx_kind == CHECK_FULL) && (ref_tag != ctx.ref_tag);
      fail_app   <= (ctx_kind == CHECK_FULL) && (((app_tag ^ ctx.app_tag) & ctx.app_mask) != '0);
    end
  end

  // Report the first failure in priority order
  always_comb begin
    if (fail_dp) verdict = CHK_DP_ERR;
    else if (fail_crc) verdict = CHK_CRC_FAIL;
    else if (fail_guard) verdict = CHK_GUARD_FAIL;
    else if (fail_ref) verdict = CHK_REF_TAG_FAIL;
    else if (fail_app) verdict = CHK_APP_TAG_FAIL;
    else verdict = CHK_PASS;
  end

  assign new_res = '{job: ctx.job, result: verdict, member: ctx.member};

  ndb_fifo #(
      .WIDTH($bits(chk_res_t)),
      .DEPTH(OpenMax)
  ) u_res_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (fail_valid),
      .push_data  (new_res),
      .full       (),
      .almost_full(),
      .pop        (res_fire),
      .pop_data   (res_head),
      .empty      (res_empty),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign chk.res_valid = !res_empty;
  assign chk.res_job = res_head.job;
  assign chk.res_result = res_head.result;
  assign chk.res_member = res_head.member;

  // The queue state is checked by the assertions, and the kind's high bit is
  // not read without parity-only checks
  logic unused_inputs;
  assign unused_inputs = ctx_empty || chk.cmd_kind[1];

  // Count a payload with a word CRC error once
  always_comb begin
    events = '0;
    events.dp_error[DP_SRC_CHECKER] = fail_valid && fail_dp;
  end

endmodule
