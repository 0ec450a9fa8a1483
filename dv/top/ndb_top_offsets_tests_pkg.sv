// Top-level per-threshold retry entry tests

package ndb_top_offsets_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;

  localparam int TABLE_KINDS = 3;
  localparam int TABLE_ENTRIES = 16;
  localparam int ENTRY_THRESHOLDS = 4;
  localparam int PLANE_HALF = 18560;

  // State s of the tests' dies moves down by 12 s steps, so boundary b moves
  // by -6 (2b - 1) steps on average
  localparam real DRIFT_SIGMA = 8.0;
  localparam real DRIFT_RETENTION = 84.0;

  // Upper-page entry that follows the boundaries 1, 3, 5 and 7, key 48
  localparam int FOLLOWING[ENTRY_THRESHOLDS] = '{-6, -30, -54, -78};
  localparam int FOLLOWING_ENTRY = 12;

  // Uniform upper-page table, whose entry 12 the following entry replaces
  localparam int UNIFORM_OFFSETS[TABLE_ENTRIES] = '{
      0,
      -8,
      -16,
      -24,
      -32,
      -40,
      -48,
      -52,
      -56,
      -64,
      8,
      -72,
      -44,
      16,
      -80,
      -96
  };

  // Raw error rate at which hard input no longer decodes 95% of codewords, from
  // the soft-gain measurement. Every uniform offset must read the page at twice
  // that rate or more, and the following entry at a tenth of it or less.
  localparam real HARD_LIMIT = 0.0036;
  localparam real UNIFORM_FLOOR = 2.0 * HARD_LIMIT;
  localparam real ENTRY_CEILING = 0.1 * HARD_LIMIT;

  localparam int unsigned TLC_MARGIN = 128;
  localparam int unsigned TLC_CAP = 8;
  localparam int unsigned REPORT_CAP = 4;
  localparam int unsigned REWRITE_CAP = 4;

  // Cycles either side of a table write's PREADY in which a round may take either value
  localparam longint EDGE_SLACK = 3;

  // Offsets of the rewrite test are drawn first from this distance of the drifted boundary
  localparam int REWRITE_SPREAD = 40;

  // One read request as the channel model took it
  class ndb_seen_read;
    ndb_read_req  req;
    ndb_round_log log;
    bit    [31:0] word;
  endclass

  // One value of a retry entry and the cycles in which the table held it
  class ndb_entry_version;
    bit [31:0] value;
    longint    from_cycle;
    longint    to_cycle;  // -1 while current
  endclass

  class ndb_top_offsets_tests extends ndb_top_tests;
    ndb_seen_read reads[$];
    int unsigned reads_taken;
    int unsigned next_round_id;
    ndb_entry_version history[TABLE_KINDS][TABLE_ENTRIES][$];
    bit [31:0] reports[bit [15:0]][$];
    bit serving;
    bit served;
    bit rewriting;
    bit rewrites_done;
    int unsigned rewrites;
    int pool[TABLE_KINDS][ENTRY_THRESHOLDS][$];

    function new(ndb_top_env environment);
      super.new(environment);
      reads_taken = 0;
      next_round_id = 0;
      rewrites = 0;
    endfunction

    static function bit handles(string name);
      case (name)
        "tlc_per_threshold", "retry_rewrite", "offsets_report": return 1;
        default: return 0;
      endcase
    endfunction

    // Entry words

    static function int thresholds_of(int kind);
      return (kind == 0) ? 1 : (kind == 1) ? 2 : 4;
    endfunction

    // What the table keeps of a written word: bytes of absent thresholds read 0
    static function bit [31:0] stored(int kind, bit [31:0] value);
      bit [31:0] kept = 0;
      for (int k = 0; k < thresholds_of(kind); k++) kept[8*k+:8] = value[8*k+:8];
      return kept;
    endfunction

    static function int offset_of(bit [31:0] word, int k);
      return int'($signed(word[8*k+:8]));
    endfunction

    static function int key_of(int kind, bit [31:0] value);
      int key = 0;
      for (int k = 0; k < thresholds_of(kind); k++)
      key += (k % 2 == 0) ? offset_of(value, k) : -offset_of(value, k);
      return key;
    endfunction

    static function bit [31:0] pack(int offsets[ENTRY_THRESHOLDS]);
      bit [31:0] word = 0;
      foreach (offsets[k]) word[8*k+:8] = 8'(offsets[k]);
      return word;
    endfunction

    static function bit [31:0] uniform_word(int kind, int offset);
      bit [31:0] word = 0;
      for (int k = 0; k < thresholds_of(kind); k++) word[8*k+:8] = 8'(offset);
      return word;
    endfunction

    static function string describe_word(bit [31:0] word);
      return $sformatf(
          "%h (%0d %0d %0d %0d)",
          word,
          offset_of(
              word, 0
          ),
          offset_of(
              word, 1
          ),
          offset_of(
              word, 2
          ),
          offset_of(
              word, 3
          )
      );
    endfunction

    // Table mirror of the test, with the cycles of every value

    function void reset_history();
      for (int p = 0; p < TABLE_KINDS; p++) begin
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          ndb_entry_version v = new();
          int magnitude = 4 * ((e + 1) / 2);
          v.value = uniform_word(p, (e % 2) ? -magnitude : magnitude);
          v.from_cycle = 0;
          v.to_cycle = -1;
          history[p][e].delete();
          history[p][e].push_back(v);
        end
      end
    endfunction

    function bit [31:0] entry_now(int kind, int entry);
      return history[kind][entry][$].value;
    endfunction

    task write_entry(int kind, int entry, bit [31:0] value);
      ndb_entry_version v = new();
      longint ready_edge;
      env.fw.write(R_RETRY_TABLE + 16'(64 * kind + 4 * entry), value);
      ready_edge = env.clock.now;
      history[kind][entry][$].to_cycle = ready_edge + EDGE_SLACK;
      v.value = stored(kind, value);
      v.from_cycle = ready_edge - EDGE_SLACK;
      v.to_cycle = -1;
      history[kind][entry].push_back(v);
    endtask

    // Read an entry back and compare it with what was written
    task check_entry(int kind, int entry);
      bit [31:0] value;
      env.fw.read(R_RETRY_TABLE + 16'(64 * kind + 4 * entry), value);
      if (value != entry_now(kind, entry))
        env.sb.error($sformatf(
                     "retry entry %0d of kind %0d reads %h, expected %h",
                     entry,
                     kind,
                     value,
                     entry_now(
                         kind, entry
                     )
                     ));
    endtask

    // Request watch
    // Rounds stay in the channel model from their request until every item is
    // out, so looking at them every cycle sees every request.

    task watch_reads();
      forever begin
        env.wait_cycles(1);
        foreach (env.chan.rounds[r]) begin
          ndb_chan_round round = env.chan.rounds[r];
          if (round.id < next_round_id) continue;
          next_round_id = round.id + 1;
          take_read(round);
        end
      end
    endtask

    function void take_read(ndb_chan_round round);
      ndb_seen_read seen = new();
      int offsets[ENTRY_THRESHOLDS];
      seen.req = round.req;
      seen.log = round.log;
      foreach (offsets[k]) offsets[k] = int'(round.req.offsets[k]);
      seen.word = pack(offsets);
      reads_taken++;
      if (round.req.qlc)
        env.sb.error($sformatf("read of die %0d row %06h sent as QLC", round.req.die, round.req.row
                     ));
      if (seen.word != stored(round.req.page_type, seen.word))
        env.sb.error($sformatf(
                     "read of page type %0d carries offsets %s on thresholds it does not have",
                     round.req.page_type,
                     describe_word(
                         seen.word
                     )
                     ));
      reads.push_back(seen);
    endfunction

    // Every request of the test went through the watch
    function void check_reads_taken();
      if (reads_taken != env.chan.requests_seen)
        env.sb.error(
            $sformatf(
            "the request watch took %0d requests of %0d sent", reads_taken, env.chan.requests_seen
            ));
    endfunction

    function void reads_of(ndb_job job, output ndb_seen_read list[$]);
      list.delete();
      foreach (reads[i])
      if (job.same_page(
              reads[i].req.die, reads[i].req.row, reads[i].req.cw_index, reads[i].req.page_type
          ) && reads[i].req.time_sent >= job.accept_time)
        list.push_back(reads[i]);
    endfunction

    function string describe_reads(const ref ndb_seen_read list[$]);
      string text = "";
      foreach (list[i]) text = {text, $sformatf(" %h/%0d", list[i].word, list[i].req.sense_count)};
      return text;
    endfunction

    // The requests of a job are hard reads at the given words, then soft reads
    function void check_job_reads(ndb_job job, bit [31:0] hard[$], int soft_count,
                                  bit [31:0] soft_word);
      ndb_seen_read list[$];
      reads_of(job, list);
      $display("[%0t] %s: requests%s", $time, job.describe(), describe_reads(list));
      if (list.size() != hard.size() + soft_count) begin
        env.sb.error($sformatf(
                     "%s: %0d requests, expected %0d hard and %0d soft",
                     job.describe(),
                     list.size(),
                     hard.size(),
                     soft_count
                     ));
        return;
      end
      foreach (list[r]) begin
        bit [31:0] want = (r < hard.size()) ? hard[r] : soft_word;
        int sense = (r < hard.size()) ? 1 : 2 + r - hard.size();
        if (list[r].word != want || list[r].req.sense_count != sense)
          env.sb.error($sformatf(
                       "%s: round %0d sent %s sense %0d, expected %s sense %0d",
                       job.describe(),
                       r,
                       describe_word(
                           list[r].word
                       ),
                       list[r].req.sense_count,
                       describe_word(
                           want
                       ),
                       sense
                       ));
      end
    endfunction

    // Error rate and ones count of a hard read of a job's page, on the NAND model
    function void page_figures(ndb_job job, int offsets[ENTRY_THRESHOLDS], output real rate,
                               output int unsigned ones);
      plane_t planes[MAX_PLANES];
      rate = 1.0;
      ones = 0;
      if (!env.flash.read(job.die, job.row, job.cw_index, job.page_type, offsets, 1, planes)) begin
        env.sb.error($sformatf("%s: nothing programmed at its page", job.describe()));
        return;
      end
      rate = real'(env.flash.hard_errors(job.die, job.row, job.cw_index, job.page_type, planes[0]))
          / real'(CW_BITS);
      for (int w = 0; w < COLUMNS; w++) ones += $countones(planes[0][w]);
    endfunction

    static function int unsigned plane_ones_of(const ref plane_t plane);
      int unsigned ones = 0;
      for (int w = 0; w < COLUMNS; w++) ones += $countones(plane[w]);
      return ones;
    endfunction

    // A job on a fresh page of a die, with every check of its payload passing
    function ndb_job page_job(int die, int page);
      ndb_job jobs[$];
      ndb_job job;
      ndb_wordline line;
      env.add_page_jobs(die, 1 << page, jobs);
      job = jobs[0];
      line = env.flash.line(job.die, job.row, job.cw_index);
      job.app_mask = 16'hFFFF;
      job.app_tag = payload_app_tag(line.payload[page]);
      job.rebuild_en = 0;
      return job;
    endfunction

    // Another job on the same page
    function ndb_job same_page_job(ndb_job first);
      return env.make_job(first.die, first.row, first.cw_index, first.page_type, first.lba,
                          first.app_tag, 16'hFFFF);
    endfunction

    // Escalation reports
    // The test reads and frees the reports itself, so that it keeps every word
    // of each one and hands the scoreboard the same words.

    task read_reports();
      bit [31:0] tail_reg;
      int unsigned tail;
      env.fw.read(R_ESC_TAIL, tail_reg);
      tail = tail_reg[4:0];
      if (tail >= 2 * env.num_esc) env.sb.error($sformatf("ESC_TAIL %0d out of range", tail));
      while (env.fw.esc_head != tail && tail < 2 * env.num_esc) begin
        int unsigned entry = env.fw.esc_head % env.num_esc;
        bit [31:0] words[$];
        bit [31:0] shown[REPORT_WORDS];
        for (int w = 0; w < 64; w++) begin
          bit [31:0] value;
          env.fw.read(R_ESC_RING + 16'(256 * entry + 4 * w), value);
          words.push_back(value);
        end
        reports[words[0][15:0]] = words;
        foreach (shown[w]) shown[w] = words[w];
        env.fw.reports_read++;
        env.sb.on_escalation(shown, env.clock.now);
        env.fw.esc_head = (env.fw.esc_head + 1) % (2 * env.num_esc);
        env.fw.write(R_ESC_HEAD, env.fw.esc_head);
      end
    endtask

    task serve();
      served = 0;
      while (serving) begin
        bit [31:0] status;
        for (int c = 0; c < 500 && serving && !env.fw.vif.irq; c++) env.wait_cycles(1);
        env.fw.read(R_IRQ_STATUS, status);
        if (status != 0) begin
          env.fw.irq_seen |= status;
          env.fw.write(R_IRQ_STATUS, status);
        end
        env.fw.drain_completions();
        read_reports();
      end
      served = 1;
    endtask

    task start_serving();
      env.fw.stop_service();
      serving = 1;
      fork
        serve();
      join_none
    endtask

    task stop_serving();
      serving = 0;
      while (!served) env.wait_cycles(1);
      read_reports();
    endtask

    // Completion record of a job in the ring, by its tag
    function bit find_record(ndb_job job, output bit [127:0] rec);
      for (int i = 0; i < env.regs.cpl_size[15:0]; i++) begin
        bit [63:0] addr = ring_base + 64'(16 * i);
        for (int b = 0; b < 16; b++) rec[8*b+:8] = env.axi.read_byte(addr + 64'(b));
        if (env.axi.written(addr) && rec[15:0] == job.host_tag) return 1;
      end
      return 0;
    endfunction

    function bit ended_as(ndb_job job, outcome_e kind);
      ndb_job_pred p = pred(job);
      return p != null && p.final_outcome != null && p.final_outcome.kind == kind;
    endfunction

    // Tests

    // Figures of the upper page on the NAND model: every uniform offset and the
    // following entry, with the ones count of entry 0
    task tlc_figures(ndb_job job);
      real rate;
      real lowest = 1.0;
      int lowest_at = 0;
      int unsigned ones;
      int offsets[ENTRY_THRESHOLDS];
      string line = "";
      for (int u = -128; u <= 127; u++) begin
        foreach (offsets[k]) offsets[k] = u;
        page_figures(job, offsets, rate, ones);
        if (rate < lowest) begin
          lowest = rate;
          lowest_at = u;
        end
        if (u % 16 == 0) line = {line, $sformatf(" %0d:%.4f", u, rate)};
      end
      $display("[%0t] tlc_per_threshold: uniform offsets, raw error rate%s", $time, line);
      $display("[%0t] tlc_per_threshold: lowest uniform rate %.4f at offset %0d, floor %.4f",
               $time, lowest, lowest_at, UNIFORM_FLOOR);
      if (lowest < UNIFORM_FLOOR)
        env.sb.error($sformatf(
                     "uniform offset %0d reads the upper page at %.4f, below the floor %.4f",
                     lowest_at,
                     lowest,
                     UNIFORM_FLOOR
                     ));
      line = "";
      foreach (UNIFORM_OFFSETS[e]) begin
        foreach (offsets[k]) offsets[k] = UNIFORM_OFFSETS[e];
        page_figures(job, offsets, rate, ones);
        line = {line, $sformatf(" %0d:%.4f", UNIFORM_OFFSETS[e], rate)};
      end
      $display("[%0t] tlc_per_threshold: table entries 0 to 15 when uniform%s", $time, line);
      offsets = FOLLOWING;
      page_figures(job, offsets, rate, ones);
      $display(
          "[%0t] tlc_per_threshold: entry %0d at %0d %0d %0d %0d (key %0d) reads at %.6f, ceiling %.6f",
          $time, FOLLOWING_ENTRY, FOLLOWING[0], FOLLOWING[1], FOLLOWING[2], FOLLOWING[3], key_of(
          2, pack(offsets)), rate, ENTRY_CEILING);
      if (rate > ENTRY_CEILING)
        env.sb.error(
            $sformatf(
            "the following entry reads the upper page at %.6f, above %.6f", rate, ENTRY_CEILING));
      foreach (offsets[k]) offsets[k] = UNIFORM_OFFSETS[0];
      page_figures(job, offsets, rate, ones);
      $display("[%0t] tlc_per_threshold: entry 0 reads %0d ones, half %0d, margin %0d", $time,
               ones, PLANE_HALF, TLC_MARGIN);
      if (ones >= PLANE_HALF - TLC_MARGIN)
        env.sb.error($sformatf(
                     "entry 0 reads %0d ones, not below %0d", ones, PLANE_HALF - TLC_MARGIN));
      if (env.sb.error_count != 0) env.finish();
    endtask

    // 1: an upper page under retention that only the following entry decodes
    task tlc_per_threshold();
      int die = 1;
      ndb_job first;
      ndb_job escalating;
      ndb_job with_soft;
      bit [31:0] hard[$];
      bit [127:0] rec;
      ndb_seen_read list[$];
      start(TLC_CAP, 9, 32'h0004_0000, 16, CTRL_HARD);
      fork
        watch_reads();
      join_none
      reset_history();
      env.fw.write(R_RETRY_CTRL, (32'(TLC_MARGIN) << 16) | 32'd9);
      set_profile(die, DRIFT_SIGMA, DRIFT_RETENTION);
      first = page_job(die, 2);
      tlc_figures(first);

      // Write the uniform table with the following entry where table order never reaches it
      foreach (UNIFORM_OFFSETS[e]) begin
        if (e == FOLLOWING_ENTRY) write_entry(2, e, pack(FOLLOWING));
        else write_entry(2, e, uniform_word(2, UNIFORM_OFFSETS[e]));
      end
      for (int e = 0; e < TABLE_ENTRIES; e++) check_entry(2, e);
      $display("[%0t] tlc_per_threshold: kind 2 table written, entry %0d %s", $time,
               FOLLOWING_ENTRY, describe_word(entry_now(2, FOLLOWING_ENTRY)));

      // Too few ones after entry 0 asks for the only entry with a key above 0
      env.submit(first);
      env.wait_done(1000000, env.test_name);
      hard = '{entry_now(2, 0), entry_now(2, FOLLOWING_ENTRY)};
      check_job_reads(first, hard, 0, 0);
      if (!ended_as(first, O_OUTPUT))
        env.sb.error($sformatf("%s did not complete", first.describe()));
      if (!find_record(first, rec))
        env.sb.error($sformatf("%s: no completion record", first.describe()));
      else begin
        $display("[%0t] tlc_per_threshold: completion record %h", $time, rec);
        if (rec[23:16] != 0 || rec[31:24] != 2 || rec[40] != 0 || rec[63:56] != 1)
          env.sb.error($sformatf(
                       "%s: record %h, expected status 0, 2 rounds, a hard decode of sense count 1",
                       first.describe(),
                       rec
                       ));
      end

      // Make the table uniform, so the job reads ten entries in table order and escalates
      write_entry(2, FOLLOWING_ENTRY, uniform_word(2, UNIFORM_OFFSETS[FOLLOWING_ENTRY]));
      check_entry(2, FOLLOWING_ENTRY);
      reads.delete();
      escalating = same_page_job(first);
      $display("[%0t] tlc_per_threshold: entry %0d made uniform, soft reads off", $time,
               FOLLOWING_ENTRY);
      env.submit(escalating);
      env.wait_done(2000000, env.test_name);
      hard.delete();
      for (int e = 0; e < 10; e++) hard.push_back(entry_now(2, e));
      check_job_reads(escalating, hard, 0, 0);
      if (!ended_as(escalating, O_ESCALATE))
        env.sb.error($sformatf("%s did not escalate", escalating.describe()));

      // The same with soft reads on: two soft reads at one of the tried entries
      env.fw.write(R_CTRL, CTRL_SOFT);
      env.fw.check_reg(R_CTRL);
      reads.delete();
      with_soft = same_page_job(first);
      $display("[%0t] tlc_per_threshold: soft reads on", $time);
      env.submit(with_soft);
      env.wait_done(2000000, env.test_name);
      reads_of(with_soft, list);
      if (list.size() == 12) check_job_reads(with_soft, hard, 2, list[10].word);
      else
        env.sb.error($sformatf("%s: %0d requests, expected 12", with_soft.describe(), list.size()));
      if (list.size() == 12) begin
        bit sent = 0;
        foreach (hard[r]) if (hard[r] == list[10].word) sent = 1;
        if (!sent)
          env.sb.error(
              $sformatf(
              "%s: soft reads at %h, which no hard round sent", with_soft.describe(), list[10].word
              ));
      end
      print_orders();
      check_reads_taken();
      finish_test(100000);
    endtask

    // Entries of the hard rounds in order, as the estimator of the specification
    // picks them from a fixed table and the ones counts of the rounds
    function void ladder_entries(int kind, int unsigned margin, int unsigned retries,
                                 int unsigned soft_kept, const ref int unsigned ones[$],
                                 output int entries[$]);
      bit tried[TABLE_ENTRIES];
      int rounds = 1;
      entries = '{0};
      foreach (tried[e]) tried[e] = (e == 0);
      while (entries.size() <= retries && rounds + 1 + soft_kept <= MAX_ROUNDS &&
             entries.size() <= ones.size()) begin
        int unsigned o = ones[entries.size()-1];
        int k = key_of(kind, entry_now(kind, entries[$]));
        int side = (o > PLANE_HALF + margin) ? -1 : (o + margin < PLANE_HALF) ? 1 : 0;
        int next = -1;
        if (side != 0) begin
          for (int e = 1; e < TABLE_ENTRIES && next < 0; e++) begin
            int candidate = key_of(kind, entry_now(kind, e));
            if (!tried[e] && ((side < 0 && candidate < k) || (side > 0 && candidate > k))) next = e;
          end
        end
        for (int e = 1; e < TABLE_ENTRIES && next < 0; e++) if (!tried[e]) next = e;
        if (next < 0) break;
        tried[next] = 1;
        entries.push_back(next);
        rounds++;
      end
    endfunction

    // Does an entry below the given one already hold this word?
    function bit held_before(int kind, int entry, bit [31:0] word);
      for (int e = 0; e < entry; e++) if (entry_now(kind, e) == stored(kind, word)) return 1;
      return 0;
    endfunction

    // 2: twelve rounds of per-threshold entries on a middle page, then the report
    task offsets_report();
      int die = 2;
      int kind = 1;
      ndb_job job;
      int unsigned ones_at_zero;
      int unsigned ones[$];
      int entries[$];
      bit [31:0] hard[$];
      bit [31:0] words[$];
      bit [31:0] want[64];
      bit [31:0] mask[64];
      ndb_seen_read list[$];
      int used_keys[$];
      bit [63:0] first_rec;
      start(REPORT_CAP, 9, 32'h0004_0000, 16, CTRL_SOFT);
      fork
        watch_reads();
      join_none
      reset_history();
      env.fw.write(R_RETRY_CTRL, 32'd9);
      start_serving();
      set_profile(die, DRIFT_SIGMA, 0.0);
      job = page_job(die, kind);
      env.flash.scramble(job.die, job.row, job.cw_index);

      // Every offset stays within 39 steps of its boundary, where no scrambled
      // cell lies, so every round reads the same plane and every hard decode ties
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        int offsets[ENTRY_THRESHOLDS];
        bit [31:0] word;
        do begin
          offsets[0] = env.rng.range(-39, 39);
          offsets[1] = env.rng.range(-39, 39);
          if (e == 5 && used_keys.size() != 0) offsets[1] = offsets[0] - used_keys[1];
          offsets[2] = env.rng.range(-128, 127);
          offsets[3] = env.rng.range(-128, 127);
          word = pack(offsets);
        end while (offsets[1] < -39 || offsets[1] > 39 || (e == 0 && stored(
            kind, word
        ) == 0) || held_before(
            kind, e, word
        ));
        used_keys.push_back(key_of(kind, word));
        write_entry(kind, e, word);
      end
      for (int e = 0; e < TABLE_ENTRIES; e++) check_entry(kind, e);
      begin
        string line = "";
        for (int e = 0; e < TABLE_ENTRIES; e++)
        line = {
          line, $sformatf(" %0d:%h/%0d", e, entry_now(kind, e), key_of(kind, entry_now(kind, e)))
        };
        $display("[%0t] offsets_report: kind 1 entries and keys%s", $time, line);
      end

      // Ones count of the page, the same at every entry
      begin
        real rate;
        int  offsets[ENTRY_THRESHOLDS];
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          int unsigned count;
          for (int k = 0; k < ENTRY_THRESHOLDS; k++) offsets[k] = offset_of(entry_now(kind, e), k);
          page_figures(job, offsets, rate, count);
          if (e == 0) ones_at_zero = count;
          else if (count != ones_at_zero)
            env.sb.error($sformatf("entry %0d reads %0d ones, entry 0 %0d", e, count, ones_at_zero
                         ));
        end
        $display("[%0t] offsets_report: scrambled page reads %0d ones at every entry (half %0d)",
                 $time, ones_at_zero, PLANE_HALF);
      end
      for (int r = 0; r < 10; r++) ones.push_back(ones_at_zero);
      ladder_entries(kind, 0, 9, 2, ones, entries);
      foreach (entries[r]) hard.push_back(entry_now(kind, entries[r]));
      begin
        string line = "";
        foreach (entries[r]) line = {line, $sformatf(" %0d", entries[r])};
        $display("[%0t] offsets_report: expected hard entries%s, then two soft reads at entry 0",
                 $time, line);
      end

      env.submit(job);
      env.wait_done(3000000, env.test_name);
      stop_serving();
      check_job_reads(job, hard, 2, entry_now(kind, 0));
      if (!reports.exists(job.host_tag)) begin
        env.sb.error($sformatf("%s: no escalation report", job.describe()));
        finish_test(100000);
      end
      words = reports[job.host_tag];

      // Build the expected report, leaving out bits that the report layout does not define
      foreach (want[w]) want[w] = 0;
      foreach (mask[w]) mask[w] = '1;
      mask[0][23:22] = 0;
      mask[1][11:9] = 0;
      mask[2][31:24] = 0;
      mask[11][15:4] = 0;
      want[0] = {4'(MAX_ROUNDS), 4'(ESC_LADDER), 2'b00, 6'd0, job.host_tag};
      want[1] = {
        job.stripe_mask,
        job.parity_die,
        3'b000,
        job.rebuild_en,
        job.cw_index,
        job.page_type,
        job.die
      };
      want[2] = {8'h00, job.row};
      want[3] = job.lba[31:0];
      want[4] = job.lba[63:32];
      want[5] = {job.app_mask, job.app_tag};
      want[6] = job.data_addr[31:0];
      want[7] = job.data_addr[63:32];
      want[8] = job.meta_addr[31:0];
      want[9] = job.meta_addr[63:32];
      first_rec = {words[13], words[12]};
      for (int r = 0; r < MAX_ROUNDS; r++) begin
        bit [63:0] record = 0;
        bit [63:0] seen_rec = {words[13+2*r], words[12+2*r]};
        bit soft_round = r >= entries.size();
        record[3:0] = soft_round ? 4'd0 : 4'(entries[r]);
        record[10:8] = soft_round ? 3'(2 + r - entries.size()) : 3'd1;
        record[14:11] = 4'(ST_OK);
        record[30:15] = 16'(ones_at_zero);
        record[36:31] = 6'(REPORT_CAP);
        record[54] = 1;

        // Take the syndrome weight from the decoder. The hard rounds read one plane, so
        // their weights must agree.
        record[48:37] = seen_rec[48:37];
        if (seen_rec[48:37] == 0)
          env.sb.error($sformatf("round %0d of the report has syndrome weight 0", r));
        if (!soft_round && seen_rec[48:37] != first_rec[48:37])
          env.sb.error($sformatf(
                       "round %0d has syndrome weight %0d, round 0 %0d on the same plane",
                       r,
                       seen_rec[48:37],
                       first_rec[48:37]
                       ));
        want[12+2*r] = record[31:0];
        want[13+2*r] = record[63:32];
        want[36+r]   = soft_round ? entry_now(kind, 0) : hard[r];
      end
      for (int w = 0; w < 64; w++) begin
        if (((words[w] ^ want[w]) & mask[w]) != 0)
          env.sb.error(
              $sformatf(
              "%s: report word %0d reads %h, expected %h", job.describe(), w, words[w], want[w]));
      end
      $display("[%0t] offsets_report: report of %0d words checked, offset words%s", $time, 64,
               describe_words(words, 36, 47));
      print_orders();
      check_reads_taken();
      finish_test(100000);
    endtask

    // Boundary that read threshold k of a page kind sits on
    static function int boundary_of(int kind, int k);
      if (kind == 0) return 4;
      if (kind == 1) return (k == 0) ? 2 : 6;
      return 2 * k + 1;
    endfunction

    // Unused offsets of every kind and threshold, those near its drifted
    // boundary first. No offset is used twice on one threshold, so a round
    // that mixed two values of the table would match none of them.
    function void fill_pools();
      for (int p = 0; p < TABLE_KINDS; p++) begin
        for (int k = 0; k < thresholds_of(p); k++) begin
          int center = -6 * (2 * boundary_of(p, k) - 1);
          int near[$];
          int far[$];
          for (int o = -128; o <= 127; o++) begin
            if (o == 0) continue;
            if (o >= center - REWRITE_SPREAD && o <= center + REWRITE_SPREAD) near.push_back(o);
            else far.push_back(o);
          end
          shuffle(near);
          shuffle(far);
          pool[p][k] = {near, far};
        end
      end
    endfunction

    // Shuffle with the test's own generator
    function void shuffle(ref int values[$]);
      for (int i = values.size() - 1; i > 0; i--) begin
        int j = env.rng.range(0, i);
        int held = values[i];
        values[i] = values[j];
        values[j] = held;
      end
    endfunction

    // A fresh entry of a kind, with random bytes on the thresholds it lacks
    function bit draw_word(int kind, output bit [31:0] word);
      word = env.rng.u32();
      for (int k = 0; k < thresholds_of(kind); k++) begin
        if (pool[kind][k].size() == 0) return 0;
        word[8*k+:8] = 8'(pool[kind][k].pop_front());
      end
      return 1;
    endfunction

    // Bursts of back-to-back entry writes until the traffic ends
    task rewrite_bursts();
      rewrites_done = 0;
      while (rewriting) begin
        int gap = env.rng.range(1000, 6000);
        int count = env.rng.range(2, 5);
        for (int c = 0; c < gap && rewriting; c++) env.wait_cycles(1);
        if (!rewriting) break;
        for (int n = 0; n < count; n++) begin
          int kind = env.rng.range(0, TABLE_KINDS - 1);
          int entry = env.rng.range(1, TABLE_ENTRIES - 1);
          bit [31:0] word;
          if (!draw_word(kind, word)) continue;
          write_entry(kind, entry, word);
          rewrites++;
        end
      end
      rewrites_done = 1;
    endtask

    // A version of one entry that matches a word and was in the table at some
    // cycle from earliest to latest
    function bit version_held(int kind, int entry, bit [31:0] word, longint earliest,
                              longint latest, output bit replaced);
      replaced = 0;
      foreach (history[kind][entry][v]) begin
        ndb_entry_version version = history[kind][entry][v];
        if (version.value == word && version.from_cycle <= latest &&
            (version.to_cycle < 0 || version.to_cycle >= earliest)) begin
          replaced = version.to_cycle >= 0 && version.to_cycle < latest;
          return 1;
        end
      end
      return 0;
    endfunction

    // Was any entry of a kind written from earliest to latest?
    function bit kind_written(int kind, longint earliest, longint latest);
      for (int e = 0; e < TABLE_ENTRIES; e++)
      foreach (history[kind][e][v])
      if (history[kind][e][v].from_cycle + EDGE_SLACK >= earliest &&
          history[kind][e][v].from_cycle + EDGE_SLACK <= latest)
        return 1;
      return 0;
    endfunction

    // 3: many jobs in their hard retries while firmware rewrites entries
    task retry_rewrite();
      int dies = (env.num_dies > 4) ? 4 : env.num_dies;
      int positions = (env.num_jobs > 16) ? 12 : 6;
      ndb_job jobs[$];
      int unsigned raced = 0;
      int unsigned old_copies = 0;
      int unsigned mixed = 0;
      int unsigned checked_reports = 0;
      int unsigned checked_records = 0;
      start(REWRITE_CAP, 9, 32'h0004_0000, 64, CTRL_HARD);
      fork
        watch_reads();
      join_none
      reset_history();
      start_serving();
      for (int d = 0; d < dies; d++) set_profile(d, DRIFT_SIGMA, DRIFT_RETENTION);
      env.job_per_mille = 900;

      // Write whole tables of fresh per-threshold entries, keeping entry 0 at 0, which fails here
      fill_pools();
      for (int p = 0; p < TABLE_KINDS; p++) begin
        write_entry(p, 0, 0);
        for (int e = 1; e < TABLE_ENTRIES; e++) begin
          bit [31:0] word;
          void'(draw_word(p, word));
          write_entry(p, e, word);
        end
        for (int e = 0; e < TABLE_ENTRIES; e++) check_entry(p, e);
      end

      // Place jobs on every page kind of a position, on a few drifted dies
      for (int n = 0; n < positions; n++) begin
        ndb_job page[$];
        ndb_wordline line;
        env.add_page_jobs(n % dies, 3'b111, page);
        line = env.flash.line(page[0].die, page[0].row, page[0].cw_index);
        foreach (page[t]) begin
          page[t].app_mask = 16'hFFFF;
          page[t].app_tag = payload_app_tag(line.payload[t]);
          page[t].rebuild_en = 0;
          jobs.push_back(page[t]);
          env.submit(page[t]);
        end
      end
      $display("[%0t] retry_rewrite: %0d jobs on %0d dies, entry writes in bursts", $time,
               jobs.size(), dies);
      rewriting = 1;
      fork
        rewrite_bursts();
      join_none
      env.wait_done(4000000, env.test_name);
      rewriting = 0;
      while (!rewrites_done) env.wait_cycles(1);
      stop_serving();
      $display("[%0t] retry_rewrite: %0d entry writes during the traffic", $time, rewrites);
      for (int p = 0; p < TABLE_KINDS; p++)
        for (int e = 0; e < TABLE_ENTRIES; e++) check_entry(p, e);

      // Check that every request sent one whole value that an entry held since the job's last request
      foreach (jobs[j]) begin
        ndb_seen_read list[$];
        int kind = jobs[j].page_type;
        bit [127:0] rec;
        reads_of(jobs[j], list);
        foreach (list[r]) begin
          longint latest = list[r].req.time_sent;
          longint earliest = (r == 0) ? jobs[j].accept_time : list[r-1].req.time_sent;
          bit found = 0;
          bit replaced = 0;
          for (int e = 0; e < TABLE_ENTRIES && !found; e++)
          found = version_held(kind, e, list[r].word, earliest, latest, replaced);
          if (!found) begin
            mixed++;
            env.sb.error($sformatf(
                         "%s: round %0d sent %s, no whole entry of kind %0d held from cycle %0d to %0d",
                         jobs[j].describe(),
                         r,
                         describe_word(
                             list[r].word
                         ),
                         kind,
                         earliest,
                         latest
                         ));
          end
          if (replaced) old_copies++;
          if (kind_written(kind, earliest, latest)) raced++;
        end

        // Report offset words and entry indexes, or the record's round count
        if (reports.exists(jobs[j].host_tag)) begin
          bit [31:0] words[$] = reports[jobs[j].host_tag];
          int rounds = words[0][31:28];
          checked_reports++;
          if (rounds != list.size())
            env.sb.error(
                $sformatf(
                "%s: report of %0d rounds, %0d requests", jobs[j].describe(), rounds, list.size()));
          for (int r = 0; r < MAX_ROUNDS; r++) begin
            bit [31:0] want = (r < list.size()) ? list[r].word : 0;
            if (words[36+r] != want)
              env.sb.error($sformatf(
                           "%s: offset word of round %0d reads %h, the round sent %h",
                           jobs[j].describe(),
                           r,
                           words[36+r],
                           want
                           ));
            if (r < list.size()) begin
              int entry = words[12+2*r][3:0];
              longint earliest = (r == 0) ? jobs[j].accept_time : list[r-1].req.time_sent;
              bit replaced;
              if (!version_held(
                      kind, entry, list[r].word, earliest, list[r].req.time_sent, replaced
                  ))
                env.sb.error($sformatf(
                             "%s: round %0d names entry %0d, which never held %h in its window",
                             jobs[j].describe(),
                             r,
                             entry,
                             list[r].word
                             ));
            end
          end
        end else if (find_record(jobs[j], rec)) begin
          checked_records++;
          if (rec[31:24] != list.size())
            env.sb.error($sformatf(
                         "%s: record of %0d rounds, %0d requests",
                         jobs[j].describe(),
                         rec[31:24],
                         list.size()
                         ));
        end else begin
          env.sb.error($sformatf("%s: neither a record nor a report", jobs[j].describe()));
        end
      end
      $display(
          "[%0t] retry_rewrite: %0d requests, %0d with a write of their kind since the job's last request, %0d sent a value already replaced, %0d mixed",
          $time, reads.size(), raced, old_copies, mixed);
      $display("[%0t] retry_rewrite: %0d reports and %0d records checked against the requests",
               $time, checked_reports, checked_records);
      if (raced == 0) env.sb.error("no request met a rewrite of its kind");
      print_orders();
      check_reads_taken();
      finish_test(100000);
    endtask

    static function string describe_words(const ref bit [31:0] words[$], input int first,
                                          input int last);
      string text = "";
      for (int w = first; w <= last; w++) text = {text, $sformatf(" %h", words[w])};
      return text;
    endfunction

    task run_test(string name);
      env.test_name = name;
      case (name)
        "tlc_per_threshold": tlc_per_threshold();
        "retry_rewrite": retry_rewrite();
        "offsets_report": offsets_report();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
