// Read context checker
module ndb_seq_ctx_checker
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_READ_CTX = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic    [NUM_READ_CTX-1:0] free,
    input logic                       reserve_valid,
    input ctx_id_t                    reserve_ctx,
    input logic                       open_valid,
    input ctx_id_t                    open_ctx,
    input logic                       cancel_valid,
    input ctx_id_t                    cancel_ctx,
    input logic                       close_valid,
    input ctx_id_t                    close_ctx,
    input logic                       report_valid,
    input logic                       report_ready
);

  // Track contexts between reservation and close
  logic [NUM_READ_CTX-1:0] reserved_q;
  logic [NUM_READ_CTX-1:0] opened_q;

  // Widen to every tag value so any context number indexes safely
  localparam int unsigned CtxSlots = 2 ** CTX_ID_W;
  logic [CtxSlots-1:0] free_all;
  logic [CtxSlots-1:0] reserved_all;
  logic [CtxSlots-1:0] opened_all;

  assign free_all     = CtxSlots'(free);
  assign reserved_all = CtxSlots'(reserved_q);
  assign opened_all   = CtxSlots'(opened_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
      opened_q   <= '0;
    end else begin
      for (int c = 0; c < NUM_READ_CTX; c++) begin
        if (reserve_valid && (reserve_ctx == CTX_ID_W'(c))) reserved_q[c] <= 1'b1;
        if (cancel_valid && (cancel_ctx == CTX_ID_W'(c))) reserved_q[c] <= 1'b0;
        if (open_valid && (open_ctx == CTX_ID_W'(c))) begin
          reserved_q[c] <= 1'b0;
          opened_q[c]   <= 1'b1;
        end
        if (close_valid && (close_ctx == CTX_ID_W'(c))) opened_q[c] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) reserve_valid |-> free_all[reserve_ctx])
  else $error("ndb_seq_read_ctx: context %0d reserved while in use", reserve_ctx);

  assert property (@(posedge clk) disable iff (!rst_n) open_valid |-> reserved_all[open_ctx])
  else $error("ndb_seq_read_ctx: context %0d opened without a reservation", open_ctx);

  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid |-> reserved_all[cancel_ctx])
  else $error("ndb_seq_read_ctx: context %0d cancelled without a reservation", cancel_ctx);

  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> opened_all[close_ctx])
  else $error("ndb_seq_read_ctx: context %0d closed while not open", close_ctx);

  assert property (@(posedge clk) disable iff (!rst_n) (free & reserved_q) == '0)
  else $error("ndb_seq_read_ctx: context free while reserved");

  // The close of a round reaches the ingress before its context opens again
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |-> !opened_all[open_ctx])
  else $error("ndb_seq_read_ctx: context %0d opened before its close", open_ctx);

  // A settled round holds its report until taken
  assert property (@(posedge clk) disable iff (!rst_n) report_valid && !report_ready |=> report_valid)
  else $error("ndb_seq_read_ctx: round report dropped");

endmodule
