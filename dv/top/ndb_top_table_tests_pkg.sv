// Top-level LLR table tests

package ndb_top_table_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;

  // Wide table window, register count of each table and the wide commit flag
  localparam bit [15:0] R_LLR_TABLE4 = 16'h2000;
  localparam int unsigned SHORT_REGS = 2;
  localparam int unsigned WIDE_REGS = 4;
  localparam int unsigned WIDE_ENTRIES = 16;
  localparam bit [31:0] COMMIT_WIDE = 32'h100;

  // CTRL with soft steps on, the four-level read as the deepest, rebuild off
  localparam bit [31:0] CTRL_SOFT4 = 32'hA;

  // Lower-page noise tried in turn for pages that reach the four-level read
  localparam real SOFT4_BASE_SIGMA = 16.0;
  localparam real SOFT4_SIGMA_STEP = 1.0;
  localparam int unsigned SOFT4_SIGMA_STEPS = 4;
  localparam int unsigned PAGE_TRIES = 24;

  // Blocks of zeros send the hard retries the wrong way on a drifted die, so
  // they are tried with little or no drift
  localparam real ZEROS_BASE_SIGMA = 17.0;
  localparam int unsigned ZEROS_SIGMA_STEPS = 6;
  localparam real ZEROS_RETENTION = 20.0;

  // Cycles from the end of a round to a commit that must land in its mapping pass
  localparam longint COMMIT_DELAY = 48;
  localparam longint COMMIT_LATEST = 100;

  // Firmware writes between two reads of REFITS in a commit burst, and the burst's cycle limit
  localparam int unsigned BURST_WRITES = 8;
  localparam longint BURST_LIMIT = 400_000;

  // Cycles between the hard jobs that keep codewords flowing beside a soft job
  localparam int unsigned HARD_GAP = 1500;

  // Iteration cap and hard retries of the held refit test, low to keep its soft ladders short
  localparam int unsigned HELD_CAP = 10;
  localparam int unsigned HELD_RETRIES = 1;

  // Soft jobs tried for a round that settles early enough for a commit ahead
  // of its refit, and the cycles that a register write may take
  localparam int unsigned EARLY_TRIES = 3;
  localparam longint COMMIT_SLACK = 8;

  // Cycles allowed for the fault injector, and for the firmware to see an interrupt
  localparam int unsigned FAULT_ANSWER_CYCLES = 200;
  localparam int unsigned IRQ_WAIT_CYCLES = 3000;
  localparam int unsigned DP_COUNT_TRIES = 16;

  // Waves of four-level jobs tried until their rounds hold every plane buffer at once
  localparam int unsigned BUFFER_WAVES = 3;
  localparam int unsigned BUFFERS_CAP = 12;

  // One request with the earliest and latest cycle at which it can have started waiting
  typedef struct {
    longint      sent;
    int unsigned job_uid;
    int          sense;
    longint      wait_from;
    longint      wait_to;
  } aged_request_t;

  // Stored value of a written table entry
  function automatic int stored_entry(int value);
    return (value == -16) ? -15 : value;
  endfunction

  function automatic bit [31:0] pack_entries(int e0, int e1, int e2, int e3);
    return {3'b000, 5'(e3), 3'b000, 5'(e2), 3'b000, 5'(e1), 3'b000, 5'(e0)};
  endfunction

  // Wide table that firmware writes: the three-level defaults of bin mod 8
  function automatic int firmware_wide_entry(int bin);
    return ndb_reg_mirror::default_llr(3, bin % 8);
  endfunction

  class ndb_top_table_tests extends ndb_top_tests;

    // Set once the fault injector has flipped the bit asked for
    bit            flipped;

    // Rounds of level3_in_soft3 with a level fault, by channel round number
    bit            level_rounds[int unsigned];
    bit            forcing;

    // Requests seen by the age monitor of soft4_buffers
    aged_request_t aged                       [$];
    int unsigned   full_four_level;
    int unsigned   waiting_at_full;
    bit            monitoring;

    function new(ndb_top_env environment);
      super.new(environment);
      forcing = 0;
      full_four_level = 0;
      waiting_at_full = 0;
      monitoring = 0;
    endfunction

    static function bit handles(string name);
      case (name)
        "level3_in_soft3", "soft4_buffers", "soft4_table_commit", "soft4_refit", "tbl_crc_repair",
            "commit_held_refit":
        return 1;
        default: return 0;
      endcase
    endfunction

    // Helpers
    function string order_of(ndb_job_pred p);
      string text = "";
      foreach (p.order[k]) text = {text, " ", p.order[k]};
      return text;
    endfunction

    function bit has_sense(string order, int sense);
      string mark = $sformatf("/%0d", sense);
      for (int i = 0; i + 1 < order.len(); i++) if (order.substr(i, i + 1) == mark) return 1;
      return 0;
    endfunction

    function int last_sense(string order);
      if (order.len() == 0) return 0;
      return order.getc(order.len() - 1) - "0";
    endfunction

    function ndb_job_pred pred_by_uid(int unsigned uid);
      foreach (env.sb.jobs[i]) if (env.sb.jobs[i].job.uid == uid) return env.sb.jobs[i];
      return null;
    endfunction

    // Program a fresh codeword position on a die and make a job for one of its pages
    function ndb_job fresh_job(int die, int page_type, bit zero_fill = 0);
      ndb_job          job;
      bit       [23:0] row = env.new_row(die);
      int              cw_index = env.rng.range(0, 3);
      bit       [63:0] lba                            [              3];
      bit       [15:0] app_tag                        [              3];
      payload_t        pages                          [              3];
      bit       [31:0] words                          [PAYLOAD_BYTES/4];
      for (int t = 0; t < 3; t++) begin
        lba[t] = {env.rng.u32(), env.rng.u32()};
        app_tag[t] = 16'(env.rng.u32());
        env.rng.fill_words(words);
        if (t == page_type && zero_fill) begin
          foreach (words[i]) words[i] = 0;
          lba[t] = 0;
          app_tag[t] = 0;
        end
        payload_fill(words, pages[t], lba[t], app_tag[t]);
      end
      env.flash.write_page(4'(die), row, 2'(cw_index), pages[0], pages[1], pages[2]);
      job =
          env.make_job(die, row, cw_index, page_type, lba[page_type], app_tag[page_type], 16'hFFFF);
      job.rebuild_en = 0;
      return job;
    endfunction

    // The hard table in the two-level and three-level tables of a die's lower
    // page, so that those reads fail to decode where the four-level read decodes
    task blunt_soft_tables(int die);
      int entries[8];
      foreach (entries[b]) entries[b] = ndb_reg_mirror::default_llr(1, b);
      for (int sense = 2; sense <= 3; sense++) begin
        int unsigned t = env.regs.table_index(die, 0, sense);
        env.fw.write_llr_table(t, entries);
        env.fw.write(R_LLR_COMMIT, t);
      end
    endtask

    // A lower-page job whose model ladder reaches the four-level read: want 0
    // ends on a soft output of that read, 1 ends in any way, 2 ends in escalation
    task soft4_job(int die, int want, output ndb_job job, input bit zero_fill = 0);
      for (int attempt = 0; attempt < PAGE_TRIES; attempt++) begin
        ndb_outcome o;
        string order;
        if (zero_fill)
          set_profile(die, ZEROS_BASE_SIGMA + (attempt / 2) % ZEROS_SIGMA_STEPS,
                      (attempt % 2) ? 0.0 : ZEROS_RETENTION);
        else
          set_profile(die, SOFT4_BASE_SIGMA + SOFT4_SIGMA_STEP * (attempt % SOFT4_SIGMA_STEPS),
                      SOFT_RETENTION);
        job = fresh_job(die, 0, zero_fill);
        o   = dry_run(job, order);
        $display("[%0t] %s: model ladder%s -> %s%s", $time, job.describe(), order, o.kind.name(),
                 o.soft_decode ? " soft" : "");
        if (!has_sense(order, 4)) continue;
        if (want == 1 || (want == 2 && o.kind == O_ESCALATE)) return;
        if (want == 0 && o.kind == O_OUTPUT && o.soft_decode && last_sense(order) == 4) return;
      end
      env.sb.error(
          $sformatf(
          "no page on die %0d reaches the wanted four-level ladder in %0d tries", die, PAGE_TRIES));
      env.finish();
    endtask

    // Register access that bypasses the firmware model's mirror and its PSLVERR check
    task access_direct(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                       output bit slverr);
      env.fw.bus.get(1);
      @(posedge env.fw.vif.clk);
      env.fw.access_now(write, addr, wdata, rdata, slverr);
      env.fw.bus.put(1);
    endtask

    task expect_read(bit [15:0] addr, bit [31:0] want, bit want_error, string what);
      bit [31:0] value;
      bit slverr;
      access_direct(0, addr, 0, value, slverr);
      if (value != want || slverr != want_error)
        env.sb.error($sformatf(
                     "%s: read of %h gave %h with PSLVERR %0d, expected %h with PSLVERR %0d",
                     what,
                     addr,
                     value,
                     slverr,
                     want,
                     want_error
                     ));
    endtask

    function bit [15:0] wide_reg(int unsigned w, int k);
      return R_LLR_TABLE4 + 16'(16 * w + 4 * k);
    endfunction

    function bit [15:0] short_reg(int unsigned t, int k);
      return R_LLR_TABLE + 16'(8 * t + 4 * k);
    endfunction

    task write_wide_table(int unsigned w, int entries[WIDE_ENTRIES]);
      for (int k = 0; k < WIDE_REGS; k++)
        env.fw.write(wide_reg(w, k), pack_entries(
                     entries[4*k], entries[4*k+1], entries[4*k+2], entries[4*k+3]));
    endtask

    // Every register of a wide shadow table reads what firmware wrote
    task check_wide_shadow(int unsigned w, int entries[WIDE_ENTRIES], string what);
      for (int k = 0; k < WIDE_REGS; k++)
        expect_read(wide_reg(w, k), pack_entries(
                    stored_entry(
                        entries[4*k]
                    ),
                    stored_entry(
                        entries[4*k+1]
                    ),
                    stored_entry(
                        entries[4*k+2]
                    ),
                    stored_entry(
                        entries[4*k+3])
                    ), 0, what);
    endtask

    task read_counter(counter_e k, output bit [31:0] value);
      env.fw.read(R_COUNTERS + 16'(4 * k), value);
    endtask

    // Flip a stored bit of shadow table index (wide or short) through the fault injector
    task corrupt_shadow(bit wide, int index);
      flipped = 0;
      fork
        begin
          tb_tbl_fault_pkg::flip_shadow(wide, index);
          flipped = 1;
        end
      join_none
      for (int c = 0; c < FAULT_ANSWER_CYCLES && !flipped; c++) env.wait_cycles(1);
      if (!flipped) begin
        env.sb.error("the table fault injector did not answer: tbl_fault is not in tb_top");
        env.finish();
      end
      $display("[%0t] %s: stored bit flipped in %s shadow table %0d", $time, env.test_name,
               wide ? "wide" : "short", index);
    endtask

    // DP_ERRORS has moved by exactly the events predicted, which the end check counts too
    // A commit is counted when the table store takes it, which the
    // specification does not bound, so the counter is read until it settles
    task expect_dp_errors(int unsigned added, string what);
      bit [31:0] value;
      env.sb.expected[CNT_DP_ERRORS] += added;
      env.wait_cycles(2);
      read_counter(CNT_DP_ERRORS, value);
      for (int tries = 0; tries < DP_COUNT_TRIES && value != env.sb.expected[CNT_DP_ERRORS];
           tries++) begin
        env.wait_cycles(8);
        read_counter(CNT_DP_ERRORS, value);
      end
      if (value != env.sb.expected[CNT_DP_ERRORS])
        env.sb.error(
            $sformatf(
            "%s: DP_ERRORS reads %0d, expected %0d", what, value, env.sb.expected[CNT_DP_ERRORS]));
    endtask

    // The firmware's service loop saw IRQ_STATUS.DP_ERROR since its record was cleared
    task expect_dp_irq(string what);
      for (int c = 0; c < IRQ_WAIT_CYCLES && !env.fw.irq_seen[IRQ_DP]; c++) env.wait_cycles(1);
      if (!env.fw.irq_seen[IRQ_DP])
        env.sb.error($sformatf("%s: IRQ_STATUS.DP_ERROR not set", what));

      // Let the service clear the bit before the next event can set it again
      env.wait_cycles(100);
      env.fw.irq_seen[IRQ_DP] = 0;
    endtask

    // Every request of a job at one sense count that a failed transfer repeated
    function bit retried_at(ndb_job_pred p, int sense);
      for (int k = 0; k + 1 < p.order.size(); k++) begin
        string mark = $sformatf("/%0d", sense);
        string entry = p.order[k];
        if (entry == p.order[k+1] && entry.substr(entry.len() - 2, entry.len() - 1) == mark)
          return 1;
      end
      return 0;
    endfunction

    // Level 3 on every level fault, so that each one lands in a round of sense count 1 to 3
    task force_level3();
      forcing = 1;
      while (forcing) begin
        foreach (env.chan.rounds[r]) begin
          ndb_chan_round round = env.chan.rounds[r];
          foreach (round.items[i]) begin
            ndb_chan_item item = round.items[i];
            if (item.fault == F_WRONG_LEVEL && !item.sent && !level_rounds.exists(round.id)) begin
              item.tuser = 3;
              level_rounds[round.id] = 1;
              if (round.req.sense_count >= 4)
                env.sb.error(
                    "a level fault was placed on a four-level round, where level 3 is legal");
            end
          end
        end
        env.wait_cycles(1);
      end
    endtask

    // Tests

    // A level-3 plane in a hard, a two-level and a three-level round
    task level3_in_soft3();
      ndb_job faulted[$];
      int faulted_sense[$];
      ndb_job job;
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT);
      fork
        force_level3();
      join_none
      env.fw.irq_seen = 0;

      // Three-level round of a job with any ending, and of one that escalates
      set_soft_profile(0, 1);
      soft_job(0, 2, job);
      faulted.push_back(job);
      faulted_sense.push_back(3);
      escalating_soft3_job(1, job);
      faulted.push_back(job);
      faulted_sense.push_back(3);

      // Two-level round and hard round
      set_soft_profile(2, 0);
      soft_job(2, 0, job);
      faulted.push_back(job);
      faulted_sense.push_back(2);
      set_profile(3, CLEAN_SIGMA, 0.0);
      job = fresh_job(3, env.rng.range(0, 2));
      faulted.push_back(job);
      faulted_sense.push_back(1);
      foreach (faulted[k]) begin
        env.chan.add_fault(F_WRONG_LEVEL, faulted[k].die, faulted[k].row, faulted[k].cw_index,
                           faulted[k].page_type, 1, 0, faulted_sense[k]);
        env.submit(faulted[k]);
      end
      $display("[%0t] level3_in_soft3: level-3 planes in three-level, two-level and hard rounds",
               $time);
      env.wait_done(3000000, env.test_name);

      // A job of depth four whose three-level round gets the level-3 plane
      env.fw.write(R_CTRL, CTRL_SOFT4);
      blunt_soft_tables(4);
      soft4_job(4, 1, job);
      env.chan.add_fault(F_WRONG_LEVEL, job.die, job.row, job.cw_index, job.page_type, 1, 0, 3);
      faulted.push_back(job);
      faulted_sense.push_back(3);
      env.submit(job);
      $display("[%0t] level3_in_soft3: level-3 plane in the three-level round of a four-level job",
               $time);
      env.wait_done(3000000, env.test_name);
      forcing = 0;
      print_orders();

      // Each fault failed its round once, and the round was sent again at the same step
      foreach (faulted[k]) begin
        ndb_job_pred p = pred(faulted[k]);
        if (p == null || !retried_at(p, faulted_sense[k]))
          env.sb.error($sformatf(
                       "%s: no repeated sense %0d request after its level error",
                       faulted[k].describe(),
                       faulted_sense[k]
                       ));
      end
      $display(
          "[%0t] level3_in_soft3: %0d level faults applied, %0d sent at level 3, %0d transfer errors predicted",
          $time, env.chan.faults_applied[F_WRONG_LEVEL], level_rounds.size(),
          env.sb.expected[CNT_XFER_ERRORS]);
      if (env.chan.faults_applied[F_WRONG_LEVEL] != faulted.size() ||
          level_rounds.size() != faulted.size())
        env.sb.error($sformatf(
                     "%0d level faults applied and %0d sent at level 3, expected %0d",
                     env.chan.faults_applied[F_WRONG_LEVEL],
                     level_rounds.size(),
                     faulted.size()
                     ));
      if (env.sb.expected[CNT_XFER_ERRORS] != faulted.size())
        env.sb.error($sformatf(
                     "%0d transfer errors predicted, expected one for each of %0d level faults",
                     env.sb.expected[CNT_XFER_ERRORS],
                     faulted.size()
                     ));
      if (!env.fw.irq_seen[IRQ_XFER]) env.sb.error("IRQ_STATUS.XFER_ERROR never set");
      finish_test(100000);
    endtask

    // A lower page whose depth-three ladder escalates after the three-level read
    task escalating_soft3_job(int die, output ndb_job job);
      for (int attempt = 0; attempt < PAGE_TRIES; attempt++) begin
        ndb_outcome o;
        string order;
        set_soft_profile(die, 2);
        job = fresh_job(die, 0);
        o   = dry_run(job, order);
        $display("[%0t] %s: model ladder%s -> %s", $time, job.describe(), order, o.kind.name());
        if (o.kind == O_ESCALATE && last_sense(order) == 3) return;
      end
      env.sb.error($sformatf("no page on die %0d escalates after a three-level read", die));
      env.finish();
    endtask

    // Bounds of the cycle in which each new request started waiting, and the
    // moments at which four-level rounds hold every plane buffer
    task watch_requests(int unsigned soft_count, longint allowance);
      int unsigned seen = 0;
      monitoring = 1;
      while (monitoring) begin
        while (seen < env.sb.sent_log.size()) begin
          sent_request_t r = env.sb.sent_log[seen];
          ndb_job_pred   p = pred_by_uid(r.job_uid);
          aged_request_t a;
          seen++;
          a.sent = r.time_sent;
          a.job_uid = r.job_uid;
          a.sense = r.sense_count;
          if (p == null || p.rounds_used <= 1 || p.last_log == null) begin
            a.wait_from = r.accept_time;
            a.wait_to   = r.accept_time;
          end else begin
            a.wait_from = p.last_log.time_settled;
            a.wait_to   = p.last_log.time_settled + allowance;
          end
          aged.push_back(a);

          // Four-level rounds whose planes are still coming hold their buffers
          if (r.sense_count == 4) begin
            int unsigned open = 0;
            foreach (env.sb.jobs[i]) begin
              ndb_job_pred q = env.sb.jobs[i];
              if (q.state == J_WAIT && q.next_sense == 4 && q.order.size() != 0 && last_sense(
                      q.order[$]
                  ) == 4)
                open++;
            end
            if (open >= soft_count) begin
              int unsigned waiting = queued_first_reads(r.time_sent + 1);
              full_four_level++;
              if (waiting > waiting_at_full) waiting_at_full = waiting;
              $display(
                  "[%0t] soft4_buffers: %0d four-level rounds hold every plane buffer, %0d one-plane requests waiting",
                  $time, open, waiting);
            end
          end
        end
        env.wait_cycles(1);
      end
    endtask

    // Requests in the order sent against the order in which they started waiting
    function void check_age_order(output int unsigned exact_pairs,
                                  output int unsigned bounded_pairs);
      exact_pairs   = 0;
      bounded_pairs = 0;
      for (int i = 0; i < aged.size(); i++) begin
        for (int j = i + 1; j < aged.size(); j++) begin
          if (aged[j].sent == aged[i].sent) continue;
          if (aged[j].wait_to < aged[i].wait_from) begin
            env.sb.error($sformatf(
                         "job %0d sent sense %0d at %0d ahead of job %0d's sense %0d request at %0d, which had waited since %0d at the latest, before %0d",
                         aged[i].job_uid,
                         aged[i].sense,
                         aged[i].sent,
                         aged[j].job_uid,
                         aged[j].sense,
                         aged[j].sent,
                         aged[j].wait_to,
                         aged[i].wait_from
                         ));
            return;
          end
          if (aged[i].wait_to < aged[j].wait_from) begin
            if (aged[i].wait_from == aged[i].wait_to && aged[j].wait_from == aged[j].wait_to)
              exact_pairs++;
            else bounded_pairs++;
          end
        end
      end
    endfunction

    // Four-level rounds holding every plane buffer while one-plane requests wait
    task soft4_buffers();
      int unsigned soft_count = env.sb.num_pbufs / 4;
      longint allowance;
      int unsigned exact_pairs;
      int unsigned bounded_pairs;
      start(BUFFERS_CAP, 2, 32'h0004_0000, 16, CTRL_SOFT4);
      env.watchdog = 6_000_000;
      env.sb.keep_requests = 1;
      for (int d = soft_count; d < env.num_dies; d++) set_profile(d, CLEAN_SIGMA, 0.0);
      for (int d = 0; d < soft_count; d++) blunt_soft_tables(d);

      // Slow, even reads, and four-level rounds held back by the channel until
      // every four-level job of the wave has sent its own. Without the hold,
      // the four-level rounds of a wave settled one by one in three waves and
      // never held every buffer together. The hold ends at half the round
      // time-out, to avoid a time-out of the held rounds.
      env.chan.latency_min = 3000;
      env.chan.latency_max = 3500;
      env.chan.credit_per_mille = 900;
      env.chan.gather_sense = 4;
      env.chan.gather_count = soft_count;
      env.chan.gather_limit = env.chan.round_timeout / 2;
      env.job_per_mille = 1000;

      // An outcome is decided at most a decode of every buffered codeword after its round settles
      allowance = longint'(env.sb.num_pbufs + 1) * (BUFFERS_CAP + 2) * 640;
      fork
        watch_requests(soft_count, allowance);
      join_none
      $display(
          "[%0t] soft4_buffers: waves of %0d four-level jobs among one-plane jobs, %0d plane buffers",
          $time, soft_count, env.sb.num_pbufs);
      for (int wave = 0; wave < BUFFER_WAVES && full_four_level == 0; wave++) begin
        ndb_job soft_jobs[$];
        for (int k = 0; k < soft_count; k++) begin
          ndb_job job;
          soft4_job(k, 0, job);
          soft_jobs.push_back(job);
        end
        foreach (soft_jobs[k]) env.submit(soft_jobs[k]);
        start_feeder(soft_count, 3'b001, env.watchdog);
        foreach (soft_jobs[k]) wait_job(soft_jobs[k], 3_000_000);
        feeding = 0;
        env.wait_done(3_000_000, env.test_name);
        $display(
            "[%0t] soft4_buffers: wave %0d done, every buffer held by four-level rounds %0d times, %0d holds let go, %0d of them at the limit",
            $time, wave, full_four_level, env.chan.gathers_released, env.chan.gathers_expired);
      end
      monitoring = 0;
      print_orders();
      check_age_order(exact_pairs, bounded_pairs);
      $display(
          "[%0t] soft4_buffers: %0d requests, %0d ordered pairs with exact waiting starts, %0d with bounded ones, up to %0d one-plane requests waiting with every buffer held",
          $time, aged.size(), exact_pairs, bounded_pairs, waiting_at_full);
      if (full_four_level == 0)
        env.sb.error($sformatf(
                     "four-level rounds never held all %0d plane buffers at once", env.sb.num_pbufs
                     ));
      else if (waiting_at_full == 0)
        env.sb.error("no one-plane request waited while four-level rounds held every buffer");
      finish_test(100000);
    endtask

    // Wait for a job's four-level round to settle intact, and return its log
    task wait_four_level(ndb_job job, longint limit, output ndb_round_log log);
      wait_settled(job, 4, ST_OK, limit, log);
    endtask

    // A wide commit during the mapping pass of a four-level round
    task soft4_table_commit();
      ndb_job job;
      ndb_job_pred p;
      ndb_round_log log;
      int die = 6;
      int unsigned w = die * 3;
      int zeros[WIDE_ENTRIES];
      longint commit_at;
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT4);
      foreach (zeros[b]) zeros[b] = 0;
      blunt_soft_tables(die);

      // The mapped codeword is a block of zeros, whose refit is skipped, so the
      // committed table stays in use for the next codeword. Firmware stays off
      // the bus until the commit, so that the commit lands on time.
      soft4_job(die, 0, job, 1);
      env.fw.stop_service();
      env.submit(job);
      wait_sense(job, 4, 2_000_000);
      write_wide_table(w, zeros);
      wait_four_level(job, 2_000_000, log);
      while (env.clock.now < log.time_settled + COMMIT_DELAY) env.wait_cycles(1);
      env.fw.write(R_LLR_COMMIT, COMMIT_WIDE | w);
      commit_at = env.clock.now;
      fork
        env.fw.service();
      join_none
      $display(
          "[%0t] soft4_table_commit: wide table %0d of zeros committed %0d cycles after the round completed",
          $time, w, commit_at - log.time_settled);
      if (commit_at > log.time_settled + COMMIT_LATEST)
        env.sb.error($sformatf(
                     "the commit landed %0d cycles after the round completed, past its mapping pass",
                     commit_at - log.time_settled
                     ));
      wait_job(job, 2_000_000);
      p = pred(job);
      if (p.final_outcome == null || p.final_outcome.kind != O_OUTPUT ||
          !p.final_outcome.soft_decode || p.final_outcome.table_name == "changed later")
        env.sb.error(
            $sformatf(
            "%s was not decoded with the wide table active before the commit", job.describe()));
      if (env.sb.refits_skipped != 1)
        env.sb.error($sformatf("%0d refits skipped, expected 1", env.sb.refits_skipped));

      // The next four-level codeword maps with the table of zeros
      check_wide_shadow(w, zeros, "wide shadow after the commit");
      soft4_job(die, 1, job);
      env.submit(job);
      wait_job(job, 2_000_000);
      p = pred(job);
      $display("[%0t] soft4_table_commit: next codeword%s -> %s", $time, order_of(p),
               p.final_outcome.kind.name());
      if (last_sense(
              order_of(p)
          ) != 4 || p.final_outcome.table_name != "active" || p.final_outcome.kind == O_OUTPUT)
        env.sb.error($sformatf(
                     "%s did not fail its four-level decode on the table of zeros", job.describe()
                     ));
      env.wait_done(2_000_000, env.test_name);
      print_orders();
      finish_test(100000);
    endtask

    // Bin of a cell in a round, from the planes the round has
    function int bin_of(ndb_round_log log, int column, int lane);
      int bin = 0;
      for (int level = 0; level < log.req.sense_count && level < $size(log.planes); level++)
      bin |= int'(log.planes[level][column][lane]) << level;
      return bin;
    endfunction

    // Refit of a 16-entry table, as Decoding and recovery specification, Refit gives it
    function bit refit_wide(ndb_round_log log, const ref payload_t data,
                            output int entries[WIDE_ENTRIES]);
      int unsigned count0[WIDE_ENTRIES];
      int unsigned count1[WIDE_ENTRIES];
      int unsigned total0 = 0;
      int unsigned total1 = 0;
      foreach (count0[b]) begin
        count0[b]  = 0;
        count1[b]  = 0;
        entries[b] = 0;
      end
      for (int c = 0; c < INFO_COLUMNS; c++) begin
        for (int i = 0; i < Z; i++) begin
          int bin = bin_of(log, c, i);
          int n = c * Z + i;
          if (data[n/8][n%8]) count1[bin]++;
          else count0[bin]++;
        end
      end
      foreach (count0[b]) begin
        total0 += count0[b];
        total1 += count1[b];
      end
      if (total0 < REFIT_MIN_COUNT || total1 < REFIT_MIN_COUNT) return 1;
      foreach (entries[b]) begin
        longint distance = longint'(env.ref_model.log_fixed(
            count0[b] + 1
        )) - env.ref_model.log_fixed(
            count1[b] + 1
        ) - env.ref_model.log_fixed(
            total0 + 1
        ) + env.ref_model.log_fixed(
            total1 + 1
        );
        longint scaled = (REFIT_SCALE * distance + 32768) >>> 16;
        entries[b] = (scaled > 15) ? 15 : (scaled < -15) ? -15 : int'(scaled);
      end
      return 0;
    endfunction

    // Decode of one round's planes with a 16-entry table, on the model's decoder
    function void decode_with(ndb_round_log log, int entries[WIDE_ENTRIES], output bit converged,
                              output int unsigned iterations, output int unsigned synd);
      for (int c = 0; c < COLUMNS; c++) begin
        for (int i = 0; i < Z; i++) env.ref_model.dec.llr[c][i] = byte'(entries[bin_of(log, c, i)]);
      end
      env.ref_model.dec.decode(env.regs.iter_cap[4:0] + 1, env.regs.ctrl[0], env.regs.offsets[3:0],
                               env.regs.offsets[11:8]);
      converged  = env.ref_model.dec.converged;
      iterations = env.ref_model.dec.iterations;
      synd       = env.ref_model.dec.synd_weight;
    endfunction

    // Four-level read of a job with the offsets of a retry entry, as the die model returns it
    function ndb_round_log read_four_level(ndb_job job, bit [31:0] word);
      return read_round(job, word, 4);
    endfunction

    // Read of a job with a retry entry's offsets and a sense count, as the die model returns it
    function ndb_round_log read_round(ndb_job job, bit [31:0] word, int sense);
      ndb_round_log log = new();
      int offsets[THRESHOLDS];
      log.req = new();
      log.req.die = job.die;
      log.req.row = job.row;
      log.req.cw_index = job.cw_index;
      log.req.page_type = job.page_type;
      log.req.qlc = 0;
      for (int k = 0; k < THRESHOLDS; k++) log.req.offsets[k] = byte'(word[8*k+:8]);
      log.req.sense_count = sense;
      log.status = ST_OK;
      ndb_ref_model::offsets_of(word, offsets);
      void'(env.flash.read(
          job.die, job.row, job.cw_index, job.page_type, offsets, sense, log.planes
      ));
      return log;
    endfunction

    // Offsets of the four-level request in a model ladder text
    function bit [31:0] four_level_word(string order);
      return word_of_order(order, 4, 0);
    endfunction

    // Offsets of the first or last request of a sense count in a model ladder text
    function bit [31:0] word_of_order(string order, int sense, bit last = 1);
      string mark = $sformatf("/%0d", sense);
      bit [31:0] word = 0;
      for (int i = 0; i + 1 < order.len(); i++) begin
        if (order.substr(i, i + 1) == mark) begin
          int start_at = i;
          while (start_at > 0 && order.getc(start_at - 1) != " ") start_at--;
          void'($sscanf(order.substr(start_at, i - 1), "%h", word));
          if (!last) return word;
        end
      end
      return word;
    endfunction

    // LLR_COMMIT writes back to back among hard codewords, with a shadow
    // register write of an unchanged table now and then, so that the table
    // store is busy when the refit reaches it. Commits of table t go in among
    // them when with_target is set, and once more after REFITS has moved.
    task commit_burst(int unsigned t, bit with_target, bit [31:0] refits_before,
                      output int unsigned target_commits);
      int unsigned fillers[$];
      int last = env.num_dies - 1;
      longint start_time = env.clock.now;
      bit [31:0] value;
      for (int p = 0; p < 3; p++) fillers.push_back(env.regs.table_index(last, p, 1));
      target_commits = 0;
      forever begin
        for (int n = 0; n < BURST_WRITES; n++) begin
          int unsigned f = fillers[n%fillers.size()];
          if (with_target && n % 2 == 1) begin
            env.fw.write(R_LLR_COMMIT, t);
            target_commits++;
          end else if (n == BURST_WRITES - 2) begin
            env.fw.write(R_LLR_TABLE + 16'(8 * f), pack_entries(
                         env.regs.llr_shadow[f][0],
                         env.regs.llr_shadow[f][1],
                         env.regs.llr_shadow[f][2],
                         env.regs.llr_shadow[f][3]
                         ));
          end else begin
            env.fw.write(R_LLR_COMMIT, f);
          end
        end
        env.fw.write(R_LLR_COMMIT, COMMIT_WIDE | (last * 3));
        read_counter(CNT_REFITS, value);
        if (value != refits_before) break;
        if (env.clock.now - start_time > BURST_LIMIT) begin
          env.sb.error($sformatf(
                       "REFITS stayed at %0d through a burst of %0d cycles", value, BURST_LIMIT));
          break;
        end
      end
      if (with_target) begin
        env.fw.write(R_LLR_COMMIT, t);
        target_commits++;
      end
    endtask

    // Pick a fresh lower-page codeword whose round of table t converges with
    // want and decodes otherwise with other, and check that it maps with want
    task expect_in_force(int die, int unsigned t, int want[WIDE_ENTRIES], int other[WIDE_ENTRIES],
                         string what);
      int sense = env.regs.sense_of(t);
      ndb_job job;
      ndb_job_pred p;
      bit found = 0;
      bit converged_want;
      bit converged_other;
      int unsigned iterations_want;
      int unsigned iterations_other;
      int unsigned synd_want;
      int unsigned synd_other;
      for (int attempt = 0; attempt < PAGE_TRIES && !found; attempt++) begin
        ndb_round_log log;
        string order;
        set_soft_profile(die, attempt % 2);
        job = fresh_job(die, 0);
        void'(dry_run(job, order));
        if (!has_sense(order, sense)) continue;
        log = read_round(job, word_of_order(order, sense), sense);
        decode_with(log, want, converged_want, iterations_want, synd_want);
        if (!converged_want) continue;
        decode_with(log, other, converged_other, iterations_other, synd_other);
        $display("[%0t] %s: %s, model ladder%s, table %0d gives %0d/%0d/%0d, the other %0d/%0d/%0d",
                 $time, what, job.describe(), order, t, converged_want, iterations_want, synd_want,
                 converged_other, iterations_other, synd_other);
        found = converged_other != converged_want || iterations_other != iterations_want;
      end
      if (!found) begin
        env.sb.error($sformatf("%s: no codeword tells the two tables of table %0d apart", what, t));
        env.finish();
      end
      env.submit(job);
      wait_job(job, 2_000_000);
      p = pred(job);
      $display("[%0t] %s: %s%s -> %s, %0d iterations", $time, what, job.describe(), order_of(p),
               p.final_outcome.kind.name(), p.final_outcome.iterations);
      if (p.final_outcome.sense != sense || !p.final_outcome.converged ||
          p.final_outcome.iterations != iterations_want || p.final_outcome.table_used != want)
        env.sb.error($sformatf(
                     "%s: %s ended on sense %0d, converged %0d in %0d iterations with table %p; table %0d in force gives sense %0d, converged in %0d iterations with %p",
                     what,
                     job.describe(),
                     p.final_outcome.sense,
                     p.final_outcome.converged,
                     p.final_outcome.iterations,
                     p.final_outcome.table_used,
                     t,
                     sense,
                     iterations_want,
                     want
                     ));
    endtask

    // REFITS moved by one since a reading, and REFIT_SKIPS stayed
    task expect_one_refit(bit [31:0] refits_before, bit [31:0] skips_before, string what);
      bit [31:0] refits;
      bit [31:0] skips;
      env.wait_cycles(100);
      read_counter(CNT_REFITS, refits);
      read_counter(CNT_REFIT_SKIPS, skips);
      if (refits != refits_before + 1 || skips != skips_before)
        env.sb.error($sformatf(
                     "%s: REFITS went from %0d to %0d and REFIT_SKIPS from %0d to %0d, expected one refit",
                     what,
                     refits_before,
                     refits,
                     skips_before,
                     skips
                     ));
    endtask

    // A soft job on the lower page of a die whose model ladder ends on a soft
    // output, the table that its refit replaces, and the counters before it
    task held_refit_job(int die, output ndb_job job, output int unsigned t,
                        output bit [31:0] refits_before, output bit [31:0] skips_before);
      string order;
      soft_job(die, 0, job);
      void'(dry_run(job, order));
      t = env.regs.table_index(die, 0, last_sense(order));
      read_counter(CNT_REFITS, refits_before);
      read_counter(CNT_REFIT_SKIPS, skips_before);
      env.submit(job);
    endtask

    // The soft job ended on a kept refit, whose entries are returned
    task refit_of(ndb_job job, output int entries[WIDE_ENTRIES]);
      ndb_job_pred p = pred(job);
      if (p.final_outcome == null || p.final_outcome.kind != O_OUTPUT ||
          !p.final_outcome.soft_decode || p.final_outcome.refit_skip) begin
        env.sb.error($sformatf("%s did not end on a soft output with a refit", job.describe()));
        env.finish();
      end
      entries = p.final_outcome.refit_entries;
    endtask

    // One hard job at a time on the dies from first_die up, a new one every
    // HARD_GAP cycles while feeding is set
    task hard_trickle(int first_die);
      feeding = 1;
      fork
        while (feeding) begin
          if (env.pending.size() == 0)
            submit_page(env.rng.range(first_die, env.num_dies - 1), 3'b001);
          env.wait_cycles(HARD_GAP);
        end
      join_none
    endtask

    // Firmware commits of a soft table while a refit of the same table waits,
    // with hard codewords flowing on the other dies
    task commit_held_refit();
      ndb_job job;
      ndb_round_log log;
      int die = 2;
      int unsigned t;
      int firmware[WIDE_ENTRIES];
      int refitted[WIDE_ENTRIES];
      bit [31:0] refits_before;
      bit [31:0] skips_before;
      int unsigned target_commits;
      longint commit_at;
      bit early = 0;
      start(HELD_CAP, HELD_RETRIES, 32'h0004_0000, 16, CTRL_SOFT);
      set_soft_profile(die, 0);
      for (int d = 3; d < env.num_dies; d++) set_profile(d, CLEAN_SIGMA, 0.0);

      // Both soft tables of the die a step weaker than the defaults, so the
      // table that firmware committed is its own
      for (int sense = 2; sense <= 3; sense++) begin
        int entries[8];
        int unsigned table_index = env.regs.table_index(die, 0, sense);
        foreach (entries[b]) begin
          int value = ndb_reg_mirror::default_llr(sense, b);
          entries[b] = (value > 1) ? value - 1 : (value < -1) ? value + 1 : value;
        end
        env.fw.write_llr_table(table_index, entries);
        env.fw.write(R_LLR_COMMIT, table_index);
      end
      hard_trickle(3);

      // Refit first: commits of its table land before, while and after the
      // refit waits, the last once REFITS has moved, so the firmware table
      // is in force
      $display("[%0t] commit_held_refit: commits of the table around its refit", $time);
      held_refit_job(die, job, t, refits_before, skips_before);
      firmware = env.regs.llr_shadow[t];
      wait_settled(job, env.regs.sense_of(t), ST_OK, 2_000_000, log);
      commit_burst(t, 1, refits_before, target_commits);
      wait_job(job, 2_000_000);
      refit_of(job, refitted);
      $display(
          "[%0t] commit_held_refit: %0d commits of table %0d from the round's end on, refit %p",
          $time, target_commits, t, refitted);
      expect_one_refit(refits_before, skips_before, "refit among commits");
      check_shadow(die, 0);
      expect_in_force(die, t, firmware, refitted, "firmware table after the refit");

      // Commit first: the commit of the table lands within COMMIT_LATEST
      // cycles of the round's last plane. The refit counts bins at one word
      // a cycle over the 132 information columns after the decode, so it
      // cannot exist yet. Commits of other tables keep the store busy until
      // the refit lands, and the refit is in force. A round that settles too
      // late for that is left alone, and the next job tries again.
      $display("[%0t] commit_held_refit: a commit of the table ahead of its refit", $time);
      for (int attempt = 0; attempt < EARLY_TRIES && !early; attempt++) begin
        held_refit_job(die, job, t, refits_before, skips_before);
        firmware = env.regs.llr_shadow[t];
        wait_settled(job, env.regs.sense_of(t), ST_OK, 2_000_000, log);
        env.fw.stop_service();
        while (env.clock.now < log.planes_done + COMMIT_DELAY) env.wait_cycles(1);
        early = env.clock.now + COMMIT_SLACK <= log.planes_done + COMMIT_LATEST;
        if (early) begin
          env.fw.write(R_LLR_COMMIT, t);
          commit_at = env.clock.now;
        end
        fork
          env.fw.service();
        join_none
        if (!early) begin
          $display(
              "[%0t] commit_held_refit: round settled %0d cycles after its last plane, too late",
              $time, env.clock.now - log.planes_done);
          wait_job(job, 2_000_000);
          refit_of(job, refitted);
          continue;
        end
        $display("[%0t] commit_held_refit: table %0d committed %0d cycles after the last plane",
                 $time, t, commit_at - log.planes_done);
        if (commit_at > log.planes_done + COMMIT_LATEST)
          env.sb.error($sformatf(
                       "the commit landed %0d cycles after the last plane, maybe after the refit",
                       commit_at - log.planes_done
                       ));
        commit_burst(t, 0, refits_before, target_commits);
        wait_job(job, 2_000_000);
        refit_of(job, refitted);
      end
      if (!early) begin
        env.sb.error($sformatf("no round of %0d settled early enough for the commit", EARLY_TRIES));
        env.finish();
      end
      expect_one_refit(refits_before, skips_before, "refit after a commit");
      check_shadow(die, 0);
      expect_in_force(die, t, refitted, firmware, "refit after the commit");
      feeding = 0;
      env.wait_done(2_000_000, env.test_name);
      print_orders();
      finish_test(100000);
    endtask

    // A four-level success refits the wide table, and the next codeword maps with it
    task soft4_refit();
      ndb_job job;
      ndb_job_pred p;
      int die = 3;
      int unsigned w = die * 3;
      int written[WIDE_ENTRIES];
      int refitted[WIDE_ENTRIES];
      bit [31:0] refits_before;
      bit [31:0] refits_after;
      bit found = 0;
      bit converged_refit;
      int unsigned iterations_refit;
      int unsigned synd_refit;
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT4);

      // Firmware commits a wide table of its own, so the table before the refit is known
      blunt_soft_tables(die);
      foreach (written[b]) written[b] = firmware_wide_entry(b);
      write_wide_table(w, written);
      env.fw.write(R_LLR_COMMIT, COMMIT_WIDE | w);
      soft4_job(die, 0, job);
      read_counter(CNT_REFITS, refits_before);
      $display("[%0t] soft4_refit: four-level success on wide table %0d", $time, w);
      env.submit(job);
      wait_job(job, 2_000_000);
      env.wait_cycles(100);
      read_counter(CNT_REFITS, refits_after);
      p = pred(job);
      if (refits_after != refits_before + 1 || env.sb.refits_applied != 1)
        env.sb.error($sformatf(
                     "REFITS went from %0d to %0d and the model applied %0d refits, expected one",
                     refits_before,
                     refits_after,
                     env.sb.refits_applied
                     ));
      if (p.last_log == null || p.last_log.req.sense_count != 4) begin
        env.sb.error($sformatf("%s did not end on its four-level round", job.describe()));
        env.finish();
      end
      if (refit_wide(p.last_log, p.stored_payload, refitted)) begin
        env.sb.error($sformatf(
                     "the refit of %s is skipped by the specification's rule", job.describe()));
        env.finish();
      end
      $display("[%0t] soft4_refit: refitted table %p", $time, refitted);
      check_wide_shadow(w, written, "wide shadow after the refit");

      // A next codeword whose decode tells the refitted table from the one before
      for (int attempt = 0; attempt < PAGE_TRIES && !found; attempt++) begin
        ndb_round_log log;
        bit converged_before;
        int unsigned iterations_before;
        int unsigned synd_before;
        ndb_outcome o;
        string order;
        set_profile(die, SOFT4_BASE_SIGMA + SOFT4_SIGMA_STEP * (attempt % SOFT4_SIGMA_STEPS),
                    SOFT_RETENTION);
        job = fresh_job(die, 0);
        o   = dry_run(job, order);
        if (!has_sense(order, 4)) continue;
        log = read_four_level(job, four_level_word(order));
        decode_with(log, refitted, converged_refit, iterations_refit, synd_refit);
        decode_with(log, written, converged_before, iterations_before, synd_before);
        $display(
            "[%0t] %s: model ladder%s, four-level decode refitted %0d/%0d/%0d, before %0d/%0d/%0d",
            $time, job.describe(), order, converged_refit, iterations_refit, synd_refit,
            converged_before, iterations_before, synd_before);
        found = converged_refit != converged_before || iterations_refit != iterations_before ||
            synd_refit != synd_before;
      end
      if (!found) begin
        env.sb.error("no next codeword decodes differently with the refitted table");
        env.finish();
      end
      env.submit(job);
      wait_job(job, 2_000_000);
      p = pred(job);
      if (last_sense(
              order_of(p)
          ) != 4 || p.final_outcome.iterations != iterations_refit ||
              p.final_outcome.converged != converged_refit)
        env.sb.error($sformatf(
                     "%s: four-level decode gave %0d iterations, converged %0d; the refitted table gives %0d, %0d",
                     job.describe(),
                     p.final_outcome.iterations,
                     p.final_outcome.converged,
                     iterations_refit,
                     converged_refit
                     ));
      check_wide_shadow(w, written, "wide shadow at the end");
      env.wait_done(2_000_000, env.test_name);
      print_orders();
      finish_test(100000);
    endtask

    // Short table: read, commit and write of a shadow table that fails its CRC
    task short_crc_repair(int die, int page_type);
      int unsigned t = env.regs.table_index(die, page_type, 1);
      int inverted[8];
      int repair[4] = '{5, -7, 9, -16};
      ndb_job job;
      ndb_job_pred p;
      foreach (inverted[b]) inverted[b] = -ndb_reg_mirror::default_llr(1, b);
      env.fw.write_llr_table(t, inverted);
      corrupt_shadow(0, t);
      for (int k = 0; k < SHORT_REGS; k++) expect_read(short_reg(t, k), 0, 1, "short read");
      expect_dp_errors(SHORT_REGS, "short table reads");
      expect_dp_irq("short table reads");

      // A refused commit leaves the reset hard table in use
      begin
        bit [31:0] unused;
        bit slverr;
        access_direct(1, R_LLR_COMMIT, t, unused, slverr);
        if (slverr) env.sb.error("PSLVERR on the commit of a short table failing its CRC");
      end
      expect_dp_errors(1, "short commit");
      expect_dp_irq("short commit");
      set_profile(die, CLEAN_SIGMA, 0.0);
      job = fresh_job(die, page_type);
      env.submit(job);
      wait_job(job, 2_000_000);
      p = pred(job);
      if (p.rounds_used != 1 || p.final_outcome.kind != O_OUTPUT)
        env.sb.error($sformatf("%s did not complete on its first hard read", job.describe()));

      // One register written: its entries stored, the other register zeroed
      begin
        bit [31:0] unused;
        bit slverr;
        access_direct(1, short_reg(t, 0), pack_entries(repair[0], repair[1], repair[2], repair[3]),
                      unused, slverr);
        if (slverr) env.sb.error("PSLVERR on a write into a short table failing its CRC");
      end
      expect_dp_errors(1, "short repair write");
      expect_dp_irq("short repair write");
      expect_read(short_reg(t, 0), pack_entries(
                  stored_entry(
                      repair[0]
                  ),
                  stored_entry(
                      repair[1]
                  ),
                  stored_entry(
                      repair[2]
                  ),
                  stored_entry(
                      repair[3])
                  ), 0, "short register written");
      expect_read(short_reg(t, 1), 0, 0, "short register zeroed");

      // Every register written again, then the commit installs the table
      env.fw.write_llr_table(t, inverted);
      env.fw.write(R_LLR_COMMIT, t);
      expect_dp_errors(0, "short table written and committed");
      check_shadow(die, page_type);
      job = fresh_job(die, page_type);
      env.submit(job);
      wait_job(job, 3_000_000);
      p = pred(job);
      $display("[%0t] tbl_crc_repair: hard job on the inverted table%s", $time, order_of(p));
      if (p.rounds_used < 2)
        env.sb.error($sformatf(
                     "%s completed on a hard read with the inverted hard table", job.describe()));
    endtask

    // Wide table: the same steps, with four-level jobs to see the active table
    task wide_crc_repair(int die);
      int unsigned w = die * 3;
      int inverted[WIDE_ENTRIES];
      int repair[4] = '{-3, 11, -16, 6};
      int written_reg = 1;
      ndb_job job;
      ndb_job_pred p;
      foreach (inverted[b]) inverted[b] = -firmware_wide_entry(b);
      blunt_soft_tables(die);
      write_wide_table(w, inverted);
      corrupt_shadow(1, w);
      for (int k = 0; k < WIDE_REGS; k++) expect_read(wide_reg(w, k), 0, 1, "wide read");
      expect_dp_errors(WIDE_REGS, "wide table reads");
      expect_dp_irq("wide table reads");

      // A refused commit leaves the active wide table, which the model holds, in use
      begin
        bit [31:0] unused;
        bit slverr;
        access_direct(1, R_LLR_COMMIT, COMMIT_WIDE | w, unused, slverr);
        if (slverr) env.sb.error("PSLVERR on the commit of a wide table failing its CRC");
      end
      expect_dp_errors(1, "wide commit");
      expect_dp_irq("wide commit");
      soft4_job(die, 1, job);
      env.submit(job);
      wait_job(job, 3_000_000);
      p = pred(job);
      $display("[%0t] tbl_crc_repair: four-level job after the refused commit%s -> %s", $time,
               order_of(p), p.final_outcome.kind.name());
      if (!has_sense(order_of(p), 4))
        env.sb.error($sformatf("%s never read at four levels", job.describe()));

      // One register written: its entries stored, the other three zeroed
      begin
        bit [31:0] unused;
        bit slverr;
        access_direct(1, wide_reg(w, written_reg), pack_entries(
                      repair[0], repair[1], repair[2], repair[3]), unused, slverr);
        if (slverr) env.sb.error("PSLVERR on a write into a wide table failing its CRC");
      end
      expect_dp_errors(1, "wide repair write");
      expect_dp_irq("wide repair write");
      for (int k = 0; k < WIDE_REGS; k++)
        expect_read(wide_reg(w, k), (k == written_reg) ? pack_entries(
                    stored_entry(
                        repair[0]
                    ),
                    stored_entry(
                        repair[1]
                    ),
                    stored_entry(
                        repair[2]
                    ),
                    stored_entry(
                        repair[3])
                    ) : 0, 0, "wide register after the repair write");

      // Every register written again, then the commit installs the inverted table
      write_wide_table(w, inverted);
      env.fw.write(R_LLR_COMMIT, COMMIT_WIDE | w);
      expect_dp_errors(0, "wide table written and committed");
      check_wide_shadow(w, inverted, "wide shadow after the rewrite");
      soft4_job(die, 1, job);
      env.submit(job);
      wait_job(job, 3_000_000);
      p = pred(job);
      $display("[%0t] tbl_crc_repair: four-level job on the inverted wide table%s -> %s", $time,
               order_of(p), p.final_outcome.kind.name());
      if (!has_sense(order_of(p), 4))
        env.sb.error($sformatf("%s never read at four levels", job.describe()));
      else if (p.final_outcome.kind == O_OUTPUT && last_sense(order_of(p)) == 4)
        env.sb.error($sformatf(
                     "%s decoded its four-level read on the inverted wide table", job.describe()));
    endtask

    // Shadow tables failing their CRC: register read, commit and repair by writes
    task tbl_crc_repair();
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT4);
      env.fw.irq_seen = 0;
      $display("[%0t] tbl_crc_repair: short table", $time);
      short_crc_repair(4, 1);
      $display("[%0t] tbl_crc_repair: wide table", $time);
      wide_crc_repair(5);
      env.wait_done(2_000_000, env.test_name);
      print_orders();
      finish_test(100000);
    endtask

    task run_test(string name);
      env.test_name = name;
      case (name)
        "level3_in_soft3": level3_in_soft3();
        "soft4_buffers": soft4_buffers();
        "soft4_table_commit": soft4_table_commit();
        "soft4_refit": soft4_refit();
        "tbl_crc_repair": tbl_crc_repair();
        "commit_held_refit": commit_held_refit();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
