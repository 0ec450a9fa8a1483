// Stripe rebuild engine unit test
module tb_rebuild;
  import ndb_pkg::*;

  parameter int unsigned NUM_DIES = 16;
  parameter int unsigned NUM_JOBS = 64;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned Banks = 4;
  localparam int unsigned Words = HD_WORDS;
  localparam int unsigned MaxAttempts = 2;
  localparam int unsigned MaxQueued = 8;

  typedef logic [HD_WORD_W-1:0] word_t;

  logic clk;
  logic rst_n = 1'b0;
  int unsigned cycle;

  ndb_rb_if rb_if ();
  ndb_hd_rd_if hd_if ();
  ndb_hd_rd_if chk_if ();
  ndb_hd_rd_if out_if ();
  events_t events;

  ndb_rebuild #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .rb    (rb_if.rebuild),
      .hd    (hd_if.reader),
      .chk_rd(chk_if.banks),
      .out_rd(out_if.banks),
      .events(events)
  );

  // Seeded xorshift generator, so a run repeats exactly
  logic [31:0] rng = 32'h1234_5678;

  function automatic logic [31:0] next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int unsigned roll(input int unsigned range);
    return next_random() % range;
  endfunction

  function automatic word_t random_word();
    word_t w;
    for (int i = 0; i < HD_WORD_W / 32; i++) w[32*i+:32] = next_random();
    return w;
  endfunction

  // Reference CRC-32C of a stored word, byte k in bits 8k+7:8k
  function automatic crc_t word_crc(input word_t w);
    return ndb_tb_crc_pkg::crc32c_word(ndb_tb_crc_pkg::crc_word_t'(w), HD_WORD_W / 8);
  endfunction

  // Clock, cycle count and watchdog
  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WatchdogCycles),
      .PRINT_LIMIT(30)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  // Scenario of the rebuild in progress, per die and attempt
  job_id_t                     job;
  logic         [   DIE_W-1:0] own_die;
  logic         [STRIPE_W-1:0] stripe;
  bit                          member             [NUM_DIES];
  word_t                       payload            [NUM_DIES] [      Words];
  bit                          plan_pass          [NUM_DIES] [MaxAttempts];
  int unsigned                 plan_delay         [NUM_DIES] [MaxAttempts];
  int                          plan_corrupt       [NUM_DIES] [MaxAttempts];
  bit                          expect_ok;
  rebuild_end_e                expect_end;
  bit                          check_passed_exact;

  // What the sequencer side saw
  int unsigned                 attempts           [NUM_DIES];
  bit                          out_now            [NUM_DIES];
  bit                          last_failed        [NUM_DIES];
  bit                          passed_read        [NUM_DIES];
  bit                          late               [NUM_DIES];
  bit                          read_twice         [NUM_DIES];
  bit                          end_seen;
  bit                          done_seen;
  bit                          done_ok_seen;
  int unsigned                 dp_events;
  int unsigned                 rebuilt_events;
  int unsigned                 failed_events;
  int unsigned                 mrd_count;

  // Job order of grants, taken from the first read of each job
  job_id_t                     grant_order        [       $];
  job_id_t                     done_order         [       $];
  job_id_t                     last_mrd_job;
  bit                          any_mrd;

  // Hard-decision banks lent to the engine
  word_t                       bank_data          [   Banks] [      Words];
  crc_t                        bank_crc           [   Banks] [      Words];
  bit                          bank_lent          [   Banks];
  int unsigned                 lent_count;

  // Member reads waiting for their result
  typedef struct {
    logic [DIE_W-1:0] die;
    int unsigned attempt;
    int unsigned due;
  } pending_t;
  pending_t pending[$];

  int unsigned mrd_ready_pct = 70;
  int unsigned hd_ready_pct = 70;
  int unsigned rel_ready_pct = 70;
  int unsigned done_ready_pct = 70;

  // Sequencer: take member reads
  always @(posedge clk) begin
    if (rst_n && rb_if.mrd_valid && rb_if.mrd_ready) begin
      automatic int d = int'(rb_if.mrd_die);
      automatic pending_t p;
      mrd_count++;
      if (!any_mrd || rb_if.mrd_job != last_mrd_job) grant_order.push_back(rb_if.mrd_job);
      any_mrd = 1'b1;
      last_mrd_job = rb_if.mrd_job;
      if (rb_if.mrd_job != job) begin
        harness.fail($sformatf("member read for job %0d, owner is job %0d", rb_if.mrd_job, job));
      end else if (int'(d) >= NUM_DIES || !member[d]) begin
        harness.fail($sformatf("member read of die %0d, not a member", d));
      end else if (attempts[d] >= MaxAttempts) begin
        harness.fail($sformatf("third read of die %0d", d));
      end else begin
        if (rb_if.mrd_sense != ((attempts[d] == 0) ? SENSE_HARD : SENSE_SOFT3)) begin
          harness.fail($sformatf(
                       "die %0d read %0d with sense %s", d, attempts[d], rb_if.mrd_sense.name()));
        end
        if (out_now[d]) harness.fail($sformatf("second read of die %0d while one is out", d));
        if (attempts[d] == 1) read_twice[d] = 1'b1;
        if (end_seen) late[d] = 1'b1;
        out_now[d] = 1'b1;
        p.die = d;
        p.attempt = attempts[d];
        p.due = cycle + plan_delay[d][attempts[d]];
        pending.push_back(p);
        attempts[d]++;
      end
    end
  end

  // Sequencer: settle the reads that are due, one a cycle, passes into a free bank
  always @(negedge clk) begin
    rb_if.mres_valid <= 1'b0;
    if (rst_n) begin
      for (int i = 0; i < pending.size(); i++) begin
        if (pending[i].due <= cycle) begin
          automatic pending_t p = pending[i];
          automatic int free_bank = -1;
          if (plan_pass[p.die][p.attempt]) begin
            for (int b = Banks - 1; b >= 0; b--) if (!bank_lent[b]) free_bank = b;
            if (free_bank < 0) continue;
            for (int w = 0; w < Words; w++) begin
              bank_data[free_bank][w] = payload[p.die][w];
              bank_crc[free_bank][w]  = word_crc(payload[p.die][w]);
            end
            if (plan_corrupt[p.die][p.attempt] >= 0) begin
              bank_crc[free_bank][plan_corrupt[p.die][p.attempt]] ^= 32'h0000_0100;
            end
            bank_lent[free_bank] = 1'b1;
            lent_count++;
          end
          rb_if.mres_valid <= 1'b1;
          rb_if.mres_job   <= job;
          rb_if.mres_die   <= p.die;
          rb_if.mres_pass  <= plan_pass[p.die][p.attempt];
          rb_if.mres_core  <= core_id_t'((free_bank < 0 ? 0 : free_bank) / 2);
          rb_if.mres_bank  <= bank_id_t'((free_bank < 0 ? 0 : free_bank) % 2);
          out_now[p.die] = 1'b0;
          if (!end_seen) begin
            last_failed[p.die] = !plan_pass[p.die][p.attempt];
            passed_read[p.die] = plan_pass[p.die][p.attempt];
            if (!plan_pass[p.die][p.attempt] && p.attempt == MaxAttempts - 1) begin
              end_seen = 1'b1;
              for (int d = 0; d < NUM_DIES; d++) if (out_now[d]) late[d] = 1'b1;
            end
          end
          pending.delete(i);
          break;
        end
      end
    end
  end

  // Sequencer: take banks back, and the end report
  always @(posedge clk) begin
    if (rst_n && rb_if.rel_valid && rb_if.rel_ready) begin
      automatic int b = 2 * int'(rb_if.rel_core) + int'(rb_if.rel_bank);
      if (!bank_lent[b]) harness.fail($sformatf("bank %0d handed back and not lent", b));
      bank_lent[b] = 1'b0;
      lent_count--;
    end
    if (rst_n && rb_if.done_valid && rb_if.done_ready) begin
      done_order.push_back(rb_if.done_job);
      check_done();
    end
    if (rst_n) begin
      if (events.dp_error[DP_SRC_REBUILD]) begin
        dp_events++;
        // The buffer error ends the rebuild: reads out now are failures
        if (expect_end == RB_END_BUFFER_ERROR && !end_seen) begin
          end_seen = 1'b1;
          for (int d = 0; d < NUM_DIES; d++) if (out_now[d]) late[d] = 1'b1;
        end
      end
      if (events.rebuild_done) rebuilt_events++;
      if (events.rebuild_failed) failed_events++;
      begin
        automatic events_t others = events;
        others.dp_error[DP_SRC_REBUILD] = 1'b0;
        others.rebuild_done = 1'b0;
        others.rebuild_failed = 1'b0;
        if (others != '0) harness.fail("event outside the rebuild fields");
      end
    end
  end

  // Random readiness on the sequencer side and the banks
  always @(negedge clk) begin
    rb_if.mrd_ready  <= rst_n && (roll(100) < mrd_ready_pct);
    rb_if.rel_ready  <= rst_n && (roll(100) < rel_ready_pct);
    rb_if.done_ready <= rst_n && (roll(100) < done_ready_pct);
  end

  // Member banks with random acceptance and the fixed latency
  logic bank_stage1_valid;
  logic bank_stage2_valid;
  int unsigned bank_stage1_index;
  int unsigned bank_stage2_index;
  word_addr_t bank_stage1_addr;
  word_addr_t bank_stage2_addr;
  logic bank_ready_roll;

  always @(negedge clk) bank_ready_roll <= roll(100) < hd_ready_pct;
  assign hd_if.req_ready = rst_n && hd_if.req_valid && bank_ready_roll;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_stage1_valid <= 1'b0;
      bank_stage2_valid <= 1'b0;
    end else begin
      if (hd_if.req_valid && hd_if.req_ready) begin
        automatic int b = 2 * int'(hd_if.req_core) + int'(hd_if.req_bank);
        if (!bank_lent[b]) harness.fail($sformatf("engine read bank %0d that it does not hold", b));
        if (int'(hd_if.req_addr) >= Words) harness.fail("bank read past the last word");
        if (hd_if.req_source != SRC_HD_BANK)
          harness.fail("member bank read with the rebuild source");
      end
      bank_stage1_valid <= hd_if.req_valid && hd_if.req_ready;
      bank_stage1_index <= 2 * int'(hd_if.req_core) + int'(hd_if.req_bank);
      bank_stage1_addr  <= hd_if.req_addr;
      bank_stage2_valid <= bank_stage1_valid;
      bank_stage2_index <= bank_stage1_index;
      bank_stage2_addr  <= bank_stage1_addr;
    end
  end

  assign hd_if.rsp_valid = bank_stage2_valid;
  assign hd_if.rsp_data  = bank_data[bank_stage2_index%Banks][bank_stage2_addr%Words];
  assign hd_if.rsp_crc   = bank_crc[bank_stage2_index%Banks][bank_stage2_addr%Words];

  // Expected summary and buffer, from what the sequencer side saw
  function automatic void check_done();
    logic [STRIPE_W-1:0] exp_failed;
    logic [STRIPE_W-1:0] exp_retried;
    logic [STRIPE_W-1:0] exp_passed;
    logic [STRIPE_W-1:0] could_pass;
    rebuild_sum_t sum;
    sum = rb_if.done_sum;
    done_seen = 1'b1;
    done_ok_seen = rb_if.done_ok;
    exp_failed = '0;
    exp_retried = '0;
    exp_passed = '0;
    could_pass = '0;
    for (int d = 0; d < NUM_DIES; d++) begin
      if (read_twice[d]) exp_retried[d] = 1'b1;
      if (member[d] && (last_failed[d] || late[d])) exp_failed[d] = 1'b1;
      if (member[d] && passed_read[d] && !late[d]) could_pass[d] = 1'b1;
      if (member[d]) exp_passed[d] = 1'b1;
    end
    if (rb_if.done_job != job)
      harness.fail($sformatf("end of job %0d, owner is %0d", rb_if.done_job, job));
    if (rb_if.done_ok != expect_ok)
      harness.fail($sformatf("end ok %0d, expected %0d", rb_if.done_ok, expect_ok));
    if (sum.end_reason != expect_end) begin
      harness.fail($sformatf("end reason %s, expected %s", sum.end_reason.name(), expect_end.name()
                   ));
    end
    if (sum.members_retried != exp_retried) begin
      harness.fail($sformatf(
                   "members read twice %04h, expected %04h", sum.members_retried, exp_retried));
    end
    if (expect_ok || check_passed_exact) begin
      if (sum.members_passed != (expect_ok ? exp_passed : could_pass)) begin
        harness.fail($sformatf(
                     "members passed %04h, expected %04h",
                     sum.members_passed,
                     expect_ok ? exp_passed : could_pass
                     ));
      end
    end else if ((sum.members_passed & ~could_pass) != '0) begin
      harness.fail($sformatf("members passed %04h, only %04h could", sum.members_passed, could_pass
                   ));
    end
    if (sum.members_failed != (expect_ok ? '0 : exp_failed)) begin
      harness.fail($sformatf("members failed %04h, expected %04h", sum.members_failed, exp_failed));
    end
    if (lent_count != 0) harness.fail($sformatf("end with %0d banks not handed back", lent_count));
    if (pending.size() != 0) harness.fail("end with member reads out");
  endfunction

  // Read the whole buffer through one port and compare with the reference XOR
  task automatic check_buffer(input bit use_out);
    word_t expect_word[Words];
    int unsigned answered;
    int unsigned issued;
    word_addr_t flight[$];
    for (int w = 0; w < Words; w++) begin
      expect_word[w] = '0;
      for (int d = 0; d < NUM_DIES; d++) if (member[d]) expect_word[w] ^= payload[d][w];
    end
    answered = 0;
    issued   = 0;
    while (answered < Words) begin
      @(negedge clk);
      if (use_out) begin
        out_if.req_valid  = issued < Words;
        out_if.req_addr   = word_addr_t'(issued);
        out_if.req_source = SRC_REBUILD;
      end else begin
        chk_if.req_valid  = issued < Words;
        chk_if.req_addr   = word_addr_t'(issued);
        chk_if.req_source = SRC_REBUILD;
      end
      @(posedge clk);
      if (use_out ? (out_if.req_valid && out_if.req_ready) : (chk_if.req_valid && chk_if.req_ready)) begin
        flight.push_back(word_addr_t'(issued));
        issued++;
      end
      if (use_out ? out_if.rsp_valid : chk_if.rsp_valid) begin
        automatic word_addr_t a = flight.pop_front();
        automatic word_t data = use_out ? out_if.rsp_data : chk_if.rsp_data;
        automatic crc_t crc = use_out ? out_if.rsp_crc : chk_if.rsp_crc;
        if (data != expect_word[a])
          harness.fail($sformatf("buffer word %0d differs from the XOR of the members", a));
        if (crc != word_crc(data))
          harness.fail($sformatf("buffer word %0d stored with a wrong CRC", a));
        answered++;
      end
    end
    @(negedge clk);
    chk_if.req_valid = 1'b0;
    out_if.req_valid = 1'b0;
  endtask

  // Set up a rebuild: stripe, payloads and a clean plan
  task automatic plan_rebuild(input job_id_t new_job, input int unsigned dies, input int own);
    job = new_job;
    own_die = DIE_W'(own);
    stripe = '0;
    for (int d = 0; d < dies; d++) stripe[d] = 1'b1;
    for (int d = 0; d < NUM_DIES; d++) begin
      member[d] = stripe[d] && (d != own);
      for (int w = 0; w < Words; w++) payload[d][w] = random_word();
      for (int a = 0; a < MaxAttempts; a++) begin
        plan_pass[d][a] = 1'b1;
        plan_delay[d][a] = 20 + roll(400);
        plan_corrupt[d][a] = -1;
      end
      attempts[d] = 0;
      out_now[d] = 1'b0;
      last_failed[d] = 1'b0;
      passed_read[d] = 1'b0;
      late[d] = 1'b0;
      read_twice[d] = 1'b0;
    end
    expect_ok = 1'b1;
    expect_end = RB_END_REBUILT;
    check_passed_exact = 1'b0;
    end_seen = 1'b0;
    done_seen = 1'b0;
  endtask

  // Offer the start, wait for the end, check the buffer and free it
  task automatic run_rebuild(input string name, input bit immediate = 1'b0);
    if (!immediate) @(negedge clk);
    rb_if.start_valid       = 1'b1;
    rb_if.start_job         = job;
    rb_if.start_die         = own_die;
    rb_if.start_stripe_mask = stripe;
    rb_if.start_parity_die  = DIE_W'(0);
    @(posedge clk);
    while (!rb_if.start_ready) @(posedge clk);
    @(negedge clk);
    rb_if.start_valid = 1'b0;
    wait (done_seen);
    if (done_ok_seen) begin
      check_buffer(roll(2) == 1);
      @(negedge clk);
      rb_if.free_valid = 1'b1;
      rb_if.free_job   = job;
      @(negedge clk);
      rb_if.free_valid = 1'b0;
    end
    $display("cycle %0d: %s: job %0d ended, %0d errors so far", cycle, name, job, harness.errors);
  endtask

  word_addr_t scramble_addr;
  word_t scramble_data;
  crc_t scramble_crc;
  crc_t bad_crc;

  // Fill the buffer with random words and CRCs through its write port while
  // reset holds the engine, so no stale word is known to the test
  task automatic scramble_buffer();
    rst_n = 1'b0;
    force u_dut.buf_wr_en = 1'b1;
    force u_dut.buf_wr_addr = scramble_addr;
    force u_dut.buf_wr_data = scramble_data;
    force u_dut.buf_wr_crc = scramble_crc;
    for (int w = 0; w < Words; w++) begin
      scramble_addr = word_addr_t'(w);
      scramble_data = random_word();
      scramble_crc  = next_random();
      @(negedge clk);
    end
    release u_dut.buf_wr_en;
    release u_dut.buf_wr_addr;
    release u_dut.buf_wr_data;
    release u_dut.buf_wr_crc;
  endtask

  // Store one word of the first member with a flipped CRC bit
  task automatic corrupt_buffer_word(input word_addr_t target);
    forever begin
      @(negedge clk);
      if (u_dut.u_xor.write_valid_q && u_dut.u_xor.write_addr_q == target) begin
        bad_crc = u_dut.u_xor.write_crc_q ^ 32'h0001_0000;
        force u_dut.buf_wr_crc = bad_crc;
        @(negedge clk);
        release u_dut.buf_wr_crc;
        break;
      end
    end
  endtask

  initial begin
    int unsigned expected_dp;
    int unsigned expected_rebuilt;
    int unsigned expected_failed;
    int first_die;
    int next_die;
    int unsigned mrd_base;
    job_id_t jobs[3];
    if (!$value$plusargs("seed=%d", rng)) rng = 32'h1234_5678;
    rng = rng ^ 32'h9E37_79B9;
    void'(next_random());
    rb_if.start_valid = 1'b0;
    rb_if.free_valid  = 1'b0;
    chk_if.req_valid  = 1'b0;
    chk_if.req_core   = '0;
    chk_if.req_bank   = '0;
    chk_if.req_source = SRC_REBUILD;
    out_if.req_valid  = 1'b0;
    out_if.req_core   = '0;
    out_if.req_bank   = '0;
    out_if.req_source = SRC_REBUILD;
    for (int b = 0; b < Banks; b++) bank_lent[b] = 1'b0;
    expected_dp = 0;
    expected_rebuilt = 0;
    expected_failed = 0;
    $display("tb_rebuild: %0d dies, %0d jobs", NUM_DIES, NUM_JOBS);

    // Reset, then a start in the first cycle after it
    repeat (5) @(negedge clk);
    $display("phase 0: buffer filled with random words in reset");
    scramble_buffer();
    plan_rebuild(6'd3, NUM_DIES, 2);
    rst_n = 1'b1;
    $display("phase 1: start in the first cycle after reset, every member passes");
    run_rebuild("first after reset", 1'b1);
    expected_rebuilt++;

    $display("phase 2: back to back from a scrambled buffer");
    scramble_buffer();
    @(negedge clk);
    rst_n = 1'b1;
    plan_rebuild(6'd9, NUM_DIES, NUM_DIES - 1);
    run_rebuild("scrambled 1");
    plan_rebuild(6'd10, NUM_DIES, 0);
    run_rebuild("scrambled 2");
    expected_rebuilt += 2;

    $display("phase 3: first reads fail, second reads pass");
    plan_rebuild(6'd11, NUM_DIES, 5);
    for (int d = 0; d < NUM_DIES; d++) if (roll(3) == 0) plan_pass[d][0] = 1'b0;
    run_rebuild("retries");
    expected_rebuilt++;

    $display("phase 4: a member fails both reads with others in flight");
    plan_rebuild(6'd12, NUM_DIES, 1);
    plan_pass[0][0]  = 1'b0;
    plan_pass[0][1]  = 1'b0;
    plan_delay[0][0] = 5;
    plan_delay[0][1] = 5;
    for (int d = 2; d < NUM_DIES; d++) plan_delay[d][0] = 300 + roll(300);
    plan_pass[3][0] = 1'b0;
    expect_ok = 1'b0;
    expect_end = RB_END_MEMBER_FAILED;
    check_passed_exact = 1'b1;
    run_rebuild("member failed");
    expected_failed++;
    // Late members must not show in the next owner's buffer
    plan_rebuild(6'd13, NUM_DIES, 4);
    run_rebuild("after the failure");
    expected_rebuilt++;

    $display("phase 5: bank word error halfway through a member, and the first member");
    plan_rebuild(6'd14, NUM_DIES, 7);
    first_die = (own_die == 0) ? 1 : 0;
    next_die  = first_die + 1;
    if (next_die == int'(own_die)) next_die++;
    plan_delay[first_die][0]   = 5;
    plan_corrupt[first_die][0] = 60;
    plan_delay[first_die][1]   = 2000;
    for (int d = 0; d < NUM_DIES; d++) if (d != first_die) plan_delay[d][0] = 400 + roll(400);
    plan_corrupt[next_die][0] = 70;
    plan_delay[next_die][0]   = 900;
    run_rebuild("resume");
    expected_rebuilt++;
    expected_dp += 2;
    for (int d = 0; d < NUM_DIES; d++) begin
      if (read_twice[d] != (d == first_die || d == next_die)) begin
        harness.fail($sformatf("die %0d read twice %0d", d, read_twice[d]));
      end
    end

    $display("phase 6: a buffer word error ends the rebuild");
    plan_rebuild(6'd15, NUM_DIES, 0);
    plan_delay[1][0] = 5;
    plan_delay[2][0] = 1000;
    for (int d = 3; d < NUM_DIES; d++) plan_delay[d][0] = 5000 + roll(100);
    expect_ok  = 1'b0;
    expect_end = RB_END_BUFFER_ERROR;
    fork
      run_rebuild("buffer error");
      corrupt_buffer_word(word_addr_t'(5));
    join
    expected_failed++;
    expected_dp++;

    $display("phase 7: a stripe with no other member");
    plan_rebuild(6'd16, 1, 0);
    expect_ok  = 1'b0;
    expect_end = RB_END_NO_MEMBERS;
    run_rebuild("no members");
    expected_failed++;

    $display("phase 8: three jobs waiting for the buffer");
    grant_order.delete();
    done_order.delete();
    any_mrd = 1'b0;
    begin
      jobs[0] = 6'd20;
      jobs[1] = 6'd21;
      jobs[2] = 6'd22;
      plan_rebuild(jobs[0], NUM_DIES, 0);
      @(negedge clk);
      for (int i = 0; i < 3; i++) begin
        rb_if.start_valid       = 1'b1;
        rb_if.start_job         = jobs[i];
        rb_if.start_die         = DIE_W'(i);
        rb_if.start_stripe_mask = '1;
        rb_if.start_parity_die  = '0;
        @(posedge clk);
        if (!rb_if.start_ready) harness.fail("start refused with room in the queue");
        @(negedge clk);
      end
      rb_if.start_valid = 1'b0;
      for (int i = 0; i < 3; i++) begin
        wait (done_seen);
        if (!done_ok_seen) harness.fail("queued rebuild failed");
        check_buffer(1'b0);
        @(negedge clk);
        rb_if.free_valid = 1'b1;
        rb_if.free_job   = jobs[i];
        $display("cycle %0d: queued job %0d ended", cycle, jobs[i]);
        // The next job is granted right after the free, so plan it now
        if (i < 2) plan_rebuild(jobs[i+1], NUM_DIES, i + 1);
        @(negedge clk);
        rb_if.free_valid = 1'b0;
      end
      if (grant_order.size() != 3 || done_order.size() != 3)
        harness.fail("queued jobs not all served");
      for (int i = 0; i < 3 && i < grant_order.size(); i++) begin
        if (grant_order[i] != jobs[i])
          harness.fail($sformatf("grant %0d went to job %0d", i, grant_order[i]));
      end
      expected_rebuilt += 3;
    end

    $display("phase 9: reset in the middle of a rebuild, then a start in the next cycle");
    plan_rebuild(6'd30, NUM_DIES, 3);
    mrd_base = mrd_count;
    @(negedge clk);
    rb_if.start_valid       = 1'b1;
    rb_if.start_job         = job;
    rb_if.start_die         = own_die;
    rb_if.start_stripe_mask = stripe;
    @(negedge clk);
    rb_if.start_valid = 1'b0;
    wait (mrd_count > mrd_base + 4 && u_dut.xor_busy);
    repeat (roll(50)) @(negedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    pending.delete();
    for (int b = 0; b < Banks; b++) bank_lent[b] = 1'b0;
    lent_count = 0;
    plan_rebuild(6'd31, NUM_DIES, 6);
    rst_n = 1'b1;
    run_rebuild("after reset", 1'b1);
    expected_rebuilt++;

    $display("phase 10: random rebuilds");
    for (int i = 0; i < 6; i++) begin
      plan_rebuild(job_id_t'(40 + i), 2 + roll(NUM_DIES - 1), roll(NUM_DIES));
      for (int d = 0; d < NUM_DIES; d++) begin
        if (roll(5) == 0) plan_pass[d][0] = 1'b0;
        if (roll(8) == 0) plan_corrupt[d][0] = roll(Words);
      end
      run_rebuild("random");
      for (int d = 0; d < NUM_DIES; d++) begin
        if (member[d] && plan_pass[d][0] && plan_corrupt[d][0] >= 0) expected_dp++;
      end
      expected_rebuilt++;
    end

    repeat (20) @(negedge clk);
    // Events since the last reset
    if (dp_events != expected_dp) begin
      harness.fail($sformatf("%0d data-path events, expected %0d", dp_events, expected_dp));
    end
    if (rebuilt_events != expected_rebuilt || failed_events != expected_failed) begin
      harness.fail($sformatf(
                   "%0d rebuilt and %0d failed events, expected %0d and %0d",
                   rebuilt_events,
                   failed_events,
                   expected_rebuilt,
                   expected_failed
                   ));
    end
    $display("events: %0d rebuilt, %0d failed, %0d data-path", rebuilt_events, failed_events,
             dp_events);
    harness.finish("errors");
  end

endmodule
