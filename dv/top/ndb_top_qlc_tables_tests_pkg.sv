// Top-level QLC table, cell type and rebuild tests

package ndb_top_qlc_tables_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_ref_rebuild_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;
  import ndb_top_table_tests_pkg::ndb_top_table_tests;
  import ndb_top_table_tests_pkg::pack_entries;
  import ndb_top_table_tests_pkg::stored_entry;
  import ndb_top_table_tests_pkg::SHORT_REGS;
  import ndb_top_table_tests_pkg::WIDE_REGS;
  import ndb_top_table_tests_pkg::COMMIT_WIDE;
  import ndb_top_table_tests_pkg::COMMIT_DELAY;
  import ndb_top_table_tests_pkg::COMMIT_LATEST;
  import ndb_top_rebuild_tests_pkg::ndb_top_rebuild_tests;

  // Register windows of the cell types
  localparam bit [15:0] CELL_TYPE_REG = 16'h04C;
  localparam bit [15:0] TLC_SHORT_BASE = 16'h0800;
  localparam bit [15:0] TLC_WIDE_BASE = 16'h2000;
  localparam bit [15:0] QLC_SHORT_BASE = 16'h3000;
  localparam bit [15:0] QLC_WIDE_BASE = 16'h3800;
  localparam bit [31:0] COMMIT_QLC = 32'h200;
  localparam int unsigned TLC_PAGE_TYPES = 3;
  localparam int unsigned QLC_PAGE_TYPES = 4;
  localparam int unsigned QLC_KIND_BASE = 3;
  localparam int unsigned ALL_PAGE_KINDS = 7;
  localparam int unsigned RETRY_KIND_STRIDE = 64;

  // CTRL of the tests: rebuild alone at either depth, and soft steps at depth three
  localparam bit [31:0] CTRL_REBUILD_THREE = 32'h4;
  localparam bit [31:0] CTRL_REBUILD_FOUR = 32'hC;
  localparam bit [31:0] CTRL_SOFT_THREE = 32'h2;

  // Iteration cap and hard retries, low so that the ladders stay short
  localparam int unsigned SHORT_CAP = 12;
  localparam int unsigned SHORT_RETRIES = 1;

  // Noise search of a page whose model ladder ends as a test needs: the
  // deviation moves up while the ladder ends too early and down while it
  // ends too late, by a step that halves at every turn
  localparam int unsigned SEARCH_TRIES = 32;
  localparam real TLC_SEARCH_SIGMA = 17.0;
  localparam real QLC_SEARCH_SIGMA = 8.5;
  localparam real SEARCH_STEP_SHARE = 0.25;
  localparam real SEARCH_STEP_MIN = 0.25;

  // Noise of the dies of a stripe, which read cleanly at entry 0
  localparam real TLC_STRIPE_SIGMA = 8.0;
  localparam real QLC_STRIPE_SIGMA = 4.0;

  // Rows of the stripes, above every row of ordinary traffic
  localparam bit [23:0] QLC_STRIPE_ROW_BASE = 24'hA0_0000;

  // Largest offset written into an entry 0, in DAC steps, small enough for
  // a clean die to read at it
  localparam int ENTRY0_SPREAD = 3;

  // What a page search wants of the model ladder
  typedef enum int {
    WANT_SOFT_AT,  // soft output on its last read, at the sense count given or any soft one
    WANT_REACH     // a read of the sense count given, which the wanted table decodes
  } want_e;

  // One programmed stripe of one cell type
  class ndb_cell_stripe;
    bit        qlc;
    bit [15:0] dies;
    bit [ 3:0] parity_die;
    bit [23:0] row;
    bit [ 1:0] cw_index;
    bit [63:0] lba        [16][QLC_PAGE_TYPES];
    bit [15:0] app_tag    [16][QLC_PAGE_TYPES];

    function int data_die(ndb_rng rng);
      int picked;
      do picked = rng.range(0, 15); while (!dies[picked] || picked == int'(parity_die));
      return picked;
    endfunction

    function int other_member(ndb_rng rng, int own);
      int picked;
      do picked = rng.range(0, 15); while (!dies[picked] || picked == own);
      return picked;
    endfunction
  endclass

  // One read request as the channel model took it
  class ndb_taken_read;
    ndb_read_req req;
    bit [31:0] word;
  endclass

  class ndb_top_qlc_tables_tests extends ndb_top_table_tests;
    ndb_top_rebuild_tests        stripes;
    bit                   [15:0] cell_types;
    bit                   [23:0] next_stripe_row;

    // Requests seen by the watch, in the order sent
    ndb_taken_read               taken           [             $];
    int unsigned                 next_round_id;

    // Retry entries 0 as firmware wrote them, by page kind
    bit                   [31:0] entry0          [ALL_PAGE_KINDS];

    function new(ndb_top_env environment);
      super.new(environment);
      stripes = new(environment);
      cell_types = 0;
      next_round_id = 0;
      next_stripe_row = QLC_STRIPE_ROW_BASE + 24'(env.rng.range(0, 4096) << 4);
      foreach (entry0[kind]) entry0[kind] = 0;
    endfunction

    static function bit handles(string name);
      case (name)
        "qlc_rebuild", "cell_type_change", "qlc_table_commit": return 1;
        default: return 0;
      endcase
    endfunction

    // Cell types

    static function int kind_of(bit qlc, int page_type);
      return qlc ? int'(QLC_KIND_BASE) + page_type : page_type;
    endfunction

    static function int page_types_of(bit qlc);
      return qlc ? QLC_PAGE_TYPES : TLC_PAGE_TYPES;
    endfunction

    // Firmware sets the cell type of a die, and the die model programs its
    // next lines with it; lines already written keep theirs
    task set_cell_type(int die, bit qlc);
      bit [31:0] value;
      cell_types[die] = qlc;
      env.flash.profile[die].qlc = qlc;
      env.fw.write(CELL_TYPE_REG, 32'(cell_types));
      env.fw.read(CELL_TYPE_REG, value);
      if (value != (32'(cell_types) & ((32'(1) << env.num_dies) - 1)))
        env.sb.error($sformatf("CELL_TYPE reads %h after writing %h", value, cell_types));
      $display("[%0t] %s: die %0d set to %s, CELL_TYPE %h", $time, env.test_name, die,
               qlc ? "QLC" : "TLC", value);
    endtask

    // A new noise profile keeps the die's cell type
    function void set_cell_profile(int die, real sigma, real retention);
      bit qlc = cell_types[die];
      env.flash.profile[die] = new(sigma, retention, 0.0);
      env.flash.profile[die].qlc = qlc;
    endfunction

    // Program a fresh codeword position of a die with its cell type, and make
    // a job for one page type; a zero-filled page has the payload of zeros
    function ndb_job fresh_cell_job(int die, int page_type, bit zero_fill = 0);
      bit qlc = cell_types[die];
      bit [23:0] row = env.new_row(die);
      int cw_index = env.rng.range(0, 3);
      bit [63:0] lba[QLC_PAGE_TYPES];
      bit [15:0] app_tag[QLC_PAGE_TYPES];
      payload_t pages[QLC_PAGE_TYPES];
      bit [31:0] words[PAYLOAD_BYTES/4];
      ndb_job job;
      for (int t = 0; t < QLC_PAGE_TYPES; t++) begin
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
      if (qlc)
        env.flash.write_page4(4'(die), row, 2'(cw_index), pages[0], pages[1], pages[2], pages[3]);
      else env.flash.write_page(4'(die), row, 2'(cw_index), pages[0], pages[1], pages[2]);
      job =
          env.make_job(die, row, cw_index, page_type, lba[page_type], app_tag[page_type], 16'hFFFF);
      job.rebuild_en = 0;
      return job;
    endfunction

    // Tables and retry entries

    function bit [15:0] short_base(bit qlc);
      return qlc ? QLC_SHORT_BASE : TLC_SHORT_BASE;
    endfunction

    // Short table t or wide table w of a die, page type and sense count
    function int unsigned table_number(bit qlc, int die, int page_type, int sense);
      int unsigned pages = page_types_of(qlc);
      if (sense == WIDE_SENSE) return die * pages + page_type;
      return (die * pages + page_type) * 3 + sense - 1;
    endfunction

    function bit [15:0] table_reg(bit qlc, int die, int page_type, int sense, int k);
      int unsigned n = table_number(qlc, die, page_type, sense);
      if (sense == WIDE_SENSE)
        return (qlc ? QLC_WIDE_BASE : TLC_WIDE_BASE) + 16'(WIDE_TABLE_BYTES * n + 4 * k);
      return short_base(qlc) + 16'(SHORT_TABLE_BYTES * n + 4 * k);
    endfunction

    static function int regs_of(int sense);
      return (sense == WIDE_SENSE) ? WIDE_REGS : SHORT_REGS;
    endfunction

    // Firmware writes every register of a shadow table
    task write_cell_table(bit qlc, int die, int page_type, int sense, int entries[WIDE_ENTRIES]);
      for (int k = 0; k < regs_of(sense); k++)
        env.fw.write(table_reg(qlc, die, page_type, sense, k), pack_entries(
                     entries[4*k], entries[4*k+1], entries[4*k+2], entries[4*k+3]));
    endtask

    task commit_cell_table(bit qlc, int die, int page_type, int sense);
      bit [31:0] value = 32'(table_number(qlc, die, page_type, sense));
      if (sense == WIDE_SENSE) value |= COMMIT_WIDE;
      if (qlc) value |= COMMIT_QLC;
      env.fw.write(R_LLR_COMMIT, value);
      $display("[%0t] %s: %s %s table of die %0d page type %0d sense %0d committed (%h)", $time,
               env.test_name, qlc ? "QLC" : "TLC", (sense == WIDE_SENSE) ? "wide" : "short", die,
               page_type, sense, value);
    endtask

    // Every register of a shadow table reads the entries given
    task expect_cell_table(bit qlc, int die, int page_type, int sense, int entries[WIDE_ENTRIES],
                           string what);
      for (int k = 0; k < regs_of(sense); k++)
        expect_read(table_reg(qlc, die, page_type, sense, k), pack_entries(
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

    // Reset entries of a table, the defaults of its sense count for either cell type
    function void default_entries(int sense, output int entries[WIDE_ENTRIES]);
      foreach (entries[b])
      entries[b] = (sense == WIDE_SENSE || b < SHORT_ENTRIES) ?
          ndb_reg_mirror::default_llr(sense, b) : 0;
    endfunction

    // A table that still decodes but differs from the defaults in every entry
    // whose default is above 1 in magnitude
    function void weaker_entries(int sense, output int entries[WIDE_ENTRIES]);
      default_entries(sense, entries);
      foreach (entries[b])
      entries[b] = (entries[b] > 1) ? entries[b] - 1 : (entries[b] < -1) ? entries[b] + 1 :
            entries[b];
    endfunction

    function bit [15:0] retry_reg(int kind, int entry);
      return R_RETRY_TABLE + 16'(RETRY_KIND_STRIDE * kind + 4 * entry);
    endfunction

    // Firmware writes entry 0 of a page kind, small offsets on the thresholds it has
    task write_entry0(int kind, bit [31:0] value);
      bit [31:0] seen;
      env.fw.write(retry_reg(kind, 0), value);
      env.fw.read(retry_reg(kind, 0), seen);
      entry0[kind] = seen;
      $display("[%0t] %s: entry 0 of page kind %0d written %h, reads %h", $time, env.test_name,
               kind, value, seen);
    endtask

    function bit [31:0] small_offsets();
      bit [31:0] value;
      for (int k = 0; k < THRESHOLDS; k++)
      value[8*k+:8] = 8'(env.rng.range(-ENTRY0_SPREAD, ENTRY0_SPREAD));
      return value;
    endfunction

    // Request watch
    // Rounds stay in the channel model from their request until every item is
    // out, so looking at them every cycle sees every request.
    task watch_reads();
      forever begin
        env.wait_cycles(1);
        foreach (env.chan.rounds[r]) begin
          ndb_chan_round round = env.chan.rounds[r];
          ndb_taken_read seen;
          if (round.id < next_round_id) continue;
          next_round_id = round.id + 1;
          seen = new();
          seen.req = round.req;
          for (int k = 0; k < THRESHOLDS; k++) seen.word[8*k+:8] = round.req.offsets[k];
          taken.push_back(seen);
        end
      end
    endtask

    // Page search

    // Program pages on a die until the model's ladder ends as wanted. For
    // WANT_REACH with tables given, the round of that sense count must
    // converge with want and decode otherwise with other.
    task find_job(int die, int page_type, want_e want, int sense, bit zero_fill, output ndb_job job,
                  output string order, input bit with_tables = 0,
                  input int want_table[WIDE_ENTRIES] = '{default: 0},
                  input int other_table[WIDE_ENTRIES] = '{default: 0});
      bit  qlc = cell_types[die];
      real sigma = qlc ? QLC_SEARCH_SIGMA : TLC_SEARCH_SIGMA;
      real step = sigma * SEARCH_STEP_SHARE;
      int  last_move = 0;
      for (int attempt = 0; attempt < SEARCH_TRIES; attempt++) begin
        ndb_outcome o;
        int move = 0;
        int final_sense;
        bit fits = 0;
        string verdict;
        set_cell_profile(die, sigma, 0.0);
        job = fresh_cell_job(die, page_type, zero_fill);
        o = dry_run(job, order);
        final_sense = last_sense(order);
        if (want == WANT_SOFT_AT) begin
          if (o.kind == O_OUTPUT && o.soft_decode && (sense == 0 || final_sense == sense)) fits = 1;
          else if (o.kind == O_OUTPUT && (!o.soft_decode || final_sense < sense)) move = 1;
          else move = -1;
        end else if (!has_sense(order, sense)) begin
          move = 1;
        end else if (!with_tables) begin
          fits = 1;
        end else begin
          ndb_round_log log = read_round(job, word_of_order(order, sense), sense);
          bit converged_want;
          bit converged_other;
          int unsigned iterations_want;
          int unsigned iterations_other;
          int unsigned synd_want;
          int unsigned synd_other;
          decode_with(log, want_table, converged_want, iterations_want, synd_want);
          decode_with(log, other_table, converged_other, iterations_other, synd_other);
          $display(
              "[%0t] %s: sense %0d decodes %0d/%0d/%0d with the wanted table, %0d/%0d/%0d with the other",
              $time, job.describe(), sense, converged_want, iterations_want, synd_want,
              converged_other, iterations_other, synd_other);
          if (!converged_want) move = -1;
          else fits = converged_other != converged_want || iterations_other != iterations_want;
        end
        verdict = fits ? "taken" : (move > 0) ? "too clean" : (move < 0) ? "too noisy" : "no use";
        $display("[%0t] %s: %s sigma %.2f, model ladder%s -> %s%s, %s", $time, job.describe(),
                 qlc ? "QLC" : "TLC", sigma, order, o.kind.name(), o.soft_decode ? " soft" : "",
                 verdict);
        if (fits) return;
        if (move != 0 && last_move != 0 && move != last_move && step > SEARCH_STEP_MIN)
          step = step / 2.0;
        if (move != 0) last_move = move;
        sigma += real'(move) * step;
        if (sigma < 1.0) sigma = 1.0;
      end
      env.sb.error($sformatf(
                   "no page of type %0d on die %0d gave the wanted ladder in %0d tries",
                   page_type,
                   die,
                   SEARCH_TRIES
                   ));
      env.finish();
    endtask

    // Cover points of the tests: a line for each, and an error when not hit
    function void cover_point(string name, int unsigned hits, string what);
      $display("[%0t] %s: cover %s: %0d, %s", $time, env.test_name, name, hits, what);
      if (hits == 0) env.sb.error($sformatf("cover %s not hit: %s", name, what));
    endfunction

    // Stripe rebuild

    function bit [15:0] random_dies(int count);
      bit [15:0] dies = 0;
      while ($countones(dies) < count) dies[env.rng.range(0, env.num_dies-1)] = 1;
      return dies;
    endfunction

    // Program a stripe with fresh payloads on every data die, every die of it
    // set to the cell type given
    task make_cell_stripe(bit qlc, bit [15:0] dies, output ndb_cell_stripe s);
      bit [31:0] words[PAYLOAD_BYTES/4];
      payload_t qlc_data[16][4];
      payload_t tlc_data[16][3];
      int parity;
      s = new();
      s.qlc = qlc;
      s.dies = dies;
      do parity = env.rng.range(0, env.num_dies - 1); while (!dies[parity]);
      s.parity_die = 4'(parity);
      s.row = next_stripe_row;
      s.cw_index = 2'(env.rng.range(0, 3));
      next_stripe_row += 24'(env.rng.range(1, 40));
      for (int d = 0; d < env.num_dies; d++) begin
        if (!dies[d]) continue;
        if (cell_types[d] != qlc) set_cell_type(d, qlc);
        set_cell_profile(d, qlc ? QLC_STRIPE_SIGMA : TLC_STRIPE_SIGMA, 0.0);
      end
      for (int d = 0; d < 16; d++) begin
        for (int t = 0; t < QLC_PAGE_TYPES; t++) begin
          s.lba[d][t] = {env.rng.u32(), env.rng.u32()};
          s.app_tag[d][t] = 16'(env.rng.u32());
          env.rng.fill_words(words);
          payload_fill(words, qlc_data[d][t], s.lba[d][t], s.app_tag[d][t]);
          if (t < TLC_PAGE_TYPES) tlc_data[d][t] = qlc_data[d][t];
        end
      end
      if (qlc) env.flash.write_stripe4(dies, s.parity_die, s.row, s.cw_index, qlc_data);
      else env.flash.write_stripe(dies, s.parity_die, s.row, s.cw_index, tlc_data);
    endtask

    // The job of a lost die of a stripe, whose every read returns noise
    function ndb_job lost_job(ndb_cell_stripe s, int die, int page_type);
      ndb_job j = env.make_job(
          die,
          s.row,
          s.cw_index,
          page_type,
          s.lba[die][page_type],
          s.app_tag[die][page_type],
          16'hFFFF
      );
      j.stripe_mask = s.dies;
      j.parity_die  = s.parity_die;
      j.rebuild_en  = 1;
      env.flash.scramble(4'(die), s.row, s.cw_index);
      return j;
    endfunction

    // Member reads of a stripe job: cell type, entry 0 of the job's page kind
    // as firmware wrote it, and a hard read or one at the job's deepest sense
    // count. Returns the member reads at the deepest sense count.
    function int unsigned check_member_reads(ndb_cell_stripe s, ndb_job j, int deepest,
                                             output int unsigned members);
      int kind = kind_of(s.qlc, int'(j.page_type));
      int unsigned deep = 0;
      members = 0;
      foreach (taken[i]) begin
        ndb_read_req req = taken[i].req;
        if (req.row != s.row || req.cw_index != s.cw_index || req.page_type != j.page_type ||
            !s.dies[req.die] || req.time_sent < j.accept_time)
          continue;
        if (req.die == j.die) begin
          if (req.qlc != s.qlc)
            env.sb.error($sformatf("%s: own read with cell type %0d", j.describe(), req.qlc));
          continue;
        end
        members++;
        if (req.qlc != s.qlc || taken[i].word != entry0[kind] ||
            (req.sense_count != 1 && req.sense_count != deepest))
          env.sb.error($sformatf(
                       "%s: member die %0d read with cell type %0d, offsets %h, sense %0d; expected cell type %0d, entry 0 of kind %0d %h, sense 1 or %0d",
                       j.describe(),
                       req.die,
                       req.qlc,
                       taken[i].word,
                       req.sense_count,
                       s.qlc,
                       kind,
                       entry0[kind],
                       deepest
                       ));
        if (req.sense_count == deepest) deep++;
      end
      $display("[%0t] %s: %s: %0d member reads, %0d at sense %0d", $time, env.test_name,
               j.describe(), members, deep, deepest);
      return deep;
    endfunction

    // Tests

    // A lost QLC page rebuilt from a QLC stripe, first at depth three on a
    // page type below 3, then at depth four on page type 3, with one member
    // failing its hard read each time so that its second read is at the
    // job's deepest sense count
    task qlc_rebuild();
      ndb_cell_stripe s;
      ndb_job j;
      int own;
      int member;
      int page_type;
      int unsigned members;
      int unsigned deep;
      int unsigned qlc_members = 0;
      int unsigned deep_three = 0;
      int unsigned deep_four_top = 0;
      int unsigned rebuilt_top = 0;
      start(SHORT_CAP, SHORT_RETRIES, 32'h0004_0000, 16, CTRL_REBUILD_THREE);
      fork
        watch_reads();
      join_none

      // Entry 0 of every QLC kind small and not 0, and of every TLC kind
      // outside the QLC range, so that a member read tells which it copied
      for (int kind = 0; kind < ALL_PAGE_KINDS; kind++) begin
        bit [31:0] value = 32'h0505_0505;
        if (kind >= QLC_KIND_BASE) do value = small_offsets(); while (value[23:0] == 0);
        write_entry0(kind, value);
      end

      for (int round = 0; round < 2; round++) begin
        int deepest = (round == 0) ? 3 : 4;
        if (round == 1) env.fw.write(R_CTRL, CTRL_REBUILD_FOUR);
        make_cell_stripe(1, random_dies(env.num_dies > 8 ? 5 : 4), s);
        own = s.data_die(env.rng);
        member = s.other_member(env.rng, own);
        page_type = (round == 0) ? env.rng.range(0, 2) : 3;
        j = lost_job(s, own, page_type);
        env.chan.add_fault(F_NAND_ERR, 4'(member), s.row, s.cw_index, 2'(page_type), 1);
        $display(
            "[%0t] qlc_rebuild: QLC stripe %04h, die %0d lost on page type %0d, member %0d fails its hard read, depth %0d",
            $time, s.dies, own, page_type, member, deepest);
        env.submit(j);
        env.wait_done(2_000_000, env.test_name);
        deep = check_member_reads(s, j, deepest, members);
        qlc_members += members;
        if (round == 0) deep_three += deep;
        else deep_four_top += deep;
        if (round == 1 && pred(j) != null && env.sb.rebuild.rebuilt(pred(j))) rebuilt_top++;
      end
      cover_point("qlc_member_reads", qlc_members,
                  "member reads of QLC stripes, each with entry 0 of the job's QLC kind");
      cover_point("qlc_member_deepest_three", deep_three,
                  "member reads at sense 3 for a job of depth three");
      cover_point("qlc_member_deepest_four_top", deep_four_top,
                  "member reads at sense 4 on page type 3 for a job of depth four");
      cover_point("qlc_rebuilt_top", rebuilt_top, "page type 3 rebuilt from its stripe");
      env.wait_done(100000, env.test_name);
      env.fw.stop_service();
      env.fw.drain_completions();
      env.fw.drain_escalations();
      env.check_counters();
      env.check_irq();
      stripes.check_rebuilds(2, 0);
      env.finish();
    endtask

    // R20: a die set to QLC while a TLC middle-page job on it is in its soft
    // reads. The TLC job maps and refits TLC tables, a QLC job accepted after
    // the write maps with the QLC table that firmware committed and refits it,
    // and the next TLC job of the die maps with the TLC refit.
    task cell_type_change();
      int die = 1;
      int page_type = 1;
      ndb_job tlc_job;
      ndb_job qlc_job;
      ndb_job next_job;
      ndb_job_pred p;
      string order;
      int sense;
      int firmware[4][WIDE_ENTRIES];
      int tlc_defaults[WIDE_ENTRIES];
      int tlc_refit[WIDE_ENTRIES];
      int qlc_refit[WIDE_ENTRIES];
      bit [31:0] refits_before;
      bit [31:0] skips_before;
      int unsigned tlc_side = 0;
      int unsigned qlc_side = 0;
      int unsigned kept = 0;
      start(SHORT_CAP, SHORT_RETRIES, 32'h0004_0000, 16, CTRL_SOFT_THREE);
      for (int d = 0; d < env.num_dies; d++) set_cell_profile(d, CLEAN_SIGMA, 0.0);

      // A TLC middle page that ends on a soft output
      find_job(die, page_type, WANT_SOFT_AT, 0, 0, tlc_job, order);
      sense = last_sense(order);
      default_entries(sense, tlc_defaults);
      read_counter(CNT_REFITS, refits_before);
      read_counter(CNT_REFIT_SKIPS, skips_before);
      env.submit(tlc_job);
      wait_sense(tlc_job, 2, 2_000_000);

      // Firmware turns the die to QLC and commits QLC tables of its own
      // while the TLC job is in its soft reads
      $display("[%0t] cell_type_change: %s in its soft reads, die %0d set to QLC", $time,
               tlc_job.describe(), die);
      set_cell_type(die, 1);
      for (int s = 2; s <= 3; s++) begin
        weaker_entries(s, firmware[s]);
        write_cell_table(1, die, page_type, s, firmware[s]);
        commit_cell_table(1, die, page_type, s);
      end
      wait_job(tlc_job, 2_000_000);
      p = pred(tlc_job);
      $display("[%0t] cell_type_change: TLC job%s", $time, order_of(p));
      refit_of(tlc_job, tlc_refit);
      if (p.final_outcome.sense != sense)
        env.sb.error($sformatf(
                     "%s ended on sense %0d, its model ladder on %0d",
                     tlc_job.describe(),
                     p.final_outcome.sense,
                     sense
                     ));
      else if (p.final_outcome.table_used == tlc_defaults) tlc_side++;
      expect_one_refit(refits_before, skips_before, "TLC refit");

      // Shadow tables of both cell types read as firmware left them
      expect_cell_table(0, die, page_type, sense, tlc_defaults, "TLC shadow after the TLC refit");
      expect_cell_table(1, die, page_type, sense, firmware[sense],
                        "QLC shadow after the TLC refit");

      // A QLC job that the committed QLC table decodes and the TLC refit does not
      find_job(die, page_type, WANT_REACH, sense, 0, qlc_job, order, 1, firmware[sense], tlc_refit);
      read_counter(CNT_REFITS, refits_before);
      read_counter(CNT_REFIT_SKIPS, skips_before);
      env.submit(qlc_job);
      wait_job(qlc_job, 2_000_000);
      p = pred(qlc_job);
      $display("[%0t] cell_type_change: QLC job%s -> %s", $time, order_of(p),
               p.final_outcome.kind.name());
      if (!has_sense(order_of(p), sense))
        env.sb.error($sformatf("%s sent no sense %0d read", qlc_job.describe(), sense));
      if (p.final_outcome.kind == O_OUTPUT && p.final_outcome.soft_decode &&
          p.final_outcome.sense == sense) begin
        if (p.final_outcome.table_used != firmware[sense])
          env.sb.error($sformatf(
                       "%s mapped with %p, not the committed QLC table %p",
                       qlc_job.describe(),
                       p.final_outcome.table_used,
                       firmware[sense]
                       ));
        else kept++;
        if (!p.final_outcome.refit_skip) begin
          qlc_refit = p.final_outcome.refit_entries;
          expect_one_refit(refits_before, skips_before, "QLC refit");
          qlc_side++;
        end
      end else begin
        env.sb.error($sformatf(
                     "%s did not end on a soft output of sense %0d", qlc_job.describe(), sense));
      end
      expect_cell_table(1, die, page_type, sense, firmware[sense],
                        "QLC shadow after the QLC refit");

      // Back to TLC: the next TLC job maps with the TLC refit
      set_cell_type(die, 0);
      find_job(die, page_type, WANT_REACH, sense, 0, next_job, order, 1, tlc_refit, tlc_defaults);
      env.submit(next_job);
      wait_job(next_job, 2_000_000);
      p = pred(next_job);
      $display("[%0t] cell_type_change: next TLC job%s -> %s", $time, order_of(p),
               p.final_outcome.kind.name());
      if (p.final_outcome.sense != sense || p.final_outcome.table_used != tlc_refit)
        env.sb.error($sformatf(
                     "%s ended on sense %0d with table %p; the TLC refit %p is in force for sense %0d",
                     next_job.describe(),
                     p.final_outcome.sense,
                     p.final_outcome.table_used,
                     tlc_refit,
                     sense
                     ));
      else tlc_side++;
      expect_cell_table(0, die, page_type, sense, tlc_defaults, "TLC shadow at the end");
      cover_point("r20_tlc_side", tlc_side,
                  "TLC job mapped with TLC tables and its refit in force for the next TLC job");
      cover_point("r20_qlc_side", qlc_side, "QLC job accepted after the write refitted its table");
      cover_point("r20_committed_kept", kept,
                  "QLC job mapped with the committed QLC table after the TLC refit");
      env.wait_done(2_000_000, env.test_name);
      print_orders();
      finish_test(100000);
    endtask

    // A QLC table commit while a QLC job maps with the old table: that pass
    // keeps the old table, and the next pass of the table uses the new one
    task qlc_table_commit();
      int die = 2;
      int page_type = env.rng.range(0, 3);
      ndb_job job;
      ndb_job next_job;
      ndb_job_pred p;
      ndb_round_log log;
      string order;
      int sense;
      int inverted[WIDE_ENTRIES];
      int old_table[WIDE_ENTRIES];
      longint commit_at;
      int unsigned old_kept = 0;
      int unsigned new_used = 0;
      start(SHORT_CAP, SHORT_RETRIES, 32'h0004_0000, 16, CTRL_SOFT_THREE);
      for (int d = 0; d < env.num_dies; d++) set_cell_profile(d, CLEAN_SIGMA, 0.0);
      set_cell_type(die, 1);

      // A zero-filled QLC page that ends on a soft output, whose refit is
      // skipped, so that the committed table stays in force after it
      find_job(die, page_type, WANT_SOFT_AT, 0, 1, job, order);
      sense = last_sense(order);
      default_entries(sense, old_table);
      foreach (inverted[b]) inverted[b] = -old_table[b];

      // The next page, which the old table decodes at that sense count
      find_job(die, page_type, WANT_REACH, sense, 0, next_job, order, 1, old_table, inverted);

      // Firmware stays off the bus until the commit, so that it lands on time
      env.fw.stop_service();
      env.submit(job);
      write_cell_table(1, die, page_type, sense, inverted);
      wait_settled(job, sense, ST_OK, 2_000_000, log);
      while (env.clock.now < log.time_settled + COMMIT_DELAY) env.wait_cycles(1);
      commit_cell_table(1, die, page_type, sense);
      commit_at = env.clock.now;
      fork
        env.fw.service();
      join_none
      $display(
          "[%0t] qlc_table_commit: inverted QLC table committed %0d cycles after the round completed",
          $time, commit_at - log.time_settled);
      if (commit_at > log.time_settled + COMMIT_LATEST)
        env.sb.error($sformatf(
                     "the commit landed %0d cycles after the round completed, past its mapping pass",
                     commit_at - log.time_settled
                     ));
      wait_job(job, 2_000_000);
      p = pred(job);
      $display("[%0t] qlc_table_commit: committed job%s -> %s, table %s", $time, order_of(p),
               p.final_outcome.kind.name(), p.final_outcome.table_name);
      if (p.final_outcome.kind != O_OUTPUT || !p.final_outcome.soft_decode ||
          p.final_outcome.table_used != old_table)
        env.sb.error(
            $sformatf(
            "%s was not decoded with the QLC table active before the commit", job.describe()));
      else old_kept++;
      if (env.sb.refits_skipped != 1)
        env.sb.error($sformatf("%0d refits skipped, expected 1", env.sb.refits_skipped));
      expect_cell_table(1, die, page_type, sense, inverted, "QLC shadow after the commit");
      begin
        int unsigned number = table_number(1, die, page_type, sense);
        expect_cell_table(0, number / 9, (number / 3) % 3, number % 3 + 1, old_table,
                          "TLC shadow table of the same number after the QLC commit");
      end

      // The next page maps with the inverted table and fails that read
      env.submit(next_job);
      wait_job(next_job, 2_000_000);
      p = pred(next_job);
      $display("[%0t] qlc_table_commit: next job%s -> %s", $time, order_of(p),
               p.final_outcome.kind.name());
      if (!has_sense(order_of(p), sense))
        env.sb.error($sformatf("%s sent no sense %0d read", next_job.describe(), sense));
      else if (p.final_outcome.kind == O_OUTPUT && p.final_outcome.sense == sense)
        env.sb.error(
            $sformatf(
            "%s decoded its sense %0d read on the inverted QLC table", next_job.describe(), sense));
      else new_used++;
      cover_point("qlc_commit_old_pass", old_kept,
                  "pass running at the QLC commit mapped with the old table");
      cover_point("qlc_commit_next_pass", new_used,
                  "next pass of the QLC table mapped with the committed one");
      env.wait_done(2_000_000, env.test_name);
      print_orders();
      finish_test(100000);
    endtask

    task run_test(string name);
      env.test_name = name;
      case (name)
        "qlc_rebuild": qlc_rebuild();
        "cell_type_change": cell_type_change();
        "qlc_table_commit": qlc_table_commit();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
