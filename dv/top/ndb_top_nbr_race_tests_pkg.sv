// Top-level neighbor refit and commit races

package ndb_top_nbr_race_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;
  import ndb_top_nbr_tests_pkg::*;

  // Iteration cap, low to keep the failing rounds ahead of step 3 short
  localparam int unsigned RACE_CAP = 8;

  // Die and page type of the race: a TLC middle page
  localparam int RACE_DIE = 0;
  localparam int RACE_PAGE = 1;
  localparam int RACE_SENSE = 3;

  // Commit offsets from the expected refit: 0, then a step earlier and
  // later in turn, until both orders were seen in at least the minimum of trials
  localparam int RACE_STEP = 3;
  localparam int unsigned RACE_TRIALS_MIN = 3;
  localparam int unsigned RACE_TRIALS_MAX = 8;

  // Cycles of one decode iteration, and the limits of the waits
  localparam longint ITERATION_CYCLES = 555;
  localparam longint SETTLE_LIMIT = 400_000;
  localparam longint POLL_LIMIT = 100_000;
  localparam longint JOB_LIMIT = 400_000;

  // Earliest edge at which a timed write can still be aimed
  localparam longint WRITE_LEAD = 8;

  // Dies of the commits between passes: the keep-rule job and its observer,
  // and the job whose neighbor row is erased
  localparam int KEEP_DIE = 0;
  localparam int ERASED_DIE = 1;

  // Cycles after a round's last plane by which its mapping pass has read its
  // table while the block holds no other job, and the latest commit after them
  localparam longint PASS_STARTED = 250;
  localparam longint PASS_COMMIT_SLACK = 150;

  // Decode iterations that keep the refit well behind a commit at PASS_STARTED
  localparam int unsigned KEEP_ITERATIONS_MIN = 2;

  // States of the row above the keep-rule page, all of the neighbor high class
  // and clear of the middle boundary
  localparam int SKEW_STATE_LOW = 5;
  localparam int SKEW_STATE_HIGH = 7;

  class ndb_top_nbr_race_tests extends ndb_top_nbr_tests;

    // Race page, and the refit's landing after the neighbor round's last plane
    ndb_job      page;
    longint      landing;
    int unsigned landing_iterations;

    function new(ndb_top_env environment);
      super.new(environment);
    endfunction

    static function bit handles(string name);
      return name == "nbr_refit_commit" || name == "nbr_commit_between";
    endfunction

    // Neighbor table at its reset values, with which the page search found the page
    function void reset_table(int sense, output int entries[NBR_ENTRIES]);
      int size = (sense == 4) ? NBR_ENTRIES : NBR_SHORT_ENTRIES;
      foreach (entries[b]) entries[b] = (b < size) ? ndb_reg_mirror::nbr_default(sense, b) : 0;
    endfunction

    // A new job on the race page
    function ndb_job page_job();
      ndb_job job = env.make_job(page.die, page.row, page.cw_index, page.page_type, page.lba,
                                 page.app_tag, page.app_mask);
      job.rebuild_en = 0;
      return job;
    endfunction

    // Wait until a job's neighbor round has settled, and return its log and
    // the iterations that the model gives its first candidate
    task wait_nbr_settled(ndb_job job, output ndb_round_log log, output int unsigned iterations);
      longint start_at = env.clock.now;
      forever begin
        ndb_job_pred p = pred(job);
        if (p != null && p.last_log != null && p.last_log.req.neighbor &&
            p.last_log.status == ST_OK) begin
          log = p.last_log;
          iterations = (p.candidates.size() != 0) ? p.candidates[0].iterations :
              p.final_outcome.iterations;
          return;
        end
        if (p != null && p.state == J_DONE) begin
          env.sb.error($sformatf("%s ended without a neighbor round, ladder%s", job.describe(),
                                 ladder_of(job)));
          env.finish();
        end
        if (env.clock.now - start_at > SETTLE_LIMIT) begin
          env.sb.error($sformatf("%s: no neighbor round in %0d cycles, ladder%s", job.describe(),
                                 SETTLE_LIMIT, ladder_of(job)));
          env.finish();
        end
        env.wait_cycles(1);
      end
    endtask

    // Poll REFITS until it moves, and return the cycle after the last read
    // that still showed the old count, or -1 when it had moved already
    task refit_seen(bit [31:0] count_before, output longint seen);
      longint start_at = env.clock.now;
      bit [31:0] value;
      seen = -1;
      forever begin
        longint asked = env.clock.now;
        env.fw.read(R_COUNTERS + 16'(4 * CNT_REFITS), value);
        if (value != count_before) return;
        seen = asked;
        if (env.clock.now - start_at > POLL_LIMIT) begin
          env.sb.error($sformatf("REFITS stayed at %0d for %0d cycles", count_before, POLL_LIMIT));
          env.finish();
        end
      end
    endtask

    // The race job ended on a neighbor output with a kept refit, written over
    // the table given, whose entries its sparse indexes keep
    task expect_refit(ndb_job job, int over[NBR_ENTRIES], output int refit[NBR_ENTRIES]);
      ndb_outcome o = final_of(job);
      foreach (refit[b]) refit[b] = 0;
      if (o == null || o.kind != O_OUTPUT || !o.neighbor || !o.refit_nbr || o.refit_skip ||
          o.refit_crc) begin
        env.sb.error($sformatf("%s: ladder%s did not end on a kept neighbor refit",
                               job.describe(), ladder_of(job)));
        env.finish();
      end
      ndb_ref_model::refit_over(o, over, refit);
    endtask

    static function string winner_name(int winner);
      case (winner)
        0: return "commit";
        1: return "refit";
        default: return "neither";
      endcase
    endfunction

    // Commit the reset table, then leave the twisted table in the shadow copy
    task arm_tables(int unsigned n, int reset[NBR_ENTRIES], int twisted[NBR_ENTRIES]);
      write_nbr(n, reset);
      commit_nbr(n);
      write_nbr(n, twisted);
    endtask

    task nbr_refit_commit();
      int unsigned n = env.regs.nbr_index(RACE_DIE, RACE_PAGE, RACE_SENSE);
      int reset[NBR_ENTRIES];
      int twisted[NBR_ENTRIES];
      bit [31:0] refits;
      int offsets[$];
      int winners[$];
      int unsigned commit_last = 0;
      int unsigned refit_last = 0;
      start(RACE_CAP, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
      setup_die(RACE_DIE, 0, RACE_PAGE);
      find_nbr_job(RACE_DIE, RACE_PAGE, 0, page);

      // Firmware's table: the reset table with every sign turned
      reset_table(RACE_SENSE, reset);
      foreach (twisted[b]) twisted[b] = -reset[b];

      // Calibrate: the refit of the page alone, timed through REFITS
      begin
        ndb_job job = page_job();
        ndb_round_log log;
        longint seen;
        int refit[NBR_ENTRIES];
        env.fw.read(R_COUNTERS + 16'(4 * CNT_REFITS), refits);
        env.submit(job);
        wait_nbr_settled(job, log, landing_iterations);
        refit_seen(refits, seen);
        if (seen < 0) begin
          env.sb.error("REFITS moved before its first poll");
          env.finish();
        end
        landing = seen - log.planes_done;
        wait_job(job, JOB_LIMIT);
        expect_refit(job, reset, refit);
        $display("[%0t] nbr_refit_commit: %s refits %0d cycles after its last plane, %0d iterations",
                 $time, job.describe(), landing, landing_iterations);
      end

      // Race the commit of the twisted table against the refit of the page,
      // then let the same page show which table is in force
      for (int trial = 0; trial < RACE_TRIALS_MAX; trial++) begin
        int offset = (trial == 0) ? 0 : ((trial % 2) ? -1 : 1) * RACE_STEP * ((trial + 1) / 2);
        ndb_job job;
        ndb_job observer;
        ndb_round_log log;
        ndb_outcome seen_outcome;
        int unsigned iterations;
        int refit[NBR_ENTRIES];
        longint aim;
        longint committed;
        longint seen;
        if (trial >= RACE_TRIALS_MIN && commit_last != 0 && refit_last != 0) break;
        arm_tables(n, reset, twisted);
        env.fw.read(R_COUNTERS + 16'(4 * CNT_REFITS), refits);
        job = page_job();
        env.submit(job);
        wait_nbr_settled(job, log, iterations);
        aim = log.planes_done + landing + offset +
            ITERATION_CYCLES * (longint'(iterations) - longint'(landing_iterations));
        if (aim < env.clock.now + WRITE_LEAD) begin
          env.sb.error($sformatf("trial %0d: commit aimed at edge %0d, already past at %0d", trial,
                                 aim, env.clock.now));
          env.finish();
        end
        env.fw.write_at(R_LLR_COMMIT, env.regs.nbr_commit_value(n), aim, committed);
        refit_seen(refits, seen);
        wait_job(job, JOB_LIMIT);

        // A refit written after the commit keeps the twisted entries
        expect_refit(job, twisted, refit);

        observer = page_job();
        env.submit(observer);
        wait_job(observer, JOB_LIMIT);
        seen_outcome = final_of(observer);
        if (seen_outcome == null || !seen_outcome.neighbor) begin
          env.sb.error($sformatf("trial %0d: %s, ladder%s, did not end on its neighbor round",
                                 trial, observer.describe(), ladder_of(observer)));
          env.finish();
        end
        if (seen_outcome.nbr_used == twisted) begin
          commit_last++;
          winners.push_back(0);
        end else if (seen_outcome.nbr_used == refit) begin
          refit_last++;
          winners.push_back(1);
        end else begin
          env.sb.error($sformatf("trial %0d: %s mapped with %p, neither the commit nor the refit",
                                 trial, observer.describe(), seen_outcome.nbr_used));
          winners.push_back(-1);
        end
        offsets.push_back(offset);
        $display("[%0t] nbr_refit_commit: trial %0d, commit at edge %0d (offset %0d), REFITS %s",
                 $time, trial, committed, offset,
                 (seen < 0) ? "moved before the commit" : $sformatf("moved after edge %0d", seen));
        $display("[%0t] nbr_refit_commit: trial %0d, %0d iterations, %s in force, the next job %s",
                 $time, trial, iterations, winner_name(winners[$]), seen_outcome.kind.name());
      end

      // Both orders, and a later commit never loses where an earlier one won
      if (commit_last == 0 || refit_last == 0)
        env.sb.error($sformatf("commit last in %0d trials, refit last in %0d: one order never seen",
                               commit_last, refit_last));
      foreach (offsets[i])
        foreach (offsets[j])
          if (winners[i] == 0 && winners[j] == 1 && offsets[j] > offsets[i])
            env.sb.error($sformatf(
                         "the commit at offset %0d was last, the later one at offset %0d was not",
                         offsets[i], offsets[j]));
      $display("[%0t] nbr_refit_commit: commit last in %0d trials, refit last in %0d", $time,
               commit_last, refit_last);
      check_nbr(n);
      print_orders();
      finish_test(100000);
    endtask

    // Model ladder of a job up to its neighbor round: the job's state and the
    // round's log as the die model returns it, or 0 when the ladder ends first
    function bit ladder_to_neighbor(ndb_job job, output ndb_job_pred p, output ndb_round_log log,
                                    output string order);
      p = new();
      p.job = job;
      p.qlc = env.regs.cell_of(int'(job.die));
      p.deepest = env.regs.deepest_read();
      p.may_neighbor = 1;
      p.rounds_used = 0;
      env.ref_model.start_job(p);
      order = "";
      forever begin
        ndb_outcome o;
        int offsets[THRESHOLDS];
        log = new();
        log.req = new();
        ndb_ref_model::fill_request(p, log.req);
        ndb_ref_model::offsets_of(p.next_word, offsets);
        log.status = ST_OK;
        log.planes_done = env.clock.now + 64'd1_000_000_000;
        log.time_settled = log.planes_done;
        void'(env.flash.read(
            job.die, job.row, job.cw_index, job.page_type, offsets, p.next_sense, log.planes
        ));
        order = {
          order, " ", ndb_ref_model::request_text(p.next_word, p.next_sense), log.req.neighbor ?
              "n" : ""
        };
        p.rounds_used++;
        if (log.req.neighbor) begin
          void'(env.flash.read_neighbor(
              job.die, job.row, job.cw_index, job.page_type, log.neighbor_plane, log.parity_plane
          ));
          log.neighbor_done = log.planes_done;
          return 1;
        end
        env.ref_model.settle(p, log, log.time_settled);
        o = p.candidates[0];
        env.ref_model.apply(p, o);
        if (o.kind != O_NEXT) return 0;
      end
    endfunction

    // Decode a neighbor round of the model with a plain and a neighbor table
    function ndb_outcome decode_trial(ndb_job_pred p, ndb_round_log log, int plain[WIDE_ENTRIES],
                                      int neighbor[NBR_ENTRIES], string name);
      return env.ref_model.decode_round(p, log, plain, name, 0, neighbor);
    endfunction

    function string entries_text(int entries[SHORT_ENTRIES]);
      string text = "";
      foreach (entries[b]) text = {text, (b == 0) ? "" : " ", $sformatf("%0d", entries[b])};
      return text;
    endfunction

    function string trial_text(ndb_outcome o);
      return $sformatf("%s in %0d iterations, syndrome weight %0d", o.kind.name(), o.iterations,
                       o.synd_weight);
    endfunction

    // Lower-page neighbor table at its reset values with the entries of one
    // side of class XOR parity at 0
    function void side_cleared(bit side, output int entries[NBR_ENTRIES]);
      reset_table(3, entries);
      for (int b = 0; b < int'(NBR_SHORT_ENTRIES); b++)
        if ((b >= int'(SHORT_ENTRIES)) == side) entries[b] = 0;
    endfunction

    task read_counter(counter_e which, output bit [31:0] value);
      env.fw.read(R_COUNTERS + 16'(4 * which), value);
    endtask

    // A lower page whose row above holds only neighbor-high states, so its
    // neighbor refit keeps the neighbor-low entries, and whose neighbor round
    // decodes with the active table
    task find_keep_job(int unsigned n, output ndb_job job, output ndb_outcome o);
      for (int attempt = 0; attempt < NBR_PAGE_TRIES; attempt++) begin
        string order;
        ndb_outcome plain;
        byte states[CW_BITS];
        job = program_page(KEEP_DIE, 0, 0, middle_row(KEEP_DIE), 0);
        job.rebuild_en = 0;
        foreach (states[c]) states[c] = byte'(env.rng.range(SKEW_STATE_LOW, SKEW_STATE_HIGH));
        env.flash.program_states(job.die, job.row + 24'd1, job.cw_index, states);
        o = nbr_dry_run(job, 1, order, plain);
        $display("[%0t] nbr_commit_between: %s under a neighbor-high row, model ladder%s -> %s, %0d iterations, kept indexes %h",
                 $time, job.describe(), order, o.kind.name(), o.iterations, o.nbr_keep);
        if (o.kind == O_OUTPUT && o.neighbor && !o.nbr_erased && o.refit_nbr && !o.refit_skip &&
            !o.refit_crc && o.iterations >= KEEP_ITERATIONS_MIN &&
            o.nbr_used == env.regs.nbr_active[n] && o.nbr_keep[SHORT_ENTRIES-1:0] != 0)
          return;
      end
      env.sb.error($sformatf("no page under a neighbor-high row gives a kept refit in %0d tries",
                             NBR_PAGE_TRIES));
      env.finish();
    endtask

    // A page whose neighbor round decodes with the refit written over the
    // commit and not in the same way with either other table
    task find_observer(int over_commit[NBR_ENTRIES], int over_mapped[NBR_ENTRIES],
                       int committed[NBR_ENTRIES], output ndb_job job);
      int unsigned t = env.regs.table_index(KEEP_DIE, 0, 3);
      int plain[WIDE_ENTRIES] = env.regs.llr_active[t];
      for (int attempt = 0; attempt < NBR_PAGE_TRIES; attempt++) begin
        ndb_job_pred p;
        ndb_round_log log;
        string order;
        ndb_outcome want;
        ndb_outcome old_rule;
        ndb_outcome firmware;
        job = program_page(KEEP_DIE, 0, 0, middle_row(KEEP_DIE));
        job.rebuild_en = 0;
        if (!ladder_to_neighbor(job, p, log, order)) continue;
        want = decode_trial(p, log, plain, over_commit, "refit over the commit");
        old_rule = decode_trial(p, log, plain, over_mapped, "refit over the mapped table");
        firmware = decode_trial(p, log, plain, committed, "commit");
        $display("[%0t] nbr_commit_between: observer %s, model ladder%s, refit over the commit %s, over the mapped table %s, commit alone %s",
                 $time, job.describe(), order, trial_text(want), trial_text(old_rule),
                 trial_text(firmware));
        if (want.kind == O_OUTPUT && !ndb_ref_model::look_alike(old_rule, want) &&
            !ndb_ref_model::look_alike(firmware, want))
          return;
      end
      env.sb.error($sformatf("no observer page tells the refit tables apart in %0d tries",
                             NBR_PAGE_TRIES));
      env.finish();
    endtask

    // Keep rule: a commit of the neighbor table between a neighbor pass and
    // its refit, whose sparse indexes then keep the committed entries
    task keep_after_commit();
      int unsigned n = env.regs.nbr_index(KEEP_DIE, 0, 3);
      int mapped[NBR_ENTRIES];
      int committed[NBR_ENTRIES];
      int over_commit[NBR_ENTRIES];
      int over_mapped[NBR_ENTRIES];
      ndb_job job;
      ndb_job observer;
      ndb_outcome o;
      ndb_outcome seen;
      ndb_round_log log;
      int unsigned iterations;
      bit [31:0] refits;
      bit [31:0] value;
      longint commit_at;

      // Mapped table: neighbor-low entries at 0. Committed table: neighbor-high entries at 0.
      setup_die(KEEP_DIE, 0, 0);
      side_cleared(0, mapped);
      side_cleared(1, committed);
      write_nbr(n, mapped);
      commit_nbr(n);
      find_keep_job(n, job, o);
      write_nbr(n, committed);
      ndb_ref_model::refit_over(o, committed, over_commit);
      ndb_ref_model::refit_over(o, mapped, over_mapped);
      find_observer(over_commit, over_mapped, committed, observer);
      $display("[%0t] nbr_commit_between: %s keeps indexes %h, commit of table %0d after its pass",
               $time, job.describe(), o.nbr_keep, n);

      // Commit once the pass has read its table and long before the refit
      read_counter(CNT_REFITS, refits);
      env.submit(job);
      wait_nbr_settled(job, log, iterations);
      while (env.clock.now < log.planes_done + PASS_STARTED) env.wait_cycles(1);
      if (env.clock.now > log.planes_done + PASS_STARTED + PASS_COMMIT_SLACK) begin
        env.sb.error($sformatf("%s: commit at %0d, %0d cycles after the last plane", job.describe(),
                               env.clock.now, env.clock.now - log.planes_done));
        env.finish();
      end
      commit_at = env.clock.now;
      commit_nbr(n);
      read_counter(CNT_REFITS, value);
      if (value != refits)
        env.sb.error($sformatf("%s: REFITS moved before the commit had landed", job.describe()));
      wait_job(job, JOB_LIMIT);
      o = final_of(job);
      if (o == null || o.kind != O_OUTPUT || !o.neighbor || !o.refit_nbr || o.refit_skip ||
          o.refit_crc || o.nbr_used != mapped)
        env.sb.error($sformatf("%s: ladder%s, expected a kept refit of a pass with the first table",
                               job.describe(), ladder_of(job)));
      read_counter(CNT_REFITS, value);
      if (value != refits + 1)
        env.sb.error($sformatf("%s: REFITS is %0d, expected %0d", job.describe(), value,
                               refits + 1));
      $display("[%0t] nbr_commit_between: commit at %0d cycles after the last plane, %0d iterations",
               $time, commit_at - log.planes_done, o.iterations);
      check_nbr(n);

      // The observer maps with the refit over the committed table
      env.submit(observer);
      wait_job(observer, JOB_LIMIT);
      seen = final_of(observer);
      if (seen == null || seen.kind != O_OUTPUT || !seen.neighbor || seen.nbr_used != over_commit)
        env.sb.error($sformatf("%s: ladder%s, expected output mapped with the refit over the commit %p",
                               observer.describe(), ladder_of(observer), over_commit));
      else
        $display("[%0t] nbr_commit_between: %s mapped with the refit over the commit, %0d iterations",
                 $time, observer.describe(), seen.iterations);
      check_nbr(n);
    endtask

    // Erased neighbor row: a better plain table committed between the
    // 3-level decode and the neighbor round, which decodes with it
    task erased_after_commit();
      int unsigned t = env.regs.table_index(ERASED_DIE, 0, 3);
      int unsigned n = env.regs.nbr_index(ERASED_DIE, 0, 3);
      int nbr_before[NBR_ENTRIES];
      int truth[WIDE_ENTRIES];
      int short_truth[SHORT_ENTRIES];
      int plain[WIDE_ENTRIES];
      ndb_job job;
      ndb_outcome o;
      bit found = 0;
      bit same_table = 1;
      bit [31:0] refits;
      bit [31:0] skips;
      bit [31:0] refits_after;
      bit [31:0] skips_after;
      setup_die(ERASED_DIE, 0, 0);
      plain = env.regs.llr_active[t];
      for (int attempt = 0; attempt < NBR_PAGE_TRIES && !found; attempt++) begin
        ndb_job_pred p;
        ndb_round_log log;
        string order;
        ndb_outcome with_active;
        ndb_outcome with_data;
        ndb_nand_model_pkg::ndb_wordline line;
        col_t words[INFO_COLUMNS];
        job = program_page(ERASED_DIE, 0, 0, middle_row(ERASED_DIE), 0);
        job.rebuild_en = 0;
        if (!ladder_to_neighbor(job, p, log, order)) continue;

        // Table refitted from the page's own data, the best plain table for it
        line = env.flash.line(job.die, job.row, job.cw_index);
        foreach (words[c]) words[c] = line.codeword[0][c];
        if (env.ref_model.refit(log.planes, 3, words, truth)) continue;
        with_active = decode_trial(p, log, plain, env.regs.nbr_active[n], "active");
        with_data = decode_trial(p, log, truth, env.regs.nbr_active[n], "refitted from the data");
        $display("[%0t] nbr_commit_between: %s with no row after it, model ladder%s, active table %s, table from its data %s",
                 $time, job.describe(), order, trial_text(with_active), trial_text(with_data));
        found = with_active.kind != O_OUTPUT && with_data.kind == O_OUTPUT && with_data.nbr_erased;
      end
      if (!found) begin
        env.sb.error($sformatf("no page with an erased row after it decodes with its own table in %0d tries",
                               NBR_PAGE_TRIES));
        env.finish();
      end

      // Shadow table first, its commit once the neighbor request is out
      foreach (short_truth[b]) short_truth[b] = truth[b];
      env.fw.write_llr_table(t, short_truth);
      nbr_before = env.regs.nbr_active[n];
      read_counter(CNT_REFITS, refits);
      read_counter(CNT_REFIT_SKIPS, skips);
      $display("[%0t] nbr_commit_between: %s, table %0d of entries %s committed before its neighbor round",
               $time, job.describe(), t, entries_text(short_truth));
      env.submit(job);
      wait_neighbor(job);
      env.fw.write(R_LLR_COMMIT, t);
      wait_job(job, JOB_LIMIT);
      o = final_of(job);
      if (o != null) foreach (short_truth[b]) same_table &= o.table_used[b] == short_truth[b];
      if (o == null || o.kind != O_OUTPUT || !o.neighbor || !o.nbr_erased || !o.soft_decode ||
          !o.refit_none || o.refit_nbr || !same_table)
        env.sb.error($sformatf("%s: ladder%s, expected output of an erased-row neighbor round with the committed table",
                               job.describe(), ladder_of(job)));
      else
        $display("[%0t] nbr_commit_between: %s decoded with the committed plain table, %0d iterations",
                 $time, job.describe(), o.iterations);
      if (env.regs.nbr_active[n] != nbr_before)
        env.sb.error("the neighbor table changed after an erased neighbor row");
      read_counter(CNT_REFITS, refits_after);
      read_counter(CNT_REFIT_SKIPS, skips_after);
      if (refits_after != refits || skips_after != skips)
        env.sb.error($sformatf("REFITS or REFIT_SKIPS moved after an erased neighbor row: %0d and %0d, expected %0d and %0d",
                               refits_after, skips_after, refits, skips));
      check_nbr(n);
      for (int first = 0; first < int'(SHORT_ENTRIES); first += 4)
        env.fw.check_reg(env.regs.table_addr(t, first));
    endtask

    task nbr_commit_between();
      start(NBR_ITER_CAP, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
      keep_after_commit();
      erased_after_commit();
      print_orders();
      finish_test(100000);
    endtask

    task run_test(string name);
      env.test_name = name;
      case (name)
        "nbr_refit_commit": nbr_refit_commit();
        "nbr_commit_between": nbr_commit_between();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
