// Top-level tests of round judgement at the port cycle edges

package ndb_top_round_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;

  // Cycles from a request to the TLAST beat of its first placed plane
  localparam longint FIRST_TLAST = 400;

  // Time-out of the edge test, and the TLAST beat of its rounds whose response comes last
  localparam bit [31:0] EDGE_TIMEOUT = 32'd1500;
  localparam longint EARLY_TLAST = 1000;

  // Time-out of the other tests, far beyond their rounds
  localparam bit [31:0] LONG_TIMEOUT = 32'h0004_0000;

  // CTRL with soft steps and the neighbor read, and the plane numbers of a neighbor round
  localparam bit [31:0] CTRL_SOFT_NEIGHBOR = 32'h12;
  localparam int NEIGHBOR_PLANE = ndb_pkg::PLANE_NEIGHBOR;
  localparam int PARITY_PLANE = ndb_pkg::PLANE_PARITY;

  // Response status of a NAND error
  localparam int NAND_ERROR = 1;

  // Cycles allowed for one case
  localparam longint CASE_LIMIT = 300000;

  // What one case moves by the interface rules, worked out by hand for its placement
  typedef struct {
    int xfer;
    int nand_errors;
    int timeouts;
    int stale_beats;
    int stale_rsp;
    int erased;
    int rounds;
    bit irq_xfer;
    bit irq_stale;
  } round_want_t;

  class ndb_top_round_tests extends ndb_top_tests;
    longint port_before[CNT_COUNT];
    longint model_before[CNT_COUNT];
    int unsigned cases_run;
    int unsigned cases_failed;
    string failed_cases;
    int next_die;

    function new(ndb_top_env environment);
      super.new(environment);
      env.sb.keep_reports = 1;
      cases_run = 0;
      cases_failed = 0;
      failed_cases = "";
      next_die = 0;
    endfunction

    static function bit handles(string name);
      case (name)
        "round_replay", "round_timeout", "round_nbr_erased", "round_nbr_programmed",
            "round_hard_plane":
        return 1;
        default: return 0;
      endcase
    endfunction

    function round_want_t no_change(int rounds);
      round_want_t want;
      want.xfer = 0;
      want.nand_errors = 0;
      want.timeouts = 0;
      want.stale_beats = 0;
      want.stale_rsp = 0;
      want.erased = 0;
      want.rounds = rounds;
      want.irq_xfer = 0;
      want.irq_stale = 0;
      return want;
    endfunction

    // Dies in turn, so that no two cases share a die's rows
    function int take_die();
      int die = next_die;
      next_die = (next_die + 1) % env.num_dies;
      return die;
    endfunction

    // Counters as the models count them
    function void model_counts(output longint counts[CNT_COUNT]);
      foreach (counts[k]) counts[k] = env.sb.expected[k];
      counts[CNT_STALE_BEATS] = env.chan.stale_beats_sent;
      counts[CNT_STALE_RSP] = env.chan.stale_responses_sent;
      counts[CNT_ROUNDS] = env.chan.requests_seen;
    endfunction

    // Note the counters before a case, and forget the interrupts seen so far
    task begin_case();
      longint decodes;
      longint iterations;
      longint per_core[2];
      env.fw.read_counters(port_before, decodes, iterations, per_core);
      model_counts(model_before);
      env.fw.irq_seen = 0;
    endtask

    // Run one job through its case, its first round placed by the command given
    task run_job(string name, ndb_job job, ndb_timed_round timed);
      begin_case();
      $display("[%0t] %s: %s", $time, name, job.describe());
      env.submit(job);
      env.wait_done(CASE_LIMIT, name);
      if (timed.log == null) env.sb.error($sformatf("%s: no request took the timed round", name));
    endtask

    // Cycle of a placed item counted from its request, as a text
    function string cycle_text(ndb_timed_round timed, int index);
      if (timed.places[index].taken < 0) return "not taken";
      return $sformatf("R + %0d", timed.taken_after(index));
    endfunction

    // The counters that the case moved, against the rules and against the
    // models, and the interrupt bits that firmware saw while it ran
    task end_case(string name, round_want_t want, int unsigned errors_before);
      longint seen[CNT_COUNT];
      longint model_now[CNT_COUNT];
      longint decodes;
      longint iterations;
      longint per_core[2];
      counter_e kinds[7] = '{
          CNT_XFER_ERRORS,
          CNT_NAND_ERRORS,
          CNT_TIMEOUTS,
          CNT_STALE_BEATS,
          CNT_STALE_RSP,
          CNT_ERASED_PAGES,
          CNT_ROUNDS
      };
      longint rule[7] = '{
          want.xfer,
          want.nand_errors,
          want.timeouts,
          want.stale_beats,
          want.stale_rsp,
          want.erased,
          want.rounds
      };
      string text = "";
      bit [31:0] irq = env.fw.irq_seen;
      env.fw.read_counters(seen, decodes, iterations, per_core);
      model_counts(model_now);
      foreach (kinds[i]) begin
        longint moved = seen[kinds[i]] - port_before[kinds[i]];
        longint modelled = model_now[kinds[i]] - model_before[kinds[i]];
        text = {text, $sformatf(" %s +%0d", kinds[i].name(), moved)};
        if (moved != rule[i])
          env.sb.error($sformatf(
                       "%s: %s moved by %0d, expected %0d", name, kinds[i].name(), moved, rule[i]));
        if (modelled != rule[i])
          env.sb.error($sformatf(
                       "%s: the models count %0d in %s, the rules %0d",
                       name,
                       modelled,
                       kinds[i].name(),
                       rule[i]
                       ));
      end
      if (irq[IRQ_XFER] != want.irq_xfer || irq[IRQ_STALE] != want.irq_stale)
        env.sb.error($sformatf(
                     "%s: IRQ_STATUS.XFER_ERROR %0d and STALE %0d seen, expected %0d and %0d",
                     name,
                     irq[IRQ_XFER],
                     irq[IRQ_STALE],
                     want.irq_xfer,
                     want.irq_stale
                     ));
      cases_run++;
      if (env.sb.error_count != errors_before) begin
        cases_failed++;
        failed_cases = {failed_cases, " ", name};
      end
      $display("[%0t] %s: %s,%s, IRQ_STATUS %02h", $time, name,
               (env.sb.error_count == errors_before) ? "pass" : "FAIL", text, irq);
    endtask

    // Escalation report of a job as firmware read it; returns 0 when there is none
    function bit report_of(ndb_job job, string name, output report_t words);
      if (!env.sb.reports.exists(job.host_tag)) begin
        env.sb.error($sformatf("%s: %s has no escalation report", name, job.describe()));
        return 0;
      end
      words = env.sb.reports[job.host_tag];
      return 1;
    endfunction

    // Round record r of a report against its status, ones count and erased bit
    function void check_record(string name, const ref report_t words, input int r, int status,
                               int unsigned ones, bit erased);
      bit [63:0] rec = {words[13+2*r], words[12+2*r]};
      if (rec[REC_STATUS_LSB+:4] != 4'(status) || rec[REC_ONES_LSB+:16] != 16'(ones) ||
          rec[REC_ERASED] != erased || !rec[REC_VALID])
        env.sb.error($sformatf(
                     "%s: round record %0d is %h: status %0d, ones %0d, erased %0d, expected %0d, %0d and %0d",
                     name,
                     r,
                     rec,
                     rec[REC_STATUS_LSB+:4],
                     rec[REC_ONES_LSB+:16],
                     rec[REC_ERASED],
                     status,
                     ones,
                     erased
                     ));
    endfunction

    // End the test, listing the cases that failed
    task finish_cases(longint limit);
      $display("[%0t] %s: %0d cases, %0d failed%s", $time, env.test_name, cases_run, cases_failed,
               failed_cases);
      finish_test(limit);
    endtask

    // A clean hard page of the next die
    function ndb_job clean_job();
      ndb_job jobs[$];
      int die = take_die();
      set_profile(die, CLEAN_SIGMA, 0.0);
      env.add_page_jobs(die, 3'b001, jobs);
      jobs[0].rebuild_en = 0;
      return jobs[0];
    endfunction

    // A lower page of the next die that never decodes
    function ndb_job dead_job();
      ndb_job job = clean_job();
      env.flash.scramble(job.die, job.row, job.cw_index);
      return job;
    endfunction

    // A lower page that never decodes, on a row that is not the last of its
    // block, with the row above erased but for one cell or programmed
    function ndb_job neighbor_job(bit erased_above);
      int die = take_die();
      int cw_index = env.rng.range(0, 3);
      bit [23:0] row;
      bit [63:0] lba[3];
      bit [15:0] app_tag[3];
      ndb_job job;
      set_profile(die, CLEAN_SIGMA, 0.0);
      do row = env.new_row(die); while (env.regs.last_row(row));
      env.next_row[die] += 24'd2;
      foreach (lba[t]) begin
        lba[t] = {env.rng.u32(), env.rng.u32()};
        app_tag[t] = 16'(env.rng.u32());
      end
      env.program_cell(die, row, cw_index, lba, app_tag);
      env.flash.scramble(4'(die), row, 2'(cw_index));
      if (erased_above) env.flash.erase_neighbor(4'(die), row + 24'd1, 2'(cw_index), 1);
      else env.flash.program_neighbor(4'(die), row, 2'(cw_index));
      job = env.make_job(die, row, cw_index, 0, lba[0], app_tag[0], 16'hFFFF);
      job.rebuild_en = 0;
      return job;
    endfunction

    // The hard plane of a complete or failed round sent again, its first beat
    // k cycles after its TLAST. Every beat of the copy is stale.
    task round_replay();
      start(32, 9, LONG_TIMEOUT, 16);
      $display("[%0t] round_replay: a plane sent again after its round ended", $time);
      for (int variant = 0; variant < 2; variant++) begin
        bit crc_failed = (variant == 1);
        for (int k = 1; k <= 8; k++) begin
          ndb_job job = clean_job();
          ndb_timed_round t = env.chan.add_timed(job.die, job.row, job.cw_index, job.page_type, 1,
                                                 0);
          string name = $sformatf("%s round, copy at TLAST + %0d", crc_failed ? "CRC-failed" :
                                  "complete", k);
          round_want_t want = no_change(crc_failed ? 2 : 1);
          int unsigned errors_before = env.sb.error_count;
          int plane;
          int copy;
          void'(t.response_at(FROM_REQUEST, 1));
          plane = t.plane_at(0, FROM_REQUEST, FIRST_TLAST, crc_failed ? F_CORRUPT_CRC : F_NONE);
          copy = t.replay_at(0, plane, k);
          run_job(name, job, t);
          $display("[%0t] %s: TLAST at %s, copy from %s", $time, name, cycle_text(t, plane),
                   $sformatf("R + %0d", t.places[copy].first_at - t.request_at));
          want.stale_beats = XFER_BEATS;
          want.irq_stale = 1;
          want.xfer = crc_failed;
          want.irq_xfer = crc_failed;
          end_case(name, want, errors_before);
        end
      end
      finish_cases(100000);
    endtask

    // ROUND_TIMEOUT of 1500 cycles, the OK response in R + 1 and the TLAST
    // beat at the edge, then the TLAST beat early and the response at the edge.
    // An item taken in R + 1500 is in time, and one in R + 1501 is late.
    task round_timeout();
      start(32, 9, EDGE_TIMEOUT, 16);
      $display("[%0t] round_timeout: items at the edge of a time-out of %0d cycles", $time,
               EDGE_TIMEOUT);
      for (int last = EDGE_TIMEOUT - 3; last <= EDGE_TIMEOUT + 1; last++) begin
        ndb_job job = clean_job();
        ndb_timed_round t = env.chan.add_timed(job.die, job.row, job.cw_index, job.page_type, 1, 0);
        string name = $sformatf("TLAST at R + %0d", last);
        bit late = last > EDGE_TIMEOUT;
        round_want_t want = no_change(late ? 2 : 1);
        int unsigned errors_before = env.sb.error_count;
        int plane;
        void'(t.response_at(FROM_REQUEST, 1));
        plane = t.plane_at(0, FROM_REQUEST, last);
        run_job(name, job, t);
        $display("[%0t] %s: TLAST taken at %s", $time, name, cycle_text(t, plane));

        // The last beat of a late transfer is stale, and the other 290 were in time
        if (late) begin
          want.timeouts = 1;
          want.stale_beats = 1;
          want.irq_xfer = 1;
          want.irq_stale = 1;
        end
        end_case(name, want, errors_before);
      end
      for (int last = EDGE_TIMEOUT; last <= EDGE_TIMEOUT + 1; last++) begin
        ndb_job job = clean_job();
        ndb_timed_round t = env.chan.add_timed(job.die, job.row, job.cw_index, job.page_type, 1, 0);
        string name = $sformatf("response at R + %0d", last);
        bit late = last > EDGE_TIMEOUT;
        round_want_t want = no_change(late ? 2 : 1);
        int unsigned errors_before = env.sb.error_count;
        int response;
        void'(t.plane_at(0, FROM_REQUEST, EARLY_TLAST));
        response = t.response_at(FROM_REQUEST, last);
        run_job(name, job, t);
        $display("[%0t] %s: response taken at %s", $time, name, cycle_text(t, response));
        if (late) begin
          want.timeouts = 1;
          want.stale_rsp = 1;
          want.irq_xfer = 1;
          want.irq_stale = 1;
        end
        end_case(name, want, errors_before);
      end
      finish_cases(100000);
    endtask

    // A neighbor round that sends its planes 0, 1, 2 and 5, then its
    // neighbor plane intact, then a NAND error k cycles after that TLAST. The
    // retry decodes nothing and the job escalates after five rounds. The row
    // above is erased but for one cell, or programmed.
    task round_nbr_word(bit erased_above);
      start(1, 0, LONG_TIMEOUT, 16, CTRL_SOFT_NEIGHBOR);
      $display("[%0t] %s: a NAND error just after the neighbor plane, the row above %s", $time,
               env.test_name, erased_above ? "erased" : "programmed");
      begin
        for (int k = -1; k <= 4; k++) begin
          ndb_job job = neighbor_job(erased_above);
          ndb_timed_round t = env.chan.add_timed(job.die, job.row, job.cw_index, job.page_type, 3,
                                                 1);
          string name = $sformatf("%s row above, NAND error at neighbor TLAST %s %0d",
                                  erased_above ? "erased" : "programmed", (k < 0) ? "-" : "+",
                                  (k < 0) ? -k : k);
          round_want_t want = no_change(5);
          int unsigned errors_before = env.sb.error_count;
          int neighbor;
          int response;
          int previous;
          report_t words;
          previous = t.plane_at(0, FROM_REQUEST, FIRST_TLAST);
          previous = t.plane_at(1, previous, XFER_BEATS);
          previous = t.plane_at(2, previous, XFER_BEATS);
          previous = t.plane_at(PARITY_PLANE, previous, XFER_BEATS);
          neighbor = t.plane_at(NEIGHBOR_PLANE, previous, XFER_BEATS);
          response = t.response_at(neighbor, k, NAND_ERROR);
          run_job(name, job, t);
          $display("[%0t] %s: neighbor TLAST at %s, response at %s", $time, name,
                   cycle_text(t, neighbor), cycle_text(t, response));
          want.nand_errors = 1;
          want.irq_xfer = 1;

          // A response before the neighbor TLAST leaves that beat stale and the plane lost
          if (k < 0) begin
            want.stale_beats = 1;
            want.irq_stale = 1;
          end
          end_case(name, want, errors_before);

          // Round 4 failed: its neighbor word, and the record of its intact hard plane
          if (t.log != null && report_of(job, name, words)) begin
            int unsigned zeros = CW_BITS - plane_ones(t.log.neighbor_plane);
            bit [31:0] word = 32'(1) << NBR_WORD_ROUND;
            if (k >= 0) begin
              word[15:0] = 16'(zeros);
              word[NBR_WORD_ERASED] = zeros <= env.regs.erased_threshold;
            end
            if (words[0][31:28] != 4'd5 || words[0][27:24] != 4'(ESC_LADDER))
              env.sb.error($sformatf(
                           "%s: report word 0 is %h, expected reason %0d after 5 rounds",
                           name,
                           words[0],
                           ESC_LADDER
                           ));
            if (words[REPORT_NEIGHBOR+3] != word)
              env.sb.error($sformatf(
                           "%s: neighbor word of the failed round is %h, expected %h",
                           name,
                           words[REPORT_NEIGHBOR+3],
                           word
                           ));
            if (!words[REPORT_NEIGHBOR+4][NBR_WORD_ROUND])
              env.sb.error($sformatf(
                           "%s: neighbor word of the retry is %h", name, words[REPORT_NEIGHBOR+4]));
            check_record(name, words, 3, ST_NAND, plane_ones(t.log.planes[0]), 0);
            $display("[%0t] %s: neighbor words %h and %h, %0d zeros on the neighbor plane",
                     $time, name, words[REPORT_NEIGHBOR+3], words[REPORT_NEIGHBOR+4], zeros);
          end
        end
      end
      finish_cases(100000);
    endtask

    // A hard round whose plane is all ones, or noise, then a NAND error k
    // cycles after its TLAST. The retry reads a plane that is not erased,
    // decodes nothing and the job escalates.
    task round_hard_plane();
      start(1, 0, LONG_TIMEOUT, 16, CTRL_HARD);
      $display("[%0t] round_hard_plane: a NAND error just after an intact hard plane", $time);
      for (int variant = 0; variant < 2; variant++) begin
        bit all_ones = (variant == 0);
        for (int k = -1; k <= (all_ones ? 3 : 4); k++) begin
          ndb_job job = dead_job();
          ndb_timed_round t = env.chan.add_timed(job.die, job.row, job.cw_index, job.page_type, 1,
                                                 0);
          string name = $sformatf("%s hard plane, NAND error at TLAST %s %0d", all_ones ?
                                  "erased" : "noise", (k < 0) ? "-" : "+", (k < 0) ? -k : k);
          round_want_t want = no_change(2);
          int unsigned errors_before = env.sb.error_count;
          int plane;
          int response;
          report_t words;
          t.ones[0] = all_ones;
          plane = t.plane_at(0, FROM_REQUEST, FIRST_TLAST);
          response = t.response_at(plane, k, NAND_ERROR);
          run_job(name, job, t);
          $display("[%0t] %s: TLAST at %s, response at %s", $time, name, cycle_text(t, plane),
                   cycle_text(t, response));
          want.nand_errors = 1;
          want.irq_xfer = 1;
          want.erased = all_ones && k >= 0;
          if (k < 0) begin
            want.stale_beats = 1;
            want.irq_stale = 1;
          end
          end_case(name, want, errors_before);

          // Round 1 keeps the ones count of its plane once it was intact, and
          // its erased bit stays 0 because the round failed
          if (t.log != null && report_of(job, name, words)) begin
            int unsigned ones = (k >= 0) ? plane_ones(t.log.planes[0]) : 0;
            if (words[0][31:28] != 4'd2)
              env.sb.error($sformatf("%s: report word 0 is %h, expected 2 rounds", name, words[0]));
            check_record(name, words, 0, ST_NAND, ones, 0);
            $display("[%0t] %s: round record 0 is %h", $time, name, {words[13], words[12]});
          end
        end
      end
      finish_cases(100000);
    endtask

    task run_test(string name);
      env.test_name = name;
      case (name)
        "round_replay": round_replay();
        "round_timeout": round_timeout();
        "round_nbr_erased": round_nbr_word(1);
        "round_nbr_programmed": round_nbr_word(0);
        "round_hard_plane": round_hard_plane();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
