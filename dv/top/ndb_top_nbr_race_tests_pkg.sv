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

  class ndb_top_nbr_race_tests extends ndb_top_nbr_tests;

    // Race page, and the refit's landing after the neighbor round's last plane
    ndb_job      page;
    longint      landing;
    int unsigned landing_iterations;

    function new(ndb_top_env environment);
      super.new(environment);
    endfunction

    static function bit handles(string name);
      return name == "nbr_refit_commit";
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

    task run_test(string name);
      env.test_name = name;
      case (name)
        "nbr_refit_commit": nbr_refit_commit();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
