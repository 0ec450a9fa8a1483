// Job queue and command register for one command port
module ndb_seq_port_queue
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
#(
    parameter int unsigned DEPTH   = 64,
    parameter int unsigned CMD_W   = 32,
    parameter bit          MEMBERS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Jobs waiting for the port
    input logic    push_valid,
    input job_id_t push_job,
    /* verilator lint_off UNUSEDSIGNAL */
    // A queue without members leaves this input unread
    input member_t push_member,
    /* verilator lint_on UNUSEDSIGNAL */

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

  localparam int unsigned MemberW = MEMBERS ? $bits(member_t) : 0;
  localparam int unsigned EntryW = JOB_ID_W + MemberW;

  logic              fifo_empty;
  logic              busy_q;
  logic              cmd_valid_q;
  logic              push_q;
  logic [EntryW-1:0] push_entry;
  logic [EntryW-1:0] push_entry_q;
  logic [EntryW-1:0] head_entry;

  // Register the push, because the ladder's decision arrives late and the queue's
  // write enable fans out to every entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= push_valid;
    end
  end

  // Store the member only where the port has members, because a tied member
  // field would sit in every entry as constant flops
  if (MEMBERS) begin : g_member
    assign push_entry   = {push_job, push_member};
    assign offer_job    = head_entry[EntryW-1-:JOB_ID_W];
    assign offer_member = head_entry[MemberW-1:0];
  end else begin : g_job_only
    assign push_entry   = push_job;
    assign offer_job    = head_entry;
    assign offer_member = '0;
  end

  always_ff @(posedge clk) begin
    if (push_valid) push_entry_q <= push_entry;
  end

  // Hold waiting jobs and members, at most one entry each
  /* verilator lint_off PINCONNECTEMPTY */
  // Unused flags and side outputs are left open
  ndb_fifo #(
      .WIDTH(EntryW),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push_q),
      .push_data  (push_entry_q),
      .full       (),
      .almost_full(),
      .pop        (offer_valid && offer_ready),
      .pop_data   (head_entry),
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
