// Top-level tests

package ndb_top_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_axi_mem_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_apb_fw_pkg::*;
  import ndb_top_env_pkg::*;

  // Die noise profiles, from the model calibration
  localparam real CLEAN_SIGMA = 8.0;
  localparam real NOISY_SIGMA = 12.0;
  localparam real SHIFT_SIGMA = 9.0;
  localparam real SHIFT_RETENTION = 28.0;
  localparam real DEAD_SIGMA = 18.0;
  localparam real DEAD_RETENTION = 40.0;

  // Lower-page drift profiles for the soft path
  localparam real SOFT2_SIGMA = 16.0;
  localparam real SOFT3_SIGMA = 20.0;
  localparam real SOFT_RETENTION = 40.0;
  localparam real LOST_SIGMA = 16.0;
  localparam real LOST_RETENTION = 56.0;
  localparam real UNDRIFTED_SIGMA = 20.0;

  // CTRL with the hard path only: soft steps and rebuild off
  localparam bit [31:0] CTRL_HARD = 32'h0;

  // CTRL with soft steps on and rebuild off
  localparam bit [31:0] CTRL_SOFT = 32'h2;

  // FEATURES bits and value by the interface specification
  localparam int FEATURE_SOFT4 = 0;
  localparam int FEATURE_QLC = 1;
  localparam int FEATURE_NEIGHBOR = 2;
  localparam bit [31:0] FEATURES_VALUE = 32'h0000_0007;

  // Cycles allowed from the end of reset to the first read request
  localparam int unsigned FIRST_REQUEST_LIMIT = 2000;

  // Whole-test cycle bound of the buffer-hold test, about three times its length
  localparam longint REFIT_BUFFERS_CYCLES = 700_000;

  // Iteration cap and round time-out of the starvation test
  localparam int unsigned STARVE_CAP = 6;
  localparam bit [31:0] STARVE_TIMEOUT = 32'd16000;

  class ndb_top_tests;
    ndb_top_env env;
    bit [63:0] ring_base;

    // Hard-job feeder, stopped through this member because a process forked
    // with join_none may hold its own copy of a local of the forking task
    bit feeding;

    function new(ndb_top_env environment);
      env = environment;
      ring_base = 64'h0000_0000_4000_0000 | (64'(env.rng.range(0, 255)) << 4);
    endfunction

    // Reset, configure and start the firmware
    task start(int unsigned cap, int unsigned retries, bit [31:0] timeout, int unsigned ring_size,
               bit [31:0] ctrl = CTRL_HARD);
      fork
        env.run();
      join_none
      env.apply_reset(8);
      env.wait_cycles(2);
      env.fw.check_reg(R_CTRL);
      env.fw.configure(ctrl, cap, retries, timeout, ring_base, ring_size);
      env.chan.round_timeout = timeout;
      fork
        env.fw.service();
      join_none
    endtask

    task finish_test(longint limit);
      env.wait_done(limit, env.test_name);
      env.fw.stop_service();
      env.fw.drain_completions();
      env.fw.drain_escalations();
      env.check_counters();
      env.check_irq();
      env.finish();
    endtask

    function void set_profile(int die, real sigma, real retention);
      env.flash.profile[die] = new(sigma, retention, 0.0);
    endfunction

    // Submit jobs on fresh pages of a die
    task submit_page(int die, int page_mask);
      ndb_job jobs[$];
      env.add_page_jobs(die, page_mask, jobs);
      foreach (jobs[i]) env.submit(jobs[i]);
    endtask

    // One hard job from the job port to the completion record
    task hard_one();
      start(32, 9, 32'h0004_0000, 16);
      set_profile(0, CLEAN_SIGMA, 0.0);
      submit_page(0, 3'b001);
      $display("[%0t] hard_one: one job on die 0", $time);
      finish_test(200000);
    endtask

    // Register reset values, access errors and the read-only registers
    task regs();
      bit [31:0] value;
      bit slverr;
      bit [15:0] readable[$] = '{
          R_ID,
          R_BUILD,
          R_CTRL,
          R_ITER_CAP,
          R_OFFSETS,
          R_ERASED_THRESHOLD,
          R_ROUND_TIMEOUT,
          R_RETRY_CTRL,
          R_CPL_BASE_LO,
          R_CPL_BASE_HI,
          R_CPL_SIZE,
          R_CPL_HEAD,
          R_ESC_HEAD,
          R_IRQ_ENABLE,
          R_LLR_COMMIT,
          R_CNT_CLEAR
      };
      fork
        env.run();
      join_none
      env.apply_reset(8);
      env.wait_cycles(2);
      $display("[%0t] regs: reset values", $time);
      foreach (readable[i]) env.fw.check_reg(readable[i]);
      check_retry_table();
      for (int t = 0; t < 9 * env.num_dies; t += env.rng.range(1, 9)) begin
        env.fw.check_reg(R_LLR_TABLE + 16'(8 * t));
        env.fw.check_reg(R_LLR_TABLE + 16'(8 * t + 4));
      end
      env.fw.read(R_CPL_TAIL, value);
      if (value != 0) env.sb.error($sformatf("CPL_TAIL %h after reset", value));
      env.fw.read(R_ESC_TAIL, value);
      if (value != 0) env.sb.error($sformatf("ESC_TAIL %h after reset", value));
      check_features(readable);

      $display("[%0t] regs: writes and read-back", $time);
      env.fw.write(R_ITER_CAP, env.rng.u32());
      env.fw.write(R_OFFSETS, env.rng.u32());
      env.fw.write(R_RETRY_CTRL, env.rng.u32() | 32'hF);
      env.fw.write(R_ERASED_THRESHOLD, env.rng.u32());
      env.fw.write(R_CPL_BASE_LO, env.rng.u32());

      // One random word into an entry of every page kind, and one entry through its offsets
      for (int kind = 0; kind < PAGE_KINDS; kind++)
        env.fw.write(ndb_reg_mirror::retry_addr(kind, env.rng.range(0, RETRY_ENTRIES - 1)),
                     env.rng.u32());
      begin
        int offsets[THRESHOLDS];
        int seen[THRESHOLDS];
        int kind = env.rng.range(0, PAGE_KINDS - 1);
        int entry = env.rng.range(0, RETRY_ENTRIES - 1);
        bit [31:0] present = ndb_reg_mirror::threshold_bytes(kind);
        foreach (offsets[k]) offsets[k] = env.rng.range(-128, 127);
        env.fw.write_retry_entry(kind, entry, offsets);
        env.fw.read_retry_entry(kind, entry, seen);
        foreach (seen[k])
        if (seen[k] != (present[8*k] ? offsets[k] : 0))
          env.sb.error($sformatf(
                       "retry entry %0d of page kind %0d threshold %0d reads %0d after writing %0d",
                       entry,
                       kind,
                       k,
                       seen[k],
                       offsets[k]
                       ));
      end
      begin
        int entries[8];
        foreach (entries[e]) entries[e] = env.rng.range(-16, 15);
        entries[3] = -16;
        env.fw.write_llr_table(env.rng.range(0, 9 * env.num_dies - 1), entries);
      end
      foreach (readable[i]) env.fw.check_reg(readable[i]);
      check_retry_table();
      for (int t = 0; t < 9 * env.num_dies; t++) env.fw.check_reg(R_LLR_TABLE + 16'(8 * t));

      $display("[%0t] regs: unmapped addresses and read-only writes", $time);
      env.fw.write(R_ID, 32'h1234_5678);
      env.fw.write(R_CPL_TAIL, 32'h1);
      env.fw.write(R_COUNTERS, 32'h1);
      env.fw.read(16'h0002, value);
      env.fw.read(16'h0058, value);
      env.fw.read(R_LLR_TABLE + 16'(8 * 9 * env.num_dies), value);

      // Past the retry table: the first and last unmapped words and one between
      env.fw.read(16'h04C0, value);
      env.fw.write(16'h04C0, 32'h0101_0101);
      env.fw.read(16'(env.rng.range(16'h04C1, 16'h07FF)) & 16'hFFFC, value);
      env.fw.write(16'h07FC, 32'h0101_0101);
      env.fw.read(16'h07FC, value);
      check_retry_table();
      env.fw.read(R_ESC_RING + 16'(256 * env.num_esc), value);
      env.fw.write(R_ESC_RING, 32'h1);
      if (env.num_cores == 1) env.fw.read(R_DECODES0 + 16'h8, value);
      env.fw.check_reg(R_ID);
      env.fw.check_reg(R_BUILD);
      check_features(readable);
      env.check_irq();
      env.finish();
    endtask

    // Read FEATURES, then write it and see the write refused with nothing changed
    task check_features(const ref bit [15:0] readable[$]);
      bit [31:0] writes[3] = '{32'h0, ~FEATURES_VALUE, 32'hFFFF_FFFF};
      bit [31:0] value;
      bit [31:0] unused;
      bit slverr;
      env.fw.access(0, R_FEATURES, 0, value, slverr);
      $display("[%0t] regs: FEATURES reads %h, error %0d", $time, value, slverr);
      if (slverr || value != FEATURES_VALUE || !value[FEATURE_SOFT4] || !value[FEATURE_QLC]
          || !value[FEATURE_NEIGHBOR])
        env.sb.error($sformatf("FEATURES reads %h with PSLVERR %0d, expected %h", value, slverr,
                               FEATURES_VALUE));
      env.fw.check_reg(R_FEATURES);
      foreach (writes[i]) begin
        env.fw.access(1, R_FEATURES, writes[i], unused, slverr);
        if (!slverr) env.sb.error($sformatf("write of %h to FEATURES ended without PSLVERR",
                                            writes[i]));
        env.fw.access(0, R_FEATURES, 0, value, slverr);
        if (slverr || value != FEATURES_VALUE)
          env.sb.error($sformatf("FEATURES reads %h with PSLVERR %0d after writing %h", value,
                                 slverr, writes[i]));
      end
      foreach (readable[i]) env.fw.check_reg(readable[i]);
      $display("[%0t] regs: FEATURES writes refused", $time);
    endtask

    // Many hard jobs on every die and page type, with many in flight
    task hard_random(int unsigned count);
      start(16, 9, 32'h0004_0000, 32);
      for (int d = 0; d < env.num_dies; d++) begin
        case (d % 4)
          0: set_profile(d, CLEAN_SIGMA, 0.0);
          1: set_profile(d, NOISY_SIGMA, 0.0);
          2: set_profile(d, SHIFT_SIGMA, SHIFT_RETENTION);
          default: set_profile(d, 10.0, 0.0);
        endcase
      end
      env.job_per_mille = 900;
      $display("[%0t] hard_random: %0d jobs", $time, count);
      while (env.jobs_offered + env.pending.size() < count) begin
        submit_page(env.rng.range(0, env.num_dies - 1), env.rng.range(1, 7));
      end
      env.expect_both_cores = (env.num_cores == 2);
      finish_test(3000000);
    endtask

    // Backpressure on every port, stalls, broken transfers, lost responses and time-outs
    task stress(int unsigned count);
      start(12, 9, 32'd40000, 8);
      for (int d = 0; d < env.num_dies; d++)
        set_profile(d, (d % 2) ? NOISY_SIGMA : CLEAN_SIGMA, 0.0);
      env.chan.stall_per_mille = 300;
      env.chan.rsp_stall_per_mille = 200;
      env.chan.credit_per_mille = 300;
      env.chan.budget = 12;
      env.chan.fault_per_mille[F_CORRUPT_BEAT] = 30;
      env.chan.fault_per_mille[F_CORRUPT_CRC] = 30;
      env.chan.fault_per_mille[F_TRUNCATE] = 30;
      env.chan.fault_per_mille[F_NO_TLAST] = 30;
      env.chan.fault_per_mille[F_WRONG_LEVEL] = 20;
      env.chan.fault_per_mille[F_DUP_PLANE] = 20;
      env.chan.fault_per_mille[F_NAND_ERR] = 30;
      env.chan.fault_per_mille[F_ABORT] = 15;
      env.chan.fault_per_mille[F_DROP_PLANE] = 10;
      env.chan.fault_per_mille[F_DROP_RSP] = 10;
      env.chan.fault_per_mille[F_LATE_RSP] = 10;
      env.chan.fault_per_mille[F_DELAY_RSP] = 40;
      env.axi.aw_stall_per_mille = 400;
      env.axi.w_stall_per_mille = 400;
      env.axi.b_stall_per_mille = 300;
      env.axi.b_delay_max = 40;
      env.job_per_mille = 300;
      env.fw.poll_min = 300;
      env.fw.poll_max = 1500;
      env.fw.cpl_batch = 2;
      $display("[%0t] stress: %0d jobs with faults and backpressure", $time, count);
      while (env.jobs_offered + env.pending.size() < count)
        submit_page(env.rng.range(0, env.num_dies - 1), 3'b111);
      finish_test(4000000);
    endtask

    // A valid codeword whose only visible fault is the reference tag
    task miscorrect();
      ndb_job job;
      payload_t pages[3];
      bit [31:0] words[PAYLOAD_BYTES/4];
      bit [63:0] lba = {env.rng.u32(), env.rng.u32()};
      bit [63:0] wrong = lba ^ 64'h0000_0000_0040_0000;
      bit [23:0] row = env.new_row(1);
      bit [31:0] crc;
      bit [31:0] status;
      start(8, 9, 32'h0004_0000, 16);
      set_profile(1, CLEAN_SIGMA, 0.0);
      for (int t = 0; t < 3; t++) begin
        env.rng.fill_words(words);
        payload_fill(words, pages[t], lba, 16'h5A5A);
      end

      // Same data, encoded with another LBA, so guard and CRC still match
      for (int k = 0; k < 4; k++) pages[1][REF_TAG_OFFSET+k] = wrong[8*(3-k)+:8];
      crc = crc32c_payload(pages[1], CRC_OFFSET);
      for (int k = 0; k < 4; k++) pages[1][CRC_OFFSET+k] = crc[8*k+:8];
      env.flash.write_page(1, row, 2, pages[0], pages[1], pages[2]);
      job = env.make_job(1, row, 2, 1, lba, 16'h5A5A, 16'hFFFF);
      env.submit(job);

      // An application tag that differs outside the mask passes, inside it fails
      job = env.make_job(1, row, 2, 0, lba, 16'h5AA5, 16'hFF00);
      env.submit(job);
      job = env.make_job(1, row, 2, 2, lba, 16'h5AA5, 16'h00F0);
      env.submit(job);
      $display("[%0t] miscorrect: wrong reference tag, application tag in and out of the mask",
               $time);
      env.wait_done(2000000, env.test_name);
      env.fw.stop_service();
      // Offsets far from the right one may not converge, so the model counts the miscorrections
      foreach (env.sb.jobs[i]) begin
        ndb_job_pred p = env.sb.jobs[i];
        if (p.reason == ESC_LADDER && p.rounds_used != 10)
          env.sb.error($sformatf(
                       "%s escalated after %0d rounds, expected 10", p.job.describe(), p.rounds_used
                       ));
      end
      $display("[%0t] miscorrect: %0d miscorrections in the model's order", $time,
               env.sb.miscorrections_seen);
      if (env.sb.miscorrections_seen < 2)
        env.sb.error($sformatf(
                     "%0d miscorrections, expected one or more for each failing job",
                     env.sb.miscorrections_seen
                     ));
      if (!env.fw.irq_seen[IRQ_MISCORRECT]) env.sb.error("IRQ_STATUS.MISCORRECT never set");
      env.fw.drain_completions();
      env.fw.drain_escalations();
      env.check_counters();
      env.finish();
    endtask

    // Erased pages with stray zeros at and past the threshold
    task erased();
      int thresholds[2] = '{64, 5};
      start(2, 1, 32'h0004_0000, 16);
      set_profile(2, CLEAN_SIGMA, 0.0);
      for (int k = 0; k < 2; k++) begin
        int threshold = thresholds[k];
        if (k == 1) env.fw.write(R_ERASED_THRESHOLD, threshold);
        $display("[%0t] erased: threshold %0d", $time, threshold);
        for (int extra = 0; extra <= 1; extra++) begin
          int page = env.rng.range(0, 2);
          bit [23:0] row = env.new_row(2);
          env.flash.erase(2, row, 3, page, threshold + extra);
          env.submit(env.make_job(2, row, 3, page, {env.rng.u32(), env.rng.u32()}, 16'h0, 16'h0));
        end
        begin
          int page = env.rng.range(0, 2);
          bit [23:0] row = env.new_row(2);
          env.flash.erase(2, row, 1, page, 0);
          env.submit(env.make_job(2, row, 1, page, {env.rng.u32(), env.rng.u32()}, 16'h0, 16'h0));
        end
        env.wait_done(1000000, env.test_name);
      end
      if (env.sb.jobs_erased != 4)
        env.sb.error($sformatf("%0d erased completions, expected 4", env.sb.jobs_erased));
      finish_test(100000);
    endtask

    // A table commit while jobs on that table are in flight
    task table_commit(int unsigned count);
      int die = 3;
      int page = 1;
      int entries[8];
      int unsigned t = env.regs.table_index(die, page, 1);
      int unsigned other = env.regs.table_index(die, 2, 1);
      start(16, 9, 32'h0004_0000, 16);
      set_profile(die, NOISY_SIGMA, 0.0);
      env.job_per_mille = 900;

      // Shadow writes alone change nothing: a sign-inverted table waits uncommitted
      for (int b = 0; b < 8; b++) entries[b] = b[0] ? 12 : -12;
      env.fw.write_llr_table(other, entries);
      for (int n = 0; n < count; n++) submit_page(die, 3'b110);
      env.wait_cycles(env.rng.range(3000, 6000));

      // Commit a weaker table while the traffic runs
      for (int b = 0; b < 8; b++) entries[b] = b[0] ? -5 : 5;
      env.fw.write_llr_table(t, entries);
      $display("[%0t] table_commit: committing table %0d with %0d jobs live", $time, t,
               env.sb.live_jobs());
      env.fw.write(R_LLR_COMMIT, t);
      for (int n = 0; n < count / 2; n++) submit_page(die, 3'b110);
      finish_test(3000000);
    endtask

    // Reset with every slot full, then an access on every port in the first cycle
    task reset_full();
      start(16, 9, 32'h0004_0000, 16);
      for (int d = 0; d < env.num_dies; d++) set_profile(d, CLEAN_SIGMA, 0.0);
      env.chan.credit_per_mille = 20;
      env.chan.latency_min = 2000;
      env.chan.latency_max = 4000;
      env.job_per_mille = 1000;
      for (int n = 0; n <= env.num_jobs; n++) submit_page(n % env.num_dies, 3'b001);
      while (env.sb.live_jobs() < env.num_jobs) env.wait_cycles(1);
      env.wait_cycles(50);
      if (env.pending.size() + (env.offering != null) != 1)
        env.sb.error("a job beyond the slot count was taken");
      if (env.job_vif.ready) env.sb.error("job_ready high with every slot taken");
      $display("[%0t] reset_full: %0d slots full, reset with %0d reads in service", $time,
               env.sb.live_jobs(), env.chan.rounds.size());

      // Reset in mid-traffic
      env.fw.stop_service();
      env.assert_reset(5);

      // Arm a job, a stale response, a stale transfer and a credit for the first cycle
      env.chan.credit_per_mille = 700;
      env.chan.latency_min = 20;
      env.chan.latency_max = 200;
      env.chan.first_cycle_credit = 1;
      env.chan.hold_credits = FIRST_REQUEST_LIMIT + 100;
      env.chan.first_cycle_response = 1;
      env.chan.first_cycle_beat = 1;
      env.flash.profile[0] = new(CLEAN_SIGMA, 0.0, 0.0);
      submit_page(0, 3'b001);
      env.first_cycle_job = 1;
      env.release_reset();

      // Start a register read in the first cycle out of reset as well
      begin
        bit [31:0] id;
        bit slverr;
        env.fw.bus.get(1);
        env.fw.access_now(0, R_ID, 0, id, slverr);
        env.fw.bus.put(1);
        if (id != 32'h4E44_4201 || slverr)
          env.sb.error($sformatf("first-cycle ID read gave %h, error %0d", id, slverr));
      end

      // Credits are held back until the first request, so that request proves the
      // first-cycle credit counted
      for (int c = 0; c < FIRST_REQUEST_LIMIT && env.chan.requests_seen == 0; c++)
        env.wait_cycles(1);
      if (env.chan.requests_seen == 0)
        env.sb.error($sformatf(
                     "no read request within %0d cycles on the credit given in the first cycle after reset",
                     FIRST_REQUEST_LIMIT
                     ));
      $display("[%0t] reset_full: first request %0d cycles after reset", $time,
               env.clock.now - env.reset_release);
      env.chan.hold_credits = 0;
      env.fw.configure(CTRL_HARD, 16, 9, 32'h0004_0000, ring_base, 16);
      fork
        env.fw.service();
      join_none
      for (int n = 0; n < 2 * env.num_jobs; n++)
        submit_page(env.rng.range(0, env.num_dies - 1), 3'b001);
      finish_test(3000000);
    endtask

    // R6: a failed round's late response and late plane land after its context is reused
    task late_items(int unsigned count);
      start(16, 9, 32'h0004_0000, 16);
      for (int d = 0; d < env.num_dies; d++) set_profile(d, CLEAN_SIGMA, 0.0);
      env.chan.budget = 4;
      for (int n = 0; n < count; n++) begin
        ndb_job jobs[$];
        env.add_page_jobs(n % env.num_dies, 3'b001, jobs);
        if (n % 3 == 0)
          env.chan.add_fault(F_CORRUPT_CRC, jobs[0].die, jobs[0].row, jobs[0].cw_index,
                             jobs[0].page_type, 1, 2500);
        if (n % 3 == 1)
          env.chan.add_fault(F_NAND_ERR, jobs[0].die, jobs[0].row, jobs[0].cw_index,
                             jobs[0].page_type, 1, 2500);
        env.submit(jobs[0]);
      end
      $display(
          "[%0t] late_items: %0d jobs, a third with a late response and a third with a late plane",
          $time, count);
      finish_test(2000000);
    endtask

    // R7: a plane lost after its response ends the round by time-out, and the job ends once
    task lost_plane();
      ndb_job jobs[$];
      start(16, 9, 32'd20000, 16);
      set_profile(4, CLEAN_SIGMA, 0.0);
      env.add_page_jobs(4, 3'b001, jobs);
      env.chan.add_fault(F_DROP_PLANE, jobs[0].die, jobs[0].row, jobs[0].cw_index,
                         jobs[0].page_type, 2);
      env.submit(jobs[0]);
      env.add_page_jobs(4, 3'b001, jobs);
      env.chan.add_fault(F_DROP_RSP, jobs[0].die, jobs[0].row, jobs[0].cw_index, jobs[0].page_type,
                         1);
      env.submit(jobs[0]);
      env.add_page_jobs(4, 3'b001, jobs);
      env.chan.add_fault(F_LATE_PLANE, jobs[0].die, jobs[0].row, jobs[0].cw_index,
                         jobs[0].page_type, 1);
      env.submit(jobs[0]);
      $display("[%0t] lost_plane: lost plane twice, lost response, late plane", $time);
      finish_test(500000);
    endtask

    // A die that never decodes, and every round on it failing the transfer: 12 rounds, then escalation
    task ladder_end();
      ndb_job jobs[$];
      start(2, 9, 32'h0004_0000, 16);
      set_profile(5, DEAD_SIGMA, DEAD_RETENTION);
      set_profile(6, CLEAN_SIGMA, 0.0);
      env.add_page_jobs(5, 3'b100, jobs);
      env.submit(jobs[0]);
      env.add_page_jobs(6, 3'b001, jobs);
      env.chan.add_fault(F_NAND_ERR, jobs[0].die, jobs[0].row, jobs[0].cw_index, jobs[0].page_type,
                         20);
      env.submit(jobs[0]);
      env.add_page_jobs(6, 3'b010, jobs);
      env.chan.add_fault(F_CORRUPT_BEAT, jobs[0].die, jobs[0].row, jobs[0].cw_index,
                         jobs[0].page_type, 11);
      env.submit(jobs[0]);
      $display(
          "[%0t] ladder_end: undecodable page, a page that always fails its reads, one that passes on round 12",
          $time);
      finish_test(2000000);
    endtask

    // Host write errors on data, metadata and the completion record
    task host_errors();
      ndb_job jobs[$];
      start(16, 9, 32'h0004_0000, 16);
      set_profile(7, CLEAN_SIGMA, 0.0);
      env.add_page_jobs(7, 3'b111, jobs);
      env.axi.add_poison(jobs[0].data_addr + 64'h7F0, RESP_SLVERR);
      env.axi.add_poison(jobs[1].meta_addr + 64'h40, RESP_DECERR);
      foreach (jobs[i]) env.submit(jobs[i]);
      env.wait_done(1000000, env.test_name);
      env.axi.add_poison(ring_base + 64'(16 * env.sb.cpl_tail), RESP_SLVERR);
      env.add_page_jobs(7, 3'b011, jobs);
      foreach (jobs[i]) env.submit(jobs[i]);
      $display(
          "[%0t] host_errors: SLVERR on data, DECERR on metadata, SLVERR on a completion record",
          $time);
      env.wait_done(1000000, env.test_name);
      if (env.sb.host_errors != 3)
        env.sb.error($sformatf("%0d host write errors, expected 3", env.sb.host_errors));
      finish_test(100000);
    endtask

    // Soft path
    // Lower-page profiles from the model calibration at two hard retries: hard
    // reads fail at entries 0, 1 and 3, then soft2, soft3 or neither decodes
    function void set_soft_profile(int die, int kind);
      case (kind)
        0: set_profile(die, SOFT2_SIGMA, SOFT_RETENTION);
        1: set_profile(die, SOFT3_SIGMA, SOFT_RETENTION);
        2: set_profile(die, LOST_SIGMA, LOST_RETENTION);
        4: set_profile(die, UNDRIFTED_SIGMA, 0.0);
        default: set_profile(die, CLEAN_SIGMA, 0.0);
      endcase
    endfunction

    // Every retry entry against the mirror
    task check_retry_table();
      for (int kind = 0; kind < PAGE_KINDS; kind++)
        for (int e = 0; e < RETRY_ENTRIES; e++)
          env.fw.check_reg(ndb_reg_mirror::retry_addr(kind, e));
    endtask

    // Run the ladder of a job on the model alone, with the tables now active,
    // to the deepest soft read given or, at 0, to the one that CTRL now sets,
    // and with the cell type that the job would sample if it were accepted now
    function ndb_outcome dry_run(ndb_job job, output string order, input int deepest = 0);
      ndb_job_pred p = new();
      ndb_outcome  o;
      p.job = job;
      p.qlc = env.regs.cell_of(int'(job.die));
      p.deepest = (deepest == 0) ? env.regs.deepest_read() : deepest;
      p.rounds_used = 0;
      env.ref_model.start_job(p);
      order = "";
      forever begin
        bit neighbor;
        o = env.dry_round(p, order, neighbor);
        if (o.kind != O_NEXT) return o;
      end
    endfunction

    // A job on a fresh lower page of a die whose model ladder ends as asked:
    // 0 soft output, 1 escalation after soft, 2 any ladder with a three-level read
    task soft_job(int die, int want, output ndb_job job, input bit zero_fill = 0);
      for (int attempt = 0; attempt < 8; attempt++) begin
        ndb_outcome o;
        string order;
        bit [23:0] row = env.new_row(die);
        int cw_index = env.rng.range(0, 3);
        bit [63:0] lba[3];
        bit [15:0] app_tag[3];
        payload_t pages[3];
        bit [31:0] words[PAYLOAD_BYTES/4];
        for (int t = 0; t < 3; t++) begin
          lba[t] = {env.rng.u32(), env.rng.u32()};
          app_tag[t] = 16'(env.rng.u32());
          env.rng.fill_words(words);
          if (t == 0 && zero_fill) begin
            foreach (words[i]) words[i] = 0;
            lba[t] = 0;
            app_tag[t] = 0;
          end
          payload_fill(words, pages[t], lba[t], app_tag[t]);
        end
        env.flash.write_page(4'(die), row, 2'(cw_index), pages[0], pages[1], pages[2]);
        job = env.make_job(die, row, cw_index, 0, lba[0], app_tag[0], 16'hFFFF);
        job.rebuild_en = 0;
        o = dry_run(job, order);
        $display("[%0t] %s: model ladder%s -> %s%s", $time, job.describe(), order, o.kind.name(),
                 o.soft_decode ? " soft" : "");
        if ((want == 0 && o.kind == O_OUTPUT && o.soft_decode) ||
            (want == 1 && o.kind == O_ESCALATE && o.rec[9:8] == 3) ||
            (want == 2 && has_sense3(
                order
            )))
          return;
      end
      env.sb.error($sformatf("no page on die %0d gives the wanted ladder in 8 tries", die));
      env.finish();
    endtask

    function bit has_sense3(string order);
      for (int i = 0; i + 1 < order.len(); i++) if (order.substr(i, i + 1) == "/3") return 1;
      return 0;
    endfunction

    function ndb_job_pred pred(ndb_job job);
      return env.sb.pred_of(job);
    endfunction

    // Wait until a job has sent a request of a sense count
    task wait_sense(ndb_job job, int sense, longint limit);
      longint start_time = env.clock.now;
      forever begin
        ndb_job_pred p = pred(job);
        if (p != null && p.state == J_WAIT && p.next_sense == sense) return;
        if (p != null && p.state == J_DONE) begin
          env.sb.error($sformatf("%s ended before a sense %0d read", job.describe(), sense));
          env.finish();
        end
        if (env.clock.now - start_time > limit) begin
          env.sb.error($sformatf("%s: no sense %0d read in %0d cycles", job.describe(), sense, limit
                       ));
          env.finish();
        end
        env.wait_cycles(1);
      end
    endtask

    task wait_job(ndb_job job, longint limit);
      longint start_time = env.clock.now;
      while (pred(
          job
      ) == null || pred(
          job
      ).state != J_DONE) begin
        if (env.clock.now - start_time > limit) begin
          env.sb.error($sformatf("%s not ended in %0d cycles", job.describe(), limit));
          env.finish();
        end
        env.wait_cycles(1);
      end
    endtask

    function void print_orders();
      foreach (env.sb.jobs[i]) begin
        ndb_job_pred p = env.sb.jobs[i];
        string text = "";
        foreach (p.order[k]) text = {text, " ", p.order[k]};
        if (p.final_outcome != null)
          $display(
              "[%0t] %s:%s -> %s%s",
              $time,
              p.job.describe(),
              text,
              p.final_outcome.kind.name(),
              p.final_outcome.soft_decode ? " soft" : ""
          );
      end
    endfunction

    // Shadow tables read back as firmware wrote them, whatever the refits did
    task check_shadow(int die, int page);
      for (int sense = 1; sense <= 3; sense++) begin
        int unsigned t = env.regs.table_index(die, page, sense);
        env.fw.check_reg(R_LLR_TABLE + 16'(8 * t));
        env.fw.check_reg(R_LLR_TABLE + 16'(8 * t + 4));
      end
    endtask

    function int unsigned soft_escalations();
      int unsigned count = 0;
      foreach (env.sb.jobs[i]) begin
        ndb_job_pred p = env.sb.jobs[i];
        if (p.final_outcome != null && p.final_outcome.kind == O_ESCALATE &&
            p.order.size() != 0 && p.order[$][p.order[$].len()-1] == "3")
          count++;
      end
      return count;
    endfunction

    // Drifted dies: hard retries in the estimator's order, soft2, soft3, escalation
    task soft_ladder(int unsigned count);
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT);
      for (int d = 0; d < env.num_dies; d++) set_soft_profile(d, d % 4);
      env.chan.stall_per_mille = 150;
      env.chan.rsp_stall_per_mille = 100;
      env.chan.credit_per_mille = 400;
      env.axi.aw_stall_per_mille = 200;
      env.axi.w_stall_per_mille = 200;
      env.axi.b_stall_per_mille = 200;
      env.job_per_mille = 600;
      $display("[%0t] soft_ladder: %0d lower-page jobs on %0d dies", $time, count, env.num_dies);
      for (int first = 0; first < count; first += env.num_dies) begin
        for (int d = 0; d < env.num_dies && first + d < count; d++) begin
          // One live job per table, so that no two refits race for it
          ndb_job jobs[$];
          env.add_page_jobs(d, 3'b001, jobs);
          jobs[0].rebuild_en = 0;
          env.submit(jobs[0]);
        end
        env.wait_done(3000000, env.test_name);
      end
      print_orders();
      for (int d = 0; d < 4 && d < env.num_dies; d++) check_shadow(d, 0);
      $display("[%0t] soft_ladder: %0d soft completions, %0d refits, %0d escalations after soft3",
               $time, env.sb.soft_outputs, env.sb.refits_applied, soft_escalations());
      if (env.sb.soft_outputs == 0) env.sb.error("no job completed on a soft decode");
      if (soft_escalations() == 0) env.sb.error("no job escalated after the three-level read");
      finish_test(100000);
    endtask

    // A zero-filled block skips its refit, and later codewords still decode
    task refit_zeros();
      ndb_job job;
      int die = 1;
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT);

      // Unbalanced data sends the retries up, so the die has noise but no drift
      set_soft_profile(die, 4);
      soft_job(die, 0, job, 1);
      $display("[%0t] refit_zeros: zero-filled block on die %0d", $time, die);
      env.submit(job);
      env.wait_done(2000000, env.test_name);
      if (env.sb.refits_skipped != 1)
        env.sb.error($sformatf("%0d refits skipped, expected 1", env.sb.refits_skipped));
      for (int n = 0; n < 2; n++) begin
        soft_job(die, 0, job);
        $display("[%0t] refit_zeros: ordinary codeword %0d on die %0d", $time, n, die);
        env.submit(job);
        env.wait_done(2000000, env.test_name);
      end
      print_orders();
      check_shadow(die, 0);
      if (env.sb.refits_applied != 2)
        env.sb.error($sformatf("%0d refits applied, expected 2", env.sb.refits_applied));
      finish_test(100000);
    endtask

    // Keep a few hard jobs on dies from first_die up waiting at the job port
    // until feeding is cleared or the cycle count reaches stop_at
    task start_feeder(int first_die, int page_mask, longint stop_at);
      feeding = 1;
      fork
        while (feeding && env.clock.now < stop_at) begin
          if (env.pending.size() < 4)
            submit_page(env.rng.range(first_die, env.num_dies - 1), page_mask);
          env.wait_cycles(20);
        end
      join_none
    endtask

    // Soft rounds keep their plane buffers through the refit while hard reads queue for them
    task refit_buffers();
      ndb_job soft_jobs[2];
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT);
      env.watchdog = REFIT_BUFFERS_CYCLES;
      for (int d = 0; d < env.num_dies; d++) set_soft_profile(d, d < 2 ? 1 : 3);
      env.chan.latency_min = 10;
      env.chan.latency_max = 60;
      env.chan.credit_per_mille = 900;
      env.job_per_mille = 900;
      for (int k = 0; k < 2; k++) begin
        soft_job(k, 0, soft_jobs[k]);
        env.submit(soft_jobs[k]);
      end
      $display("[%0t] refit_buffers: two soft jobs among hard reads, %0d plane buffers", $time,
               env.sb.num_pbufs);
      start_feeder(2, 3'b111, REFIT_BUFFERS_CYCLES);
      wait_job(soft_jobs[0], REFIT_BUFFERS_CYCLES);
      wait_job(soft_jobs[1], REFIT_BUFFERS_CYCLES);
      feeding = 0;
      env.wait_done(REFIT_BUFFERS_CYCLES, env.test_name);
      print_orders();
      $display("[%0t] refit_buffers: %0d requests inside a soft hold, %0d with every buffer taken",
               $time, env.sb.soft_hold_requests, env.sb.full_requests);
      if (env.sb.soft_hold_requests == 0)
        env.sb.error("no read request was sent while a soft round held its buffers");
      if (env.sb.full_requests == 0) env.sb.error("the plane buffers never ran out");
      finish_test(100000);
    endtask

    // Firmware writes and commits of a soft table around refits
    task refit_commit();
      ndb_job job;
      int die = 2;
      int unsigned t2 = env.regs.table_index(die, 0, 2);
      int unsigned t3 = env.regs.table_index(die, 0, 3);
      int tweaked[8];
      int flat[8];
      bit [31:0] refits_before;
      bit [31:0] value;
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT);
      set_soft_profile(die, 0);
      for (int b = 0; b < 8; b++) begin
        tweaked[b] = (b[1] ? 13 : 3) * (b[0] ? -1 : 1);
        flat[b] = 0;
      end

      // A commit while the soft round is in flight: either table may map it
      soft_job(die, 0, job);
      env.submit(job);
      wait_sense(job, 2, 2000000);
      env.fw.write_llr_table(t2, tweaked);
      $display("[%0t] refit_commit: table %0d committed during a soft round", $time, t2);
      env.fw.write(R_LLR_COMMIT, t2);
      wait_job(job, 2000000);

      // A later commit replaces the refit with a table of zeros
      env.fw.write_llr_table(t2, flat);
      env.fw.write(R_LLR_COMMIT, t2);
      check_shadow(die, 0);
      soft_job(die, 0, job);
      $display("[%0t] refit_commit: zero table committed over the refit", $time);
      env.submit(job);
      wait_job(job, 2000000);

      // Commits of table t3 on every few cycles across the refit of t3, the last after it
      env.fw.write_llr_table(t3, flat);
      soft_job(die, 0, job);
      env.submit(job);
      wait_sense(job, 3, 2000000);
      while (pred(job).state == J_WAIT) env.wait_cycles(1);
      env.wait_cycles(1000);
      env.fw.read(R_COUNTERS + 16'(4 * CNT_REFITS), refits_before);
      $display("[%0t] refit_commit: committing table %0d until the refit lands", $time, t3);
      do begin
        env.fw.write(R_LLR_COMMIT, t3);
        env.fw.read(R_COUNTERS + 16'(4 * CNT_REFITS), value);
      end while (value == refits_before && pred(
          job
      ).state != J_DONE);
      env.fw.write(R_LLR_COMMIT, t3);
      wait_job(job, 2000000);

      // The next soft job sees zeros in both soft tables
      soft_job(die, 1, job);
      job.rebuild_en = 0;
      env.submit(job);
      env.wait_done(2000000, env.test_name);
      print_orders();
      check_shadow(die, 0);
      finish_test(100000);
    endtask

    // Reset inside a soft round and near a refit, then an access on every port at once
    task soft_reset();
      ndb_job job;
      int die = 3;
      longint gap;
      ndb_job_pred p;
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT);
      set_soft_profile(die, 0);

      // Reset in a soft round
      soft_job(die, 0, job);
      env.submit(job);
      wait_sense(job, 2, 2000000);
      env.wait_cycles(env.rng.range(20, 400));
      $display("[%0t] soft_reset: reset during the soft round of %s", $time, job.describe());
      env.fw.stop_service();
      env.apply_reset(6);
      env.wait_cycles(2);
      env.fw.configure(CTRL_SOFT, 32, 2, 32'h0004_0000, ring_base, 16);
      fork
        env.fw.service();
      join_none

      // Time from the soft round's end to the first data write, then replay the page
      job = env.make_job(die, job.row, job.cw_index, 0, job.lba, job.app_tag, job.app_mask);
      job.rebuild_en = 0;
      env.submit(job);
      wait_job(job, 2000000);
      p   = pred(job);
      gap = p.first_data_aw - p.last_log.time_settled;
      env.fw.write(R_LLR_COMMIT, env.regs.table_index(die, 0, 2));
      env.wait_done(200000, env.test_name);
      job = env.make_job(die, job.row, job.cw_index, 0, job.lba, job.app_tag, job.app_mask);
      job.rebuild_en = 0;
      env.submit(job);
      wait_sense(job, 2, 2000000);
      while (pred(job).state == J_WAIT) env.wait_cycles(1);
      env.wait_cycles(gap - env.rng.range(20, 150));
      $display("[%0t] soft_reset: reset %0d cycles after the soft round, its data came after %0d",
               $time, env.clock.now - pred(job).last_log.time_settled, gap);
      env.fw.stop_service();
      env.assert_reset(5);

      // Arm a job, a stale response, a stale transfer and a credit for the first cycle
      env.chan.first_cycle_credit = 1;
      env.chan.first_cycle_response = 1;
      env.chan.first_cycle_beat = 1;
      env.submit(env.make_job(die, job.row, job.cw_index, 0, job.lba, job.app_tag, job.app_mask));
      env.pending[0].rebuild_en = 0;
      env.first_cycle_job = 1;
      env.release_reset();
      begin
        bit [31:0] id;
        bit slverr;
        env.fw.bus.get(1);
        env.fw.access_now(0, R_ID, 0, id, slverr);
        env.fw.bus.put(1);
        if (id != 32'h4E44_4201 || slverr)
          env.sb.error($sformatf("first-cycle ID read gave %h, error %0d", id, slverr));
      end

      // The job of the first cycle runs with the reset tables
      env.fw.configure(CTRL_SOFT, 32, 2, 32'h0004_0000, ring_base, 16);
      fork
        env.fw.service();
      join_none
      env.wait_done(2000000, env.test_name);
      print_orders();
      check_shadow(die, 0);
      finish_test(100000);
    endtask

    // CTRL soft bit off: the ladder ends after the hard step
    task soft_disabled();
      ndb_job job;
      start(32, 9, 32'h0004_0000, 16, 32'h4);
      for (int d = 0; d < 2; d++) set_soft_profile(d, d);
      for (int d = 0; d < 2; d++) begin
        ndb_job jobs[$];
        env.add_page_jobs(d, 3'b011, jobs);
        foreach (jobs[i]) begin
          jobs[i].rebuild_en = 0;
          env.submit(jobs[i]);
        end
      end
      $display("[%0t] soft_disabled: drifted pages with soft reads off", $time);
      env.wait_done(3000000, env.test_name);
      print_orders();
      foreach (env.sb.jobs[i]) begin
        ndb_job_pred p = env.sb.jobs[i];
        if (p.rounds_used > 10)
          env.sb.error($sformatf(
                       "%s used %0d rounds with soft reads off", p.job.describe(), p.rounds_used));
      end
      if (env.sb.soft_outputs != 0) env.sb.error("a soft completion with soft reads off");
      if (env.sb.expected[CNT_ESCALATED] == 0) env.sb.error("no job ran out of hard retries");
      finish_test(100000);
    endtask

    // Poll until a job's last settled round is of a sense count and status
    task wait_settled(ndb_job job, int sense, int unsigned status, longint limit,
                      output ndb_round_log log);
      longint start_time = env.clock.now;
      forever begin
        ndb_job_pred p = pred(job);
        if (p != null && p.last_log != null && p.last_log.req.sense_count == sense &&
            p.last_log.status == status) begin
          log = p.last_log;
          return;
        end
        if (p != null && p.state == J_DONE) begin
          env.sb.error(
              $sformatf(
              "%s ended before a sense %0d round with status %0d", job.describe(), sense, status));
          env.finish();
        end
        if (env.clock.now - start_time > limit) begin
          env.sb.error($sformatf(
                       "%s: no sense %0d round with status %0d in %0d cycles",
                       job.describe(),
                       sense,
                       status,
                       limit
                       ));
          env.finish();
        end
        env.wait_cycles(1);
      end
    endtask

    // Jobs taken before a cycle that have not sent their first read yet
    function int unsigned queued_first_reads(longint taken_before);
      int unsigned count = 0;
      foreach (env.sb.jobs[i]) begin
        ndb_job_pred p = env.sb.jobs[i];
        if (p.state == J_ROUND && p.rounds_used == 0 && p.job.accept_time < taken_before) count++;
      end
      return count;
    endfunction

    // R4: one soft job among a sustained stream of one-plane hard jobs
    task soft_starvation();
      ndb_job starved;
      ndb_round_log log;
      longint due;
      longint limit;
      longint allowance;
      int unsigned seen = 0;
      int unsigned after_due = 0;
      bit granted = 0;
      int unsigned before_grant = 0;
      int unsigned queued = 0;
      int die = 0;
      start(STARVE_CAP, 2, STARVE_TIMEOUT, 16, CTRL_SOFT);
      env.watchdog = 3_000_000;
      set_soft_profile(die, 1);
      for (int d = 1; d < env.num_dies; d++) set_profile(d, CLEAN_SIGMA, 0.0);
      env.sb.keep_requests = 1;

      // Slow reads keep hard jobs queued for contexts and plane buffers
      env.chan.latency_min = 1500;
      env.chan.latency_max = 3000;
      env.chan.credit_per_mille = 900;
      env.job_per_mille = 1000;
      soft_job(die, 2, starved);
      starved.rebuild_en = 0;
      $display("[%0t] soft_starvation: %s among one-plane hard jobs, %0d slots, %0d plane buffers",
               $time, starved.describe(), env.num_jobs, env.sb.num_pbufs);

      // Fill the slots with hard jobs, then put the soft job in the stream
      start_feeder(1, 3'b001, env.watchdog);
      env.wait_cycles(2000);
      env.submit(starved);
      wait_settled(starved, 2, ST_OK, 1_000_000, log);

      // The three-level read is asked for once the two-level decode has failed.
      // That decode waits behind at most every other codeword holding a plane
      // buffer, each at most the iteration cap plus a check pass and a mapping
      // pass, so the read is waiting by the cycle due at the latest.
      allowance = longint'(env.sb.num_pbufs + 1) * (STARVE_CAP + 2) * 640;
      due = log.time_settled + allowance;

      // From then on only requests that were already waiting, one per other
      // job, may go ahead of it, and those rounds end within the time-out
      limit = due + longint'((env.num_jobs - 1) / env.num_ctx + 1) * (STARVE_TIMEOUT + allowance);
      $display(
          "[%0t] soft_starvation: two-level round settled at %0d, three-level read waiting by %0d, granted by %0d",
          $time, log.time_settled, due, limit);
      while (!granted) begin
        while (seen < env.sb.sent_log.size()) begin
          sent_request_t r = env.sb.sent_log[seen];
          seen++;
          if (r.job_uid == starved.uid) begin
            if (r.sense_count == 3) begin
              granted = 1;
              queued  = queued_first_reads(r.time_sent - 1000);
              $display(
                  "[%0t] soft_starvation: three-level read sent at %0d, %0d cycles after the settle, %0d other requests after %0d",
                  $time, r.time_sent, r.time_sent - log.time_settled, after_due, due);
            end
            continue;
          end
          if (r.time_sent > log.time_settled) before_grant++;
          if (r.time_sent <= due) continue;
          after_due++;
          if (r.accept_time > due)
            env.sb.error($sformatf(
                         "job %0d, taken at %0d, sent a one-plane read at %0d ahead of the older three-level read",
                         r.job_uid,
                         r.accept_time,
                         r.time_sent
                         ));
          if (after_due == env.num_jobs)
            env.sb.error($sformatf(
                         "%0d other requests after cycle %0d and still no three-level read for %s",
                         after_due,
                         due,
                         starved.describe()
                         ));
        end
        if (granted) break;
        if (env.clock.now > limit) begin
          env.sb.error($sformatf("%s: no three-level read by cycle %0d", starved.describe(), limit
                       ));
          break;
        end
        if (env.sb.error_count != 0) break;
        env.wait_cycles(1);
      end
      feeding = 0;
      $display(
          "[%0t] soft_starvation: %0d other requests from the settle to the grant, %0d jobs taken before %0d still waiting for their first read at the grant",
          $time, before_grant, queued, env.clock.now - 1000);
      if (granted && queued == 0)
        env.sb.error("no one-plane read was waiting when the three-level read was granted");
      if (env.sb.error_count != 0) env.finish();
      env.wait_done(1_000_000, env.test_name);
      print_orders();
      finish_test(100000);
    endtask

    // R6 soft form: the hard plane of a three-level read fails its CRC, and the
    // soft planes of that round arrive after its context has been reused
    task soft_late_items();
      ndb_job soft_jobs[2];
      ndb_round_log failed[2];
      int unsigned reused = 0;
      longint late_delay = 4000;
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT);
      env.watchdog = 3_000_000;
      env.sb.keep_requests = 1;
      for (int d = 0; d < env.num_dies; d++) set_soft_profile(d, d < 2 ? 1 : 3);
      env.chan.credit_per_mille = 900;
      env.job_per_mille = 900;
      for (int k = 0; k < 2; k++) begin
        soft_job(k, 2, soft_jobs[k]);
        soft_jobs[k].rebuild_en = 0;
        env.chan.add_fault(F_CORRUPT_CRC, soft_jobs[k].die, soft_jobs[k].row, soft_jobs[k].cw_index,
                           soft_jobs[k].page_type, 1, late_delay, 3);
        env.submit(soft_jobs[k]);
      end
      $display("[%0t] soft_late_items: two jobs whose three-level read fails on its hard plane",
               $time);
      start_feeder(2, 3'b111, env.watchdog);
      fork
        wait_settled(soft_jobs[0], 3, ST_CRC, 2_000_000, failed[0]);
        wait_settled(soft_jobs[1], 3, ST_CRC, 2_000_000, failed[1]);
      join
      wait_job(soft_jobs[0], 2_000_000);
      wait_job(soft_jobs[1], 2_000_000);
      feeding = 0;
      env.wait_done(1_000_000, env.test_name);
      print_orders();

      // A later round on the failed round's context before its soft planes came
      foreach (failed[k]) begin
        longint late_at = failed[k].time_settled + env.chan.settle_gap + late_delay;
        int unsigned count = 0;
        foreach (env.sb.sent_log[i]) begin
          sent_request_t r = env.sb.sent_log[i];
          if (r.tag[3:0] == failed[k].req.tag[3:0] && r.time_sent > failed[k].time_settled &&
              r.time_sent < late_at)
            count++;
        end
        $display(
            "[%0t] soft_late_items: context %0d failed at %0d, reused %0d times before its soft planes at %0d",
            $time, failed[k].req.tag[3:0], failed[k].time_settled, count, late_at);
        if (count != 0) reused++;
      end
      $display("[%0t] soft_late_items: %0d stale beats and %0d stale responses sent", $time,
               env.chan.stale_beats_sent, env.chan.stale_responses_sent);
      if (reused == 0) env.sb.error("no failed round's context was reused before its late planes");
      if (env.chan.stale_beats_sent < 2 * 2 * XFER_BEATS)
        env.sb.error($sformatf(
                     "%0d stale beats sent, expected the two soft planes of each failed round",
                     env.chan.stale_beats_sent
                     ));
      finish_test(100000);
    endtask

    // Job count of a random test, which +jobs=N sets in place of its full length
    function int unsigned job_count(int unsigned full);
      int unsigned count;
      if (!$value$plusargs("jobs=%d", count)) return full;
      $display("tb_top: %0d jobs from +jobs, %0d at full length", count, full);
      return count;
    endfunction

    task run_test(string name);
      env.test_name = name;
      case (name)
        "hard_one": hard_one();
        "regs": regs();
        "hard_random": hard_random(job_count(env.num_jobs == 64 ? 160 : 60));
        "stress": stress(job_count(env.num_jobs == 64 ? 80 : 40));
        "miscorrect": miscorrect();
        "erased": erased();
        "table_commit": table_commit(env.num_jobs == 64 ? 16 : 8);
        "reset_full": reset_full();
        "late_items": late_items(24);
        "lost_plane": lost_plane();
        "ladder_end": ladder_end();
        "host_errors": host_errors();
        "soft_ladder": soft_ladder(job_count(2 * env.num_dies));
        "refit_zeros": refit_zeros();
        "refit_buffers": refit_buffers();
        "refit_commit": refit_commit();
        "soft_reset": soft_reset();
        "soft_disabled": soft_disabled();
        "soft_starvation": soft_starvation();
        "soft_late_items": soft_late_items();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask
  endclass

endpackage
