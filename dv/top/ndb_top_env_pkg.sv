// Top-level test environment

package ndb_top_env_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_axi_mem_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_apb_fw_pkg::*;

  class ndb_top_env;
    virtual ndb_tb_ctrl_if        ctrl;
    virtual ndb_tb_job_if         job_vif;
    int unsigned                  num_cores;
    int unsigned                  num_jobs;
    int unsigned                  num_dies;
    int unsigned                  num_ctx;
    int unsigned                  num_esc;
    int unsigned                  seed;

    ndb_clock                     clock;
    ndb_rng                       rng;
    ndb_nand_model                flash;
    ndb_channel_model             chan;
    ndb_axi_mem                   axi;
    ndb_reg_mirror                regs;
    ndb_ref_model                 ref_model;
    ndb_scoreboard                sb;
    ndb_apb_fw                    fw;

    // Job driver
    ndb_job                       pending           [ $];
    ndb_job                       offering;
    int unsigned                  job_per_mille;
    bit                           first_cycle_job;
    longint                       first_cycle_at;
    int unsigned                  jobs_offered;
    int unsigned                  next_uid;
    bit                    [15:0] next_tag;
    bit                    [63:0] next_addr;
    bit                    [23:0] next_row          [16];
    longint                       ready_low_since;
    longint                       reset_release;

    // Reset level for the next cycle, driven by the clock loop
    bit                           rst_n_next;
    event                         reset_released;

    // Progress and end
    longint                       watchdog;
    bit                           expect_both_cores;
    string                        test_name;

    function new(virtual ndb_tb_ctrl_if ctrl_vif, virtual ndb_tb_job_if job_if_vif,
                 virtual ndb_tb_chan_if chan_vif, virtual ndb_tb_axi_if axi_vif,
                 virtual ndb_tb_apb_if apb_vif, int unsigned cores, int unsigned jobs,
                 int unsigned dies, int unsigned contexts, int unsigned esc_entries,
                 int unsigned seed_value);
      ctrl = ctrl_vif;
      job_vif = job_if_vif;
      num_cores = cores;
      num_jobs = jobs;
      num_dies = dies;
      num_ctx = contexts;
      num_esc = esc_entries;
      seed = seed_value;
      clock = new();
      rng = new(seed);
      flash = new(seed);
      chan = new(chan_vif, flash, seed);
      axi = new(axi_vif, seed);
      regs = new(cores, jobs, dies, esc_entries);
      ref_model = new(regs);
      sb = new(ref_model, flash, jobs);
      fw = new(apb_vif, regs, sb, axi, clock, seed);
      job_per_mille = 500;
      first_cycle_job = 0;
      jobs_offered = 0;
      next_uid = 0;
      next_tag = 16'(rng.u32());
      next_addr = {16'h0000, 16'(rng.u32()), 20'h00000, 12'h000} | 64'h0000_0001_0000_0000;
      foreach (next_row[d]) next_row[d] = 24'(rng.range(0, 32'hFFFF) << 4);
      ready_low_since = -1;
      reset_release = 0;
      rst_n_next = 0;
      watchdog = 5_000_000;
      expect_both_cores = 0;
    endfunction

    // Host addresses, 16-byte aligned, never reused in a test
    function bit [63:0] alloc(int unsigned bytes);
      bit [63:0] addr = next_addr + 64'(16 * rng.range(0, 300));
      next_addr = addr + 64'(bytes + 16 * rng.range(1, 8));
      next_addr[3:0] = 0;
      return addr;
    endfunction

    function bit [23:0] new_row(int die);
      next_row[die] += 24'(rng.range(1, 600));
      return next_row[die];
    endfunction

    // Program one codeword position with three random payloads, one per page type
    function void program_cell(int die, bit [23:0] row, int cw_index, bit [63:0] lba[3],
                               bit [15:0] app_tag[3]);
      payload_t pages[3];
      bit [31:0] words[PAYLOAD_BYTES/4];
      for (int t = 0; t < 3; t++) begin
        rng.fill_words(words);
        payload_fill(words, pages[t], lba[t], app_tag[t]);
      end
      flash.write_page(4'(die), row, 2'(cw_index), pages[0], pages[1], pages[2]);
    endfunction

    // Program one codeword position of a QLC die with four random payloads, one per page type
    function void program_cell4(int die, bit [23:0] row, int cw_index, bit [63:0] lba[4],
                                bit [15:0] app_tag[4]);
      payload_t pages[4];
      bit [31:0] words[PAYLOAD_BYTES/4];
      for (int t = 0; t < 4; t++) begin
        rng.fill_words(words);
        payload_fill(words, pages[t], lba[t], app_tag[t]);
      end
      flash.write_page4(4'(die), row, 2'(cw_index), pages[0], pages[1], pages[2], pages[3]);
    endfunction

    function ndb_job make_job(int die, bit [23:0] row, int cw_index, int page_type, bit [63:0] lba,
                              bit [15:0] app_tag, bit [15:0] app_mask);
      ndb_job j = new();
      j.uid = next_uid++;
      j.host_tag = next_tag++;
      j.die = 4'(die);
      j.row = row;
      j.cw_index = 2'(cw_index);
      j.page_type = 2'(page_type);
      j.lba = lba;
      j.app_tag = app_tag;
      j.app_mask = app_mask;
      j.data_addr = alloc(USER_BYTES);
      j.meta_addr = alloc(128);
      j.stripe_mask = 16'(rng.u32());
      j.parity_die = 4'(rng.range(0, num_dies - 1));
      j.rebuild_en = rng.chance(500);
      return j;
    endfunction

    // Program a codeword position and make jobs for the chosen page types
    function void add_page_jobs(int die, int page_mask, output ndb_job jobs[$]);
      bit [23:0] row = new_row(die);
      int cw_index = rng.range(0, 3);
      bit [63:0] lba[3];
      bit [15:0] app_tag[3];
      jobs.delete();
      for (int t = 0; t < 3; t++) begin
        lba[t] = {rng.u32(), rng.u32()};
        app_tag[t] = 16'(rng.u32());
      end
      program_cell(die, row, cw_index, lba, app_tag);
      for (int t = 0; t < 3; t++) begin
        if (page_mask[t]) begin
          bit [15:0] mask = rng.chance(500) ? 16'hFFFF : 16'(rng.u32());
          bit [15:0] tag = rng.chance(
              700
          ) ? app_tag[t] : ((app_tag[t] & mask) | (16'(rng.u32()) & ~mask));
          jobs.push_back(make_job(die, row, cw_index, t, lba[t], tag, mask));
        end
      end
    endfunction

    // Program a QLC codeword position and make jobs for the chosen page types,
    // each with its own application tag under a full mask
    function void add_qlc_page_jobs(int die, int page_mask, output ndb_job jobs[$]);
      bit [23:0] row = new_row(die);
      int cw_index = rng.range(0, 3);
      bit [63:0] lba[4];
      bit [15:0] app_tag[4];
      jobs.delete();
      for (int t = 0; t < 4; t++) begin
        lba[t] = {rng.u32(), rng.u32()};
        app_tag[t] = 16'(rng.u32());
      end
      program_cell4(die, row, cw_index, lba, app_tag);
      for (int t = 0; t < 4; t++) begin
        if (page_mask[t]) begin
          ndb_job j = make_job(die, row, cw_index, t, lba[t], app_tag[t], 16'hFFFF);
          j.rebuild_en = 0;
          jobs.push_back(j);
        end
      end
    endfunction

    function void submit(ndb_job j);
      pending.push_back(j);
    endfunction

    // Noise of a die whose page reads at a raw bit error rate at the given offsets
    function real sigma_for_rate(int die, int page, offsets_t offsets, real rate);
      real low = 1.0;
      real high = 40.0;
      repeat (24) begin
        real middle = (low + high) / 2.0;
        flash.profile[die].sigma = middle;
        if (flash.expected_raw_rate(4'(die), page, offsets, 500) > rate) high = middle;
        else low = middle;
      end
      flash.profile[die].sigma = low;
      return low;
    endfunction

    // Run the next round of a job's ladder on the model alone, with the
    // tables now active, and apply its outcome
    function ndb_outcome dry_round(ndb_job_pred p, inout string order, output bit neighbor);
      ndb_round_log log = new();
      ndb_outcome   o;
      int           offsets[THRESHOLDS];
      log.req = new();
      ndb_ref_model::fill_request(p, log.req);
      ndb_ref_model::offsets_of(p.next_word, offsets);
      log.status = ST_OK;
      log.planes_done = clock.now + 64'd1_000_000_000;
      log.time_settled = log.planes_done;
      void'(flash.read(
          p.job.die, p.job.row, p.job.cw_index, p.job.page_type, offsets, p.next_sense, log.planes
      ));
      neighbor = log.req.neighbor;
      if (neighbor) begin
        void'(flash.read_neighbor(
            p.job.die,
            p.job.row,
            p.job.cw_index,
            p.job.page_type,
            log.neighbor_plane,
            log.parity_plane
        ));
        log.neighbor_done = log.planes_done;
      end
      order = {
        order, " ", ndb_ref_model::request_text(p.next_word, p.next_sense), neighbor ? "n" : ""
      };
      p.rounds_used++;
      ref_model.settle(p, log, log.time_settled);
      o = p.candidates[0];
      ref_model.apply(p, o);
      return o;
    endfunction

    // Gather what the models saw this cycle into the scoreboard
    function void collect();
      sb.cycle = clock.now;
      while (chan.requests.size() != 0) sb.on_request(chan.requests.pop_front(), clock.now);
      while (chan.settled.size() != 0) sb.on_settle(chan.settled.pop_front(), clock.now);
      while (axi.done.size() != 0) sb.on_burst(axi.done.pop_front(), clock.now);
      while (chan.errors.size() != 0) sb.error({"channel: ", chan.errors.pop_front()});
      while (axi.errors.size() != 0) sb.error({"host bus: ", axi.errors.pop_front()});
    endfunction

    // Job port, one clock edge: sample what the block took, then drive the next cycle
    task step_jobs(bit next_rst_n);
      if (!ctrl.rst_n) begin
        ready_low_since = -1;
      end else if (offering != null && job_vif.valid && job_vif.ready) begin
        offering.accept_time = clock.now;
        void'(sb.job_accepted(offering, clock.now));
        if (first_cycle_job && clock.now != first_cycle_at + 1)
          sb.error("the job offered in the first cycle after reset was not taken in that cycle");
        first_cycle_job = 0;
        offering = null;
      end else if (offering != null && job_vif.valid && !job_vif.ready) begin
        if (first_cycle_job) begin
          sb.error("job_ready low in the first cycle after reset");
          first_cycle_job = 0;
        end
        // Ready may be low only while every slot is taken
        if (sb.live_jobs() < num_jobs && clock.now - sb.last_end > 200 && clock.now - reset_release > 2) begin
          if (ready_low_since < 0) ready_low_since = clock.now;
          if (clock.now - ready_low_since > 8) begin
            sb.error($sformatf(
                     "job_ready low for %0d cycles with %0d of %0d slots in use",
                     clock.now - ready_low_since,
                     sb.live_jobs(),
                     num_jobs
                     ));
            ready_low_since = clock.now + 1000000;
          end
        end
      end else begin
        ready_low_since = -1;
      end

      // Offer nothing in a cycle that the block spends in reset
      if (!next_rst_n) begin
        job_vif.valid <= 0;
        return;
      end
      if (offering == null && pending.size() != 0 && (first_cycle_job || rng.chance(
              job_per_mille
          ))) begin
        offering = pending.pop_front();
        jobs_offered++;
        if (first_cycle_job) first_cycle_at = clock.now;
        job_vif.valid <= 1;
        job_vif.host_tag <= offering.host_tag;
        job_vif.die <= offering.die;
        job_vif.row <= offering.row;
        job_vif.cw_index <= offering.cw_index;
        job_vif.page_type <= offering.page_type;
        job_vif.lba <= offering.lba;
        job_vif.app_tag <= offering.app_tag;
        job_vif.app_mask <= offering.app_mask;
        job_vif.data_addr <= offering.data_addr;
        job_vif.meta_addr <= offering.meta_addr;
        job_vif.stripe_mask <= offering.stripe_mask;
        job_vif.parity_die <= offering.parity_die;
        job_vif.rebuild_en <= offering.rebuild_en;
      end else if (offering == null) begin
        job_vif.valid <= 0;
      end
      if (first_cycle_job && offering == null) begin
        sb.error("no job to offer in the first cycle after reset");
        first_cycle_job = 0;
      end
    endtask

    // Clock loop of the cycle models
    task run();
      forever begin
        @(posedge ctrl.clk);
        clock.now++;

        // Apply the reset level chosen for the next cycle, so that the models
        // drive the first cycle after reset knowing that the block samples it
        if (rst_n_next && !ctrl.rst_n) reset_release = clock.now + 1;
        ctrl.rst_n <= rst_n_next;
        step_jobs(rst_n_next);
        chan.step(clock.now, rst_n_next);
        axi.step(clock.now, rst_n_next);
        collect();
        if (rst_n_next && !ctrl.rst_n) begin
          ->reset_released;
        end
        if (clock.now > watchdog) begin
          $display("[%0t] watchdog: %0d cycles", $time, clock.now);
          sb.error($sformatf("watchdog expired after %0d cycles", clock.now));
          finish();
        end
      end
    endtask

    task wait_cycles(int unsigned count);
      repeat (count) @(posedge ctrl.clk);
    endtask

    // Assert reset from the next edge and return once the block has sampled it
    task assert_reset(int unsigned cycles);
      rst_n_next = 0;
      do @(posedge ctrl.clk); while (ctrl.rst_n);
      repeat (cycles - 1) @(posedge ctrl.clk);
      pending.delete();
      offering = null;
      sb.reset();
      regs.reset();
      fw.reset_state();
    endtask

    // Release reset and return at the edge that starts the first cycle after it
    task release_reset();
      rst_n_next = 1;
      @(reset_released);
    endtask

    // Hold reset for some cycles; every model forgets its state
    task apply_reset(int unsigned cycles);
      assert_reset(cycles);
      release_reset();
    endtask

    // Wait until every job has ended and the ports are quiet
    task wait_done(longint limit, string what);
      longint start = clock.now;
      longint last_print = clock.now;
      while (pending.size() != 0 || offering != null || sb.live_jobs() != 0 || !chan.idle() || !axi.idle()) begin
        @(posedge ctrl.clk);
        if (clock.now - last_print >= 20000) begin
          last_print = clock.now;
          $display("[%0t] %s: cycle %0d, %0d jobs waiting, %0d live, %0d completed, %0d escalated",
                   $time, what, clock.now, pending.size(), sb.live_jobs(),
                   sb.expected[CNT_COMPLETED], sb.expected[CNT_ESCALATED]);
        end
        if (clock.now - start > limit) begin
          sb.error($sformatf("%s: not finished after %0d cycles", what, limit));
          sb.report_open_jobs();
          finish();
        end
        if (sb.error_count > 20) finish();
      end
      // Let the firmware read the last records
      wait_cycles(fw.poll_max + 200);
    endtask

    // Compare every counter with the events seen
    task check_counters();
      longint seen[CNT_COUNT];
      longint decodes;
      longint iterations;
      longint per_core[2];
      longint want[CNT_COUNT];
      ndb_totals seen_totals = new();
      ndb_totals chosen;
      bit explained;
      fw.read_counters(seen, decodes, iterations, per_core);

      // Take the totals of the branch choice that the counters show, if any
      seen_totals.from_counters(decodes, iterations, seen);
      explained = sb.explain_counts(seen_totals, chosen);
      if (sb.count_choices.size() != 0 && explained)
        $display("[%0t] counters: %0d jobs with branches of different totals, counters fit %s",
                 $time, sb.count_choices.size(), chosen.describe());
      if (sb.count_choices.size() != 0 && !explained)
        sb.error($sformatf(
                 "counters read %s, which no choice of branches gives from %s%s",
                 seen_totals.describe(),
                 sb.counted_totals().describe(),
                 sb.describe_choices()
                 ));

      foreach (want[k]) want[k] = sb.expected[k];
      for (int k = TOTAL_MISCORRECTIONS; k < TOTAL_KINDS; k++) begin
        want[ndb_totals::counter_of(total_e'(k))] = chosen.value[k];
      end
      want[CNT_STALE_BEATS] = chan.stale_beats_sent;
      want[CNT_STALE_RSP] = chan.stale_responses_sent;
      want[CNT_ROUNDS] = chan.requests_seen;
      for (int k = 0; k < CNT_COUNT; k++) begin
        if (seen[k] != want[k])
          sb.error($sformatf("counter %s reads %0d, expected %0d", counter_e'(k), seen[k], want[k]
                   ));
      end
      if (decodes != chosen.value[TOTAL_DECODES])
        sb.error($sformatf("decode counters sum to %0d, expected %0d", decodes,
                           chosen.value[TOTAL_DECODES]));
      if (expect_both_cores && (per_core[0] == 0 || per_core[1] == 0))
        sb.error(
            $sformatf(
            "core decodes %0d and %0d: both cores should have been busy", per_core[0], per_core[1]
            ));
      if (iterations != chosen.value[TOTAL_ITERATIONS])
        sb.error($sformatf("iteration counters sum to %0d, expected %0d", iterations,
                           chosen.value[TOTAL_ITERATIONS]));
      $display(
          "[%0t] counters: accepted %0d completed %0d escalated %0d miscorrections %0d xfer %0d flash %0d timeouts %0d",
          $time, seen[CNT_ACCEPTED], seen[CNT_COMPLETED], seen[CNT_ESCALATED],
          seen[CNT_MISCORRECTIONS], seen[CNT_XFER_ERRORS], seen[CNT_NAND_ERRORS],
          seen[CNT_TIMEOUTS]);
      $display(
          "[%0t] counters: stale beats %0d stale responses %0d erased %0d rounds %0d decodes %0d (%0d, %0d) iterations %0d",
          $time, seen[CNT_STALE_BEATS], seen[CNT_STALE_RSP], seen[CNT_ERASED_PAGES],
          seen[CNT_ROUNDS], decodes, per_core[0], per_core[1], iterations);
    endtask

    task check_irq();
      bit [31:0] status;
      bit [31:0] enable;
      fw.read(R_IRQ_STATUS, status);
      fw.read(R_IRQ_ENABLE, enable);
      @(posedge ctrl.clk);
      if (fw.vif.irq != |(status & enable))
        sb.error($sformatf("irq %0d with status %h and enable %h", fw.vif.irq, status, enable));
    endtask

    // End the test with its verdict
    task finish();
      sb.report_open_jobs();
      if (sb.error_count == 0) begin
        $display("[%0t] %s: %0d jobs, %0d completed, %0d erased, %0d escalated, %0d cycles", $time,
                 test_name, sb.jobs.size(), sb.jobs_completed_ok, sb.jobs_erased,
                 sb.expected[CNT_ESCALATED], clock.now);
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED: %s (%0d errors)", sb.first_error, sb.error_count);
        $fatal(1, "%s failed", test_name);
      end
      // Stop this process until the simulator ends
      forever @(posedge ctrl.clk);
    endtask

  endclass

endpackage
