// Top-level tests of bank reads across a reset and of the decoder core choice

package ndb_top_bank_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;

  // Iteration cap of the reset sweep, ITER_CAP 2
  localparam int unsigned SWEEP_CAP = 3;

  // Sweep steps in cycles, across the check read and across the output read
  localparam longint CHECK_STEP = 24;
  localparam longint WRITE_STEP = 32;

  // Mapping pass and decode start bound of the interface specification, Latency
  localparam longint MAP_COLUMNS = 145;
  localparam longint START_BOUND = 200;

  // Iteration caps of the core choice cases, ITER_CAP 31 and 7
  localparam int unsigned LONG_CAP = 32;
  localparam int unsigned SHORT_CAP = 8;

  // Responses counted from the request, well after every plane of the round,
  // so that the round is complete in the cycle of its response
  localparam longint SWEEP_RESPONSE_AT = 800;
  localparam longint RESPONSE_AT = 1600;

  class ndb_top_bank_tests extends ndb_top_tests;

    // Port watch of the job under a reset point
    bit     watching;
    longint first_wvalid;
    longint last_data_beat;
    int unsigned data_beats;

    // The page that every job under a reset point reads
    bit [23:0] sweep_row;
    int        sweep_cw;
    bit [63:0] sweep_lba;
    bit [15:0] sweep_tag;

    function new(ndb_top_env environment);
      super.new(environment);
      watching = 0;
    endfunction

    static function bit handles(string name);
      return name inside {"bank_reset", "core_choice"};
    endfunction

    // Data and metadata beats of one job on the host bus
    function int unsigned job_beats();
      return USER_BYTES / 16 + (HOST_META_BYTES + 15) / 16;
    endfunction

    // Cycles of the table walk that every reset starts
    function int unsigned walk_cycles();
      return env.num_dies * 28 + 1;
    endfunction

    // Give a job host addresses at fixed alignments, so that its bursts are
    // the same whatever addresses it draws
    function void align_addresses(ndb_job job);
      job.data_addr = (env.alloc(2 * USER_BYTES) + 64'hFFF) & ~64'hFFF;
      job.meta_addr = (env.alloc(256) + 64'h7F) & ~64'h7F;
    endfunction

    // A job on a fresh clean page of a die, with its own application tag under a full mask
    function ndb_job fresh_job(int die);
      bit [23:0] row = env.new_row(die);
      int cw_index = env.rng.range(0, 3);
      bit [63:0] lba[3];
      bit [15:0] app_tag[3];
      ndb_job job;
      for (int t = 0; t < 3; t++) begin
        lba[t] = {env.rng.u32(), env.rng.u32()};
        app_tag[t] = 16'(env.rng.u32());
      end
      env.program_cell(die, row, cw_index, lba, app_tag);
      job = env.make_job(die, row, cw_index, 0, lba[0], app_tag[0], 16'hFFFF);
      job.rebuild_en = 0;
      align_addresses(job);
      return job;
    endfunction

    // A new job on the sweep page. The round's end is timed by its response,
    // because with a response within a few cycles of the last plane, the
    // first write data moved by up to four cycles against the completion.
    function ndb_job sweep_job();
      ndb_job job = env.make_job(0, sweep_row, sweep_cw, 0, sweep_lba, sweep_tag, 16'hFFFF);
      job.rebuild_en = 0;
      align_addresses(job);
      env.chan.add_fault(F_SLOW_RSP, job.die, job.row, job.cw_index, job.page_type, 1,
                         SWEEP_RESPONSE_AT);
      return job;
    endfunction

    // Record the first write data cycle and the last data beat of the watched job.
    // A value seen after edge n is sampled by the block at edge n + 1.
    task watch_writes();
      forever begin
        @(negedge env.ctrl.clk);
        if (!watching || !env.ctrl.rst_n || !env.axi.vif.wvalid) continue;
        if (first_wvalid < 0) first_wvalid = env.clock.now + 1;
        if (env.axi.vif.wready && data_beats < job_beats()) begin
          data_beats++;
          if (data_beats == job_beats()) last_data_beat = env.clock.now + 1;
        end
      end
    endtask

    task watch_job();
      first_wvalid = -1;
      last_data_beat = -1;
      data_beats = 0;
      watching = 1;
    endtask

    // Cycle in which a job's round was complete, once it is
    task wait_complete(ndb_job job, longint limit, output longint complete);
      longint start_time = env.clock.now;
      forever begin
        ndb_job_pred p = pred(job);
        if (p != null && p.last_log != null) begin
          if (p.last_log.status != ST_OK)
            env.sb.error($sformatf("%s: round ended with status %0d", job.describe(),
                                   p.last_log.status));
          complete = p.last_log.time_settled;
          return;
        end
        if (env.clock.now - start_time > limit) begin
          env.sb.error($sformatf("%s: round not complete in %0d cycles", job.describe(), limit));
          env.finish();
        end
        env.wait_cycles(1);
      end
    endtask

    // Drive rst_n low for the one cycle that ends at the given edge, so that
    // the block samples it low at that edge alone, and forget what was in flight
    task reset_at(longint target);
      if (env.clock.now > target - 3) begin
        env.sb.error($sformatf("reset point %0d already passed at cycle %0d", target,
                               env.clock.now));
        env.finish();
      end
      do @(negedge env.ctrl.clk); while (env.clock.now < target - 2);
      env.rst_n_next = 0;
      @(negedge env.ctrl.clk);
      if (env.ctrl.rst_n) env.sb.error($sformatf("rst_n not low before edge %0d", target));
      env.rst_n_next = 1;
      env.pending.delete();
      env.offering = null;
      env.sb.reset();
      env.regs.reset();
      env.fw.reset_state();
      @(negedge env.ctrl.clk);
      if (!env.ctrl.rst_n || env.clock.now != target)
        env.sb.error($sformatf("rst_n not high again after edge %0d", target));
    endtask

    // One-cycle resets across the checker's and the output writer's bank reads,
    // each followed by a fresh job that must pass. +step=N sweeps every N
    // cycles and +first_point=K starts at point K, to look into a failure.
    task bank_reset();
      ndb_job job;
      ndb_job_pred p;
      longint complete;
      longint gap;
      longint span;
      longint first_check;
      longint points[$];
      string phases[$];
      longint check_step = CHECK_STEP;
      longint write_step = WRITE_STEP;
      int unsigned first_point = 1;
      if ($value$plusargs("step=%d", check_step)) write_step = check_step;
      void'($value$plusargs("first_point=%d", first_point));
      start(SWEEP_CAP, 9, 32'h0004_0000, 16);
      env.fw.poll_min = 20;
      env.fw.poll_max = 60;
      env.chan.latency_min = 20;
      env.chan.latency_max = 40;
      env.job_per_mille = 1000;
      set_profile(0, CLEAN_SIGMA, 0.0);
      set_profile(1, CLEAN_SIGMA, 0.0);
      fork
        watch_writes();
      join_none

      // Program the page that every job under a reset reads
      begin
        bit [63:0] lba[3];
        bit [15:0] app_tag[3];
        sweep_row = env.new_row(0);
        sweep_cw = env.rng.range(0, 3);
        for (int t = 0; t < 3; t++) begin
          lba[t] = {env.rng.u32(), env.rng.u32()};
          app_tag[t] = 16'(env.rng.u32());
        end
        env.program_cell(0, sweep_row, sweep_cw, lba, app_tag);
        sweep_lba = lba[0];
        sweep_tag = app_tag[0];
      end

      // Time the page's job at the ports with nothing else in flight
      env.wait_cycles(walk_cycles());
      job = sweep_job();
      watch_job();
      env.submit(job);
      wait_complete(job, 200000, complete);
      wait_job(job, 200000);
      watching = 0;
      p = pred(job);
      if (first_wvalid < 0 || last_data_beat < 0 || p.final_outcome == null ||
          p.final_outcome.kind != O_OUTPUT) begin
        env.sb.error($sformatf("%s did not write its data", job.describe()));
        env.finish();
      end
      gap = first_wvalid - complete;
      span = last_data_beat - first_wvalid;
      env.wait_done(200000, env.test_name);

      // The checker reads the bank after the decode, which ends no earlier than
      // a mapping pass and the iterations after the round is complete, and
      // before the first write data
      first_check = MAP_COLUMNS + ITERATION_CYCLES * longint'(p.final_outcome.iterations);
      $display(
          "[%0t] bank_reset: round complete at %0d, first WVALID %0d cycles later, last data beat %0d after that, %0d iterations",
          $time, complete, gap, span, p.final_outcome.iterations);
      if (first_check >= gap) begin
        env.sb.error($sformatf("first write data %0d cycles after the round, before the decode could end",
                               gap));
        env.finish();
      end
      for (longint k = first_check; k < gap; k += check_step) begin
        points.push_back(k);
        phases.push_back("before the first WVALID");
      end
      for (longint k = gap; k < gap + span; k += write_step) begin
        points.push_back(k);
        phases.push_back("from the first WVALID");
      end
      points.push_back(gap + span);
      phases.push_back("at the last data beat");
      $display("[%0t] bank_reset: %0d reset points, %0d to %0d cycles after the round", $time,
               points.size(), points[0], points[$]);

      foreach (points[i]) begin
        longint target;
        if (i + 1 < first_point) continue;
        job = sweep_job();
        watch_job();
        env.submit(job);
        env.fw.stop_service();
        wait_complete(job, 200000, complete);
        target = complete + points[i];
        reset_at(target);
        watching = 0;

        // The page reads the same at every point, so its writes start on time
        if (first_wvalid >= 0 && first_wvalid != complete + gap)
          env.sb.error($sformatf(
                       "point %0d: first WVALID %0d cycles after the round, %0d in the timing run",
                       i + 1,
                       first_wvalid - complete,
                       gap
                       ));
        if (first_wvalid < 0 && points[i] > gap)
          env.sb.error($sformatf("point %0d: no write data before the reset", i + 1));
        $display(
            "[%0t] bank_reset: point %0d of %0d, one-cycle reset %0d cycles after the round (%s), %0d data beats before it",
            $time, i + 1, points.size(), points[i], phases[i], data_beats);

        // A fresh job on another page must pass after the reset
        env.fw.configure(CTRL_HARD, SWEEP_CAP, 9, 32'h0004_0000, ring_base, 16);
        fork
          env.fw.service();
        join_none
        env.submit(fresh_job(1));
        env.wait_done(200000, env.test_name);
        env.check_counters();
        if (env.sb.error_count != 0) env.finish();
      end
      finish_test(200000);
    endtask

    // A job on a fresh page of a die that never decodes, whose response the
    // channel sends a set number of cycles after the request
    task dead_job(int die, longint response_at, output ndb_job job);
      ndb_outcome o;
      string order;
      bit [23:0] row = env.new_row(die);
      int cw_index = env.rng.range(0, 3);
      bit [63:0] lba[3];
      bit [15:0] app_tag[3];
      for (int t = 0; t < 3; t++) begin
        lba[t] = {env.rng.u32(), env.rng.u32()};
        app_tag[t] = 16'(env.rng.u32());
      end
      env.program_cell(die, row, cw_index, lba, app_tag);
      job = env.make_job(die, row, cw_index, 0, lba[0], app_tag[0], 16'hFFFF);
      job.rebuild_en = 0;
      o = dry_run(job, order);
      if (o.kind != O_ESCALATE || o.converged) begin
        env.sb.error($sformatf("%s: model ladder%s ends in %s, not in escalation", job.describe(),
                               order, o.kind.name()));
        env.finish();
      end
      env.chan.add_fault(F_SLOW_RSP, job.die, job.row, job.cw_index, job.page_type, 1, response_at);
    endtask

    // Decodes of each core so far
    task read_decodes(output longint decodes[2]);
      bit [31:0] value;
      decodes[0] = 0;
      decodes[1] = 0;
      for (int c = 0; c < env.num_cores; c++) begin
        env.fw.read(R_DECODES0 + 16'(8 * c), value);
        decodes[c] = value;
      end

      // The small build has no core 1, so its counter must not be mapped
      if (env.num_cores == 1) env.fw.read(R_DECODES0 + 16'h8, value);
    endtask

    // Jobs on dead pages whose rounds complete at the given spacing, with the
    // cycle of each job's escalation report and the decodes of each core.
    // The firmware service stays stopped, so ESC_TAIL is polled every few cycles.
    task choice_case(string name, int unsigned cap, longint spacing[$], longint limit = 0);
      ndb_job jobs[$];
      longint complete[$];
      longint report[$];
      longint seen[$];
      longint earlier[2];
      longint later[2];
      longint decodes[2];
      longint serial;
      longint lone;
      bit [31:0] tail;
      int unsigned reports;
      int unsigned count = spacing.size();
      env.fw.write(R_ITER_CAP, cap - 1);
      read_decodes(earlier);
      for (int k = 0; k < count; k++) begin
        ndb_job job;
        dead_job(k, RESPONSE_AT + spacing[k], job);
        jobs.push_back(job);
      end
      $display("[%0t] core_choice: %s, %0d jobs at cap %0d", $time, name, count, cap);
      foreach (jobs[k]) env.submit(jobs[k]);
      foreach (jobs[k]) begin
        longint at;
        wait_complete(jobs[k], 100000, at);
        complete.push_back(at);
      end

      // Check that the rounds came as the case needs
      if (limit != 0 && complete[1] - complete[0] >= limit)
        env.sb.error($sformatf("%s: second round %0d cycles after the first, not within %0d", name,
                               complete[1] - complete[0], limit));

      // Wait for every report, noting the cycle in which ESC_TAIL showed it
      reports = 0;
      while (reports < count) begin
        env.fw.read(R_ESC_TAIL, tail);
        while (reports < (int'(tail[4:0]) - int'(env.fw.esc_head) + 2 * env.num_esc) % (2 * env.num_esc)) begin
          seen.push_back(env.clock.now);
          reports++;
        end
        if (env.clock.now - complete[0] > 200000) begin
          env.sb.error($sformatf("%s: %0d of %0d reports in 200000 cycles", name, reports, count));
          env.finish();
        end
      end

      // Match the reports to the jobs by host tag, then hand them to the scoreboard
      foreach (jobs[k]) report.push_back(-1);
      for (int r = 0; r < count; r++) begin
        bit [31:0] word;
        int unsigned entry = (env.fw.esc_head + r) % env.num_esc;
        env.fw.read(R_ESC_RING + 16'(256 * entry), word);
        foreach (jobs[k]) if (jobs[k].host_tag == word[15:0]) report[k] = seen[r];
      end
      env.fw.drain_escalations();
      read_decodes(later);
      foreach (decodes[c]) decodes[c] = later[c] - earlier[c];
      foreach (jobs[k]) begin
        if (report[k] < 0) begin
          env.sb.error($sformatf("%s: no report for %s", name, jobs[k].describe()));
          env.finish();
        end
        $display("[%0t] core_choice: job %0d round complete at +%0d, report at +%0d", $time, k,
                 complete[k] - complete[0], report[k] - report[0]);
      end
      $display("[%0t] core_choice: %s, decodes %0d on core 0 and %0d on core 1", $time, name,
               decodes[0], decodes[1]);
      if (decodes[0] + decodes[1] != longint'(count))
        env.sb.error($sformatf("%s: %0d decodes, expected %0d", name, decodes[0] + decodes[1],
                               count));

      // A codeword that waits for a core decodes after the whole decode ahead
      // of it, at least 555 cycles an iteration, and a report path that may
      // differ by one decode start
      serial = ITERATION_CYCLES * longint'(cap) - START_BOUND;

      // Job 0 decodes alone, from completion to report
      lone = report[0] - complete[0];
      if (env.num_cores == 1) begin
        for (int k = 1; k < count; k++)
        if (report[k] < report[k-1] + serial)
          env.sb.error($sformatf(
                       "%s: job %0d reported %0d cycles after job %0d on one core, which needs at least %0d",
                       name,
                       k,
                       report[k] - report[k-1],
                       k - 1,
                       serial
                       ));
        return;
      end

      // Job 1 finds core 0 or 1 holding nothing and starts at once: its decode
      // starts within one decode start of its round, after waiting at most for
      // job 0's mapping pass, and lasts as long as job 0's
      if (decodes[0] == 0 || decodes[1] == 0)
        env.sb.error($sformatf("%s: every decode ran on one core", name));
      if (report[1] > report[0] + (complete[1] - complete[0]) + 2 * START_BOUND)
        env.sb.error($sformatf(
                     "%s: job 1 reported %0d cycles after job 0, its round %0d after; the bound is %0d",
                     name,
                     report[1] - report[0],
                     complete[1] - complete[0],
                     complete[1] - complete[0] + 2 * START_BOUND
                     ));
      if (count < 3) return;

      // Check that neither earlier job had reported when the third round was complete
      if (complete[2] >= report[0] || complete[2] >= report[1])
        env.sb.error($sformatf("%s: third round complete after an earlier report", name));

      // Job 2 finds both cores busy, so it waits for one to end its decode, and
      // at the latest for the later one
      if (report[2] < ((report[0] < report[1]) ? report[0] : report[1]) + serial)
        env.sb.error($sformatf(
                     "%s: job 2 reported %0d cycles after job 0, before a core could end the decode ahead of it",
                     name,
                     report[2] - report[0]
                     ));
      if (report[2] > ((report[0] > report[1]) ? report[0] : report[1]) + lone + START_BOUND)
        env.sb.error($sformatf(
                     "%s: job 2 reported %0d cycles after job 0, later than one decode after both",
                     name,
                     report[2] - report[0]
                     ));
    endtask

    // Decoder core choice: a codeword goes to a core that holds no other one
    task core_choice();
      longint spacing[$];
      start(LONG_CAP, 0, 32'h0004_0000, 16, CTRL_HARD);
      env.fw.stop_service();
      env.job_per_mille = 1000;
      for (int d = 0; d < 3; d++) set_profile(d, DEAD_SIGMA, DEAD_RETENTION);
      env.expect_both_cores = (env.num_cores == 2);
      env.wait_cycles(walk_cycles());

      // The second round completes well into the first decode
      spacing = '{0, 3000};
      choice_case("second round 3000 cycles after the first", LONG_CAP, spacing);

      // The second round completes while the first codeword is being mapped
      spacing = '{0, 60};
      choice_case("second round during the first mapping pass", SHORT_CAP, spacing, MAP_COLUMNS);

      // The third round completes while both cores decode
      spacing = '{0, 1000, 2000};
      choice_case("third round with both cores busy", SHORT_CAP, spacing);
      finish_test(200000);
    endtask

    task run_test(string name);
      env.test_name = name;
      case (name)
        "bank_reset": bank_reset();
        "core_choice": core_choice();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
