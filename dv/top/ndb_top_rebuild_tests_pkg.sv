// Top-level stripe rebuild tests

package ndb_top_rebuild_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_ref_rebuild_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;

  localparam real CLEAN_SIGMA = 8.0;

  // Rebuild on and soft steps off, so a failed hard ladder goes straight to step 3
  localparam bit [31:0] CTRL_REBUILD = 32'h4;

  // Stripe rows sit above every row that ordinary traffic uses
  localparam bit [23:0] STRIPE_ROW_BASE = 24'h80_0000;

  // Deliberate fault injection on the rebuild engine's bank read port, driven
  // by tb_rb_fault: the pass that starts with first_word gets its word at
  // index presented with a wrong CRC
  typedef struct {
    bit          armed;
    col_t        first_word;
    col_t        target_word;
    int unsigned index;
    int unsigned hits;
    bit          word_matched;
    longint      hit_cycle;
  } hd_fault_t;

  hd_fault_t hd_fault;

  // About halfway through a member's 132 words
  localparam int unsigned RESUME_WORD = 66;

  // Deliberate fault injection on a read of the rebuild buffer, driven by
  // tb_rb_buffer_fault: the checker's read at index, or the XOR engine's
  // buffer read at index of the pass that starts with first_word
  typedef struct {
    bit          armed;
    bit          on_check;
    col_t        first_word;
    int unsigned index;
    int unsigned hits;
    col_t        word_seen;
    longint      hit_cycle;
  } buffer_fault_t;

  buffer_fault_t buffer_fault;

  // Stray cells that read as 0 in an erased member, below the default threshold of 64
  localparam int unsigned ERASED_STRAY_ZEROS = 20;

  // One programmed stripe at one row and codeword index
  class ndb_stripe;
    bit [15:0] dies;
    bit [ 3:0] parity_die;
    bit [23:0] row;
    bit [ 1:0] cw_index;
    bit [63:0] lba        [16][3];
    bit [15:0] app_tag    [16][3];

    function int data_die(ndb_rng rng);
      int picked;
      do picked = rng.range(0, 15); while (!dies[picked] || picked == int'(parity_die));
      return picked;
    endfunction

    function int other_member(ndb_rng rng, int own, bit allow_parity);
      int picked;
      do
      picked = rng.range(0, 15);
      while (!dies[picked] || picked == own || (!allow_parity && picked == int'(parity_die)));
      return picked;
    endfunction
  endclass

  class ndb_top_rebuild_tests;
    ndb_top_env env;
    bit [63:0] ring_base;
    bit [23:0] next_stripe_row;
    payload_t stripe_data[16][3];

    function new(ndb_top_env environment);
      env = environment;
      ring_base = 64'h0000_0000_4000_0000 | (64'(env.rng.range(0, 255)) << 4);
      next_stripe_row = STRIPE_ROW_BASE + 24'(env.rng.range(0, 4096) << 4);
    endfunction

    static function bit handles(string name);
      case (name)
        "rb_recover", "rb_two_fail", "rb_member_retry", "rebuild_resume", "rb_back_to_back",
        "rb_early_end", "rb_dead_member", "rb_contention", "rb_reset", "rb_buffer_error",
        "rb_check_fail", "rb_erased_member":
        return 1;
        default: return 0;
      endcase
    endfunction

    // Reset, configure and start the firmware
    task start(int unsigned cap, int unsigned retries, bit [31:0] timeout, int unsigned ring_size);
      fork
        env.run();
      join_none
      env.apply_reset(8);
      env.wait_cycles(2);
      configure(cap, retries, timeout, ring_size);
      fork
        env.fw.service();
      join_none
    endtask

    task configure(int unsigned cap, int unsigned retries, bit [31:0] timeout,
                   int unsigned ring_size);
      env.fw.configure(CTRL_REBUILD, cap, retries, timeout, ring_base, ring_size);
      env.chan.round_timeout = timeout;
    endtask

    function void clean_dies();
      for (int d = 0; d < env.num_dies; d++) env.flash.profile[d] = new(CLEAN_SIGMA, 0.0, 0.0);
    endfunction

    // Random dies of a stripe, own and parity die included
    function bit [15:0] random_dies(int count);
      bit [15:0] dies = 0;
      while ($countones(dies) < count) dies[env.rng.range(0, env.num_dies-1)] = 1;
      return dies;
    endfunction

    function bit [15:0] all_dies();
      return 16'((32'(1) << env.num_dies) - 1);
    endfunction

    // Program a stripe with fresh payloads on every data die
    function ndb_stripe make_stripe(bit [15:0] dies);
      ndb_stripe s = new();
      bit [31:0] words[PAYLOAD_BYTES/4];
      int parity;
      s.dies = dies;

      // A stripe of one die has its parity die outside the mask
      if ($countones(dies) == 1)
        do parity = env.rng.range(0, env.num_dies - 1); while (dies[parity]);
      else do parity = env.rng.range(0, env.num_dies - 1); while (!dies[parity]);
      s.parity_die = 4'(parity);
      s.row = next_stripe_row;
      s.cw_index = 2'(env.rng.range(0, 3));
      next_stripe_row += 24'(env.rng.range(1, 40));
      for (int d = 0; d < 16; d++) begin
        for (int t = 0; t < 3; t++) begin
          s.lba[d][t] = {env.rng.u32(), env.rng.u32()};
          s.app_tag[d][t] = 16'(env.rng.u32());
          env.rng.fill_words(words);
          payload_fill(words, stripe_data[d][t], s.lba[d][t], s.app_tag[d][t]);
        end
      end
      env.flash.write_stripe(dies, s.parity_die, s.row, s.cw_index, stripe_data);
      return s;
    endfunction

    // A job on one die of a stripe; a lost die returns noise on every read
    function ndb_job stripe_job(ndb_stripe s, int die, int page, bit lost);
      ndb_job j = env.make_job(
          die, s.row, s.cw_index, page, s.lba[die][page], s.app_tag[die][page], 16'hFFFF
      );
      j.stripe_mask = s.dies;
      j.parity_die  = s.parity_die;
      j.rebuild_en  = 1;
      if (lost) env.flash.scramble(4'(die), s.row, s.cw_index);
      return j;
    endfunction

    // A fault on every read of a member at the stripe's page
    function void member_fault(ndb_stripe s, int die, int page, fault_e kind, int count,
                               longint late_delay = 0);
      env.chan.add_fault(kind, 4'(die), s.row, s.cw_index, 2'(page), count, late_delay);
    endfunction

    // Ordinary jobs that never reach step 3
    task submit_plain(int die, int page_mask);
      ndb_job jobs[$];
      env.add_page_jobs(die, page_mask, jobs);
      foreach (jobs[i]) begin
        jobs[i].rebuild_en = 0;
        env.submit(jobs[i]);
      end
    endtask

    // Counters, interrupt and account of the rebuilds against the stimulus
    task check_rebuilds(int want_done, int want_failed);
      bit [31:0] value;
      bit [31:0] status;
      bit slverr;
      ndb_rb_model rb = env.sb.rebuild;
      if (rb.rebuilds_done != want_done || rb.rebuild_failures != want_failed)
        env.sb.error($sformatf(
                     "model saw %0d combined and %0d failed rebuilds, the stimulus makes %0d and %0d",
                     rb.rebuilds_done,
                     rb.rebuild_failures,
                     want_done,
                     want_failed
                     ));
      if (rb.open_rebuilds() != 0)
        env.sb.error($sformatf("%0d rebuilds never ended", rb.open_rebuilds()));
      env.fw.access(0, R_REBUILDS, 0, value, slverr);
      if (slverr || value != 32'(want_done))
        env.sb.error($sformatf(
                     "REBUILDS reads %0d (error %0d), expected %0d", value, slverr, want_done));
      env.fw.access(0, R_REBUILD_FAILURES, 0, value, slverr);
      if (slverr || value != 32'(want_failed))
        env.sb.error(
            $sformatf(
            "REBUILD_FAILURES reads %0d (error %0d), expected %0d", value, slverr, want_failed));
      env.fw.access(0, R_IRQ_STATUS, 0, status, slverr);
      status |= env.fw.irq_seen;
      if (status[IRQ_REBUILD_FAIL] != (want_failed != 0))
        env.sb.error($sformatf(
                     "IRQ_STATUS.REBUILD_FAIL %0d after %0d failed rebuilds",
                     status[IRQ_REBUILD_FAIL],
                     want_failed
                     ));
      $display("[%0t] %s: %s", $time, env.test_name, rb.summary());
    endtask

    task finish_test(longint limit, int want_done, int want_failed);
      env.wait_done(limit, env.test_name);
      env.fw.stop_service();
      env.fw.drain_completions();
      env.fw.drain_escalations();
      env.check_counters();
      env.check_irq();
      check_rebuilds(want_done, want_failed);
      env.finish();
    endtask

    // A lost codeword rebuilt from a full-width stripe and from a narrow one, and
    // one whose last rounds fail on the channel until every round is used
    task rb_recover();
      ndb_stripe wide;
      ndb_stripe narrow;
      ndb_stripe spent;
      int own;
      int page;
      start(8, 15, 32'h0004_0000, 16);
      clean_dies();
      wide = make_stripe(all_dies());
      own  = wide.data_die(env.rng);
      page = env.rng.range(0, 2);
      env.submit(stripe_job(wide, own, page, 1));

      // A member die of the same stripe serves its own read on another page meanwhile
      begin
        int other = wide.other_member(env.rng, own, 0);
        ndb_job plain = stripe_job(wide, other, (page + 1) % 3, 0);
        plain.rebuild_en = 0;
        env.submit(plain);
      end
      narrow = make_stripe(random_dies(3));
      env.submit(stripe_job(narrow, narrow.data_die(env.rng), env.rng.range(0, 2), 1));
      $display("[%0t] rb_recover: %0d-die stripe with die %0d lost, and a 3-die stripe", $time,
               $countones(wide.dies), own);

      // Nine decoded rounds, then a NAND error on round 10 and its retries 11 and 12
      spent = make_stripe(random_dies(4));
      own   = spent.data_die(env.rng);
      page  = env.rng.range(0, 2);
      member_fault(spent, own, page, F_NONE, 9);
      member_fault(spent, own, page, F_NAND_ERR, 3);
      env.submit(stripe_job(spent, own, page, 1));
      $display("[%0t] rb_recover: die %0d lost, its rounds 10 to 12 fail on the channel", $time,
               own);
      finish_test(3000000, 3, 0);
    endtask

    // Rebuilds that cannot finish: a member failing both reads on the channel, one
    // failing both decodes, and a stripe with no other member
    task rb_two_fail();
      ndb_stripe s;
      int own;
      int page;
      int dead;
      int retried;
      start(8, 1, 32'h0004_0000, 16);
      clean_dies();

      s = make_stripe(random_dies(env.num_dies > 8 ? 6 : 5));
      own = s.data_die(env.rng);
      page = env.rng.range(0, 2);
      dead = s.other_member(env.rng, own, 1);
      retried = s.other_member(env.rng, own, 1);
      while (retried == dead) retried = s.other_member(env.rng, own, 1);
      member_fault(s, dead, page, F_NAND_ERR, 2);
      member_fault(s, retried, page, F_CORRUPT_CRC, 1);
      env.submit(stripe_job(s, own, page, 1));
      $display("[%0t] rb_two_fail: die %0d lost, member %0d fails twice, member %0d once", $time,
               own, dead, retried);

      s = make_stripe(random_dies(4));
      own = s.data_die(env.rng);
      dead = s.other_member(env.rng, own, 1);
      env.flash.scramble(4'(dead), s.row, s.cw_index);
      env.submit(stripe_job(s, own, env.rng.range(0, 2), 1));
      $display("[%0t] rb_two_fail: die %0d lost, member %0d does not decode", $time, own, dead);

      own = env.rng.range(0, env.num_dies - 1);
      s   = make_stripe(16'(1) << own);
      env.submit(stripe_job(s, own, env.rng.range(0, 2), 1));
      $display("[%0t] rb_two_fail: die %0d lost in a stripe of its own", $time, own);
      finish_test(3000000, 0, 3);
    endtask

    // Members that fail their first read on the channel and pass the three-level read
    task rb_member_retry();
      ndb_stripe s;
      int own;
      int page;
      int first;
      int second;
      start(8, 0, 32'd30000, 16);
      clean_dies();
      s = make_stripe(random_dies(env.num_dies > 8 ? 7 : 5));
      own = s.data_die(env.rng);
      page = env.rng.range(0, 2);
      first = s.other_member(env.rng, own, 0);
      second = s.other_member(env.rng, own, 0);
      while (second == first) second = s.other_member(env.rng, own, 0);
      member_fault(s, first, page, F_CORRUPT_BEAT, 1);
      member_fault(s, second, page, F_NAND_ERR, 1);
      member_fault(s, s.parity_die, page, F_DROP_RSP, 1);
      env.submit(stripe_job(s, own, page, 1));
      $display("[%0t] rb_member_retry: die %0d lost, members %0d, %0d and parity %0d retried",
               $time, own, first, second, s.parity_die);
      env.wait_done(1000000, env.test_name);
      if (env.sb.rebuild.second_reads != 3)
        env.sb.error($sformatf("%0d second member reads, expected 3", env.sb.rebuild.second_reads));
      finish_test(100000, 1, 0);
    endtask

    // S6: a data-path error in a member's hard-decision bank halfway through its
    // XOR. The member's second read, a three-level read, resumes at that word.
    task rebuild_resume();
      ndb_stripe s;
      ndb_job j;
      ndb_wordline line;
      int own;
      int page;
      int chosen;
      start(8, 0, 32'h0004_0000, 16);
      clean_dies();
      s = make_stripe(random_dies(5));
      own = s.data_die(env.rng);
      page = env.rng.range(0, 2);
      chosen = s.other_member(env.rng, own, 1);
      j = stripe_job(s, own, page, 1);
      env.sb.rebuild.plan_dp_error(j, chosen);

      // Arm the injector with the chosen member's first and middle words
      line = env.flash.line(4'(chosen), s.row, s.cw_index);
      for (int k = 0; k < 32; k++) begin
        hd_fault.first_word[8*k+:8]  = line.payload[page][k];
        hd_fault.target_word[8*k+:8] = line.payload[page][32*RESUME_WORD+k];
      end
      hd_fault.index = RESUME_WORD;
      hd_fault.hits = 0;
      hd_fault.word_matched = 0;
      hd_fault.armed = 1;
      env.submit(j);
      $display(
          "[%0t] rebuild_resume: die %0d lost in a 5-die stripe, word %0d of member %0d corrupted",
          $time, own, RESUME_WORD, chosen);
      env.wait_done(1000000, env.test_name);
      hd_fault.armed = 0;

      // One flipped word, so one data-path error and one second read
      if (hd_fault.hits != 1) begin
        env.sb.error(
            $sformatf(
            "the chosen member's pass never reached word %0d on the rebuild bank port", RESUME_WORD
            ));
      end else begin
        env.sb.expected[CNT_DP_ERRORS]++;
        if (!hd_fault.word_matched)
          env.sb.error(
              $sformatf(
              "word %0d of the chosen member's pass did not carry that member's data", RESUME_WORD
              ));
      end
      if (env.sb.rebuild.second_reads != 1)
        env.sb.error($sformatf("%0d second member reads, expected 1", env.sb.rebuild.second_reads));
      finish_test(100000, 1, 0);
    endtask

    // R3: a rebuild right after reset, right after another, and after a reset that
    // follows a rebuild, each from whatever the buffer held.
    task rb_back_to_back();
      ndb_stripe s;
      start(8, 0, 32'h0004_0000, 16);
      clean_dies();
      for (int round = 0; round < 3; round++) begin
        // The first rebuild follows the reset of the start, the third a reset of its own
        if (round == 2) begin
          env.fw.stop_service();
          env.assert_reset(env.rng.range(2, 6));
          env.release_reset();
          configure(8, 0, 32'h0004_0000, 16);
          fork
            env.fw.service();
          join_none
        end
        s = make_stripe(random_dies(env.rng.range(3, env.num_dies)));
        env.submit(stripe_job(s, s.data_die(env.rng), env.rng.range(0, 2), 1));
        $display("[%0t] rb_back_to_back: rebuild %0d over %0d dies", $time, round, $countones(
                                                                                       s.dies));
        env.wait_done(1000000, env.test_name);
      end
      finish_test(100000, 1, 0);
    endtask

    // R8: a rebuild ends with member reads out; the next rebuild and the next user of
    // the slot must see none of their late data
    task rb_early_end();
      ndb_stripe first;
      ndb_stripe second;
      ndb_job j;
      int own;
      int page;
      int dead;
      int slow;
      int delayed;
      start(8, 0, 32'd30000, 16);
      clean_dies();
      first = make_stripe(all_dies());
      own   = first.data_die(env.rng);
      page  = env.rng.range(0, 2);
      dead  = first.other_member(env.rng, own, 1);
      slow  = first.other_member(env.rng, own, 1);
      while (slow == dead) slow = first.other_member(env.rng, own, 1);
      delayed = first.other_member(env.rng, own, 1);
      while (delayed == dead || delayed == slow) delayed = first.other_member(env.rng, own, 1);
      member_fault(first, dead, page, F_NAND_ERR, 2);
      member_fault(first, slow, page, F_LATE_RSP, 1, 2000);
      member_fault(first, delayed, page, F_DELAY_RSP, 1);
      env.submit(stripe_job(first, own, page, 1));
      second = make_stripe(all_dies());
      env.submit(stripe_job(second, second.data_die(env.rng), env.rng.range(0, 2), 1));
      $display("[%0t] rb_early_end: die %0d lost, member %0d fails, member %0d times out late",
               $time, own, dead, slow);

      // Offer ordinary jobs once the first job has been reported, while its slow read is out
      begin
        longint start_cycle = env.clock.now;
        while (env.sb.expected[CNT_ESCALATED] == 0 && env.clock.now - start_cycle < 400000)
        env.wait_cycles(50);
      end
      for (int n = 0; n < 4; n++) submit_plain(env.rng.range(0, env.num_dies - 1), 3'b001);
      env.wait_done(1000000, env.test_name);
      if (env.sb.rebuild.ended_with_reads_out == 0)
        env.sb.error("no rebuild ended with member reads out, so the case was not reached");
      if (env.sb.rebuild.late_results == 0)
        env.sb.error("no member read returned after its rebuild ended");
      finish_test(100000, 1, 1);
    endtask

    // R9: a member die that times out every read gets two reads and no third
    task rb_dead_member();
      ndb_stripe s;
      int own;
      int page;
      int dead;
      start(8, 0, 32'd20000, 16);
      clean_dies();
      for (int n = 0; n < 2; n++) begin
        s = make_stripe(random_dies(4));
        own = s.data_die(env.rng);
        page = env.rng.range(0, 2);
        dead = (n == 1) ? int'(s.parity_die) : s.other_member(env.rng, own, 0);
        member_fault(s, dead, page, F_DROP_RSP, 6);
        env.submit(stripe_job(s, own, page, 1));
        $display("[%0t] rb_dead_member: die %0d lost, member %0d never answers", $time, own, dead);
      end
      env.wait_done(2000000, env.test_name);
      if (env.sb.expected[CNT_TIMEOUTS] != 4)
        env.sb.error($sformatf(
                     "%0d member reads timed out, expected 4", env.sb.expected[CNT_TIMEOUTS]));
      finish_test(100000, 0, 2);
    endtask

    // Two jobs want the buffer at once while every die carries ordinary reads
    task rb_contention();
      ndb_stripe a;
      ndb_stripe b;
      start(8, 1, 32'h0004_0000, 32);
      clean_dies();
      env.job_per_mille = 900;
      a = make_stripe(random_dies(env.num_dies / 2 + 1));
      b = make_stripe(all_dies());
      for (int d = 0; d < env.num_dies; d++) submit_plain(d, 3'b011);
      env.submit(stripe_job(a, a.data_die(env.rng), env.rng.range(0, 2), 1));
      env.submit(stripe_job(b, b.data_die(env.rng), env.rng.range(0, 2), 1));
      for (int d = 0; d < env.num_dies; d++) submit_plain(d, 3'b101);
      $display("[%0t] rb_contention: two lost codewords among %0d ordinary jobs", $time,
               env.pending.size() - 2);
      finish_test(3000000, 2, 0);
    endtask

    // Reset in the middle of a rebuild, an access in the first cycle after, then a rebuild
    task rb_reset();
      ndb_stripe s;
      start(8, 0, 32'h0004_0000, 16);
      clean_dies();
      s = make_stripe(all_dies());
      env.submit(stripe_job(s, s.data_die(env.rng), env.rng.range(0, 2), 1));
      begin
        longint start_cycle = env.clock.now;
        while (env.sb.rebuild.member_reads < 2 && env.clock.now - start_cycle < 400000)
        env.wait_cycles(1);
      end
      if (env.sb.rebuild.member_reads < 2) env.sb.error("the rebuild never read its members");
      env.wait_cycles(env.rng.range(0, 1500));
      $display("[%0t] rb_reset: reset with %0d member reads sent", $time,
               env.sb.rebuild.member_reads);
      env.fw.stop_service();
      env.assert_reset(env.rng.range(1, 5));

      // A job and a register read in the first cycle after reset
      submit_plain(env.rng.range(0, env.num_dies - 1), 3'b001);
      env.first_cycle_job = 1;
      env.release_reset();
      begin
        bit [31:0] id;
        bit slverr;
        env.fw.bus.get(1);
        env.fw.access_now(0, R_ID, 0, id, slverr);
        env.fw.bus.put(1);
        if (id != 32'h4E44_4201 || slverr)
          env.sb.error($sformatf("first-cycle ID read gave %h, error %0d", id, slverr));
      end
      configure(8, 0, 32'h0004_0000, 16);
      fork
        env.fw.service();
      join_none
      s = make_stripe(all_dies());
      env.submit(stripe_job(s, s.data_die(env.rng), env.rng.range(0, 2), 1));
      finish_test(3000000, 1, 0);
    endtask

    // Word of a stored payload as it sits in a hard-decision or buffer word
    function col_t payload_word(const ref payload_t data, input int unsigned index);
      col_t word;
      for (int k = 0; k < 32; k++) word[8*k+:8] = data[32*index+k];
      return word;
    endfunction

    // Index of the payload word that equals a word seen on a port, or -1
    function int find_word(const ref payload_t data, input col_t word);
      for (int w = 0; w < INFO_COLUMNS; w++) if (payload_word(data, w) == word) return w;
      return -1;
    endfunction

    // One flipped buffer word is one data-path error; the word must hold the
    // data that the buffer should hold at that point
    function void count_buffer_fault(string what, const ref payload_t want_data);
      int index;
      if (buffer_fault.hits != 1) begin
        env.sb.error($sformatf("the %s buffer read was never reached", what));
        return;
      end
      env.sb.expected[CNT_DP_ERRORS]++;
      index = find_word(want_data, buffer_fault.word_seen);
      if (index < 0)
        env.sb.error($sformatf("the %s buffer read did not carry the expected member data", what));
      else
        $display(
            "[%0t] %s: flipped the %s read of payload word %0d", $time, env.test_name, what, index
        );
    endfunction

    // Rebuild end 3: a CRC error on a word read back from the rebuild buffer,
    // first while the rebuilt codeword is checked, then in the XOR of the
    // second member of a three-die stripe
    task rb_buffer_error();
      ndb_stripe s;
      ndb_job j;
      ndb_wordline line;
      int own;
      int page;
      int first;
      int second;
      start(8, 0, 32'h0004_0000, 16);
      clean_dies();

      // Arm the checker's read of the rebuilt codeword
      s = make_stripe(random_dies(4));
      own = s.data_die(env.rng);
      page = env.rng.range(0, 2);
      j = stripe_job(s, own, page, 1);
      env.sb.rebuild.plan_check_error(j);
      buffer_fault.on_check = 1;
      buffer_fault.index = RESUME_WORD;
      buffer_fault.hits = 0;
      buffer_fault.armed = 1;
      env.submit(j);
      $display("[%0t] rb_buffer_error: die %0d lost in a 4-die stripe, check read %0d corrupted",
               $time, own, RESUME_WORD);
      env.wait_done(1000000, env.test_name);
      buffer_fault.armed = 0;
      count_buffer_fault("check", stripe_data[own][page]);

      // Hold back the second member so that the first is written before it
      s = make_stripe(random_dies(3));
      own = s.data_die(env.rng);
      page = env.rng.range(0, 2);
      second = s.other_member(env.rng, own, 1);
      first = s.other_member(env.rng, own, 1);
      while (first == second) first = s.other_member(env.rng, own, 1);
      member_fault(s, second, page, F_DELAY_RSP, 1);
      j = stripe_job(s, own, page, 1);
      env.sb.rebuild.plan_buffer_error(j, second);
      line = env.flash.line(4'(second), s.row, s.cw_index);
      buffer_fault.on_check = 0;
      buffer_fault.first_word = payload_word(line.payload[page], 0);
      buffer_fault.index = RESUME_WORD;
      buffer_fault.hits = 0;
      buffer_fault.armed = 1;
      env.submit(j);
      $display(
          "[%0t] rb_buffer_error: die %0d lost, member %0d written, XOR of member %0d corrupted",
          $time, own, first, second);
      env.wait_done(1000000, env.test_name);
      buffer_fault.armed = 0;
      line = env.flash.line(4'(first), s.row, s.cw_index);
      count_buffer_fault("XOR", line.payload[page]);
      if (env.sb.rebuild.buffer_errors != 2)
        env.sb.error($sformatf(
                     "the model saw %0d buffer errors, expected 2", env.sb.rebuild.buffer_errors));
      finish_test(100000, 1, 1);
    endtask

    // Rebuild end 4: every member passes, but the rebuilt codeword fails the
    // job's reference tag, then its application tag under a partial mask
    task rb_check_fail();
      ndb_stripe s;
      ndb_job j;
      int own;
      int page;
      start(8, 0, 32'h0004_0000, 16);
      clean_dies();
      for (int n = 0; n < 2; n++) begin
        s = make_stripe(random_dies(env.num_dies > 8 ? 5 : 4));
        own = s.data_die(env.rng);
        page = env.rng.range(0, 2);
        j = stripe_job(s, own, page, 1);
        if (n == 0) begin
          j.lba[31:0] ^= 32'(1) << env.rng.range(0, 31);
        end else begin
          int bit_index = env.rng.range(0, 15);
          j.app_mask = 16'(env.rng.u32()) | (16'(1) << bit_index);
          j.app_tag ^= 16'(1) << bit_index;
        end
        env.submit(j);
        $display("[%0t] rb_check_fail: die %0d lost in a %0d-die stripe, wrong %s", $time, own,
                 $countones(s.dies), n == 0 ? "reference tag" : "application tag");
        env.wait_done(1000000, env.test_name);
      end
      finish_test(100000, 2, 0);
    endtask

    // A member whose hard plane looks erased is decoded and counted: once on
    // its first read only, so its three-level read rebuilds the job, and once
    // on both reads, so the rebuild ends with end 2
    task rb_erased_member();
      ndb_stripe s;
      ndb_job j;
      ndb_wordline saved;
      int own;
      int page;
      int member;
      start(8, 0, 32'h0004_0000, 16);
      clean_dies();

      // Erase a member for its first read, then put its cells back
      s = make_stripe(random_dies(4));
      own = s.data_die(env.rng);
      page = env.rng.range(0, 2);
      member = s.other_member(env.rng, own, 1);
      saved = env.flash.line(4'(member), s.row, s.cw_index);
      env.flash.erase(4'(member), s.row, s.cw_index, page, ERASED_STRAY_ZEROS);
      j = stripe_job(s, own, page, 1);
      env.submit(j);
      $display("[%0t] rb_erased_member: die %0d lost, member %0d reads erased once", $time, own,
               member);
      begin
        longint start_cycle = env.clock.now;
        while (!(env.sb.rebuild.of_job.exists(
            j.uid
        ) && env.sb.rebuild.of_job[j.uid].members[member].requests >= 1) &&
            env.clock.now - start_cycle < 400000)
        env.wait_cycles(1);
      end
      env.flash.lines[env.flash.key(4'(member), s.row, s.cw_index)] = saved;
      env.wait_done(1000000, env.test_name);
      if (env.sb.rebuild.second_reads != 1)
        env.sb.error($sformatf("%0d second member reads, expected 1", env.sb.rebuild.second_reads));

      // Erase a member for good
      s = make_stripe(random_dies(4));
      own = s.data_die(env.rng);
      page = env.rng.range(0, 2);
      member = s.other_member(env.rng, own, 1);
      env.flash.erase(4'(member), s.row, s.cw_index, page, ERASED_STRAY_ZEROS);
      env.submit(stripe_job(s, own, page, 1));
      $display("[%0t] rb_erased_member: die %0d lost, member %0d erased", $time, own, member);
      env.wait_done(1000000, env.test_name);
      if (env.sb.rebuild.erased_planes != 3)
        env.sb.error($sformatf(
                     "the model counted %0d erased member planes, the stimulus makes 3",
                     env.sb.rebuild.erased_planes
                     ));
      finish_test(100000, 1, 1);
    endtask

    task run_test(string name);
      env.test_name = name;
      case (name)
        "rb_recover": rb_recover();
        "rb_two_fail": rb_two_fail();
        "rb_member_retry": rb_member_retry();
        "rebuild_resume": rebuild_resume();
        "rb_back_to_back": rb_back_to_back();
        "rb_early_end": rb_early_end();
        "rb_dead_member": rb_dead_member();
        "rb_contention": rb_contention();
        "rb_reset": rb_reset();
        "rb_buffer_error": rb_buffer_error();
        "rb_check_fail": rb_check_fail();
        "rb_erased_member": rb_erased_member();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask
  endclass

endpackage
