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

  // CTRL with the hard path only: soft steps and rebuild off
  localparam bit [31:0] CTRL_HARD = 32'h0;

  // Cycles allowed from the end of reset to the first read request
  localparam int unsigned FIRST_REQUEST_LIMIT = 2000;

  class ndb_top_tests;
    ndb_top_env env;
    bit [63:0] ring_base;

    function new(ndb_top_env environment);
      env = environment;
      ring_base = 64'h0000_0000_4000_0000 | (64'(env.rng.range(0, 255)) << 4);
    endfunction

    // Reset, configure and start the firmware
    task start(int unsigned cap, int unsigned retries, bit [31:0] timeout, int unsigned ring_size);
      fork
        env.run();
      join_none
      env.apply_reset(8);
      env.wait_cycles(2);
      env.fw.configure(CTRL_HARD, cap, retries, timeout, ring_base, ring_size);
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
      for (int r = 0; r < 12; r++) env.fw.check_reg(R_RETRY_TABLE + 16'(4 * r));
      for (int t = 0; t < 9 * env.num_dies; t += env.rng.range(1, 9)) begin
        env.fw.check_reg(R_LLR_TABLE + 16'(8 * t));
        env.fw.check_reg(R_LLR_TABLE + 16'(8 * t + 4));
      end
      env.fw.read(R_CPL_TAIL, value);
      if (value != 0) env.sb.error($sformatf("CPL_TAIL %h after reset", value));
      env.fw.read(R_ESC_TAIL, value);
      if (value != 0) env.sb.error($sformatf("ESC_TAIL %h after reset", value));

      $display("[%0t] regs: writes and read-back", $time);
      env.fw.write(R_ITER_CAP, env.rng.u32());
      env.fw.write(R_OFFSETS, env.rng.u32());
      env.fw.write(R_RETRY_CTRL, env.rng.u32() | 32'hF);
      env.fw.write(R_ERASED_THRESHOLD, env.rng.u32());
      env.fw.write(R_CPL_BASE_LO, env.rng.u32());
      env.fw.write(R_RETRY_TABLE + 16'h14, env.rng.u32());
      begin
        int entries[8];
        foreach (entries[e]) entries[e] = env.rng.range(-16, 15);
        entries[3] = -16;
        env.fw.write_llr_table(env.rng.range(0, 9 * env.num_dies - 1), entries);
      end
      foreach (readable[i]) env.fw.check_reg(readable[i]);
      for (int r = 0; r < 12; r++) env.fw.check_reg(R_RETRY_TABLE + 16'(4 * r));
      for (int t = 0; t < 9 * env.num_dies; t++) env.fw.check_reg(R_LLR_TABLE + 16'(8 * t));

      $display("[%0t] regs: unmapped addresses and read-only writes", $time);
      env.fw.write(R_ID, 32'h1234_5678);
      env.fw.write(R_CPL_TAIL, 32'h1);
      env.fw.write(R_COUNTERS, 32'h1);
      env.fw.read(16'h0002, value);
      env.fw.read(16'h0050, value);
      env.fw.read(R_LLR_TABLE + 16'(8 * 9 * env.num_dies), value);
      env.fw.read(R_ESC_RING + 16'(256 * env.num_esc), value);
      env.fw.write(R_ESC_RING, 32'h1);
      if (env.num_cores == 1) env.fw.read(R_DECODES0 + 16'h8, value);
      env.fw.check_reg(R_ID);
      env.fw.check_reg(R_BUILD);
      env.check_irq();
      env.finish();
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
      if (env.sb.miscorrections_seen != 20)
        env.sb.error(
            $sformatf(
            "%0d miscorrections, expected 20 (ten rounds of two jobs)", env.sb.miscorrections_seen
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

    task run_test(string name);
      env.test_name = name;
      case (name)
        "hard_one": hard_one();
        "regs": regs();
        "hard_random": hard_random(env.num_jobs == 64 ? 160 : 60);
        "stress": stress(env.num_jobs == 64 ? 80 : 40);
        "miscorrect": miscorrect();
        "erased": erased();
        "table_commit": table_commit(env.num_jobs == 64 ? 16 : 8);
        "reset_full": reset_full();
        "late_items": late_items(24);
        "lost_plane": lost_plane();
        "ladder_end": ladder_end();
        "host_errors": host_errors();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask
  endclass

endpackage
