// Rebuild engine checker

module ndb_rebuild_checker
  import ndb_pkg::*;
#(
    parameter  int unsigned NUM_DIES  = MAX_DIES,
    localparam int unsigned DieIndexW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        active,
    input logic                        held,
    input job_id_t                     owner_job,
    input logic         [NUM_DIES-1:0] members,
    input logic         [NUM_DIES-1:0] flight,
    input logic         [NUM_DIES-1:0] combined,
    input logic                        ended,
    input logic                        start_ready,
    input logic                        mrd_valid,
    input logic                        mrd_ready,
    input job_id_t                     mrd_job,
    input logic         [   DIE_W-1:0] mrd_die,
    input sense_count_e                mrd_sense,
    input logic                        mres_valid,
    input job_id_t                     mres_job,
    input logic         [   DIE_W-1:0] mres_die,
    input logic                        rel_valid,
    input logic                        rel_ready,
    input core_id_t                    rel_core,
    input bank_id_t                    rel_bank,
    input logic                        done_valid,
    input logic                        done_ready,
    input job_id_t                     done_job,
    input logic                        done_ok,
    input rebuild_sum_t                done_sum,
    input logic                        pass_push,
    input logic                        pass_full,
    input logic                        hd_rsp_valid,
    input logic                        answer_valid,
    input logic                        buf_rd_en,
    input word_addr_t                  buf_rd_addr,
    input logic                        buf_wr_en,
    input word_addr_t                  buf_wr_addr,
    input logic                        chk_take,
    input logic                        out_take,
    input logic                        xor_busy
);

  logic [DieIndexW-1:0] mres_index;
  logic [DieIndexW-1:0] mrd_index;
  assign mres_index = DieIndexW'(mres_die);
  assign mrd_index  = DieIndexW'(mrd_die);

  // The outputs come from registers that only the first reset edge clears,
  // so the reset check starts from the second edge
  bit armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  // Ready and valid outputs low in reset
  assert property (@(posedge clk)
      armed && !rst_n |-> !start_ready && !mrd_valid && !rel_valid && !done_valid)
  else $error("rebuild: handshake output high in reset");

  // Offers stay until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      mrd_valid && !mrd_ready |=> mrd_valid && $stable(
      {mrd_job, mrd_die, mrd_sense}
  ))
  else $error("rebuild: member read changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      {rel_core, rel_bank}
  ))
  else $error("rebuild: bank hand-back changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      {done_job, done_ok, done_sum}
  ))
  else $error("rebuild: end report changed before it was taken");

  // Member reads go to members of the owner's stripe, one at a time each
  assert property (@(posedge clk) disable iff (!rst_n)
      mrd_valid |-> (int'(mrd_die) < NUM_DIES) && members[mrd_index] && !flight[mrd_index]
      && (mrd_sense inside {SENSE_HARD, SENSE_SOFT3}) && (mrd_job == owner_job))
  else $error("rebuild: member read for die %0d outside the stripe", mrd_die);

  // Every result answers a read of the owner in flight
  assert property (@(posedge clk) disable iff (!rst_n)
      mres_valid |-> active && (mres_job == owner_job) && (int'(mres_die) < NUM_DIES)
      && flight[mres_index])
  else $error("rebuild: member result for job %0d die %0d with no read out", mres_job, mres_die);

  // The end is reported only with every read settled, and a good end has
  // every member combined
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> ended && (flight == '0))
  else $error("rebuild: end reported with member reads in flight");

  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_ok |-> (combined == members) && (done_sum.end_reason == RB_END_REBUILT))
  else $error("rebuild: good end without every member combined");

  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> (done_sum.members_passed & done_sum.members_failed) == '0)
  else $error("rebuild: member both passed and failed");

  // Passed members never overflow their queue
  assert property (@(posedge clk) disable iff (!rst_n) pass_push |-> !pass_full)
  else $error("rebuild: passed member queue overflow");

  // Bank answers arrive exactly when the pipeline expects them
  assert property (@(posedge clk) disable iff (!rst_n) hd_rsp_valid == answer_valid)
  else $error("rebuild: bank answer out of step with the XOR pipeline");

  // Each buffer half takes one access a cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_rd_en && buf_wr_en |-> buf_rd_addr[0] != buf_wr_addr[0])
  else $error("rebuild: buffer read and write on one half");

  assert property (@(posedge clk) disable iff (!rst_n) buf_wr_en |-> active && !ended)
  else $error("rebuild: buffer written outside an active rebuild");

  // Readers see the buffer only after a good end and before the free
  assert property (@(posedge clk) disable iff (!rst_n) chk_take || out_take |-> held && !xor_busy)
  else $error("rebuild: buffer read while not held by a finished rebuild");

  assert property (@(posedge clk) disable iff (!rst_n) !(chk_take && out_take))
  else $error("rebuild: two buffer reads in one cycle");

endmodule
