// Decoder core smoke test

module tb_dec_core_smoke;
  import ndb_pkg::*;
  import ndb_tb_crc_pkg::*;
  import ndb_code_pkg::*;

  localparam int Z = 256;
  localparam int Watchdog = 200000;

  // Hard LLR of the default table of sense count 1
  // The corrected mode combines every edge of a check, so hard LLRs well below
  // the channel's own reliability give messages that round to zero.
  localparam int HardLlr = 8;

  typedef logic [Z-1:0] column_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int failures = 0;
  int unsigned seed = 1;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  ndb_dec_if #(.NUM_CORES(1)) dec_if ();
  ndb_llr_rd_if #(.NUM_CORES(1)) llr_rd_if ();
  ndb_hd_wr_if #(.NUM_CORES(1)) hd_wr_if ();

  ndb_dec_core #(
      .CORE_INDEX(0),
      .NUM_CORES (1)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .dec   (dec_if.core),
      .llr_rd(llr_rd_if.core),
      .hd_wr (hd_wr_if.core)
  );

  // Bank models
  logic    [LLR_WORD_W-1:0] llr_mem       [2] [  CW_COLUMNS];
  crc_t                     llr_crc       [2] [  CW_COLUMNS];
  column_t                  hd_mem        [2] [INFO_COLUMNS];
  int                       hd_writes     [2];
  int                       hd_crc_errors;
  logic                     llr_done_seen;
  logic rsp_valid_1, rsp_valid_2;
  logic [LLR_WORD_W-1:0] rsp_data_1, rsp_data_2;
  crc_t rsp_crc_1, rsp_crc_2;

  // Count read stalls on a pending write
  int stall_cycles;
  always @(posedge clk) if (rst_n && u_dut.hazard_stall) stall_cycles <= stall_cycles + 1;

  // CRC-32C of a stored word of the given width
  function automatic crc_t crc32c(input logic [LLR_WORD_W-1:0] data, input int bits);
    return crc32c_word(crc_word_t'(data), bits / 8);
  endfunction

  // LLR bank with the fixed two-cycle latency
  always @(posedge clk) begin
    rsp_valid_1 <= llr_rd_if.req_valid[0];
    if (llr_rd_if.req_valid[0]) begin
      rsp_data_1 <= llr_mem[llr_rd_if.req_bank[0]][llr_rd_if.req_addr[0]];
      rsp_crc_1  <= llr_crc[llr_rd_if.req_bank[0]][llr_rd_if.req_addr[0]];
    end
    rsp_valid_2 <= rsp_valid_1;
    rsp_data_2  <= rsp_data_1;
    rsp_crc_2   <= rsp_crc_1;
  end

  assign llr_rd_if.rsp_valid[0] = rsp_valid_2;
  assign llr_rd_if.rsp_data[0]  = rsp_data_2;
  assign llr_rd_if.rsp_crc[0]   = rsp_crc_2;

  // Hard-decision bank, every word checked against its CRC
  always @(posedge clk) begin
    if (rst_n && hd_wr_if.valid[0]) begin
      hd_mem[hd_wr_if.bank[0]][hd_wr_if.addr[0]] <= hd_wr_if.data[0];
      hd_writes[hd_wr_if.bank[0]] <= hd_writes[hd_wr_if.bank[0]] + 1;
      if (crc32c(LLR_WORD_W'(hd_wr_if.data[0]), HD_WORD_W) != hd_wr_if.crc[0]) begin
        hd_crc_errors <= hd_crc_errors + 1;
      end
    end
    if (rst_n && dec_if.llr_done[0]) llr_done_seen <= 1'b1;
  end

  // Rotate a column: out[r] = in[(r + d) mod 256]
  function automatic column_t rotate(column_t value, int amount);
    column_t result;
    for (int r = 0; r < Z; r++) result[r] = value[(r+amount)%Z];
    return result;
  endfunction

  column_t codeword[CW_COLUMNS];

  // Trace records of the running decode, indexed by layer number iteration * 13 + layer
  localparam int TraceLayers = (MAX_ITER + 1) * CODE_LAYERS;

  bit                       decoding;
  int                       trace_cap;
  int                       stray_trace;
  int                       trace_errors;
  int                       post_count       [TraceLayers];
  int                       msg_count        [TraceLayers];
  int                       synd_count       [TraceLayers];
  int                       synd_weight_seen [TraceLayers];
  bit                       synd_flip_seen   [TraceLayers];
  column_t                  synd_from_post   [TraceLayers];
  bit                       flip_from_post   [TraceLayers];
  int                       check_count      [CODE_LAYERS];
  int                       check_weight_seen[CODE_LAYERS];
  int                       check_iter_seen  [CODE_LAYERS];
  logic signed [POST_W-1:0] post_last        [ CW_COLUMNS] [         Z];
  logic signed [ MSG_W-1:0] msg_last         [CODE_LAYERS] [CW_COLUMNS] [Z];

  task automatic trace_error(input string text);
    if (trace_errors < 8) $display("  FAIL trace: %s", text);
    trace_errors++;
  endtask

  // Clear the records and take the channel LLRs as the first posteriors
  task automatic trace_begin(input int llr_bank, input int cap);
    trace_cap    = cap;
    stray_trace  = 0;
    trace_errors = 0;
    for (int n = 0; n < TraceLayers; n++) begin
      post_count[n]       = 0;
      msg_count[n]        = 0;
      synd_count[n]       = 0;
      synd_weight_seen[n] = 0;
      synd_flip_seen[n]   = 1'b0;
      synd_from_post[n]   = '0;
      flip_from_post[n]   = 1'b0;
    end
    for (int l = 0; l < CODE_LAYERS; l++) begin
      check_count[l] = 0;
      check_weight_seen[l] = 0;
      check_iter_seen[l] = 0;
      for (int c = 0; c < CW_COLUMNS; c++) for (int r = 0; r < Z; r++) msg_last[l][c][r] = '0;
    end
    for (int c = 0; c < CW_COLUMNS; c++) begin
      for (int i = 0; i < Z; i++) begin
        post_last[c][i] = POST_W'($signed(llr_mem[llr_bank][c][i*LLR_W+:LLR_W]));
      end
    end
  endtask

  // Collect the trace, and check each edge against the layered update:
  // P'(e) - c'(e) must equal the previous posterior minus the previous message
  always @(posedge clk) begin
    if (rst_n) begin
      if (dec_if.start_valid[0] && dec_if.start_ready[0]) decoding = 1'b1;
      if (!decoding && (u_dut.u_trace.post_valid || u_dut.u_trace.msg_valid
          || u_dut.u_trace.synd_valid)) begin
        stray_trace++;
      end
      if (u_dut.u_trace.post_valid != u_dut.u_trace.msg_valid
          || (u_dut.u_trace.post_valid && (u_dut.u_trace.post_iter != u_dut.u_trace.msg_iter
          || u_dut.u_trace.post_layer != u_dut.u_trace.msg_layer
          || u_dut.u_trace.post_column != u_dut.u_trace.msg_column))) begin
        trace_error($sformatf("posterior and message records apart at cycle %0d", cycle));
      end
      if (decoding && u_dut.u_trace.post_valid && u_dut.u_trace.msg_valid) begin
        automatic int iter = int'(u_dut.u_trace.post_iter);
        automatic int layer = int'(u_dut.u_trace.post_layer);
        automatic int column = int'(u_dut.u_trace.post_column);
        automatic int n = iter * CODE_LAYERS + layer;
        if (layer >= CODE_LAYERS || column >= CW_COLUMNS || n >= TraceLayers
            || !BASE_PRESENT[layer][column]) begin
          trace_error(
              $sformatf(
              "record of iteration %0d layer %0d column %0d has no circulant", iter, layer, column
              ));
        end else begin
          automatic int shift = int'(BASE_SHIFT[layer][column]);
          post_count[n]++;
          msg_count[n]++;
          for (int r = 0; r < Z; r++) begin
            automatic int bit_index = (r + shift) % Z;
            automatic int post_new = int'(u_dut.u_trace.post_value[bit_index]);
            automatic int msg_new = int'(u_dut.u_trace.msg_value[r]);
            automatic int post_old = int'(post_last[column][bit_index]);
            automatic int msg_old = int'(msg_last[layer][column][r]);
            if (post_new - msg_new != post_old - msg_old) begin
              trace_error($sformatf(
                          "iteration %0d layer %0d column %0d lane %0d: P' %0d c' %0d, P %0d c %0d",
                          iter,
                          layer,
                          column,
                          r,
                          post_new,
                          msg_new,
                          post_old,
                          msg_old
                          ));
            end
            if (msg_new > int'(MSG_MAX) || msg_new < -int'(MSG_MAX)) begin
              trace_error($sformatf("message %0d out of range", msg_new));
            end
            synd_from_post[n][r] ^= (post_new < 0);
            if ((post_new < 0) != (post_old < 0)) flip_from_post[n] = 1'b1;
          end
          for (int r = 0; r < Z; r++) begin
            post_last[column][(r+shift)%Z] = u_dut.u_trace.post_value[(r+shift)%Z];
            msg_last[layer][column][r] = u_dut.u_trace.msg_value[r];
          end
        end
      end
      if (decoding && u_dut.u_trace.synd_valid) begin
        automatic int iter = int'(u_dut.u_trace.synd_iter);
        automatic int layer = int'(u_dut.u_trace.synd_layer);
        automatic int n = iter * CODE_LAYERS + layer;
        if (layer >= CODE_LAYERS || n >= TraceLayers) begin
          trace_error($sformatf("syndrome record of iteration %0d layer %0d", iter, layer));
        end else if (iter == int'(trace_cap)) begin
          check_count[layer]++;
          check_weight_seen[layer] = int'(u_dut.u_trace.synd_weight);
          if (u_dut.u_trace.synd_flip) trace_error("check pass record with a flip");
        end else begin
          synd_count[n]++;
          synd_weight_seen[n] = int'(u_dut.u_trace.synd_weight);
          synd_flip_seen[n]   = u_dut.u_trace.synd_flip;
        end
      end
      if (dec_if.done_valid[0]) decoding = 1'b0;
    end else begin
      decoding = 1'b0;
    end
  end

  // Encode random information through the dual-diagonal parity part
  task automatic encode(input bit zero);
    column_t lambda[CODE_LAYERS];
    column_t sum;
    for (int c = 0; c < CW_COLUMNS; c++) codeword[c] = '0;
    if (!zero) begin
      for (int c = 0; c < INFO_COLUMNS; c++) begin
        for (int w = 0; w < Z / 32; w++) codeword[c][w*32+:32] = $urandom();
      end
    end
    sum = '0;
    for (int l = 0; l < CODE_LAYERS; l++) begin
      lambda[l] = '0;
      for (int c = 0; c < INFO_COLUMNS; c++) begin
        if (BASE_PRESENT[l][c]) lambda[l] ^= rotate(codeword[c], BASE_SHIFT[l][c]);
      end
      sum ^= lambda[l];
    end
    codeword[132] = sum;
    codeword[133] = lambda[0] ^ rotate(codeword[132], BASE_SHIFT[0][132]);
    for (int j = 1; j < CODE_LAYERS - 1; j++) begin
      codeword[133+j] = lambda[j] ^ codeword[132+j];
      if (BASE_PRESENT[j][132]) codeword[133+j] ^= rotate(codeword[132], BASE_SHIFT[j][132]);
    end
  endtask

  // Count the unsatisfied checks of a word
  function automatic int syndrome_weight(input column_t word[CW_COLUMNS]);
    int weight = 0;
    for (int l = 0; l < CODE_LAYERS; l++) begin
      column_t check = '0;
      for (int c = 0; c < CW_COLUMNS; c++) begin
        if (BASE_PRESENT[l][c]) check ^= rotate(word[c], BASE_SHIFT[l][c]);
      end
      weight += $countones(check);
    end
    return weight;
  endfunction

  // Fill an LLR bank from the codeword with flipped bits
  task automatic load_llrs(input int bank, input int magnitude, input int flips,
                           input int flip_magnitude);
    logic flipped[CW_COLUMNS][Z];
    for (int c = 0; c < CW_COLUMNS; c++) for (int r = 0; r < Z; r++) flipped[c][r] = 1'b0;
    for (int f = 0; f < flips; f++) begin
      int bit_index = $urandom_range(CW_BITS - 1);
      flipped[bit_index/Z][bit_index%Z] = 1'b1;
    end
    for (int c = 0; c < CW_COLUMNS; c++) begin
      for (int r = 0; r < Z; r++) begin
        int value = flipped[c][r] ? flip_magnitude : magnitude;
        if (codeword[c][r] ^ flipped[c][r]) value = -value;
        llr_mem[bank][c][r*LLR_W+:LLR_W] = LLR_W'(value);
      end
      llr_crc[bank][c] = crc32c(llr_mem[bank][c], LLR_WORD_W);
    end
  endtask

  // Run one decode and return its result
  task automatic run_decode(input int llr_bank, input int hd_bank, input dec_cfg_t cfg,
                            input job_id_t job, output dec_result_t result);
    int started;
    hd_writes[hd_bank] = 0;
    llr_done_seen = 1'b0;
    stall_cycles = 0;
    trace_begin(llr_bank, int'(cfg.iter_cap));
    while (!dec_if.start_ready[0]) @(posedge clk);
    dec_if.start_valid[0]    <= 1'b1;
    dec_if.start_llr_bank[0] <= bank_id_t'(llr_bank);
    dec_if.start_hd_bank[0]  <= bank_id_t'(hd_bank);
    dec_if.start_cfg[0]      <= cfg;
    dec_if.start_job[0]      <= job;
    @(posedge clk);
    dec_if.start_valid[0] <= 1'b0;
    started = cycle;
    while (!dec_if.done_valid[0]) @(posedge clk);
    result = dec_if.done_result[0];
    if (dec_if.done_job[0] != job) begin
      $display("  job %0d came back as %0d", job, dec_if.done_job[0]);
      failures++;
    end
    @(posedge clk);
    if (!llr_done_seen) begin
      $display("  no llr_done before the result");
      failures++;
    end
    $display(
        "  decode of job %0d: converged %0d dp_error %0d iterations %0d synd_weight %0d max_iter_cycles %0d, %0d cycles, %0d stalls, %0d words written",
        job, result.converged, result.dp_error, result.iterations, result.synd_weight,
        result.max_iter_cycles, cycle - started, stall_cycles, hd_writes[hd_bank]);
    if (!result.dp_error) trace_check(result);
    else if (stray_trace != 0) begin
      $display("  FAIL trace: %0d records outside a decode", stray_trace);
      failures++;
    end
  endtask

  // Check the trace of a finished decode: every layer up to the stop or the cap is traced once,
  // with its full column count, and its syndrome weight and flip follow from its posteriors
  task automatic trace_check(input dec_result_t result);
    int clean = 0;
    int stop_n = -1;
    int last_n;
    int posts = 0;
    int msgs = 0;
    int synds = 0;
    int checks = 0;
    int full_iterations = 0;
    for (int n = 0; n < trace_cap * CODE_LAYERS; n++) begin
      if (synd_count[n] != 1) begin
        trace_error($sformatf("layer number %0d has %0d syndrome records", n, synd_count[n]));
        break;
      end
      clean = (synd_weight_seen[n] == 0 && !synd_flip_seen[n]) ? clean + 1 : 0;
      if (clean == CODE_LAYERS) begin
        stop_n = n;
        break;
      end
    end
    last_n = (stop_n >= 0) ? stop_n : trace_cap * CODE_LAYERS - 1;

    // Layers up to the stop
    for (int n = 0; n <= last_n; n++) begin
      int layer = n % CODE_LAYERS;
      if (post_count[n] != LAYER_WEIGHT[layer] || msg_count[n] != LAYER_WEIGHT[layer]) begin
        trace_error($sformatf(
                    "iteration %0d layer %0d: %0d posterior and %0d message records, %0d expected",
                    n / CODE_LAYERS,
                    layer,
                    post_count[n],
                    msg_count[n],
                    LAYER_WEIGHT[layer]
                    ));
      end
      if (synd_weight_seen[n] != $countones(
              synd_from_post[n]
          ) || synd_flip_seen[n] != flip_from_post[n]) begin
        trace_error($sformatf(
                    "iteration %0d layer %0d: syndrome weight %0d flip %0d, posteriors give %0d %0d",
                    n / CODE_LAYERS,
                    layer,
                    synd_weight_seen[n],
                    synd_flip_seen[n],
                    $countones(
                        synd_from_post[n]
                    ),
                    flip_from_post[n]
                    ));
      end
    end

    // Whole iterations
    for (int iter = 0; (iter + 1) * CODE_LAYERS <= last_n + 1; iter++) begin
      int iter_posts = 0;
      int iter_msgs = 0;
      int iter_synds = 0;
      for (int layer = 0; layer < CODE_LAYERS; layer++) begin
        iter_posts += post_count[iter*CODE_LAYERS+layer];
        iter_msgs += msg_count[iter*CODE_LAYERS+layer];
        iter_synds += synd_count[iter*CODE_LAYERS+layer];
      end
      if (iter_posts != CODE_CIRCULANTS || iter_msgs != CODE_CIRCULANTS
          || iter_synds != CODE_LAYERS) begin
        trace_error($sformatf(
                    "iteration %0d: %0d posterior, %0d message, %0d syndrome records",
                    iter,
                    iter_posts,
                    iter_msgs,
                    iter_synds
                    ));
      end
      full_iterations++;
    end

    for (int n = 0; n < TraceLayers; n++) begin
      posts += post_count[n];
      msgs += msg_count[n];
      synds += synd_count[n];
    end
    for (int layer = 0; layer < CODE_LAYERS; layer++) checks += check_count[layer];

    // Stop or check pass
    if (stop_n >= 0) begin
      if (!result.converged || int'(result.iterations) != stop_n / CODE_LAYERS + 1
          || result.synd_weight != 0) begin
        trace_error($sformatf(
                    "trace stops at iteration %0d layer %0d, result disagrees",
                    stop_n / CODE_LAYERS,
                    stop_n % CODE_LAYERS
                    ));
      end
    end else begin
      int total = 0;
      for (int layer = 0; layer < CODE_LAYERS; layer++) begin
        column_t check = '0;
        for (int column = 0; column < CW_COLUMNS; column++) begin
          if (BASE_PRESENT[layer][column]) begin
            column_t hard;
            for (int i = 0; i < Z; i++) hard[i] = post_last[column][i] < 0;
            check ^= rotate(hard, int'(BASE_SHIFT[layer][column]));
          end
        end
        if (check_count[layer] != 1 || check_weight_seen[layer] != $countones(check)) begin
          trace_error($sformatf(
                      "check pass layer %0d: %0d records, weight %0d, posteriors give %0d",
                      layer,
                      check_count[layer],
                      check_weight_seen[layer],
                      $countones(
                          check
                      )
                      ));
        end
        total += check_weight_seen[layer];
      end
      if (int'(result.iterations) != trace_cap || int'(result.synd_weight) != total
          || result.converged != (total == 0)) begin
        trace_error($sformatf("check pass weights add up to %0d, result disagrees", total));
      end
    end

    if (stray_trace != 0) trace_error($sformatf("%0d records outside a decode", stray_trace));
    $display(
        "  trace: %0d posterior, %0d message, %0d layer and %0d check pass syndrome records, %0d whole iterations, %s",
        posts, msgs, synds, checks, full_iterations, (stop_n >= 0) ? $sformatf
        ("stop at iteration %0d layer %0d", stop_n / CODE_LAYERS, stop_n % CODE_LAYERS)
        : "check pass");
    if (trace_errors != 0) failures++;
  endtask

  // Compare the bank with the codeword
  task automatic expect_codeword(input int hd_bank, input string name);
    int wrong = 0;
    for (int c = 0; c < INFO_COLUMNS; c++) if (hd_mem[hd_bank][c] !== codeword[c]) wrong++;
    if (wrong != 0) begin
      $display("  %s: %0d of %0d words differ from the codeword", name, wrong, INFO_COLUMNS);
      failures++;
    end
  endtask

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      $display("  FAIL: %s", what);
      failures++;
    end
  endtask

  function automatic dec_cfg_t make_cfg(int cap, cn_mode_e mode, int beta, int beta_c);
    dec_cfg_t cfg;
    cfg.iter_cap = ITER_W'(cap);
    cfg.cn_mode  = mode;
    cfg.beta     = BETA_W'(beta);
    cfg.beta_c   = BETA_W'(beta_c);
    return cfg;
  endfunction

  task automatic clear_hd(input int bank);
    for (int c = 0; c < INFO_COLUMNS; c++) hd_mem[bank][c] = 'x;
  endtask

  initial begin
    dec_cfg_t    cfg;
    dec_result_t result;
    column_t     stored [CW_COLUMNS];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("dec_core_smoke: seed %0d", seed);

    dec_if.start_valid[0] = 1'b0;
    hd_crc_errors = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // All-zero codeword, clean channel
    $display("case 1: all-zero codeword, no errors");
    encode(1'b1);
    load_llrs(0, 7, 0, 0);
    clear_hd(0);
    run_decode(0, 0, make_cfg(8, CN_OFFSET_MIN_SUM, 1, 1), 6'd1, result);
    expect_true(result.converged && !result.dp_error, "clean zero word converges");
    expect_true(result.iterations == 1, "clean zero word stops in the first iteration");
    expect_codeword(0, "case 1");

    // All-zero codeword with flipped bits
    $display("case 2: all-zero codeword, 40 flipped bits");
    load_llrs(1, 6, 40, 6);
    clear_hd(1);
    run_decode(1, 1, make_cfg(20, CN_OFFSET_MIN_SUM, 1, 1), 6'd2, result);
    expect_true(result.converged && !result.dp_error, "flipped zero word converges");
    expect_codeword(1, "case 2");
    expect_true(result.max_iter_cycles <= 640, "iteration within 640 cycles");

    // Random codewords in both check-node modes
    for (int trial = 0; trial < 4; trial++) begin
      cn_mode_e mode;
      mode = trial[0] ? CN_CORRECTED : CN_OFFSET_MIN_SUM;
      encode(1'b0);
      for (int c = 0; c < CW_COLUMNS; c++) stored[c] = codeword[c];
      if (syndrome_weight(stored) != 0) begin
        $display("  encoder produced a word with nonzero syndrome");
        failures++;
      end
      $display("case 3.%0d: random codeword, 60 flipped bits, mode %s", trial, mode.name());
      load_llrs(trial % 2, HardLlr, 60, HardLlr);
      clear_hd(trial % 2);
      run_decode(trial % 2, trial % 2, make_cfg(20, mode, 1, 1), job_id_t'(10 + trial), result);
      expect_true(result.converged && !result.dp_error, "random word converges");
      expect_codeword(trial % 2, "case 3");
      expect_true(result.max_iter_cycles <= 640, "iteration within 640 cycles");
    end

    // Cap 1 on a word corrected in the first iteration
    $display("case 4: cap 1, weak flipped bits fixed in the first iteration");
    encode(1'b0);
    load_llrs(0, 7, 6, 1);
    clear_hd(0);
    run_decode(0, 0, make_cfg(1, CN_OFFSET_MIN_SUM, 1, 1), 6'd20, result);
    expect_true(result.converged && result.iterations == 1 && result.synd_weight == 0,
                "cap 1 converges through the check pass");
    expect_codeword(0, "case 4");

    // Cap 1 on a word too noisy for one iteration
    $display("case 5: cap 1, heavy noise");
    load_llrs(1, 2, 1500, 2);
    run_decode(1, 1, make_cfg(1, CN_OFFSET_MIN_SUM, 1, 1), 6'd21, result);
    expect_true(!result.converged && result.iterations == 1 && result.synd_weight != 0,
                "noisy cap 1 reports a nonzero syndrome weight");

    // Corrupted LLR word
    $display("case 6: LLR word with a bad CRC");
    encode(1'b0);
    load_llrs(0, HardLlr, 10, HardLlr);
    llr_crc[0][77] ^= 32'h0000_0100;
    run_decode(0, 0, make_cfg(8, CN_OFFSET_MIN_SUM, 1, 1), 6'd30, result);
    expect_true(result.dp_error && !result.converged, "bad LLR CRC ends with dp_error");

    // A normal decode right after the error
    $display("case 7: decode after the error");
    llr_crc[0][77] ^= 32'h0000_0100;
    clear_hd(0);
    run_decode(0, 0, make_cfg(8, CN_CORRECTED, 1, 2), 6'd31, result);
    expect_true(result.converged && !result.dp_error, "decode after the error converges");
    expect_codeword(0, "case 7");

    expect_true(hd_crc_errors == 0, "every hard-decision word carries its CRC");

    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d checks failed", failures);
      $fatal(1);
    end
  end

endmodule
