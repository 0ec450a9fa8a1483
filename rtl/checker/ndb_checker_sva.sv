// Post-decode checker assertions
module ndb_checker_sva
  import ndb_pkg::*;
#(
    parameter bit PARITY_CHECKS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Command and verdict
    input logic                          cmd_valid,
    input logic                          cmd_ready,
    input job_id_t                       cmd_job,
    input check_kind_e                   cmd_kind,
    input data_source_e                  cmd_source,
    input core_id_t                      cmd_core,
    input bank_id_t                      cmd_bank,
    input logic          [REF_TAG_W-1:0] cmd_ref_tag,
    input logic          [APP_TAG_W-1:0] cmd_app_tag,
    input logic          [APP_TAG_W-1:0] cmd_app_mask,
    input logic                          res_valid,
    input logic                          res_ready,
    input job_id_t                       res_job,
    input check_result_e                 res_result,

    // Bank read port
    input logic       req_valid,
    input logic       req_ready,
    input core_id_t   req_core,
    input bank_id_t   req_bank,
    input word_addr_t req_addr,
    input logic       rsp_valid,

    // Verdict pipeline
    input logic sums_valid,
    input logic ctx_empty
);

  // Nothing is offered or taken in reset
  assert property (@(posedge clk) !rst_n |-> !cmd_ready && !res_valid && !req_valid)
  else $error("checker: ready or valid high in reset");

  // Command handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_job
  ) && $stable(
      cmd_kind
  ) && $stable(
      cmd_source
  ) && $stable(
      cmd_core
  ) && $stable(
      cmd_bank
  ) && $stable(
      cmd_ref_tag
  ) && $stable(
      cmd_app_tag
  ) && $stable(
      cmd_app_mask
  ))
  else $error("checker: command changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd_source inside {SRC_HD_BANK, SRC_REBUILD})
  else $error("checker: command from an unknown source");

  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> cmd_kind != 2'd3)
  else $error("checker: unknown check kind");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !PARITY_CHECKS |-> cmd_kind != CHECK_PARITY)
  else $error("checker: parity-only check in a build without them");

  // Verdict handshake and its values
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      res_job
  ) && $stable(
      res_result
  ))
  else $error("checker: verdict changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_result inside {CHK_PASS, CHK_DP_ERR, CHK_CRC_FAIL, CHK_GUARD_FAIL,
                                       CHK_REF_TAG_FAIL, CHK_APP_TAG_FAIL})
  else $error("checker: verdict %0d is not a check result", res_result);

  // Bank read handshake and its fixed latency
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_core
  ) && $stable(
      req_bank
  ))
  else $error("checker: bank read request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_addr < word_addr_t'(HD_WORDS))
  else $error("checker: bank read of word %0d", req_addr);

  // Count the cycles out of reset, because a reset of one cycle inside the
  // read latency rightly drops the answer
  logic [HD_RD_LATENCY-1:0] out_of_reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) out_of_reset_q <= '0;
    else out_of_reset_q <= {out_of_reset_q[HD_RD_LATENCY-2:0], 1'b1};
  end

  assert property (@(posedge clk) disable iff (!rst_n) (&out_of_reset_q) |-> rsp_valid == $past(
      req_valid && req_ready, HD_RD_LATENCY
  ))
  else $error("checker: bank answer out of step with its request");

  // Every finished payload has its command queued
  assert property (@(posedge clk) disable iff (!rst_n) sums_valid |-> !ctx_empty)
  else $error("checker: payload sums with no open command");

endmodule
