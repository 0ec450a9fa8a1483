// Top-level QLC die tests

package ndb_top_qlc_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;

  localparam int QLC_KIND_FIRST = 3;
  localparam int QLC_PAGES = 4;
  localparam int TABLE_ENTRIES = 16;
  localparam int PLANE_HALF = 18560;
  localparam int TOP_PAGE = 3;

  // Report fields of QLC dies
  localparam int unsigned REPORT_CELL_BIT = 9;
  localparam int unsigned REPORT_ALL_WORDS = 64;

  // Four-level soft reads
  localparam bit [31:0] CTRL_DEEP4 = 32'h8;

  // Clean QLC dies
  localparam real QLC_CLEAN_SIGMA = 4.0;

  // Retention of the reset walk
  localparam real RETENTION_SIGMA = 6.0;
  localparam real RETENTION_DRIFT = 44.0;
  localparam int WALK_ENTRY = 9;
  localparam int RESET_WALK[6] = '{0, 1, 3, 5, 7, 9};
  localparam int unsigned RETENTION_CAP = 8;

  // Raw error rate at which hard input no longer decodes 95% of codewords, from
  // the soft-gain measurement. A uniform offset must read a page at twice that
  // rate or more.
  localparam real HARD_LIMIT = 0.0036;
  localparam real UNIFORM_FLOOR = 2.0 * HARD_LIMIT;

  // Soft ladders of sense counts 2, 3 and 4: noise under which every hard
  // read fails and the soft read decodes in several iterations, so that a
  // refitted table changes the iteration count of some codewords
  localparam real SOFT_SIGMA[3] = '{10.0, 10.5, 11.5};
  localparam int unsigned SOFT_CAP = 16;
  localparam int unsigned SOFT_RETRIES = 1;
  localparam int unsigned PAGE_TRIES = 16;
  localparam int unsigned REFIT_TRIES = 10;

  // Undecodable QLC dies
  localparam real DEAD_QLC_SIGMA = 18.0;
  localparam int unsigned ESCALATION_CAP = 4;

  // Phase time limit
  localparam longint PHASE_LIMIT = 3_000_000;

  // Report wait without a round
  localparam longint REPORT_WAIT = 2000;

  // Reason 6 jobs among ordinary jobs: positions of TLC pages, and reason 6
  // jobs sent alone afterwards
  localparam int unsigned MIXED_ROWS = 6;
  localparam int unsigned ALONE_JOBS = 5;

  // Round time-out of the failed round test, short so that a lost response
  // ends its round soon after the hard plane
  localparam bit [31:0] FAILED_ROUND_TIMEOUT = 32'd40000;

  class ndb_top_qlc_tests extends ndb_top_tests;
    ndb_read_req reads[$];
    int unsigned next_round_id;
    int unsigned reads_taken;
    bit [15:0] qlc_dies;
    bit [31:0] reports[bit [15:0]][$];
    bit serving;
    bit served;

    function new(ndb_top_env environment);
      super.new(environment);
      next_round_id = 0;
      reads_taken = 0;
      qlc_dies = 0;
    endfunction

    static function bit handles(string name);
      case (name)
        "qlc_pages", "qlc_retention_hard", "qlc_retention_uniform", "qlc_soft", "qlc_page3_tlc",
        "qlc_escalation", "qlc_page3_counters", "qlc_failed_round":
        return 1;
        default: return 0;
      endcase
    endfunction

    // Page kinds and their entries

    static function int kind_of(bit qlc, int page);
      return qlc ? QLC_KIND_FIRST + page : page;
    endfunction

    static function int thresholds_of(int kind);
      if (kind == 0) return 1;
      if (kind == 1) return 2;
      if (kind == QLC_KIND_FIRST + TOP_PAGE) return 3;
      return 4;
    endfunction

    // Threshold boundaries
    static function int boundary_of(int kind, int k);
      int qlc_boundaries[4][4] = '{
          '{1, 4, 6, 11},
          '{3, 7, 9, 13},
          '{5, 10, 12, 15},
          '{2, 8, 14, 0}
      };
      if (kind == 0) return 4;
      if (kind == 1) return (k == 0) ? 2 : 6;
      if (kind == 2) return 2 * k + 1;
      return qlc_boundaries[kind-QLC_KIND_FIRST][k];
    endfunction

    static function int reset_offset(int entry);
      int magnitude = 4 * ((entry + 1) / 2);
      return (entry % 2) ? -magnitude : magnitude;
    endfunction

    // Reset entries by rule
    static function bit [31:0] reset_word(int kind, int entry);
      bit [31:0] word = 0;
      int r = reset_offset(entry);
      for (int k = 0; k < thresholds_of(kind); k++) begin
        int offset = r;
        if (kind >= QLC_KIND_FIRST)
          offset = int'($floor(2.0 * real'(r) * real'(boundary_of(kind, k)) / 15.0 + 0.5));
        word[8*k+:8] = 8'(offset);
      end
      return word;
    endfunction

    static function bit [31:0] uniform_word(int kind, int offset);
      bit [31:0] word = 0;
      for (int k = 0; k < thresholds_of(kind); k++) word[8*k+:8] = 8'(offset);
      return word;
    endfunction

    static function int offset_of(bit [31:0] word, int k);
      return int'($signed(word[8*k+:8]));
    endfunction

    static function int key_of(int kind, bit [31:0] word);
      int key = 0;
      for (int k = 0; k < thresholds_of(kind); k++)
      key += (k % 2 == 0) ? offset_of(word, k) : -offset_of(word, k);
      return key;
    endfunction

    static function bit [15:0] retry_addr(int kind, int entry);
      return R_RETRY_TABLE + 16'(64 * kind + 4 * entry);
    endfunction

    static function string describe_entries(const ref int entries[$]);
      string text = "";
      foreach (entries[i]) text = {text, $sformatf(" %0d", entries[i])};
      return text;
    endfunction

    // Cell types

    // QLC dies
    task make_qlc(bit [15:0] dies);
      bit [31:0] value;
      qlc_dies |= dies;
      env.fw.write(R_CELL_TYPE, 32'(qlc_dies));
      env.fw.read(R_CELL_TYPE, value);
      if (value != (32'(qlc_dies) & ((32'h1 << env.num_dies) - 1)))
        env.sb.error($sformatf("CELL_TYPE reads %h after writing %h", value, qlc_dies));
      for (int d = 0; d < env.num_dies; d++) if (qlc_dies[d]) env.flash.profile[d].qlc = 1;
      $display("[%0t] %s: CELL_TYPE %h", $time, env.test_name, value);
    endtask

    function void set_qlc_profile(int die, real sigma, real retention);
      set_profile(die, sigma, retention);
      env.flash.profile[die].qlc = qlc_dies[die];
    endfunction

    // Entry writes
    task write_entry(int kind, int entry, bit [31:0] word);
      bit [31:0] value;
      env.fw.write(retry_addr(kind, entry), word);
      env.fw.read(retry_addr(kind, entry), value);
      if (value != word)
        env.sb.error(
            $sformatf(
            "retry entry %0d of kind %0d reads %h after writing %h", entry, kind, value, word));
    endtask

    // Uniform QLC tables
    task write_uniform_tables(int kept_entry);
      for (int kind = QLC_KIND_FIRST; kind < QLC_KIND_FIRST + QLC_PAGES; kind++) begin
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          if (e == kept_entry) write_entry(kind, e, reset_word(kind, e));
          else write_entry(kind, e, uniform_word(kind, reset_offset(e)));
        end
      end
      if (kept_entry >= 0)
        $display(
            "[%0t] %s: QLC tables uniform, reset entry %0d kept", $time, env.test_name, kept_entry
        );
      else $display("[%0t] %s: QLC tables wholly uniform", $time, env.test_name);
    endtask

    // Reset entry read-back
    task check_reset_tables();
      int unsigned wrong = 0;
      for (int kind = QLC_KIND_FIRST; kind < QLC_KIND_FIRST + QLC_PAGES; kind++) begin
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          bit [31:0] value;
          env.fw.read(retry_addr(kind, e), value);
          if (value != reset_word(kind, e)) begin
            wrong++;
            env.sb.error($sformatf(
                         "retry entry %0d of kind %0d reads %h, reset value %h",
                         e,
                         kind,
                         value,
                         reset_word(
                             kind, e
                         )
                         ));
          end
        end
      end
      $display("[%0t] %s: QLC reset entries read back, %0d wrong", $time, env.test_name, wrong);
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
          take_read(round.req);
        end
      end
    endtask

    function void take_read(ndb_read_req req);
      bit [31:0] word = ndb_ref_model::word_of(req.offsets);
      int kind = kind_of(req.qlc, req.page_type);
      bit [31:0] present = (kind == 0) ? 32'h0000_00FF : (kind == 1) ? 32'h0000_FFFF :
          (thresholds_of(
          kind
      ) == 3) ? 32'h00FF_FFFF : 32'hFFFF_FFFF;
      reads_taken++;
      if (req.qlc != qlc_dies[req.die])
        env.sb.error($sformatf(
                     "read of die %0d row %06h sent with rd_req_qlc %0d, CELL_TYPE bit %0d",
                     req.die,
                     req.row,
                     req.qlc,
                     qlc_dies[req.die]
                     ));
      if (!req.qlc && req.page_type == TOP_PAGE)
        env.sb.error($sformatf("read of page type 3 on TLC die %0d row %06h", req.die, req.row));
      if ((word & ~present) != 0)
        env.sb.error($sformatf(
                     "read of page kind %0d sends %08h on thresholds it does not have", kind, word
                     ));
      reads.push_back(req);
    endfunction

    function void reads_of(ndb_job job, output ndb_read_req list[$]);
      list.delete();
      foreach (reads[i])
      if (job.same_page(
              reads[i].die, reads[i].row, reads[i].cw_index, reads[i].page_type
          ) && reads[i].time_sent >= job.accept_time)
        list.push_back(reads[i]);
    endfunction

    function void check_reads_taken();
      if (reads_taken != env.chan.requests_seen)
        env.sb.error(
            $sformatf(
            "the request watch took %0d requests of %0d sent", reads_taken, env.chan.requests_seen
            ));
    endfunction

    // Escalation reports and interrupts
    // The test reads and frees the reports itself, so that it keeps all 64
    // words of each one, and hands the scoreboard the words that it checks.

    task read_reports();
      bit [31:0] tail_reg;
      int unsigned tail;
      env.fw.read(R_ESC_TAIL, tail_reg);
      tail = tail_reg[4:0];
      if (tail >= 2 * env.num_esc) env.sb.error($sformatf("ESC_TAIL %0d out of range", tail));
      while (env.fw.esc_head != tail && tail < 2 * env.num_esc) begin
        int unsigned entry = env.fw.esc_head % env.num_esc;
        bit [31:0] words[$];
        bit [31:0] checked[REPORT_WORDS];
        for (int w = 0; w < REPORT_ALL_WORDS; w++) begin
          bit [31:0] value;
          env.fw.read(R_ESC_RING + 16'(256 * entry + 4 * w), value);
          words.push_back(value);
        end
        reports[words[0][15:0]] = words;
        foreach (checked[w]) checked[w] = words[w];
        env.fw.reports_read++;
        env.sb.on_escalation(checked, env.clock.now);
        env.fw.esc_head = (env.fw.esc_head + 1) % (2 * env.num_esc);
        env.fw.write(R_ESC_HEAD, env.fw.esc_head);
      end
    endtask

    task serve();
      served = 0;
      while (serving) begin
        bit [31:0] status;
        for (int c = 0; c < 400 && serving && !env.fw.vif.irq; c++) env.wait_cycles(1);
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

    // Phase run
    task run_jobs(const ref ndb_job jobs[$], input string what);
      foreach (jobs[i]) env.submit(jobs[i]);
      $display("[%0t] %s: %s, %0d jobs", $time, env.test_name, what, jobs.size());
      env.wait_done(PHASE_LIMIT, env.test_name);
    endtask

    // Completion record by tag
    function bit find_record(ndb_job job, output bit [127:0] rec);
      for (int i = 0; i < env.regs.cpl_size[15:0]; i++) begin
        bit [63:0] addr = ring_base + 64'(16 * i);
        for (int b = 0; b < 16; b++) rec[8*b+:8] = env.axi.read_byte(addr + 64'(b));
        if (env.axi.written(addr) && rec[15:0] == job.host_tag) return 1;
      end
      return 0;
    endfunction

    // Reference model ladders

    // Model ladder of a job
    function ndb_job_pred model_ladder(ndb_job job);
      ndb_job_pred p = new();
      p.job = job;
      p.qlc = env.regs.cell_of(job.die);
      p.deepest = env.regs.deepest_read();
      p.rounds_used = 0;
      env.ref_model.start_job(p);
      forever begin
        ndb_round_log log = new();
        int offsets[THRESHOLDS];
        ndb_outcome o;
        log.req = new();
        ndb_ref_model::fill_request(p, log.req);
        ndb_ref_model::offsets_of(p.next_word, offsets);
        log.status = ST_OK;
        log.planes_done = env.clock.now + 64'd1_000_000_000;
        log.time_settled = log.planes_done;
        void'(env.flash.read(
            job.die, job.row, job.cw_index, job.page_type, offsets, p.next_sense, log.planes
        ));
        p.order.push_back(ndb_ref_model::request_text(p.next_word, p.next_sense));
        p.sent_word[p.rounds_used] = p.next_word;
        p.rounds_used++;
        env.ref_model.settle(p, log, log.time_settled);
        o = p.candidates[0];
        env.ref_model.apply(p, o);
        if (o.kind != O_NEXT) return p;
      end
    endfunction

    // Walk of a ladder
    static function void walk_of(ndb_job_pred p, output int entries[$], output int senses[$],
                                 output int unsigned ones[$]);
      entries.delete();
      senses.delete();
      ones.delete();
      for (int r = 0; r < int'(p.rounds_used); r++) begin
        entries.push_back(int'(p.rec[r][3:0]));
        senses.push_back(int'(p.rec[r][REC_SENSE_LSB+:3]));
        ones.push_back(p.rec[r][REC_ONES_LSB+:16]);
      end
    endfunction

    function string describe_ladder(ndb_job_pred p);
      string text = "";
      int kind = kind_of(qlc_dies[p.job.die], p.job.page_type);
      for (int r = 0; r < int'(p.rounds_used); r++) begin
        int sense = p.rec[r][REC_SENSE_LSB+:3];
        text = {
          text,
          $sformatf(
              " %0d/%0d(key %0d, ones %0d)",
              p.rec[r][3:0],
              sense,
              key_of(
                  kind, p.sent_word[r]
              ),
              p.rec[r][REC_ONES_LSB+:16]
          )
        };
      end
      return {
        text, " -> ", p.final_outcome.kind.name(), p.final_outcome.soft_decode ? " soft" : ""
      };
    endfunction

    function ndb_job_pred show_ladder(ndb_job job);
      ndb_job_pred p = model_ladder(job);
      $display("[%0t] %s: model%s", $time, job.describe(), describe_ladder(p));
      return p;
    endfunction

    // Requests against the model
    function bit reads_match(ndb_job job, ndb_job_pred p);
      ndb_read_req list[$];
      bit same = 1;
      reads_of(job, list);
      if (list.size() != p.rounds_used) begin
        env.sb.error(
            $sformatf(
            "%s: %0d requests, the model sends %0d", job.describe(), list.size(), p.rounds_used));
        return 0;
      end
      foreach (list[r]) begin
        bit [31:0] word = ndb_ref_model::word_of(list[r].offsets);
        int sense = p.rec[r][REC_SENSE_LSB+:3];
        if (word != p.sent_word[r] || list[r].sense_count != sense || list[r].qlc != qlc_dies[job.die])
        begin
          env.sb.error($sformatf(
                       "%s: round %0d sent %08h sense %0d QLC %0d, the model sends %08h sense %0d QLC %0d",
                       job.describe(),
                       r,
                       word,
                       list[r].sense_count,
                       list[r].qlc,
                       p.sent_word[r],
                       sense,
                       qlc_dies[job.die]
                       ));
          same = 0;
        end
      end
      return same;
    endfunction

    // Record against the model
    function bit record_matches(ndb_job job, ndb_job_pred p);
      bit [127:0] rec;
      int last = p.rounds_used - 1;
      int sense = p.rec[last][REC_SENSE_LSB+:3];
      if (!find_record(job, rec)) begin
        env.sb.error($sformatf("%s: no completion record", job.describe()));
        return 0;
      end
      if (rec[23:16] != 0 || rec[31:24] != p.rounds_used || rec[40] != (sense > 1) ||
          rec[63:56] != sense) begin
        env.sb.error($sformatf(
                     "%s: record %h, expected status 0, %0d rounds, sense %0d",
                     job.describe(),
                     rec,
                     p.rounds_used,
                     sense
                     ));
        return 0;
      end
      return 1;
    endfunction

    // Reset walk prefix
    static function bit walk_prefix(const ref int entries[$]);
      if (entries.size() > $size(RESET_WALK)) return 0;
      foreach (entries[i]) if (entries[i] != RESET_WALK[i]) return 0;
      return 1;
    endfunction

    // Direct walk
    static function bit direct_walk(const ref int entries[$]);
      return entries.size() == 2 && entries[0] == 0 && entries[1] == WALK_ENTRY;
    endfunction

    // Cover point report
    function void report_cover(string point, int unsigned hits, int unsigned want);
      $display("[%0t] %s: cover %s: %0d of %0d", $time, env.test_name, point, hits, want);
      if (hits < want) env.sb.error($sformatf("cover %s: %0d of %0d", point, hits, want));
    endfunction

    // Job on the same page
    function ndb_job same_page_job(ndb_job first);
      ndb_job job = env.make_job(
          first.die, first.row, first.cw_index, first.page_type, first.lba, first.app_tag, 16'hFFFF
      );
      job.rebuild_en = 0;
      return job;
    endfunction

    // Raw error rate of a page
    function real page_rate(ndb_job job, int offsets[THRESHOLDS]);
      plane_t planes[MAX_PLANES];
      if (!env.flash.read(job.die, job.row, job.cw_index, job.page_type, offsets, 1, planes)) begin
        env.sb.error($sformatf("%s: nothing programmed at its page", job.describe()));
        return 1.0;
      end
      return real'(env.flash.hard_errors(
          job.die, job.row, job.cw_index, job.page_type, planes[0]
      )) / real'(CW_BITS);
    endfunction

    // Uniform offset screen
    function void uniform_screen(ndb_job job);
      real lowest = 1.0;
      int lowest_at = 0;
      int offsets[THRESHOLDS];
      for (int u = -128; u <= 127; u++) begin
        real rate;
        foreach (offsets[k]) offsets[k] = u;
        rate = page_rate(job, offsets);
        if (rate < lowest) begin
          lowest = rate;
          lowest_at = u;
        end
      end
      $display("[%0t] %s: lowest uniform rate %.4f at offset %0d, floor %.4f", $time,
               job.describe(), lowest, lowest_at, UNIFORM_FLOOR);
      if (lowest < UNIFORM_FLOOR)
        env.sb.error($sformatf(
                     "model: uniform offset %0d reads %s at %.4f, below the floor %.4f",
                     lowest_at,
                     job.describe(),
                     lowest,
                     UNIFORM_FLOOR
                     ));
    endfunction

    // Tests

    // 1: QLC pages at entry 0
    task qlc_pages();
      int dies[2] = '{1, env.num_dies - 1};
      ndb_job jobs[$];
      ndb_job_pred preds[$];
      int unsigned hits = 0;
      start(16, 9, 32'h0004_0000, 16, CTRL_HARD);
      fork
        watch_reads();
      join_none
      start_serving();
      make_qlc((16'h1 << dies[0]) | (16'h1 << dies[1]));
      foreach (dies[i]) begin
        ndb_job page[$];
        set_qlc_profile(dies[i], QLC_CLEAN_SIGMA, 0.0);
        env.add_qlc_page_jobs(dies[i], 4'hF, page);
        foreach (page[t]) begin
          ndb_job_pred p = show_ladder(page[t]);
          if (p.rounds_used != 1 || p.final_outcome.kind != O_OUTPUT)
            env.sb.error($sformatf("model: %s does not decode at entry 0", page[t].describe()));
          jobs.push_back(page[t]);
          preds.push_back(p);
        end
      end
      run_jobs(jobs, "page types 0 to 3 on two QLC dies");
      stop_serving();
      foreach (jobs[i]) begin
        ndb_read_req list[$];
        reads_of(jobs[i], list);
        if (reads_match(
                jobs[i], preds[i]
            ) && record_matches(
                jobs[i], preds[i]
            ) && list[0].qlc && ndb_ref_model::word_of(
                list[0].offsets
            ) == 0)
          hits++;
      end
      report_cover("QLC pages of every kind read once at entry 0 and returned", hits, jobs.size());
      print_orders();
      check_reads_taken();
      finish_test(100000);
    endtask

    // 2: retention on QLC pages
    task qlc_retention_hard();
      int die = 3;
      ndb_job jobs[$];
      ndb_job again[$];
      ndb_job_pred preds[$];
      int unsigned walked = 0;
      int unsigned direct = 0;
      start(RETENTION_CAP, 9, 32'h0004_0000, 16, CTRL_HARD);
      fork
        watch_reads();
      join_none
      start_serving();
      make_qlc(16'h1 << die);
      check_reset_tables();
      set_qlc_profile(die, RETENTION_SIGMA, RETENTION_DRIFT);
      env.add_qlc_page_jobs(die, 4'hF, jobs);
      foreach (jobs[t]) uniform_screen(jobs[t]);

      // Reset table walks
      foreach (jobs[t]) begin
        ndb_job_pred p = show_ladder(jobs[t]);
        int entries[$];
        int senses[$];
        int unsigned ones[$];
        walk_of(p, entries, senses, ones);
        if (entries.size() < 2 || p.final_outcome.kind != O_OUTPUT)
          env.sb.error($sformatf(
                       "model: %s walks entries%s to %s, expected hard retries to output",
                       jobs[t].describe(),
                       describe_entries(
                           entries
                       ),
                       p.final_outcome.kind.name()
                       ));
        preds.push_back(p);
      end
      run_jobs(jobs, "reset retry table");
      foreach (jobs[t]) begin
        int entries[$];
        int senses[$];
        int unsigned ones[$];
        bit ruled = 1;
        walk_of(preds[t], entries, senses, ones);
        for (int r = 1; r < entries.size(); r++) begin
          int kind = kind_of(1, t);
          int step = key_of(kind, preds[t].sent_word[r]) - key_of(kind, preds[t].sent_word[r-1]);
          bit too_few = ones[r-1] < PLANE_HALF;
          if ((too_few && step <= 0) || (!too_few && step >= 0)) ruled = 0;
        end
        $display("[%0t] qlc_retention_hard: page type %0d walk%s", $time, t, describe_entries(
                 entries));
        if (reads_match(
                jobs[t], preds[t]
            ) && record_matches(
                jobs[t], preds[t]
            ) && entries.size() > 1 && ruled)
          walked++;
      end
      report_cover("QLC pages recovered by hard retries on the ones-count rule", walked,
                   jobs.size());

      // The ones count of a round near half the cells can turn a walk back,
      // so the reset walk is counted rather than required
      begin
        int unsigned along = 0;
        int unsigned full = 0;
        foreach (preds[t]) begin
          int entries[$];
          int senses[$];
          int unsigned ones[$];
          walk_of(preds[t], entries, senses, ones);
          if (walk_prefix(entries)) along++;
          if (walk_prefix(entries) && entries.size() == $size(RESET_WALK)) full++;
        end
        $display(
            "[%0t] qlc_retention_hard: %0d of %0d walks follow 0 1 3 5 7 9, %0d of them to entry 9",
            $time, along, preds.size(), full);
      end

      // Uniform table with reset entry 9, the only entry whose key is not 0 on
      // the four-threshold pages
      write_uniform_tables(WALK_ENTRY);
      preds.delete();
      foreach (jobs[t]) begin
        ndb_job job = same_page_job(jobs[t]);
        ndb_job_pred p = show_ladder(job);
        int entries[$];
        int senses[$];
        int unsigned ones[$];
        walk_of(p, entries, senses, ones);
        if (t != TOP_PAGE && (!direct_walk(entries) || p.final_outcome.kind != O_OUTPUT))
          env.sb.error($sformatf(
                       "model: %s walks entries%s to %s, expected entries 0 9 to output",
                       job.describe(),
                       describe_entries(
                           entries
                       ),
                       p.final_outcome.kind.name()
                       ));
        again.push_back(job);
        preds.push_back(p);
      end
      run_jobs(again, "uniform QLC tables with reset entry 9");
      stop_serving();
      foreach (again[t]) begin
        int entries[$];
        int senses[$];
        int unsigned ones[$];
        bit matched;
        walk_of(preds[t], entries, senses, ones);
        $display("[%0t] qlc_retention_hard: page type %0d walk%s", $time, t, describe_entries(
                 entries));
        matched = reads_match(again[t], preds[t]);
        if (preds[t].final_outcome.kind == O_OUTPUT) matched &= record_matches(again[t], preds[t]);
        if (t != TOP_PAGE && matched && direct_walk(entries)) direct++;
      end
      report_cover("four-threshold QLC pages that reached entry 9 straight from entry 0", direct,
                   QLC_PAGES - 1);
      print_orders();
      check_reads_taken();
      finish_test(100000);
    endtask

    // 3: wholly uniform tables
    task qlc_retention_uniform();
      int die = 4 % env.num_dies;
      ndb_job jobs[$];
      ndb_job again[$];
      ndb_job_pred preds[$];
      int unsigned went_soft = 0;
      int unsigned escalated = 0;
      start(RETENTION_CAP, 9, 32'h0004_0000, 16, CTRL_SOFT);
      fork
        watch_reads();
      join_none
      start_serving();
      make_qlc(16'h1 << die);
      set_qlc_profile(die, RETENTION_SIGMA, RETENTION_DRIFT);
      write_uniform_tables(-1);
      env.add_qlc_page_jobs(die, 4'hF, jobs);
      foreach (jobs[t]) preds.push_back(show_ladder(jobs[t]));
      run_jobs(jobs, "soft reads on");
      foreach (jobs[t]) begin
        int entries[$];
        int senses[$];
        int unsigned ones[$];
        int hard = 0;
        bit hard_passed = 0;
        walk_of(preds[t], entries, senses, ones);
        foreach (senses[r]) begin
          if (senses[r] == 1) hard++;
          if (senses[r] == 1 && preds[t].rec[r][REC_CONVERGED] &&
              preds[t].rec[r][REC_CHECK_LSB+:3] == CHK_PASS)
            hard_passed = 1;
        end
        if (hard_passed)
          env.sb.error($sformatf("model: a uniform entry decodes %s", jobs[t].describe()));
        if (reads_match(
                jobs[t], preds[t]
            ) && !hard_passed && hard == 10 && senses.size() > hard && senses[hard] == 2)
          went_soft++;
      end
      report_cover("QLC pages that failed ten hard decodes and went on to soft reads", went_soft,
                   jobs.size());

      // Soft reads and rebuild off: the ladder ends after the hard step
      env.fw.write(R_CTRL, CTRL_HARD);
      env.fw.check_reg(R_CTRL);
      preds.delete();
      foreach (jobs[t]) begin
        ndb_job job = same_page_job(jobs[t]);
        preds.push_back(show_ladder(job));
        again.push_back(job);
      end
      run_jobs(again, "soft reads and rebuild off");
      stop_serving();
      foreach (again[t]) begin
        bit [31:0] words[$];
        if (!reports.exists(again[t].host_tag)) begin
          env.sb.error($sformatf("%s: no escalation report", again[t].describe()));
          continue;
        end
        words = reports[again[t].host_tag];
        $display("[%0t] qlc_retention_uniform: page type %0d report word 0 %h word 1 %h", $time, t,
                 words[0], words[1]);
        if (reads_match(
                again[t], preds[t]
            ) && preds[t].final_outcome.kind == O_ESCALATE && words[0][27:24] == ESC_LADDER &&
                words[0][31:28] == 10 && words[1][REPORT_CELL_BIT])
          escalated++;
        else
          env.sb.error($sformatf(
                       "%s: report word 0 %h word 1 %h, expected reason 1, 10 rounds, QLC",
                       again[t].describe(),
                       words[0],
                       words[1]
                       ));
      end
      report_cover("QLC pages escalated with reason 1 after ten hard rounds", escalated,
                   again.size());
      print_orders();
      check_reads_taken();
      finish_test(100000);
    endtask

    // Give the QLC tables of some sense counts of a die's page the hard
    // table, so that those reads carry no soft information
    task blunt_tables(int die, int page, int deepest_blunt);
      for (int sense = 2; sense <= deepest_blunt; sense++) begin
        int unsigned table_id = env.regs.qlc_table_index(die, page, sense);
        for (int half = 0; half < 2; half++) begin
          bit [31:0] value = 0;
          for (int k = 0; k < 4; k++)
          value[8*k+:5] = 5'(ndb_reg_mirror::default_llr(1, 4 * half + k));
          env.fw.write(env.regs.table_addr(table_id, 4 * half), value);
        end
        env.fw.write(R_LLR_COMMIT, env.regs.commit_value(table_id));
      end
    endtask

    // Soft page search
    task soft_page(int die, int page, int sense, output ndb_job job, output ndb_job_pred p);
      for (int attempt = 0; attempt < PAGE_TRIES; attempt++) begin
        ndb_job jobs[$];
        env.add_qlc_page_jobs(die, 1 << page, jobs);
        job = jobs[0];
        p   = show_ladder(job);
        if (p.final_outcome.kind == O_OUTPUT && p.final_outcome.soft_decode &&
            p.final_outcome.sense == sense && !p.final_outcome.refit_skip)
          return;
      end
      env.sb.error($sformatf(
                   "model: no page of type %0d on die %0d decodes at sense %0d in %0d tries",
                   page,
                   die,
                   sense,
                   PAGE_TRIES
                   ));
      env.finish();
    endtask

    // Decode with another table
    function ndb_outcome decode_with(ndb_job job, int unsigned table_id, int entries[WIDE_ENTRIES]);
      int kept[WIDE_ENTRIES] = env.regs.llr_active[table_id];
      ndb_job_pred p;
      env.regs.llr_active[table_id] = entries;
      p = model_ladder(job);
      env.regs.llr_active[table_id] = kept;
      return p.final_outcome;
    endfunction

    // The next codeword of a die and page after a refit: the first job's page
    // again or a fresh one, whose decode with the refitted table differs from
    // its decode with the table before
    task refitted_page(ndb_job first, int sense, int unsigned table_id, int old_table[WIDE_ENTRIES],
                       output ndb_job job, output ndb_job_pred p);
      for (int attempt = 0; attempt < REFIT_TRIES; attempt++) begin
        ndb_outcome old;
        if (attempt == 0) begin
          job = same_page_job(first);
          p   = show_ladder(job);
        end else begin
          soft_page(first.die, first.page_type, sense, job, p);
        end
        old = decode_with(job, table_id, old_table);
        $display("[%0t] %s: with the table before the refit -> %s, %0d iterations, now %0d", $time,
                 job.describe(), old.kind.name(), old.iterations, p.final_outcome.iterations);
        if (p.final_outcome.kind == O_OUTPUT && p.final_outcome.soft_decode &&
            p.final_outcome.sense == sense && (old.kind != p.final_outcome.kind ||
            old.iterations != p.final_outcome.iterations || old.soft_decode != p.final_outcome.soft_decode))
          return;
      end
      env.sb.error($sformatf(
                   "model: no page on die %0d tells the refitted table from the old one", first.die
                   ));
      env.finish();
    endtask

    // One soft sense count
    task soft_and_refit(int die, int page, int sense, ref int unsigned decoded,
                        ref int unsigned refitted);
      ndb_job first;
      ndb_job next;
      ndb_job_pred p;
      ndb_job_pred q;
      ndb_job list[$];
      int unsigned table_id;
      int old_table[WIDE_ENTRIES];
      bit changed = 0;
      soft_page(die, page, sense, first, p);
      table_id = p.final_outcome.refit_table;
      old_table = env.regs.llr_active[table_id];
      list = '{first};
      run_jobs(list, $sformatf("sense %0d on die %0d page type %0d", sense, die, page));
      if (reads_match(first, p) && record_matches(first, p)) decoded++;
      foreach (old_table[b]) if (env.regs.llr_active[table_id][b] != old_table[b]) changed = 1;
      if (changed) $display("[%0t] %s: table %0d refitted", $time, env.test_name, table_id);
      else begin
        env.sb.error($sformatf("the refit of table %0d left it as it was", table_id));
        return;
      end
      refitted_page(first, sense, table_id, old_table, next, q);
      list = '{next};
      run_jobs(list, "next codeword on the refitted table");
      if (reads_match(next, q) && record_matches(next, q)) refitted++;
    endtask

    // 4: QLC soft reads and refits
    task qlc_soft();
      int dies[3] = '{5 % env.num_dies, 6 % env.num_dies, 7 % env.num_dies};
      int unsigned decoded = 0;
      int unsigned refitted = 0;
      int unsigned refits_before;
      start(SOFT_CAP, SOFT_RETRIES, 32'h0004_0000, 16, CTRL_SOFT);
      fork
        watch_reads();
      join_none
      start_serving();
      make_qlc((16'h1 << dies[0]) | (16'h1 << dies[1]) | (16'h1 << dies[2]));
      foreach (dies[i]) set_qlc_profile(dies[i], SOFT_SIGMA[i], 0.0);
      blunt_tables(dies[1], 1, 2);
      blunt_tables(dies[2], TOP_PAGE, 3);
      refits_before = env.sb.refits_applied;

      soft_and_refit(dies[0], 0, 2, decoded, refitted);
      soft_and_refit(dies[1], 1, 3, decoded, refitted);
      env.fw.write(R_CTRL, CTRL_SOFT | CTRL_DEEP4);
      env.fw.check_reg(R_CTRL);
      soft_and_refit(dies[2], TOP_PAGE, 4, decoded, refitted);
      stop_serving();
      $display("[%0t] qlc_soft: %0d refits applied", $time, env.sb.refits_applied - refits_before);
      report_cover("QLC soft decodes at sense counts 2, 3 and 4", decoded, 3);
      report_cover("QLC codewords mapped with the table their die and page kind refitted", refitted,
                   3);
      print_orders();
      check_reads_taken();
      finish_test(100000);
    endtask

    // 5: page type 3 on both cell types
    task qlc_page3_tlc();
      int tlc_die = 2;
      int qlc_die = 5 % env.num_dies;
      ndb_job tlc_job;
      ndb_job qlc_jobs[$];
      ndb_job_pred p;
      ndb_read_req seen[$];
      bit [31:0] escalated;
      bit [31:0] status;
      int unsigned hits = 0;
      start(16, 9, 32'h0004_0000, 16, CTRL_SOFT);
      fork
        watch_reads();
      join_none
      make_qlc(16'h1 << qlc_die);
      set_profile(tlc_die, CLEAN_SIGMA, 0.0);
      set_qlc_profile(qlc_die, QLC_CLEAN_SIGMA, 0.0);

      // Page type 3 on TLC
      begin
        ndb_job page[$];
        env.add_page_jobs(tlc_die, 3'b001, page);
        tlc_job = env.make_job(tlc_die, page[0].row, page[0].cw_index, TOP_PAGE, page[0].lba,
                               page[0].app_tag, 16'hFFFF);
        tlc_job.rebuild_en = 1;
        tlc_job.stripe_mask = 16'hFFFF;
      end

      // Firmware leaves the ring and the interrupt alone until the report is
      // written, so that the test sees what the report raised
      env.fw.stop_service();
      env.fw.write(R_IRQ_STATUS, 32'hFF);
      env.submit(tlc_job);
      $display("[%0t] qlc_page3_tlc: %s on TLC die %0d", $time, tlc_job.describe(), tlc_die);
      begin
        bit [31:0] tail;
        longint since = env.clock.now;
        do begin
          env.wait_cycles(50);
          env.fw.read(R_ESC_TAIL, tail);
        end while (tail[4:0] == 0 && env.clock.now - since < REPORT_WAIT);
        if (tail[4:0] != 1)
          env.sb.error(
              $sformatf(
              "ESC_TAIL %0d %0d cycles after the job, expected 1", tail[4:0], env.clock.now - since
              ));
        else
          $display(
              "[%0t] qlc_page3_tlc: report written within %0d cycles", $time, env.clock.now - since
          );
      end
      env.fw.read(R_IRQ_STATUS, status);
      env.fw.read(R_COUNTERS + 16'(4 * CNT_ESCALATED), escalated);
      $display("[%0t] qlc_page3_tlc: IRQ_STATUS %h, JOBS_ESCALATED %0d, irq %0d", $time, status,
               escalated, env.fw.vif.irq);
      if (!status[IRQ_ESC]) env.sb.error("IRQ_STATUS.ESC not set by the report");
      if (!env.fw.vif.irq) env.sb.error("irq low with IRQ_STATUS.ESC set and enabled");
      if (escalated != 1)
        env.sb.error($sformatf("JOBS_ESCALATED reads %0d, expected 1", escalated));
      env.fw.irq_seen |= status;
      env.fw.write(R_IRQ_STATUS, status);
      start_serving();
      env.wait_done(PHASE_LIMIT, env.test_name);
      reads_of(tlc_job, seen);
      if (seen.size() != 0)
        env.sb.error($sformatf(
                     "%s: %0d read requests, expected none", tlc_job.describe(), seen.size()));
      if (!reports.exists(tlc_job.host_tag)) begin
        env.sb.error($sformatf("%s: no escalation report", tlc_job.describe()));
      end else begin
        bit [31:0] words[$] = reports[tlc_job.host_tag];
        bit clean = 1;
        for (int w = 12; w < REPORT_ALL_WORDS; w++) if (words[w] != 0) clean = 0;
        $display("[%0t] qlc_page3_tlc: report words 0 to 2 %h %h %h", $time, words[0], words[1],
                 words[2]);
        if (words[0][27:24] != ESC_PAGE_TYPE || words[0][31:28] != 0 ||
            words[1][REPORT_CELL_BIT] || words[1][5:4] != TOP_PAGE || !clean)
          env.sb.error($sformatf(
                       "%s: report word 0 %h word 1 %h, expected reason 6, no round, TLC, page type 3, records and offsets 0",
                       tlc_job.describe(),
                       words[0],
                       words[1]
                       ));
        else if (seen.size() == 0 && status[IRQ_ESC] && escalated == 1) hits++;
      end
      report_cover("page type 3 on a TLC die escalated with reason 6 and no read", hits, 1);

      // Page type 3 on QLC
      hits = 0;
      env.add_qlc_page_jobs(qlc_die, 4'b1000, qlc_jobs);
      p = show_ladder(qlc_jobs[0]);
      run_jobs(qlc_jobs, "page type 3 on a QLC die");
      stop_serving();
      if (reads_match(qlc_jobs[0], p) && record_matches(qlc_jobs[0], p)) hits++;
      report_cover("page type 3 on a QLC die read and returned", hits, 1);
      print_orders();
      check_reads_taken();
      finish_test(100000);
    endtask

    // 6: twelve-round QLC report
    task qlc_escalation();
      int die = 6 % env.num_dies;
      int page = 2;
      int kind = kind_of(1, page);
      ndb_job jobs[$];
      ndb_job_pred p;
      bit [31:0] words[$];
      int entries[$];
      int senses[$];
      int unsigned ones[$];
      ndb_read_req list[$];
      bit good = 1;
      start(ESCALATION_CAP, 9, 32'h0004_0000, 16, CTRL_SOFT);
      fork
        watch_reads();
      join_none
      start_serving();
      make_qlc(16'h1 << die);
      set_qlc_profile(die, DEAD_QLC_SIGMA, 0.0);
      env.add_qlc_page_jobs(die, 1 << page, jobs);
      p = show_ladder(jobs[0]);
      if (p.rounds_used != MAX_ROUNDS || p.final_outcome.kind != O_ESCALATE)
        env.sb.error($sformatf(
                     "model: %s ends after %0d rounds as %s, expected 12 and escalation",
                     jobs[0].describe(),
                     p.rounds_used,
                     p.final_outcome.kind.name()
                     ));
      run_jobs(jobs, "twelve rounds on a QLC upper page");
      stop_serving();
      good &= reads_match(jobs[0], p);
      if (!reports.exists(jobs[0].host_tag)) begin
        env.sb.error($sformatf("%s: no escalation report", jobs[0].describe()));
        finish_test(100000);
      end
      words = reports[jobs[0].host_tag];
      walk_of(p, entries, senses, ones);
      reads_of(jobs[0], list);
      $display("[%0t] qlc_escalation: report words 0 and 1 %h %h, entries%s", $time, words[0],
               words[1], describe_entries(entries));
      if (words[0][27:24] != ESC_LADDER || words[0][31:28] != MAX_ROUNDS ||
          !words[1][REPORT_CELL_BIT] || words[1][5:4] != page) begin
        env.sb.error($sformatf(
                     "%s: report word 0 %h word 1 %h, expected reason 1, 12 rounds, QLC, page type %0d",
                     jobs[0].describe(),
                     words[0],
                     words[1],
                     page
                     ));
        good = 0;
      end

      // Records and offset words
      for (int r = 0; r < MAX_ROUNDS; r++) begin
        bit [63:0] record = {words[13+2*r], words[12+2*r]};
        bit [31:0] sent = (r < list.size()) ? ndb_ref_model::word_of(list[r].offsets) : 32'h0;
        bit [31:0] table_word = (senses[r] == 1) ? env.regs.retry_table[kind][entries[r]] : sent;
        if (((record ^ p.rec[r]) & p.rec_mask[r]) != 0 || record[3:0] != entries[r] ||
            words[REPORT_OFFSETS+r] != p.sent_word[r] || words[REPORT_OFFSETS+r] != sent ||
            sent != table_word || r >= list.size()) begin
          env.sb.error($sformatf(
                       "%s: round %0d record %h offset word %h, model %h entry %0d offsets %h, request %h",
                       jobs[0].describe(),
                       r,
                       record,
                       words[REPORT_OFFSETS+r],
                       p.rec[r],
                       entries[r],
                       p.sent_word[r],
                       sent
                       ));
          good = 0;
        end
      end
      for (int w = REPORT_WORDS; w < REPORT_ALL_WORDS; w++)
        if (words[w] != 0) begin
          env.sb.error($sformatf("report word %0d reads %h, expected 0", w, words[w]));
          good = 0;
        end
      $display("[%0t] qlc_escalation: offset words%s", $time, describe_words(words));
      report_cover("QLC report of 12 rounds with its records, offset words and cell type", good, 1);
      print_orders();
      check_reads_taken();
      finish_test(100000);
    endtask

    static function string describe_words(const ref bit [31:0] words[$]);
      string text = "";
      for (int w = REPORT_OFFSETS; w < REPORT_WORDS; w++) text = {text, $sformatf(" %h", words[w])};
      return text;
    endfunction

    // 7: counters after reason 6 jobs
    task qlc_page3_counters();
      int qlc_die = 5 % env.num_dies;
      ndb_job mixed[$];
      ndb_job alone[$];
      longint counts_before[CNT_COUNT];
      longint counts_after[CNT_COUNT];
      longint decodes[2];
      longint iterations[2];
      longint per_core[2];
      int unsigned reason6 = 0;
      int unsigned sent = 0;
      int unsigned hits = 0;
      start(16, 9, 32'h0004_0000, 16, CTRL_SOFT);
      make_qlc(16'h1 << qlc_die);
      for (int d = 0; d < env.num_dies; d++) begin
        if (d == qlc_die) set_qlc_profile(d, QLC_CLEAN_SIGMA, 0.0);
        else set_profile(d, (d % 2) ? NOISY_SIGMA : CLEAN_SIGMA, 0.0);
      end

      // Interleave ordinary TLC and QLC jobs with reason 6 jobs
      for (int n = 0; n < int'(MIXED_ROWS); n++) begin
        ndb_job page[$];
        int die = n % env.num_dies;
        if (die == qlc_die) die = (die + 1) % env.num_dies;
        env.add_page_jobs(die, 3'b111, page);
        foreach (page[i]) mixed.push_back(page[i]);
        mixed.push_back(env.make_job(die, page[0].row, page[0].cw_index, TOP_PAGE, page[0].lba,
                                     page[0].app_tag, 16'hFFFF));
        reason6++;
        if (n % 2 == 0) begin
          env.add_qlc_page_jobs(qlc_die, 4'b1001, page);
          foreach (page[i]) mixed.push_back(page[i]);
        end
      end
      // Send them in groups that fit the job slots, because the scoreboard
      // counts an escalated job as live until firmware reads its report
      while (mixed.size() != 0) begin
        ndb_job group[$];
        while (mixed.size() != 0 && group.size() < env.num_jobs) group.push_back(mixed.pop_front());
        sent += group.size();
        run_jobs(group, "ordinary jobs with reason 6 jobs among them");
      end
      $display("[%0t] qlc_page3_counters: %0d reason 6 jobs among %0d", $time, reason6, sent);
      env.check_counters();

      // Reason 6 jobs alone move only the accepted and escalated counters
      env.fw.read_counters(counts_before, decodes[0], iterations[0], per_core);
      for (int n = 0; n < int'(ALONE_JOBS); n++) begin
        ndb_job page[$];
        int die = (qlc_die + 1 + n) % env.num_dies;
        if (die == qlc_die) die = (die + 1) % env.num_dies;
        env.add_page_jobs(die, 3'b001, page);
        alone.push_back(env.make_job(die, page[0].row, page[0].cw_index, TOP_PAGE, page[0].lba,
                                     page[0].app_tag, 16'hFFFF));
      end
      run_jobs(alone, "reason 6 jobs alone");
      env.fw.read_counters(counts_after, decodes[1], iterations[1], per_core);
      begin
        int unsigned wrong = 0;
        for (int k = 0; k < CNT_COUNT; k++) begin
          counter_e counter = counter_e'(k);
          longint want = (k == CNT_ACCEPTED || k == CNT_ESCALATED) ? ALONE_JOBS : 0;
          $display("[%0t] qlc_page3_counters: %s %0d to %0d", $time, counter.name(),
                   counts_before[k], counts_after[k]);
          if (counts_after[k] - counts_before[k] != want) begin
            wrong++;
            env.sb.error($sformatf(
                         "counter %s moved by %0d over %0d reason 6 jobs, expected %0d",
                         counter.name(),
                         counts_after[k] - counts_before[k],
                         ALONE_JOBS,
                         want
                         ));
          end
        end
        if (decodes[1] != decodes[0] || iterations[1] != iterations[0]) begin
          wrong++;
          env.sb.error($sformatf(
                       "decodes %0d to %0d and iterations %0d to %0d over reason 6 jobs alone",
                       decodes[0],
                       decodes[1],
                       iterations[0],
                       iterations[1]
                       ));
        end
        if (wrong == 0) hits++;
      end
      report_cover("reason 6 jobs moving only JOBS_ACCEPTED and JOBS_ESCALATED", hits, 1);
      finish_test(100000);
    endtask

    // 8: a failed round whose hard plane arrived intact
    ndb_chan_round kept_rounds[$];

    task keep_rounds();
      int unsigned next_id = 0;
      forever begin
        env.wait_cycles(1);
        foreach (env.chan.rounds[r]) begin
          if (env.chan.rounds[r].id < next_id) continue;
          next_id = env.chan.rounds[r].id + 1;
          kept_rounds.push_back(env.chan.rounds[r]);
        end
      end
    endtask

    function void rounds_of(ndb_job job, output ndb_chan_round list[$]);
      list.delete();
      foreach (kept_rounds[i]) begin
        ndb_read_req req = kept_rounds[i].req;
        if (job.same_page(req.die, req.row, req.cw_index, req.page_type) &&
            req.time_sent >= job.accept_time)
          list.push_back(kept_rounds[i]);
      end
    endfunction

    // Entry that the ones-count rule picks after a hard plane
    function int rule_entry(int kind, const ref bit tried[TABLE_ENTRIES], input int unsigned ones,
                            input int key, input int unsigned margin);
      int first = -1;
      for (int e = 1; e < TABLE_ENTRIES; e++) begin
        int entry_key = key_of(kind, reset_word(kind, e));
        if (tried[e]) continue;
        if (first < 0) first = e;
        if (ones > PLANE_HALF + margin && entry_key < key) return e;
        if (ones + margin < PLANE_HALF && entry_key > key) return e;
      end
      return first;
    endfunction

    task qlc_failed_round();
      int die = 3;
      ndb_job jobs[$];
      bit [31:0] retry_ctrl;
      int unsigned placed = 0;
      int unsigned ruled = 0;
      start(RETENTION_CAP, 9, FAILED_ROUND_TIMEOUT, 16, CTRL_HARD);
      fork
        watch_reads();
        keep_rounds();
      join_none
      make_qlc(16'h1 << die);
      check_reset_tables();
      set_qlc_profile(die, RETENTION_SIGMA, RETENTION_DRIFT);
      env.fw.read(R_RETRY_CTRL, retry_ctrl);

      // Lose the response of every job's first round, after its hard plane
      env.add_qlc_page_jobs(die, 4'hF, jobs);
      foreach (jobs[t]) begin
        env.chan.add_fault(F_DROP_RSP, 4'(die), jobs[t].row, 2'(jobs[t].cw_index),
                           2'(jobs[t].page_type));
        void'(show_ladder(jobs[t]));
      end
      run_jobs(jobs, "first rounds losing their responses");

      // Check the retry and the choice after it against the rule
      foreach (jobs[t]) begin
        ndb_chan_round list[$];
        int kind = kind_of(1, jobs[t].page_type);
        bit tried[TABLE_ENTRIES];
        int unsigned ones[2];
        int key;
        int want;
        int seen;
        rounds_of(jobs[t], list);
        if (list.size() < 3) begin
          env.sb.error($sformatf("%s: %0d rounds, expected a failed round, its retry and a choice",
                                 jobs[t].describe(), list.size()));
          continue;
        end
        $display("[%0t] qlc_failed_round: %s round 0 %s status %0d hard plane at %0d",
                 $time, jobs[t].describe(), list[0].log.fault, list[0].log.status,
                 list[0].log.hard_done);
        if (list[0].log.status != ST_TIMEOUT || list[0].log.hard_done < 0) begin
          env.sb.error($sformatf(
                       "%s: first round ended with status %0d, hard plane at %0d, expected a time-out after an intact hard plane",
                       jobs[t].describe(), list[0].log.status, list[0].log.hard_done));
          continue;
        end
        placed++;
        if (list[1].log.status != ST_OK ||
            ndb_ref_model::word_of(list[1].req.offsets) != ndb_ref_model::word_of(list[0].req.offsets)) begin
          env.sb.error($sformatf("%s: second round status %0d offsets %08h, expected the same offsets %08h",
                                 jobs[t].describe(), list[1].log.status,
                                 ndb_ref_model::word_of(list[1].req.offsets),
                                 ndb_ref_model::word_of(list[0].req.offsets)));
          continue;
        end
        ones[0] = plane_ones(list[0].log.planes[0]);
        ones[1] = plane_ones(list[1].log.planes[0]);
        key = key_of(kind, ndb_ref_model::word_of(list[1].req.offsets));
        foreach (tried[e]) tried[e] = (e == 0);
        want = rule_entry(kind, tried, ones[1], key, retry_ctrl[31:16]);
        seen = -1;
        for (int e = 0; e < TABLE_ENTRIES; e++)
        if (reset_word(kind, e) == ndb_ref_model::word_of(list[2].req.offsets)) seen = e;
        $display(
            "[%0t] qlc_failed_round: %s ones %0d in the failed round, %0d in its retry, key %0d, rule entry %0d (%0d from the failed round alone), sent entry %0d",
            $time, jobs[t].describe(), ones[0], ones[1], key, want,
            rule_entry(kind, tried, ones[0], key, retry_ctrl[31:16]), seen);
        if (seen != want)
          env.sb.error($sformatf("%s: third round sent entry %0d, the rule takes %0d",
                                 jobs[t].describe(), seen, want));
        else ruled++;
      end
      report_cover("hard rounds failed after an intact hard plane", placed, jobs.size());
      report_cover("choices after such a round that follow the rule", ruled, jobs.size());
      print_orders();
      check_reads_taken();
      finish_test(100000);
    endtask

    task run_test(string name);
      env.test_name = name;
      case (name)
        "qlc_pages": qlc_pages();
        "qlc_retention_hard": qlc_retention_hard();
        "qlc_retention_uniform": qlc_retention_uniform();
        "qlc_soft": qlc_soft();
        "qlc_page3_tlc": qlc_page3_tlc();
        "qlc_escalation": qlc_escalation();
        "qlc_page3_counters": qlc_page3_counters();
        "qlc_failed_round": qlc_failed_round();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
