// Job queue and command register for one command port
module ndb_seq_port_queue
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned CMD_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Jobs waiting for the port
    input logic    push_valid,
    input job_id_t push_job,
    input member_t push_member,

    // Head offered as a send event while the register is free
    output logic    offer_valid,
    output job_id_t offer_job,
    output member_t offer_member,
    input  logic    offer_ready,

    // Command built by the ladder, or dropped
    input logic             load_valid,
    input logic [CMD_W-1:0] load_cmd,
    input logic             cancel_valid,

    output logic             cmd_valid,
    output logic [CMD_W-1:0] cmd_data,
    input  logic             cmd_ready
);

  logic fifo_empty;
  logic busy_q;
  logic cmd_valid_q;

  // Hold waiting jobs and members, at most one entry each
  /* verilator lint_off PINCONNECTEMPTY */
  // Unused flags and side outputs are left open
  ndb_fifo #(
      .WIDTH(JOB_ID_W + $bits(member_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push_valid),
      .push_data  ({push_job, push_member}),
      .full       (),
      .almost_full(),
      .pop        (offer_valid && offer_ready),
      .pop_data   ({offer_job, offer_member}),
      .empty      (fifo_empty),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign offer_valid = !fifo_empty && !busy_q;

  // Reserve the register from the send event until the handshake
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      cmd_valid_q <= 1'b0;
    end else begin
      if (offer_valid && offer_ready) busy_q <= 1'b1;
      else if (cancel_valid || (cmd_valid_q && cmd_ready)) busy_q <= 1'b0;
      if (load_valid) cmd_valid_q <= 1'b1;
      else if (cmd_ready) cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid) cmd_data <= load_cmd;
  end

  assign cmd_valid = cmd_valid_q;

endmodule
