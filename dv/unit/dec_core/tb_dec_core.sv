// Decoder core testbench

module tb_dec_core;
  import ndb_pkg::*;
  import ndb_tb_crc_pkg::*;
  import ndb_code_pkg::*;
  import ndb_encoder_pkg::*;
  import ndb_dec_model_pkg::*;
  import tb_dec_stim_pkg::*;
  import tb_dec_check_pkg::*;

  localparam int DecodeMargin = 2000;

  // Seeds tried for a word that converges only by the check pass
  localparam int CheckPassSearch = 64;

  // Largest posterior, a channel LLR and four messages of the same sign
  localparam int PostPeak = LLR_LIMIT + 4 * MSG_LIMIT;

  // Noise deviations of raw error rates 0.008, 0.012 and 0.0156
  localparam real SigmaEasy = 0.4151;
  localparam real SigmaMiddle = 0.4430;
  localparam real SigmaReference = 0.4641;


  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   failures = 0;
  int   seed = 1;
  bit   notrace = 0;
  bit   long_run = 0;
  int   soft_levels = 0;
  bit   saturation = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  tb_dec_bench bench (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Model comparison, with the trace where the core has it
`ifdef NDB_CORE_TRACE
  dec_checker comparator = new(1);
`else
  dec_checker comparator = new(0);
`endif

  // Hard-decision banks
  logic [HD_WORD_W-1:0] hd_mem[BANKS_PER_CORE][HD_WORDS];

  // Collect every port and trace event, by decode in start order
  capture active[$];
  capture finished[$];
  int accepted_starts = 0;
  int stray_events = 0;

  // Oldest running decode that reads a given LLR bank
  function automatic capture reader_of(int bank);
    foreach (active[k])
    if (active[k].llr_bank == bank && active[k].llr_done_count == 0) return active[k];
    foreach (active[k]) if (active[k].llr_bank == bank) return active[k];
    return null;
  endfunction

  int aborted_decodes = 0;

  always @(posedge clk) begin
    // Outputs stay quiet in reset, and a decode cut by reset never reports
    if (!rst_n) begin
      if (bench.dec_if.start_ready[0] || bench.dec_if.done_valid[0] || bench.dec_if.llr_done[0] || bench.llr_rd_if.req_valid[0]
          || bench.hd_wr_if.valid[0]) begin
        $display("  FAIL: ready or valid output high in reset at cycle %0d", cycle);
        stray_events++;
      end
      aborted_decodes += active.size();
      active.delete();
    end

    if (rst_n) begin
      automatic capture oldest = active.size() != 0 ? active[0] : null;

      if (bench.dec_if.start_valid[0] && bench.dec_if.start_ready[0]) begin
        automatic capture started = new();
        accepted_starts++;
        started.start_cycle = cycle;
        started.job = bench.dec_if.start_job[0];
        started.llr_bank = int'(bench.dec_if.start_llr_bank[0]);
        started.hd_bank = int'(bench.dec_if.start_hd_bank[0]);
        active.push_back(started);
      end

      if (bench.llr_rd_if.req_valid[0]) begin
        automatic capture reader = reader_of(int'(bench.llr_rd_if.req_bank[0]));
        if (reader == null) begin
          $display("  FAIL: LLR read of bank %0d column %0d at cycle %0d with no decode on it",
                   bench.llr_rd_if.req_bank[0], bench.llr_rd_if.req_addr[0], cycle);
          stray_events++;
        end else begin
          if (reader.first_read_cycle < 0) reader.first_read_cycle = cycle;
          if (int'(bench.llr_rd_if.req_addr[0]) < CW_COLUMNS)
            reader.reads[bench.llr_rd_if.req_addr[0]]++;
          else reader.stray_reads++;
        end
      end

      if (bench.dec_if.llr_done[0]) begin
        automatic capture releaser = null;
        foreach (active[k])
        if (releaser == null && active[k].llr_done_count == 0) releaser = active[k];
        if (releaser == null) releaser = oldest;
        if (releaser == null) begin
          $display("  FAIL: llr_done at cycle %0d with no decode running", cycle);
          stray_events++;
        end else begin
          releaser.llr_done_count++;
          releaser.llr_done_cycle = cycle;
        end
      end

      if (bench.hd_wr_if.valid[0]) begin
        automatic hd_event write = new();
        write.cycle = cycle;
        write.bank = int'(bench.hd_wr_if.bank[0]);
        write.column = int'(bench.hd_wr_if.addr[0]);
        write.data = bench.hd_wr_if.data[0];
        write.crc_ok = bench.crc32c(LLR_WORD_W'(bench.hd_wr_if.data[0]), HD_WORD_W) ==
            bench.hd_wr_if.crc[0];
        if (int'(bench.hd_wr_if.addr[0]) < HD_WORDS)
          hd_mem[bench.hd_wr_if.bank[0]][bench.hd_wr_if.addr[0]] <= bench.hd_wr_if.data[0];
        if (oldest == null) begin
          $display("  FAIL: hard-decision write of column %0d at cycle %0d with no decode running",
                   write.column, cycle);
          stray_events++;
        end else oldest.writes.push_back(write);
      end

`ifdef NDB_CORE_TRACE
      if (oldest == null && (bench.dut.u_trace.post_valid || bench.dut.u_trace.msg_valid || bench.dut.u_trace.synd_valid)) begin
        $display("  FAIL: trace record at cycle %0d with no decode running", cycle);
        stray_events++;
      end
      if (oldest != null && bench.dut.u_trace.post_valid) begin
        automatic trace_event post_record = new();
        post_record.cycle = cycle;
        post_record.iteration = int'(bench.dut.u_trace.post_iter);
        post_record.layer = int'(bench.dut.u_trace.post_layer);
        post_record.column = int'(bench.dut.u_trace.post_column);
        for (int i = 0; i < CODE_Z; i++)
        post_record.value[i] = int'(bench.dut.u_trace.post_value[i]);
        oldest.posts.push_back(post_record);
      end
      if (oldest != null && bench.dut.u_trace.msg_valid) begin
        automatic trace_event msg_record = new();
        msg_record.cycle = cycle;
        msg_record.iteration = int'(bench.dut.u_trace.msg_iter);
        msg_record.layer = int'(bench.dut.u_trace.msg_layer);
        msg_record.column = int'(bench.dut.u_trace.msg_column);
        for (int i = 0; i < CODE_Z; i++) msg_record.value[i] = int'(bench.dut.u_trace.msg_value[i]);
        oldest.msgs.push_back(msg_record);
      end
      if (oldest != null && bench.dut.u_trace.synd_valid) begin
        automatic synd_event synd_record = new();
        synd_record.cycle = cycle;
        synd_record.iteration = int'(bench.dut.u_trace.synd_iter);
        synd_record.layer = int'(bench.dut.u_trace.synd_layer);
        synd_record.weight = int'(bench.dut.u_trace.synd_weight);
        synd_record.flip = bench.dut.u_trace.synd_flip;
        oldest.synds.push_back(synd_record);
      end
`endif

      // Close the oldest record at its result
      if (bench.dec_if.done_valid[0]) begin
        if (oldest == null) begin
          $display("  FAIL: result at cycle %0d with no decode running", cycle);
          stray_events++;
        end else begin
          oldest.done_cycle = cycle;
          oldest.result = bench.dec_if.done_result[0];
          if (bench.dec_if.done_job[0] != oldest.job) begin
            $display("  FAIL: result for job %0d, oldest started job %0d",
                     bench.dec_if.done_job[0], oldest.job);
            stray_events++;
          end
          finished.push_back(active.pop_front());
        end
      end
    end
  end

  // Fill an LLR bank from a word, optionally flipping one data bit after the CRC
  task automatic fill_bank(input int bank, tb_word word, input int corrupt_column = -1);
    for (int c = 0; c < CW_COLUMNS; c++) begin
      logic [LLR_WORD_W-1:0] data;
      for (int i = 0; i < CODE_Z; i++) data[i*LLR_W+:LLR_W] = LLR_W'(word.llr[c][i]);
      bench.write_llr(bank, c, data);
      if (c == corrupt_column) bench.llr_mem[bank][c][LLR_W*37+2] ^= 1'b1;
    end
  endtask

  // Same, one column every few cycles, as the mapper would
  task automatic fill_bank_slowly(input int bank, tb_word word);
    for (int c = 0; c < CW_COLUMNS; c++) begin
      logic [LLR_WORD_W-1:0] data;
      repeat (3) @(negedge clk);
      for (int i = 0; i < CODE_Z; i++) data[i*LLR_W+:LLR_W] = LLR_W'(word.llr[c][i]);
      bench.write_llr(bank, c, data);
    end
  endtask

  function automatic void load_model(ndb_dec_model model, tb_word word);
    for (int c = 0; c < CW_COLUMNS; c++)
    for (int i = 0; i < CODE_Z; i++) model.set_llr(c, i, int'(word.llr[c][i]));
  endfunction

  function automatic dec_cfg_t make_cfg(int cap, bit mode, int beta, int beta_c);
    dec_cfg_t cfg;
    cfg.iter_cap = ITER_W'(cap);
    cfg.cn_mode  = mode ? CN_CORRECTED : CN_OFFSET_MIN_SUM;
    cfg.beta     = BETA_W'(beta);
    cfg.beta_c   = BETA_W'(beta_c);
    return cfg;
  endfunction

  // Offer a start and wait for its handshake
  task automatic start_decode(input int llr_bank, input int hd_bank, input dec_cfg_t cfg,
                              input job_id_t job);
    int accepted_before = accepted_starts;
    int waited = 0;
    @(negedge clk);
    bench.dec_if.start_valid[0]    = 1'b1;
    bench.dec_if.start_llr_bank[0] = bank_id_t'(llr_bank);
    bench.dec_if.start_hd_bank[0]  = bank_id_t'(hd_bank);
    bench.dec_if.start_cfg[0]      = cfg;
    bench.dec_if.start_job[0]      = job;
    while (accepted_starts == accepted_before) begin
      @(negedge clk);
      waited++;
      if (waited > 40 * IterationBudget) begin
        $display("TEST FAILED: watchdog, start of job %0d not accepted after %0d cycles", job,
                 waited);
        $fatal(1);
      end
    end
    bench.dec_if.start_valid[0] = 1'b0;
  endtask

  // Wait for the next result, with a cycle watchdog
  task automatic wait_result(input int cap, output capture record);
    int limit = (cap + 2) * IterationBudget + DecodeMargin;
    int waited = 0;
    while (finished.size() == 0) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        $display("TEST FAILED: watchdog, no result after %0d cycles", waited);
        $fatal(1);
      end
    end
    record = finished.pop_front();
  endtask


  // Run the model, then the core, on one word
  task automatic run_case(input string name, tb_word word, input int cap, input bit mode,
                          input int beta, input int beta_c, input int bank,
                          output ndb_dec_model model, input int corrupt = -1);
    capture record;
    int errors;
    string suffix;
    static int job = 0;
    model = new();
    load_model(model, word);
    model.decode(cap, mode, beta, beta_c);
    fill_bank(bank, word, corrupt);
    for (int c = 0; c < HD_WORDS; c++) hd_mem[bank][c] = 'x;
    suffix = "";
    if (model.check_pass_ran) suffix = ", check pass";
    $display(
        "%s: %0d channel errors, cap %0d, mode %0d, beta %0d, beta_c %0d; model: converged %0d, %0d iterations, synd_weight %0d%s",
        name, word.errors, cap, mode, beta, beta_c, model.converged, model.iterations,
        model.synd_weight, suffix);
    job++;
    start_decode(bank, bank, make_cfg(cap, mode, beta, beta_c), job_id_t'(job));
    wait_result(cap, record);
    errors = comparator.check_decode(name, model, record, bank, corrupt >= 0, corrupt);
    if (corrupt < 0) errors += check_bank(name, model, bank, word);
    report(name, errors);
  endtask

  // The bank must hold the model's last word of every column, and the sent word after a stop
  function automatic int check_bank(string name, ndb_dec_model model, int bank, tb_word word);
    int wrong = 0;
    int wrong_sent = 0;
    for (int c = 0; c < HD_WORDS; c++) begin
      if (model.hd_final_written[c] && hd_mem[bank][c] !== model.hd_final[c]) wrong++;
      if (model.converged && hd_mem[bank][c] !== word.sent[c]) wrong_sent++;
    end
    if (wrong != 0)
      $display("  FAIL %s: %0d bank words differ from the model's last writes", name, wrong);
    if (wrong_sent != 0)
      $display("  %s: converged to a word other than the one sent (%0d columns)", name, wrong_sent);
    return wrong;
  endfunction

  task automatic report(input string name, input int errors);
    if (errors == 0) $display("  %s: matches the model", name);
    else $display("  %s: %0d mismatches", name, errors);
    failures += errors;
  endtask

  // Require a searched case to still have its property
  task automatic require(input bit condition, input string what);
    if (!condition) begin
      $display("  FAIL: case property lost: %s", what);
      failures++;
    end
  endtask

  // First seed from a given one whose 8-error word converges at cap 2 only by the check pass
  // The arithmetic decides which words do, so the model searches a few seeds
  // rather than the test naming one.
  function automatic longint check_pass_seed(longint first, bit mode, int beta, int beta_c);
    for (longint candidate = first; candidate < first + CheckPassSearch; candidate++) begin
      ndb_dec_model probe = new();
      tb_word probe_word = new();
      probe_word.build(candidate, CHANNEL_BSC, 8, 0.0, 0.0);
      load_model(probe, probe_word);
      probe.decode(2, mode, beta, beta_c);
      if (probe.check_pass_ran && probe.converged) return candidate;
    end
    return -1;
  endfunction

  // Index of the first layer ending 13 zero syndromes, flips ignored
  function automatic int zero_syndrome_stop(ndb_dec_model model);
    int run = 0;
    for (int n = 0; n < model.layers_run; n++) begin
      if (model.synd(n / CODE_LAYERS, n % CODE_LAYERS) == 0) run++;
      else run = 0;
      if (run >= 13) return n;
    end
    return -1;
  endfunction

  // Two decodes back to back, the second bank filled while the first decodes
  task automatic back_to_back(input longint unsigned first_seed);
    tb_word words[2];
    ndb_dec_model models[2];
    capture record;
    int errors;
    for (int k = 0; k < 2; k++) begin
      words[k] = new();
      words[k].build(first_seed + longint'(k), CHANNEL_BSC, 30, 0.0, 0.0);
      models[k] = new();
      load_model(models[k], words[k]);
      models[k].decode(16, 1'(k), 1, 1);
    end
    $display("back to back: two words of 30 errors, banks 0 then 1, modes 0 then 1");
    fill_bank(0, words[0]);
    for (int c = 0; c < HD_WORDS; c++) begin
      hd_mem[0][c] = 'x;
      hd_mem[1][c] = 'x;
    end
    for (int c = 0; c < CW_COLUMNS; c++) begin
      bench.llr_mem[1][c] = 'x;
      bench.llr_crc[1][c] = 'x;
    end
    start_decode(0, 0, make_cfg(16, 0, 1, 1), job_id_t'(40));
    fill_bank_slowly(1, words[1]);
    start_decode(1, 1, make_cfg(16, 1, 1, 1), job_id_t'(41));
    wait_result(16, record);
    $display("  first result at cycle %0d, second start accepted at cycle %0d", record.done_cycle,
             active.size() != 0 ? active[0].start_cycle : -1);
    errors = comparator.check_decode("back to back 1", models[0], record, 0, 0, -1);
    errors += check_bank("back to back 1", models[0], 0, words[0]);
    report("back to back 1", errors);
    wait_result(16, record);
    errors = comparator.check_decode("back to back 2", models[1], record, 1, 0, -1);
    errors += check_bank("back to back 2", models[1], 1, words[1]);
    report("back to back 2", errors);
  endtask

  // Reset in the middle of a decode, then a start offered in the first cycle after reset
  task automatic reset_mid_decode(input longint unsigned first_seed);
    tb_word word = new();
    ndb_dec_model model = new();
    capture record;
    int release_cycle;
    int accepted_before;
    int errors;
    int waited = 0;
    $display("reset: a decode cut after 700 cycles, then a start in the first cycle after reset");
    word.build(first_seed, CHANNEL_BSC, 40, 0.0, 0.0);
    fill_bank(0, word);
    start_decode(0, 0, make_cfg(16, 0, 1, 1), job_id_t'(50));
    repeat (700) @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);

    word.build(first_seed + 1, CHANNEL_BSC, 40, 0.0, 0.0);
    load_model(model, word);
    model.decode(16, 1, 1, 1);
    fill_bank(1, word);
    for (int c = 0; c < HD_WORDS; c++) hd_mem[1][c] = 'x;
    accepted_before                = accepted_starts;
    bench.dec_if.start_valid[0]    = 1'b1;
    bench.dec_if.start_llr_bank[0] = 1'b1;
    bench.dec_if.start_hd_bank[0]  = 1'b1;
    bench.dec_if.start_cfg[0]      = make_cfg(16, 1, 1, 1);
    bench.dec_if.start_job[0]      = job_id_t'(51);
    rst_n                          = 1'b1;
    release_cycle                  = cycle;
    while (accepted_starts == accepted_before) begin
      @(negedge clk);
      if (++waited > 100) begin
        $display("TEST FAILED: watchdog, no start accepted within 100 cycles of reset");
        $fatal(1);
      end
    end
    bench.dec_if.start_valid[0] = 1'b0;
    errors = 0;
    if (aborted_decodes != 1) begin
      $display("  FAIL reset: %0d decodes cut by reset, expected 1", aborted_decodes);
      errors++;
    end
    if (active[0].start_cycle != release_cycle + 1) begin
      $display(
          "  FAIL reset: start accepted %0d cycles after reset ended, expected in the first cycle",
          active[0].start_cycle - release_cycle);
      errors++;
    end
    wait_result(16, record);
    errors += comparator.check_decode("after reset", model, record, 1, 0, -1);
    errors += check_bank("after reset", model, 1, word);
    report("after reset", errors);
  endtask

  // Soft reads of the given sense count in both modes, through the default
  // table, which holds the channel's LLRs at the reference rate
  task automatic run_soft_cases(input int levels);
    ndb_dec_model model;
    automatic tb_word word = new();
    soft_table_t default_table;
    string prefix = $sformatf("%0d-level", levels);
    longint unsigned base = longint'(seed) * 1000 + 100 * longint'(levels);

    // Take the register defaults
    default_table = (levels == 2) ? TWO_LEVEL_TABLE : REFERENCE_TABLE;

    // Converging words in each mode
    for (int mode = 0; mode < 2; mode++) begin
      word.build_read(base + 10 * longint'(mode) + 1, SigmaEasy, levels, default_table);
      run_case($sformatf("%s default table mode %0d", prefix, mode), word, 32, 1'(mode), 1, 0, mode,
               model);
      require(model.converged, "easy soft word converges");
      word.build_read(base + 10 * longint'(mode) + 2, SigmaMiddle, levels, default_table);
      run_case($sformatf("%s middle rate mode %0d", prefix, mode), word, 32, 1'(mode), 1, 0,
               1 - mode, model);
      word.build_read(base + 10 * longint'(mode) + 3, SigmaMiddle, levels, default_table);
      run_case($sformatf("%s beta 2 beta_c 1 mode %0d", prefix, mode), word, 32, 1'(mode), 2, 1,
               mode, model);
    end

    // Check passes at a small cap and after 32 iterations
    for (int mode = 0; mode < 2; mode++) begin
      word.build_read(base + 10 * longint'(mode) + 4, SigmaMiddle, levels, default_table);
      run_case($sformatf("%s cap 3 mode %0d", prefix, mode), word, 3, 1'(mode), 1, 0, mode, model);
      require(model.check_pass_ran, "soft word at cap 3 ends in the check pass");
    end
    word.build_read(base + 5, SigmaReference, levels, default_table);
    run_case($sformatf("%s reference rate mode 1", prefix), word, 32, 1, 1, 0, 1, model);
  endtask

  // Messages, posteriors and running magnitudes at their limits, in both modes
  task automatic run_saturation_cases();
    ndb_dec_model model;
    automatic tb_word word = new();
    longint unsigned base = longint'(seed) * 1000 + 700;

    // Take channel LLRs of +-15 with a few errors, so that a second iteration runs
    word.build_hard(base + 1, 8, LLR_LIMIT);
    run_case("saturated offset beta 0", word, 16, 0, 0, 0, 0, model);
    require(model.v2c_high == V2C_LIMIT && model.v2c_low == -V2C_LIMIT, "v2c messages reach +-60");
    require(model.msg_high == MSG_LIMIT && model.msg_low == -MSG_LIMIT, "new messages reach +-15");
    require(model.post_high == PostPeak && model.post_low == -PostPeak, "posteriors reach +-75");
    $display("  v2c %0d to %0d, messages %0d to %0d, posteriors %0d to %0d", model.v2c_low,
             model.v2c_high, model.msg_low, model.msg_high, model.post_low, model.post_high);

    word.build_hard(base + 2, 8, LLR_LIMIT);
    run_case("saturated corrected beta_c 0", word, 16, 1, 0, 0, 1, model);
    require(model.total_peak == FINE_LIMIT && model.except_peak == FINE_LIMIT,
            "both running magnitudes reach their maximum");
    $display("  running magnitudes up to %0d and %0d, v2c %0d to %0d", model.total_peak,
             model.except_peak, model.v2c_low, model.v2c_high);

    // Check that offsets above every magnitude give zero messages
    word.build_hard(base + 3, 8, LLR_LIMIT);
    run_case("corrected beta_c 15", word, 2, 1, 0, 15, 0, model);
    require(model.offset_floors > 0 && model.msg_high == 0 && model.msg_low == 0,
            "beta_c 15 zeroes every message");
    word.build_hard(base + 4, 8, LLR_LIMIT - 3);
    run_case("offset beta 15", word, 2, 0, 15, 0, 1, model);
    require(model.offset_floors > 0 && model.msg_high == 0 && model.msg_low == 0,
            "beta 15 zeroes every message");

    // Take offsets above some magnitudes only, on a 3-level read at the reference rate
    word.build_read(base + 5, SigmaReference, 3, REFERENCE_TABLE);
    run_case("corrected beta_c 3", word, 8, 1, 0, 3, 1, model);
    require(model.offset_floors > 0 && model.msg_high > 0, "beta_c 3 floors some messages only");
    word.build_read(base + 6, SigmaReference, 3, REFERENCE_TABLE);
    run_case("offset beta 3", word, 8, 0, 3, 0, 0, model);
    require(model.offset_floors > 0 && model.msg_high > 0, "beta 3 floors some messages only");
  endtask

  initial begin
    ndb_dec_model model;
    automatic tb_word word = new();
    int zero_stop;
    longint check_seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    notrace  = $test$plusargs("notrace");
    long_run = $test$plusargs("long");
    if (!$value$plusargs("soft=%d", soft_levels)) soft_levels = 0;
    saturation = $test$plusargs("saturation");
    $display("tb_dec_core: seed %0d", seed);
    if (soft_levels != 0) $display("tb_dec_core: %0d-level soft reads only", soft_levels);
    if (soft_levels != 0 && soft_levels != 2 && soft_levels != 3) begin
      $display("TEST FAILED: +soft=%0d, expected 2 or 3", soft_levels);
      $fatal(1);
    end
    if (saturation) $display("tb_dec_core: saturation cases only");
    if (notrace) $display("tb_dec_core: run without the core trace");
    if (long_run) $display("tb_dec_core: long run");

    bench.dec_if.start_valid[0] = 1'b0;
    bench.dec_if.start_llr_bank[0] = '0;
    bench.dec_if.start_hd_bank[0] = '0;
    bench.dec_if.start_cfg[0] = '0;
    bench.dec_if.start_job[0] = '0;

    // Check the model before trusting it
    model = new();
    if (model.self_check() != 0) begin
      $display("TEST FAILED: the model's tables disagree with the code table");
      $fatal(1);
    end

    // Compare the core's Jacobian table and fine bits with the model's
    if (ndb_dec_core_pkg::FINE_W != FINE_BITS) begin
      $display("TEST FAILED: the core has %0d fine bits, the model %0d", ndb_dec_core_pkg::FINE_W,
               FINE_BITS);
      $fatal(1);
    end
    for (int x = 0; x < J_ENTRIES; x++) begin
      automatic int entry = int'(ndb_dec_core_pkg::jacobian(ndb_dec_core_pkg::fine_sum_t'(x)));
      if (entry != model.j_table[x]) begin
        $display("  FAIL: core J(%0d) = %0d, model %0d", x, entry, model.j_table[x]);
        failures++;
      end
    end
    $display("tb_dec_core: J(0) = %0d, last nonzero entry below %0d", model.j_table[0], J_ENTRIES);

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    if (soft_levels != 0) run_soft_cases(soft_levels);
    else if (saturation) run_saturation_cases();
    else begin
      // Clean and correctable words in both modes
      word.build(longint'(seed) * 1000 + 1, CHANNEL_BSC, 0, 0.0, 0.0);
      run_case("clean word", word, 16, 0, 1, 1, 0, model);
      word.build(longint'(seed) * 1000 + 2, CHANNEL_BSC, 40, 0.0, 0.0);
      run_case("hard 40 errors offset", word, 16, 0, 1, 0, 1, model);
      word.build(longint'(seed) * 1000 + 3, CHANNEL_BSC, 40, 0.0, 0.0);
      run_case("hard 40 errors corrected", word, 16, 1, 0, 1, 0, model);
      word.build(longint'(seed) * 1000 + 4, CHANNEL_BSC, 40, 0.0, 0.0);
      run_case("hard 40 errors offset beta 2", word, 16, 0, 2, 0, 1, model);
      word.build(longint'(seed) * 1000 + 5, CHANNEL_SOFT, 0, 6.0, 2.4);
      run_case("soft offset", word, 32, 0, 1, 0, 0, model);
      word.build(longint'(seed) * 1000 + 6, CHANNEL_SOFT, 0, 6.0, 2.3);
      run_case("soft corrected", word, 32, 1, 0, 1, 1, model);

      // Design review R10: a word corrected in one iteration, at cap 1
      word.build(64'd3, CHANNEL_BSC, 8, 0.0, 0.0);
      run_case("one-iteration word at cap 1", word, 1, 1, 1, 1, 1, model);
      require(model.check_pass_ran && model.converged,
              "one-iteration word converges at cap 1 by the check pass");

      // Design review S3: convergence only through the check pass
      check_seed = check_pass_seed(13, 1, 1, 1);
      require(check_seed >= 0, "a word of seeds 13 to 76 converges at cap 2 by the check pass");
      if (check_seed >= 0) begin
        word.build(check_seed, CHANNEL_BSC, 8, 0.0, 0.0);
        run_case($sformatf("check pass at cap 2 corrected, seed %0d", check_seed), word, 2, 1, 1, 1,
                 0, model);
        require(model.check_pass_ran && model.converged,
                "the found word converges at cap 2 by the check pass");
      end
      word.build(64'd18, CHANNEL_BSC, 8, 0.0, 0.0);
      run_case("check pass at cap 2 offset", word, 2, 0, 1, 1, 1, model);
      require(model.check_pass_ran && model.converged,
              "seed 18 converges at cap 2 by the check pass");

      // Design review R2: flips under zero syndromes delay the stop
      word.build(64'd13, CHANNEL_BSC, 8, 0.0, 0.0);
      run_case("flip under zero syndrome", word, 16, 1, 1, 1, 0, model);
      zero_stop = zero_syndrome_stop(model);
      require(
          model.converged && !model.check_pass_ran && zero_stop >= 0 && zero_stop < model.layers_run - 1,
          "seed 13 stops later than its zero syndromes");
      $display(
          "  flip under zero syndrome: 13 zero syndromes end at layer %0d, the stop comes at layer %0d",
          zero_stop, model.layers_run - 1);

      // Uncorrectable words at caps 1, 2 and 32
      word.build(longint'(seed) * 1000 + 7, CHANNEL_BSC, 2500, 0.0, 0.0);
      run_case("hopeless at cap 1", word, 1, 0, 1, 1, 1, model);
      word.build(longint'(seed) * 1000 + 8, CHANNEL_BSC, 1200, 0.0, 0.0);
      run_case("hopeless at cap 2", word, 2, 1, 1, 1, 0, model);
      word.build(longint'(seed) * 1000 + 9, CHANNEL_SOFT, 0, 6.0, 4.0);
      run_case("hopeless soft at cap 32", word, 32, 1, 1, 1, 1, model);
      require(model.check_pass_ran && !model.converged, "soft word too noisy for 32 iterations");

      back_to_back(longint'(seed) * 1000 + 10);

      // Corrupted LLR words, first read in layers 2 and 11, then a normal decode
      word.build(longint'(seed) * 1000 + 12, CHANNEL_BSC, 20, 0.0, 0.0);
      run_case("corrupted LLR word of column 4", word, 16, 0, 1, 1, 0, model, 4);
      word.build(longint'(seed) * 1000 + 14, CHANNEL_BSC, 20, 0.0, 0.0);
      run_case("corrupted LLR word of column 144", word, 16, 1, 1, 1, 1, model, 144);
      word.build(longint'(seed) * 1000 + 13, CHANNEL_BSC, 20, 0.0, 0.0);
      run_case("decode after the error", word, 16, 1, 1, 2, 0, model);

      reset_mid_decode(longint'(seed) * 1000 + 20);

      // Longer random runs on request
      if (long_run) begin
        for (int k = 0; k < 20; k++) begin
          automatic tb_rng rng = new(longint'(seed) * 1000 + 500 + longint'(k));
          automatic int cap = 1 + int'(rng.below(32));
          automatic bit mode = 1'(rng.below(2));
          word.build(longint'(seed) * 1000 + 600 + longint'(k), CHANNEL_SOFT, 0, 6.0,
                     2.2 + 0.1 * real'(rng.below(12)));
          run_case($sformatf("long %0d", k), word, cap, mode, int'(rng.below(3)), int'(rng.below(3
                   )), k % 2, model);
        end
      end

    end

`ifdef NDB_CORE_TRACE
    failures += comparator.missing_pairs();
    $display("%0d full iterations checked bit-exactly, longest iteration %0d cycles",
             comparator.full_iterations_checked, comparator.worst_period);
`else
    if (!notrace) begin
      $display(
          "TEST FAILED: the core trace (u_trace) is absent, so messages and posteriors were not checked");
      $fatal(1);
    end
    $display("messages and posteriors not checked: built without the core trace");
    $display("longest iteration between first layer-0 writes: %0d cycles", comparator.worst_period);
`endif

    repeat (20) @(posedge clk);
    if (stray_events != 0 || active.size() != 0 || finished.size() != 0) begin
      $display(
          "  FAIL: %0d events outside a decode, %0d decodes without a result, %0d results unchecked",
          stray_events, active.size(), finished.size());
      failures++;
    end

    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d mismatches with the model", failures);
      $fatal(1);
    end
  end

endmodule
