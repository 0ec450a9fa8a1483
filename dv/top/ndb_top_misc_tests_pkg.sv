// Top-level counter, setting and data-path error tests

package ndb_top_misc_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;
  import tb_counter_fault_pkg::*;
  import tb_dp_fault_pkg::*;

  localparam bit [31:0] COUNTER_TOP = 32'hFFFF_FFFF;

  // Preset of the saturation phase, a few events below the top
  localparam bit [31:0] COUNTER_PRESET = COUNTER_TOP - 32'd3;

  // Round time-out of the counter test, short enough for a lost response
  localparam bit [31:0] COUNTER_TIMEOUT = 32'd20000;

  // Job offers placed around the CNT_CLEAR write, in cycles from it
  localparam int CLEAR_FIRST_DELTA = -2;
  localparam int CLEAR_LAST_DELTA = 2;

  // Settings test: caps, time-outs and the cycles from a probe's settled round
  // to a write that lands while its decode runs
  localparam int unsigned CFG_FIRST_CAP = 24;
  localparam int unsigned CFG_CAP = 12;
  localparam bit [31:0] CFG_SHORT_TIMEOUT = 32'd8000;
  localparam bit [31:0] CFG_LONG_TIMEOUT = 32'h0004_0000;
  localparam longint CFG_WRITE_DELAY = 3000;
  localparam int unsigned CFG_ERASED_THRESHOLD = 200;
  localparam int unsigned CFG_ERASED_ZEROS = 150;

  // Hard-decision bank word flipped under the output writer, and the host
  // write stalls that keep the writer behind it
  localparam int unsigned HD_FLIP_WORD = 64;
  localparam int unsigned OUTPUT_W_STALL = 700;

  class ndb_top_misc_tests extends ndb_top_tests;

    // Port events by rising edge, for the CNT_CLEAR alignment
    longint edge_count;
    longint clear_edge;
    longint accept_edges[$];
    longint request_edges[$];

    function new(ndb_top_env environment);
      super.new(environment);
      edge_count = 0;
      clear_edge = -1;
    endfunction

    static function bit handles(string name);
      case (name)
        "counters", "counters_clear", "cfg_traffic", "dp_errors", "dp_job_table": return 1;
        default: return 0;
      endcase
    endfunction

    // Record CNT_CLEAR writes, job handshakes and read requests by the edge that samples them
    task monitor_ports();
      forever begin
        @(posedge env.ctrl.clk);
        edge_count++;
        if (env.fw.vif.psel && env.fw.vif.penable && env.fw.vif.pready && env.fw.vif.pwrite &&
            env.fw.vif.paddr == R_CNT_CLEAR && env.fw.vif.pwdata[0])
          clear_edge = edge_count;
        if (env.job_vif.valid && env.job_vif.ready) accept_edges.push_back(edge_count);
        if (env.chan.vif.req_valid) request_edges.push_back(edge_count);
      end
    endtask

    // Forget every counted event in the models, as CNT_CLEAR does in the block
    function void zero_model_counts();
      foreach (env.sb.expected[k]) env.sb.expected[k] = 0;
      env.sb.decodes = 0;
      env.sb.iterations = 0;
      env.chan.stale_beats_sent = 0;
      env.chan.stale_responses_sent = 0;
      env.chan.requests_seen = 0;
    endfunction

    // Clear every counter while nothing is counted, and check that each reads 0
    task clear_counters(string why);
      $display("[%0t] %s: CNT_CLEAR", $time, why);
      env.fw.write(R_CNT_CLEAR, 32'h1);
      zero_model_counts();
      env.wait_cycles(4);
      env.check_counters();
    endtask

    // Wait for the traffic to end, and service the rings by hand
    task drain(string what);
      env.wait_done(2000000, what);
      env.fw.drain_completions();
      env.fw.drain_escalations();
    endtask

    // A page that the model takes to the outcome asked for on the first try
    task page_job(int die, int page_mask, outcome_e want, output ndb_job job);
      for (int attempt = 0; attempt < 20; attempt++) begin
        ndb_job jobs[$];
        string order;
        env.add_page_jobs(die, page_mask, jobs);
        job = jobs[0];
        job.rebuild_en = 0;
        if (dry_run(job, order).kind == want) return;
      end
      env.sb.error($sformatf("no page on die %0d reaches %s in the model", die, want.name()));
      env.finish();
    endtask

    // Jobs that raise every event that a hard ladder can count
    task counter_traffic(int first_die, int unsigned clean_jobs);
      ndb_job job;
      int clean = first_die % env.num_dies;
      int faulty = (first_die + 1) % env.num_dies;
      int dead = (first_die + 2) % env.num_dies;
      int erased = (first_die + 3) % env.num_dies;
      bit [23:0] row;
      set_profile(clean, CLEAN_SIGMA, 0.0);
      set_profile(faulty, CLEAN_SIGMA, 0.0);
      set_profile(dead, DEAD_SIGMA, DEAD_RETENTION);
      set_profile(erased, CLEAN_SIGMA, 0.0);
      for (int n = 0; n < clean_jobs; n++) begin
        page_job(clean, 1 << (n % 3), O_OUTPUT, job);
        env.submit(job);
      end

      // Transfer error with a late response, NAND error with a late plane, lost response
      page_job(faulty, 3'b001, O_OUTPUT, job);
      env.chan.add_fault(F_CORRUPT_CRC, job.die, job.row, job.cw_index, job.page_type, 1, 2500);
      env.submit(job);
      page_job(faulty, 3'b010, O_OUTPUT, job);
      env.chan.add_fault(F_NAND_ERR, job.die, job.row, job.cw_index, job.page_type, 1, 2500);
      env.submit(job);
      page_job(faulty, 3'b100, O_OUTPUT, job);
      env.chan.add_fault(F_DROP_RSP, job.die, job.row, job.cw_index, job.page_type, 1);
      env.submit(job);

      // Ladder used up, then an erased page
      page_job(dead, 3'b100, O_ESCALATE, job);
      env.submit(job);
      row = env.new_row(erased);
      env.flash.erase(4'(erased), row, 0, 1, 3);
      job = env.make_job(erased, row, 0, 1, {env.rng.u32(), env.rng.u32()}, 16'h0, 16'h0);
      job.rebuild_en = 0;
      env.submit(job);
    endtask

    // A page whose reference tag fails after a clean decode
    task miscorrect_job(int die);
      payload_t pages[3];
      bit [31:0] words[PAYLOAD_BYTES/4];
      bit [63:0] lba = {env.rng.u32(), env.rng.u32()};
      bit [63:0] wrong = lba ^ 64'h0000_0000_0001_0000;
      bit [23:0] row = env.new_row(die);
      bit [31:0] crc;
      ndb_job job;
      set_profile(die, CLEAN_SIGMA, 0.0);
      for (int t = 0; t < 3; t++) begin
        env.rng.fill_words(words);
        payload_fill(words, pages[t], lba, 16'h1234);
      end
      for (int k = 0; k < 4; k++) pages[0][REF_TAG_OFFSET+k] = wrong[8*(3-k)+:8];
      crc = crc32c_payload(pages[0], CRC_OFFSET);
      for (int k = 0; k < 4; k++) pages[0][CRC_OFFSET+k] = crc[8*k+:8];
      env.flash.write_page(4'(die), row, 1, pages[0], pages[1], pages[2]);
      job = env.make_job(die, row, 1, 0, lba, 16'h1234, 16'hFFFF);
      job.rebuild_en = 0;
      env.submit(job);
    endtask

    // Offer one job so that the block samples it delta cycles after CNT_CLEAR
    task clear_against_accept(int delta, output longint seen);
      ndb_job job;
      bit [31:0] unused;
      bit slverr;
      longint accepts_kept;
      longint requests_lost;
      clear_counters($sformatf("clear against a job, %0d cycles", delta));
      page_job(0, 3'b001, O_OUTPUT, job);
      accept_edges.delete();
      request_edges.delete();
      clear_edge = -1;
      env.job_per_mille = 1000;

      // The write completes at the third edge after its setup edge, and the job
      // pushed after edge k is driven from edge k + 1 and taken at edge k + 2
      @(posedge env.ctrl.clk);
      fork
        begin
          repeat (3) @(posedge env.ctrl.clk);
          env.fw.access_now(1, R_CNT_CLEAR, 32'h1, unused, slverr);
        end
      join_none
      repeat (4 + delta) @(posedge env.ctrl.clk);
      @(negedge env.ctrl.clk);
      env.submit(job);
      drain("counters");
      if (clear_edge < 0 || accept_edges.size() != 1) begin
        env.sb.error($sformatf(
                     "clear against a job: %0d clear writes seen, %0d jobs taken",
                     clear_edge < 0 ? 0 : 1,
                     accept_edges.size()
                     ));
        seen = 99;
        return;
      end
      seen = accept_edges[0] - clear_edge;

      // An event before the clear or in its cycle is lost, one after it counts
      accepts_kept = (seen > 0) ? 1 : 0;
      requests_lost = 0;
      foreach (request_edges[i]) if (request_edges[i] <= clear_edge) requests_lost++;
      env.sb.expected[CNT_ACCEPTED] = accepts_kept;
      env.chan.requests_seen -= int'(requests_lost);
      $display("[%0t] counters: job taken %0d cycles after CNT_CLEAR, JOBS_ACCEPTED expected %0d",
               $time, seen, accepts_kept);
      env.check_counters();
    endtask

    // Compare every counter with min(preset + events, top). The core counters
    // split their events in a way that the model does not predict.
    task check_saturated(bit expect_top);
      longint seen[CNT_COUNT];
      longint decodes;
      longint iterations;
      longint per_core[2];
      longint want[CNT_COUNT];
      int unsigned saturated = 0;
      bit [31:0] value;
      longint core_decodes[2];
      longint core_iterations[2];
      env.fw.read_counters(seen, decodes, iterations, per_core);
      foreach (want[k]) want[k] = env.sb.expected[k];
      want[CNT_STALE_BEATS] = env.chan.stale_beats_sent;
      want[CNT_STALE_RSP] = env.chan.stale_responses_sent;
      want[CNT_ROUNDS] = env.chan.requests_seen;
      for (int k = 0; k < CNT_COUNT; k++) begin
        longint limit = longint'(COUNTER_PRESET) + want[k];
        if (limit > longint'(COUNTER_TOP)) begin
          limit = COUNTER_TOP;
          saturated++;
        end
        if (seen[k] != limit)
          env.sb.error($sformatf(
                       "counter %s reads %h after %0d events from %h, expected %h",
                       counter_e'(k),
                       seen[k],
                       want[k],
                       COUNTER_PRESET,
                       limit
                       ));
      end
      for (int c = 0; c < env.num_cores; c++) begin
        env.fw.read(R_DECODES0 + 16'(8 * c), value);
        core_decodes[c] = value;
        env.fw.read(R_DECODES0 + 16'(8 * c + 4), value);
        core_iterations[c] = value;
      end
      check_core_split("DECODES", core_decodes, env.sb.decodes);
      check_core_split("ITERATIONS", core_iterations, env.sb.iterations);
      $display("[%0t] counters: %0d event counters saturated, decodes %0d, iterations %0d", $time,
               saturated, env.sb.decodes, env.sb.iterations);
      if (expect_top && saturated == 0) env.sb.error("no event counter reached its top");
      if (expect_top && longint'(COUNTER_PRESET) + env.sb.iterations <= longint'(COUNTER_TOP))
        env.sb.error("too few iterations to carry a core counter past its top");
    endtask

    // Each core counter holds the preset plus its own events, held at the top
    function void check_core_split(string name, longint values[2], longint events);
      longint counted = 0;
      int unsigned at_top = 0;
      for (int c = 0; c < env.num_cores; c++) begin
        if (values[c] < longint'(COUNTER_PRESET) || values[c] > longint'(COUNTER_TOP))
          env.sb.error($sformatf("%s%0d reads %h, outside %h to %h", name, c, values[c],
                                 COUNTER_PRESET, COUNTER_TOP));
        else if (values[c] == longint'(COUNTER_TOP)) at_top++;
        else counted += values[c] - longint'(COUNTER_PRESET);
      end
      if (at_top == 0 && counted != events)
        env.sb.error($sformatf("%s counters hold %0d events, expected %0d", name, counted, events));
      if (at_top != 0 &&
          counted + longint'(at_top) * longint'(COUNTER_TOP - COUNTER_PRESET) > events)
        env.sb.error($sformatf(
                     "%s counters: %0d at the top and %0d counted, more than %0d events",
                     name,
                     at_top,
                     counted,
                     events
                     ));
      if (events > 2 * longint'(COUNTER_TOP - COUNTER_PRESET) && at_top == 0)
        env.sb.error($sformatf("%s: %0d events and no core counter at its top", name, events));
    endfunction

    // Counters after traffic, CNT_CLEAR against a job, and saturation
    task counters();
      longint seen;
      bit [4:0] deltas_seen;
      start(8, 2, COUNTER_TIMEOUT, 16);
      fork
        monitor_ports();
      join_none

      // Every event and core counter after traffic
      $display("[%0t] counters: traffic with every hard-ladder event", $time);
      counter_traffic(0, 3);
      miscorrect_job(4 % env.num_dies);
      env.wait_done(2000000, env.test_name);
      env.fw.stop_service();
      env.fw.drain_completions();
      env.fw.drain_escalations();
      env.check_counters();
      for (int k = 0; k < CNT_COUNT; k++) begin
        counter_e name = counter_e'(k);
        bit counted = name inside {CNT_DP_ERRORS, CNT_REBUILDS, CNT_REBUILD_FAILURES, CNT_REFITS,
                                   CNT_REFIT_SKIPS};
        if (!counted && env.sb.expected[k] == 0 && !(name inside {CNT_STALE_BEATS, CNT_STALE_RSP, CNT_ROUNDS}))
          env.sb.error($sformatf("traffic raised no %s event", name.name()));
      end
      if (env.chan.stale_beats_sent == 0 || env.chan.stale_responses_sent == 0)
        env.sb.error("traffic sent no stale beat or no stale response");
      if (env.sb.iterations == 0) env.sb.error("traffic ran no decode");

      // CNT_CLEAR two cycles and one cycle either side of a counted event
      deltas_seen = 0;
      for (int delta = CLEAR_FIRST_DELTA; delta <= CLEAR_LAST_DELTA; delta++) begin
        if (delta == 0) continue;
        clear_against_accept(delta, seen);
        if (seen >= CLEAR_FIRST_DELTA && seen <= CLEAR_LAST_DELTA)
          deltas_seen[seen-CLEAR_FIRST_DELTA] = 1;
      end
      if (deltas_seen != 5'b11011)
        env.sb.error($sformatf("job offers missed the cycles around CNT_CLEAR (seen %b)",
                               deltas_seen));

      // Saturation from a preset a few events below the top
      clear_counters("before the preset");
      @(posedge env.ctrl.clk);
      counter_fault.value = COUNTER_PRESET;
      counter_fault.armed = 1;
      @(posedge env.ctrl.clk);
      counter_fault.armed = 0;
      env.wait_cycles(4);
      if (counter_fault.presets != 1)
        env.sb.error("the counter preset was not applied");
      check_saturated(0);
      $display("[%0t] counters: traffic from the preset", $time);
      fork
        env.fw.service();
      join_none
      counter_traffic(5, 3);
      env.wait_done(2000000, env.test_name);
      env.fw.stop_service();
      env.fw.drain_completions();
      env.fw.drain_escalations();
      check_saturated(1);
      clear_counters("after saturation");
      fork
        env.fw.service();
      join_none
      finish_test(100000);
    endtask

    // Settings

    // Same outcome, request and round record
    function bit same_outcome(ndb_outcome a, ndb_outcome b);
      return a.kind == b.kind && a.next_offset == b.next_offset && a.next_sense == b.next_sense &&
          a.rec == b.rec && a.iterations == b.iterations;
    endfunction

    // Write a setting while jobs are in flight. A job whose round has settled
    // but whose outcome the block has not shown may still start its decode or
    // take its ladder decision after the write, so its outcome under the new
    // settings joins the candidates. The probe's write lands CFG_WRITE_DELAY
    // cycles after its round settled, under light traffic, so its decode is
    // taken to be running: a decode setting leaves it alone, and a ladder
    // setting, sampled when the job leaves the decode, replaces its outcome.
    task write_setting(string what, bit [15:0] addr, bit [31:0] value, ndb_job probe = null,
                       bit ladder_setting = 0);
      int unsigned added = 0;
      env.fw.write(addr, value);
      if (addr == R_ROUND_TIMEOUT) env.chan.round_timeout = value;
      foreach (env.sb.jobs[i]) begin
        ndb_job_pred p = env.sb.jobs[i];
        ndb_outcome o;
        bit known = 0;
        int table_used[WIDE_ENTRIES];
        if (p.state != J_DECIDE || p.last_log == null || p.last_log.status != ST_OK ||
            p.candidates.size() == 0)
          continue;
        if (probe != null && p.job == probe && !ladder_setting) continue;
        table_used = p.candidates[0].table_used;
        o = env.ref_model.decode_round(p, p.last_log, table_used, {"after ", what});
        if (probe != null && p.job == probe) begin
          p.candidates.delete();
          p.candidates.push_back(o);
          added++;
          continue;
        end
        foreach (p.candidates[k]) if (same_outcome(p.candidates[k], o)) known = 1;
        if (!known) begin
          p.candidates.push_back(o);
          added++;
        end
      end
      $display("[%0t] cfg_traffic: %s, %0d open outcomes changed", $time, what, added);
    endtask

    // Light hard traffic on clean dies from first_die up until feeding is cleared
    task start_clean_feeder(int first_die);
      feeding = 1;
      fork
        while (feeding) begin
          if (env.pending.size() == 0 && env.sb.live_jobs() < 4) begin
            ndb_job jobs[$];
            env.add_page_jobs(env.rng.range(first_die, env.num_dies - 1), 1 << env.rng.range(0, 2),
                              jobs);
            jobs[0].rebuild_en = 0;
            env.submit(jobs[0]);
          end
          env.wait_cycles(env.rng.range(1000, 3000));
        end
      join_none
    endtask

    // Wait until a job's round of this number has settled and its outcome is open
    task wait_settled(ndb_job job, int unsigned round, longint limit);
      longint start_time = env.clock.now;
      forever begin
        ndb_job_pred p = pred(job);
        if (p != null && p.state == J_DECIDE && p.rounds_used == round) return;
        if ((p != null && (p.state == J_DONE || p.rounds_used > round)) ||
            env.clock.now - start_time > limit) begin
          env.sb.error($sformatf("%s: round %0d not seen settling", job.describe(), round));
          env.finish();
        end
        env.wait_cycles(1);
      end
    endtask

    // A probe job on an undecodable die
    function ndb_job probe_job(int die);
      ndb_job jobs[$];
      env.add_page_jobs(die, 3'b100, jobs);
      jobs[0].rebuild_en = 0;
      return jobs[0];
    endfunction

    // Round record fields of a finished job
    function int unsigned record_iterations(ndb_job_pred p, int round);
      return p.rec[round][REC_ITER_LSB+:6];
    endfunction

    // Decode settings, ladder settings, the erased threshold and the time-out during traffic
    task cfg_traffic();
      ndb_job probe;
      ndb_job_pred p;
      ndb_job job;
      bit [23:0] row;
      int dead = 0;
      string order;
      start(CFG_FIRST_CAP, 2, CFG_LONG_TIMEOUT, 16);
      set_profile(dead, DEAD_SIGMA, DEAD_RETENTION);
      for (int d = 1; d < env.num_dies; d++) set_profile(d, CLEAN_SIGMA, 0.0);
      start_clean_feeder(2);

      // Cap and offsets written while the probe's decode runs
      probe = probe_job(dead);
      $display("[%0t] cfg_traffic: probe 1, %s", $time, probe.describe());
      env.submit(probe);
      wait_settled(probe, 1, 200000);
      env.wait_cycles(CFG_WRITE_DELAY);
      write_setting("ITER_CAP", R_ITER_CAP, CFG_CAP - 1, probe);
      wait_settled(probe, 2, 200000);
      env.wait_cycles(CFG_WRITE_DELAY);
      write_setting("OFFSETS", R_OFFSETS, 32'h0000_0102, probe);
      wait_job(probe, 400000);
      p = pred(probe);
      if (p.rounds_used != 3 || record_iterations(p, 0) != CFG_FIRST_CAP ||
          record_iterations(p, 1) != CFG_CAP || record_iterations(p, 2) != CFG_CAP)
        env.sb.error($sformatf(
                     "probe 1: %0d rounds of %0d, %0d and %0d iterations, expected 3 of %0d, %0d and %0d",
                     p.rounds_used,
                     record_iterations(p, 0),
                     record_iterations(p, 1),
                     record_iterations(p, 2),
                     CFG_FIRST_CAP,
                     CFG_CAP,
                     CFG_CAP
                     ));

      // Check-node mode during a decode, then soft steps enabled during the last hard decode
      probe = probe_job(dead);
      $display("[%0t] cfg_traffic: probe 2, %s", $time, probe.describe());
      env.submit(probe);
      wait_settled(probe, 1, 200000);
      env.wait_cycles(CFG_WRITE_DELAY);
      write_setting("CTRL mode", R_CTRL, 32'h1, probe);
      wait_settled(probe, 3, 400000);
      env.wait_cycles(CFG_WRITE_DELAY);
      write_setting("CTRL soft steps", R_CTRL, 32'h3, probe, 1);
      wait_job(probe, 400000);
      p = pred(probe);
      order = "";
      foreach (p.order[k]) order = {order, " ", p.order[k]};
      $display("[%0t] cfg_traffic: probe 2 ladder%s", $time, order);
      if (!has_sense3(order)) env.sb.error("probe 2 did not take the soft steps enabled during its decode");

      // Hard retries raised during a decode
      probe = probe_job(dead);
      $display("[%0t] cfg_traffic: probe 3, %s", $time, probe.describe());
      env.submit(probe);
      wait_settled(probe, 3, 400000);
      env.wait_cycles(CFG_WRITE_DELAY);
      write_setting("RETRY_CTRL", R_RETRY_CTRL, 32'h0000_0004, probe, 1);
      wait_job(probe, 600000);
      p = pred(probe);
      if (p.rounds_used != 7)
        env.sb.error($sformatf("probe 3: %0d rounds, expected 5 hard and 2 soft", p.rounds_used));

      // Erased threshold, for a job accepted after the write
      write_setting("ERASED_THRESHOLD", R_ERASED_THRESHOLD, CFG_ERASED_THRESHOLD);
      row = env.new_row(1);
      env.flash.erase(1, row, 2, 0, CFG_ERASED_ZEROS);
      job = env.make_job(1, row, 2, 0, {env.rng.u32(), env.rng.u32()}, 16'h0, 16'h0);
      job.rebuild_en = 0;
      env.submit(job);
      wait_job(job, 200000);
      if (pred(job).final_outcome == null || pred(job).final_outcome.kind != O_ERASED)
        env.sb.error("a page of 150 zeros did not end erased under a threshold of 200");

      // Short round time-out, for a round sent after the write
      write_setting("ROUND_TIMEOUT", R_ROUND_TIMEOUT, CFG_SHORT_TIMEOUT);
      page_job(1, 3'b001, O_OUTPUT, job);
      env.chan.add_fault(F_DROP_RSP, job.die, job.row, job.cw_index, job.page_type, 1);
      env.submit(job);
      wait_job(job, 200000);
      feeding = 0;
      env.wait_done(400000, env.test_name);
      if (env.sb.expected[CNT_TIMEOUTS] != 1)
        env.sb.error($sformatf("%0d time-outs, expected 1", env.sb.expected[CNT_TIMEOUTS]));
      $display("[%0t] cfg_traffic: %0d jobs, %0d outcomes decided among settings", $time,
               env.sb.jobs.size(), env.sb.ambiguous_resolved);
      finish_test(100000);
    endtask

    // Data-path errors

    // Hold armed over exactly one falling edge
    task flip(dp_target_e target, bit every_word, int unsigned word = 0);
      int unsigned flips_before = dp_fault.flips;
      @(posedge env.ctrl.clk);
      dp_fault.target = target;
      dp_fault.every_word = every_word;
      dp_fault.word = word;
      dp_fault.armed = 1;
      @(posedge env.ctrl.clk);
      dp_fault.armed = 0;
      $display("[%0t] dp_errors: %0d stored words flipped", $time, dp_fault.flips - flips_before);
      if (dp_fault.flips == flips_before) env.sb.error("the fault injector flipped no word");
    endtask

    // IRQ_STATUS.DP_ERROR must be set; clear it for the next phase
    task check_dp_irq(string what);
      bit [31:0] status;
      env.fw.read(R_IRQ_STATUS, status);
      if (!status[IRQ_DP]) env.sb.error($sformatf("%s: IRQ_STATUS.DP_ERROR not set (%h)", what, status));
      env.fw.write(R_IRQ_STATUS, status);
    endtask

    task read_dp_errors(output longint value);
      bit [31:0] word;
      env.fw.read(R_COUNTERS + 16'(4 * CNT_DP_ERRORS), word);
      value = word;
    endtask

    // Wait until the block has written an escalation report that firmware has not read
    task wait_report(longint limit, output int unsigned entry);
      bit [31:0] tail;
      longint start_time = env.clock.now;
      forever begin
        env.fw.read(R_ESC_TAIL, tail);
        if (tail[4:0] != env.fw.esc_head) break;
        if (env.clock.now - start_time > limit) begin
          env.sb.error("no escalation report written");
          env.finish();
        end
        env.wait_cycles(100);
      end
      entry = env.fw.esc_head % env.num_esc;
    endtask

    // Read report words 0 to 35 with their PSLVERR
    task read_report(int unsigned entry, output bit [31:0] words[36], output int unsigned errors);
      errors = 0;
      for (int w = 0; w < 36; w++) begin
        bit slverr;
        env.fw.access(0, R_ESC_RING + 16'(256 * entry + 4 * w), 0, words[w], slverr);
        errors += slverr;
      end
    endtask

    task free_report();
      env.fw.esc_head = (env.fw.esc_head + 1) % (2 * env.num_esc);
      env.fw.write(R_ESC_HEAD, env.fw.esc_head);
    endtask

    // The job's last round was decided by the report: count it and end the job
    function void end_job(ndb_job_pred p, int slot);
      if (p.state == J_DECIDE && p.candidates.size() != 0) env.sb.take(p, p.candidates[0]);
      env.sb.expected[CNT_ESCALATED]++;
      env.sb.finish_job(p, env.clock.now, slot);
    endfunction

    // A plane buffer word flipped after the ingress wrote it: the round fails
    // with a data-path error and is sent again at the same offset
    task dp_plane_buffer();
      ndb_job job;
      ndb_job_pred p;
      ndb_round_log failed;
      ndb_outcome o;
      longint start_time = env.clock.now;
      page_job(0, 3'b001, O_OUTPUT, job);
      $display("[%0t] dp_errors: plane buffer word 0 of %s", $time, job.describe());
      env.submit(job);
      forever begin
        ndb_chan_round round = env.chan.streaming;
        if (round != null && round.req.die == job.die && round.req.row == job.row &&
            round.req.page_type == job.page_type && env.chan.stream_beat > 20 &&
            env.chan.stream_beat < 200)
          break;
        if (env.clock.now - start_time > 100000) begin
          env.sb.error("plane buffer: the hard plane was never seen streaming");
          env.finish();
        end
        env.wait_cycles(1);
      end
      flip(DP_PLANE_BUFFER, 0, 0);

      // The model takes the round as failed on the data path
      wait_settled(job, 1, 100000);
      p = pred(job);
      failed = new();
      failed.req = p.last_log.req;
      failed.status = ST_DP;
      failed.planes = p.last_log.planes;
      failed.planes_done = p.last_log.planes_done;
      failed.time_settled = p.last_log.time_settled;
      o = env.ref_model.decode_round(p, failed, p.candidates[0].table_used, "plane buffer error");
      p.candidates.delete();
      p.candidates.push_back(o);
      env.sb.expected[CNT_DP_ERRORS]++;
      wait_job(job, 200000);
      p = pred(job);
      if (p.rounds_used != 2 || p.order.size() != 2 || p.order[0] != p.order[1])
        env.sb.error($sformatf("plane buffer: %0d rounds, expected the first read sent again",
                               p.rounds_used));
      env.wait_cycles(200);
      env.fw.drain_completions();
      check_dp_irq("plane buffer");
    endtask

    // History words flipped after the first round record: report word 11 bit 0
    task dp_history();
      ndb_job job;
      ndb_job_pred p;
      int unsigned entry;
      int unsigned errors;
      bit [31:0] words[36];
      job = probe_job(2 % env.num_dies);
      $display("[%0t] dp_errors: history of %s", $time, job.describe());
      env.submit(job);
      wait_settled(job, 2, 200000);
      flip(DP_HISTORY, 1);
      wait_report(400000, entry);
      read_report(entry, words, errors);
      p = pred(job);
      if (errors != 0) env.sb.error($sformatf("history: %0d report reads ended with PSLVERR", errors));
      if (!words[11][0]) env.sb.error("history: report word 11 bit 0 clear after a bad round record");
      $display("[%0t] dp_errors: history report word 11 %h, round 0 record %h_%h", $time,
               words[11], words[13], words[12]);

      // The bad record's content is not specified; every other word is checked as usual
      words[11][0] = 0;
      words[12] = p.rec[0][31:0];
      words[13] = p.rec[0][63:32];
      env.sb.expected[CNT_DP_ERRORS]++;
      env.sb.on_escalation(words, env.clock.now);
      free_report();
      check_dp_irq("history");
    endtask

    // Ring words flipped under a written report: each read ends with PSLVERR and counts
    task dp_esc_ring();
      ndb_job job;
      ndb_job_pred p;
      int unsigned entry;
      int unsigned errors;
      bit [31:0] words[36];
      longint count_before;
      longint count_after;
      job = probe_job(2 % env.num_dies);
      $display("[%0t] dp_errors: escalation ring under %s", $time, job.describe());
      env.submit(job);
      wait_report(400000, entry);
      read_dp_errors(count_before);
      flip(DP_ESC_RING, 1);
      read_report(entry, words, errors);
      read_dp_errors(count_after);
      $display("[%0t] dp_errors: %0d of 36 report reads ended with PSLVERR, DP_ERRORS %0d to %0d",
               $time, errors, count_before, count_after);
      if (errors == 0) env.sb.error("escalation ring: no read of a flipped word ended with PSLVERR");
      if (count_after - count_before != errors)
        env.sb.error($sformatf("escalation ring: DP_ERRORS rose by %0d for %0d PSLVERR reads",
                               count_after - count_before, errors));
      env.sb.expected[CNT_DP_ERRORS] += errors;
      p = pred(job);
      end_job(p, int'(p.slot < 0 ? 0 : p.slot));
      free_report();
      check_dp_irq("escalation ring");
    endtask

    // Descriptor words flipped after the job was taken: reason 5 and no host write
    task dp_job_table();
      ndb_job job;
      ndb_job_pred p;
      int unsigned entry;
      int unsigned errors;
      bit [31:0] words[36];
      bit [31:0] want[36];
      bit [31:0] mask[36];
      int unsigned distance = 0;
      longint count_before;
      longint count_after;
      read_dp_errors(count_before);
      page_job(0, 3'b010, O_OUTPUT, job);
      $display("[%0t] dp_errors: job table word of %s", $time, job.describe());

      // Flip the descriptor word right after the block writes it
      dp_fault.target = DP_JOB_TABLE;
      dp_fault.armed = 1;
      env.submit(job);
      while (dp_fault.armed) begin
        env.wait_cycles(1);
        if (pred(job) != null && env.clock.now - pred(job).job.accept_time > 1000) begin
          env.sb.error("job table: no descriptor write after the job was taken");
          env.finish();
        end
      end
      wait_report(400000, entry);
      read_report(entry, words, errors);
      read_dp_errors(count_after);
      p = pred(job);
      env.ref_model.report_words(p, 0, want, mask);
      for (int w = 0; w < 10; w++) distance += $countones(words[w] ^ want[w]);
      distance -= $countones(words[0][27:16] ^ want[0][27:16]);
      $display("[%0t] dp_errors: reason %0d, slot %0d, %0d descriptor bits differ, %0d rounds, DP_ERRORS %0d to %0d",
               $time, words[0][27:24], words[0][21:16], distance, words[0][31:28], count_before, count_after);
      if (errors != 0) env.sb.error($sformatf("job table: %0d report reads ended with PSLVERR", errors));
      if (words[0][27:24] != ESC_DESC)
        env.sb.error($sformatf("job table: reason %0d, expected 5", words[0][27:24]));
      if (distance > 1)
        env.sb.error($sformatf("job table: report descriptor differs from the job in %0d bits",
                               distance));
      if (p.data_written.num() != 0) env.sb.error("job table: host data written for the job");
      if (count_after <= count_before) env.sb.error("job table: DP_ERRORS did not rise");

      // How many readers find the bad word is not specified, so the count is taken as read
      env.sb.expected[CNT_DP_ERRORS] += count_after - count_before;
      end_job(p, int'(words[0][21:16]));
      if (words[0][31:28] != p.rounds_used)
        env.sb.error($sformatf("job table: report gives %0d rounds, %0d were sent", words[0][31:28],
                               p.rounds_used));
      free_report();
      check_dp_irq("job table");
    endtask

    // A bank word flipped once the job's data has started: reason 3, and the
    // flipped word and everything after it never reach the host
    task dp_hd_bank();
      ndb_job job;
      ndb_job_pred p;
      int unsigned entry;
      int unsigned errors;
      int unsigned first_byte;
      int unsigned written_after = 0;
      bit [31:0] words[36];
      longint start_time = env.clock.now;
      page_job(0, 3'b100, O_OUTPUT, job);
      $display("[%0t] dp_errors: hard-decision bank word %0d of %s", $time, HD_FLIP_WORD,
               job.describe());
      env.axi.w_stall_per_mille = OUTPUT_W_STALL;
      env.submit(job);
      forever begin
        @(posedge env.ctrl.clk);
        if (env.axi.vif.awvalid && env.axi.vif.awready && env.axi.vif.awaddr == job.data_addr) break;
        if (env.clock.now - start_time > 200000) begin
          env.sb.error("hard-decision bank: the job's data never started");
          env.finish();
        end
      end
      flip(DP_HD_BANK, 0, HD_FLIP_WORD);
      wait_report(200000, entry);
      read_report(entry, words, errors);
      env.axi.w_stall_per_mille = 0;
      p = pred(job);
      first_byte = HD_FLIP_WORD * hd_word_bytes;
      foreach (p.data_written[k]) if (k >= first_byte && k < USER_BYTES) written_after++;
      $display("[%0t] dp_errors: reason %0d, %0d of %0d host bytes written, %0d from byte %0d on",
               $time, words[0][27:24], p.data_written.num(), CRC_OFFSET, written_after, first_byte);
      if (errors != 0)
        env.sb.error($sformatf("hard-decision bank: %0d report reads ended with PSLVERR", errors));
      if (words[0][27:24] != ESC_OUT_DP)
        env.sb.error($sformatf("hard-decision bank: reason %0d, expected 3", words[0][27:24]));
      if (written_after != 0)
        env.sb.error($sformatf("hard-decision bank: %0d bytes written from the bad word on",
                               written_after));

      // The model's job has shown its data, so it now ends in the report
      if (p.state == J_OUTPUT) begin
        p.state  = J_ESCALATE;
        p.reason = ESC_OUT_DP;
      end
      env.sb.expected[CNT_DP_ERRORS]++;
      env.sb.on_escalation(words, env.clock.now);
      free_report();
      check_dp_irq("hard-decision bank");
    endtask

    // Data-path errors in the plane buffers, the history, the ring and the banks
    task dp_errors();
      start(8, 2, CFG_LONG_TIMEOUT, 16);
      env.fw.stop_service();
      set_profile(0, CLEAN_SIGMA, 0.0);
      set_profile(2 % env.num_dies, DEAD_SIGMA, DEAD_RETENTION);
      dp_plane_buffer();
      dp_history();
      dp_esc_ring();
      dp_hd_bank();
      dp_clean_end();
    endtask

    // A corrupted job descriptor alone
    task dp_descriptor();
      start(8, 2, CFG_LONG_TIMEOUT, 16);
      env.fw.stop_service();
      set_profile(0, CLEAN_SIGMA, 0.0);
      dp_job_table();
      dp_clean_end();
    endtask

    // A clean job after the faults still completes
    task dp_clean_end();
      submit_page(0, 3'b100);
      env.wait_done(200000, env.test_name);
      env.fw.drain_completions();
      $display("[%0t] dp_errors: %0d data-path errors expected", $time,
               env.sb.expected[CNT_DP_ERRORS]);
      fork
        env.fw.service();
      join_none
      finish_test(100000);
    endtask

    // CNT_CLEAR written in the cycle in which a job is taken
    task counters_clear();
      longint seen;
      start(8, 2, COUNTER_TIMEOUT, 16);
      fork
        monitor_ports();
      join_none
      env.fw.stop_service();
      set_profile(0, CLEAN_SIGMA, 0.0);
      clear_against_accept(0, seen);
      if (seen != 0)
        env.sb.error($sformatf("the job was taken %0d cycles after CNT_CLEAR, not in its cycle",
                               seen));
      fork
        env.fw.service();
      join_none
      finish_test(100000);
    endtask

    task run_test(string name);
      env.test_name = name;
      case (name)
        "counters": counters();
        "counters_clear": counters_clear();
        "cfg_traffic": cfg_traffic();
        "dp_errors": dp_errors();
        "dp_job_table": dp_descriptor();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
