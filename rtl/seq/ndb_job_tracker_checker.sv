// Job slot tracker checker
module ndb_job_tracker_checker
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_JOBS = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   job_valid,
    input logic                   job_ready,
    input job_id_t                alloc_job,
    input logic                   release_valid,
    input job_id_t                release_job,
    input logic    [NUM_JOBS-1:0] allocated
);

  // Shadow allocated set, kept from the handshakes alone
  logic [NUM_JOBS-1:0] shadow_q;
  logic [NUM_JOBS-1:0] below_alloc;
  logic                accept;
  logic                alloc_taken;
  logic                release_free;
  logic                alloc_not_lowest;
  logic                full;

  // Widen to every slot number so any job id indexes safely
  localparam int unsigned JobSlots = 2 ** JOB_ID_W;
  logic [JobSlots-1:0] shadow_all;

  assign shadow_all = JobSlots'(shadow_q);

  assign accept = job_valid && job_ready;
  assign full = (shadow_q == '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else begin
      for (int i = 0; i < NUM_JOBS; i++) begin
        if (accept && (alloc_job == JOB_ID_W'(i))) shadow_q[i] <= 1'b1;
        if (release_valid && (release_job == JOB_ID_W'(i))) shadow_q[i] <= 1'b0;
      end
    end
  end

  // Flag the faults as plain bits for the proofs
  always_comb begin
    below_alloc = '0;
    for (int i = 0; i < NUM_JOBS; i++) below_alloc[i] = (JOB_ID_W'(i) < alloc_job);
  end

  assign alloc_taken      = accept && shadow_all[alloc_job];
  assign release_free     = release_valid && !shadow_all[release_job];
  assign alloc_not_lowest = accept && ((~shadow_q & below_alloc) != '0);

  // Proof forms, one clocked expression each
  always @(posedge clk) begin
    if (rst_n) begin
      p_no_duplicate : assert (!alloc_taken);
      p_no_stray_release : assert (!release_free);
      p_nothing_lost : assert (allocated == shadow_q);
      p_lowest_slot : assert (!alloc_not_lowest);
      p_ready_when_free : assert (job_ready == !full);
      p_slot_in_range : assert (!accept || (int'(alloc_job) < NUM_JOBS));
    end
    if (!rst_n) begin
      p_idle_in_reset : assert (!job_ready);
    end
  end

  // The proof front end takes only the forms above
`ifndef FORMAL

  // Concurrent forms for simulation, on the sampled reset
  assert property (@(posedge clk) rst_n && accept |-> !shadow_all[alloc_job])
  else $error("ndb_job_tracker: slot %0d allocated twice", alloc_job);

  assert property (@(posedge clk) rst_n && release_valid |-> shadow_all[release_job])
  else $error("ndb_job_tracker: slot %0d released while free", release_job);

  assert property (@(posedge clk) rst_n |-> allocated == shadow_q)
  else $error("ndb_job_tracker: allocated set %h differs from handshakes %h", allocated, shadow_q);

  assert property (@(posedge clk) rst_n && accept |-> ((~shadow_q & below_alloc) == '0))
  else $error("ndb_job_tracker: slot %0d is not the lowest free", alloc_job);

  assert property (@(posedge clk) rst_n |-> job_ready == !full)
  else $error("ndb_job_tracker: ready %b with allocated set %h", job_ready, shadow_q);

  assert property (@(posedge clk) !rst_n |-> !job_ready)
  else $error("ndb_job_tracker: ready during reset");

  assert property (@(posedge clk) rst_n && accept |-> int'(alloc_job) < NUM_JOBS)
  else $error("ndb_job_tracker: slot %0d is past the build's %0d slots", alloc_job, NUM_JOBS);
`endif

endmodule
