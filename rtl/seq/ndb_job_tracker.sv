// Job slot tracker
module ndb_job_tracker
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_JOBS = 64
) (
    input logic clk,
    input logic rst_n,

    // Allocation on the job port
    input  logic    job_valid,
    output logic    job_ready,
    output job_id_t alloc_job,

    // Release once nothing of the job is in flight
    input logic    release_valid,
    input job_id_t release_job
);

  logic [NUM_JOBS-1:0] allocated_q;
  logic [NUM_JOBS-1:0] alloc_onehot;
  logic [NUM_JOBS-1:0] release_onehot;
  logic                any_free;
  logic                accept;

  // Find the lowest free slot
  always_comb begin
    alloc_job = '0;
    any_free  = 1'b0;
    for (int i = NUM_JOBS - 1; i >= 0; i--) begin
      if (!allocated_q[i]) begin
        alloc_job = JOB_ID_W'(i);
        any_free  = 1'b1;
      end
    end
  end

  assign job_ready = rst_n && any_free;
  assign accept    = job_valid && job_ready;

  // Decode both slot numbers
  always_comb begin
    alloc_onehot   = '0;
    release_onehot = '0;
    for (int i = 0; i < NUM_JOBS; i++) begin
      alloc_onehot[i]   = accept && (alloc_job == JOB_ID_W'(i));
      release_onehot[i] = release_valid && (release_job == JOB_ID_W'(i));
    end
  end

  // Update the allocated set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else begin
      allocated_q <= (allocated_q | alloc_onehot) & ~release_onehot;
    end
  end

endmodule
