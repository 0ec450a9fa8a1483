// Job tracker test
module tb_job_tracker;
  import ndb_pkg::*;

  localparam int unsigned NumJobs = 4;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 40000;

  logic        clk;
  logic        rst_n;
  logic        job_valid;
  logic        job_ready;
  job_id_t     alloc_job;
  logic        release_valid;
  job_id_t     release_job;

  bit          model_alloc   [NumJobs];
  int unsigned accepts;
  int unsigned releases;
  int unsigned full_cycles;
  int unsigned seed;
  int unsigned cycle;

  ndb_job_tracker #(
      .NUM_JOBS(NumJobs)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .alloc_job    (alloc_job),
      .release_valid(release_valid),
      .release_job  (release_job)
  );

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WatchdogCycles)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  function automatic int lowest_free();
    for (int i = 0; i < NumJobs; i++) if (!model_alloc[i]) return i;
    return -1;
  endfunction

  // Check the outputs against the model, then drive the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      if (job_ready) harness.fail("job_ready high in reset");
      for (int i = 0; i < NumJobs; i++) model_alloc[i] = 1'b0;
    end else begin
      if (job_ready != (lowest_free() >= 0)) begin
        harness.fail($sformatf("job_ready %0b with model free slot %0d", job_ready, lowest_free()));
      end
      if (lowest_free() < 0) full_cycles++;
      if (job_valid && job_ready) begin
        if (int'(alloc_job) != lowest_free()) begin
          harness.fail($sformatf("allocated slot %0d, expected %0d", alloc_job, lowest_free()));
        end
        model_alloc[alloc_job] = 1'b1;
        accepts++;
      end
      if (release_valid) begin
        if (!model_alloc[release_job]) harness.fail("test released a free slot");
        model_alloc[release_job] = 1'b0;
        releases++;
      end
    end

    // Offer jobs and release random taken slots
    job_valid     <= ($urandom_range(99) < 60);
    release_valid <= 1'b0;
    if ($urandom_range(99) < 45) begin
      int pick;
      pick = $urandom_range(NumJobs - 1);
      // The slot taken in this cycle is not released until the next
      if (model_alloc[pick]) begin
        release_valid <= 1'b1;
        release_job   <= JOB_ID_W'(pick);
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_job_tracker: seed %0d, %0d slots", seed, NumJobs);
    rst_n         = 1'b0;
    job_valid     = 1'b0;
    release_valid = 1'b0;
    release_job   = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(negedge clk);
    $display("tb_job_tracker: reset in mid-traffic after %0d accepts", accepts);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    $display("tb_job_tracker: %0d accepts, %0d releases, %0d cycles full", accepts, releases,
             full_cycles);
    if (full_cycles == 0) harness.fail("the table never filled");
    harness.finish("mismatches");
  end

endmodule
