// Read grant checker
module ndb_seq_grant_checker
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_PLANE_BUFS = 16
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     take,
    input ndb_seq_pkg::owner_t                      head_owner,
    input logic                [NUM_PLANE_BUFS-1:0] busy_q,
    input ndb_seq_pkg::owner_t                      owner_q   [NUM_PLANE_BUFS],
    input logic                [NUM_PLANE_BUFS-1:0] take_mask,
    input logic                [NUM_PLANE_BUFS-1:0] free_mask,
    input logic                [      CREDIT_W-1:0] credits_q
);

  localparam int unsigned MaxCredits = 32;

  logic head_holds_buffer;

  always_comb begin
    head_holds_buffer = 1'b0;
    for (int b = 0; b < NUM_PLANE_BUFS; b++) begin
      if (busy_q[b] && (owner_q[b] == head_owner)) head_holds_buffer = 1'b1;
    end
  end

  // A request goes out only on a credit
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (credits_q != '0))
  else $error("ndb_seq_read_grant: request granted without a credit");

  assert property (@(posedge clk) disable iff (!rst_n) credits_q <= CREDIT_W'(MaxCredits))
  else $error("ndb_seq_read_grant: %0d credits exceed the channel's limit", credits_q);

  // Every plane buffer has one owner
  assert property (@(posedge clk) disable iff (!rst_n) (take_mask & busy_q) == '0)
  else $error("ndb_seq_read_grant: buffer %b granted while owned", take_mask & busy_q);

  assert property (@(posedge clk) disable iff (!rst_n) (free_mask & ~busy_q) == '0)
  else $error("ndb_seq_read_grant: buffer %b freed while free", free_mask & ~busy_q);

  assert property (@(posedge clk) disable iff (!rst_n) take |-> !head_holds_buffer)
  else $error("ndb_seq_read_grant: owner %0h granted buffers while holding some", head_owner);

endmodule
