// Decoder model self-test

module tb_dec_model;
  import ndb_pkg::*;
  import ndb_code_pkg::*;
  import ndb_encoder_pkg::*;
  import ndb_dec_model_pkg::*;
  import tb_dec_stim_pkg::*;
  import tb_dec_check_pkg::*;

  // Noise deviation of the raw error rate 0.008
  localparam real EasySigma = 0.4151;

  int failures = 0;

  task automatic expect_equal(input int seen, input int expected, input string what);
    if (seen != expected) begin
      $display("  FAIL: %s: %0d, expected %0d", what, seen, expected);
      failures++;
    end
  endtask

  // Load a word into the model
  function automatic void load(ndb_dec_model model, tb_word word);
    for (int c = 0; c < CODE_COLUMNS; c++)
    for (int i = 0; i < CODE_Z; i++) model.set_llr(c, i, word.llr[c][i]);
  endfunction

  // Count information columns that differ from the sent word
  function automatic int wrong_columns(ndb_dec_model model, tb_word word);
    int wrong = 0;
    for (int c = 0; c < CODE_INFO_COLUMNS; c++) if (model.hd_final[c] !== word.sent[c]) wrong++;
    return wrong;
  endfunction

  // Check the stop bookkeeping against the per-layer records
  task automatic check_stop_rule(ndb_dec_model model, input string name);
    int run = 0;
    int stop_at = -1;
    for (int n = 0; n < model.layers_run; n++) begin
      int it = n / CODE_LAYERS;
      int l = n % CODE_LAYERS;
      if (model.synd(it, l) == 0 && !model.flip(it, l)) run++;
      else run = 0;
      if (run >= 13 && stop_at < 0) stop_at = n;
    end
    if (model.check_pass_ran) begin
      expect_equal(stop_at, -1, {name, ": no stop before the check pass"});
      expect_equal(model.layers_run, model.cap * CODE_LAYERS, {
                   name, ": layers before the check pass"});
    end else begin
      expect_equal(stop_at, model.layers_run - 1, {name, ": stopping layer"});
      expect_equal(model.iterations, stop_at / CODE_LAYERS + 1, {name, ": iterations"});
    end
  endtask

  // Set one lane-0 value of a layer-0 edge, in schedule position k
  function automatic void set_edge(ndb_dec_model model, int k, int value);
    int e = model.layer_start[0] + k;
    model.set_llr(model.edge_column[e], model.edge_shift[e], value);
  endfunction

  task automatic check_edge(ndb_dec_model model, int k, int want_msg, int want_post,
                            input string name);
    int e = model.layer_start[0] + k;
    int c = model.edge_column[e];
    expect_equal(model.msg(0, 0, c, 0), want_msg, $sformatf("%s edge %0d message", name, k));
    expect_equal(model.post(0, 0, c, model.edge_shift[e]), want_post, $sformatf(
                 "%s edge %0d posterior", name, k));
  endtask

  // Hand-worked updates of check 0 of layer 0 in the first iteration
  task automatic hand_cases(ndb_dec_model model);
    int c;
    $display("hand case 1: magnitudes 3, 5, 3, 7 and 10 elsewhere, a tie at the minimum");
    for (int cc = 0; cc < CODE_COLUMNS; cc++)
      for (int i = 0; i < CODE_Z; i++) model.set_llr(cc, i, 10);
    set_edge(model, 0, -3);
    set_edge(model, 1, 5);
    set_edge(model, 2, 3);
    set_edge(model, 3, -7);
    model.decode(1, 0, 1, 0);
    check_edge(model, 0, -2, -5, "offset beta 1");
    check_edge(model, 1, 2, 7, "offset beta 1");
    check_edge(model, 2, 2, 5, "offset beta 1");
    check_edge(model, 3, -2, -9, "offset beta 1");
    check_edge(model, 20, 2, 12, "offset beta 1");
    c = model.edge_column[model.layer_start[0]+7];
    expect_equal(model.msg(0, 0, c, 100), 9, "offset beta 1 lane 100 message");
    expect_equal(model.synd(0, 0), 0, "offset beta 1 layer 0 syndrome");
    expect_equal(model.flip(0, 0), 0, "offset beta 1 layer 0 flip");
    model.decode(1, 1, 1, 0);
    check_edge(model, 0, -3, -6, "corrected beta_c 0");
    check_edge(model, 1, 2, 7, "corrected beta_c 0");
    check_edge(model, 2, 2, 5, "corrected beta_c 0");
    check_edge(model, 3, -2, -9, "corrected beta_c 0");
    check_edge(model, 20, 2, 12, "corrected beta_c 0");

    $display("hand case 2: minimum -2 at position 5, second minimum 4 at position 9");
    for (int cc = 0; cc < CODE_COLUMNS; cc++)
      for (int i = 0; i < CODE_Z; i++) model.set_llr(cc, i, 10);
    set_edge(model, 5, -2);
    set_edge(model, 9, 4);
    model.decode(1, 1, 0, 1);
    check_edge(model, 5, 3, 1, "corrected beta_c 1");
    check_edge(model, 9, -1, 3, "corrected beta_c 1");
    check_edge(model, 0, -1, 9, "corrected beta_c 1");
    expect_equal(model.flip(0, 0), 1, "corrected beta_c 1 layer 0 flip");
    expect_equal(model.synd(0, 0), 0, "corrected beta_c 1 layer 0 syndrome");
    model.decode(1, 0, 0, 0);
    check_edge(model, 5, 4, 2, "offset beta 0");
    check_edge(model, 9, -2, 2, "offset beta 0");
    check_edge(model, 0, -2, 8, "offset beta 0");
    expect_equal(model.flip(0, 0), 1, "offset beta 0 layer 0 flip");

    $display("hand case 3: four magnitudes of 4, one negative, combined past the minimum");
    for (int cc = 0; cc < CODE_COLUMNS; cc++)
      for (int i = 0; i < CODE_Z; i++) model.set_llr(cc, i, 10);
    set_edge(model, 0, 4);
    set_edge(model, 1, -4);
    set_edge(model, 2, 4);
    set_edge(model, 3, 4);
    model.decode(1, 1, 0, 0);
    check_edge(model, 0, -2, 2, "corrected four edges");
    check_edge(model, 1, 2, -2, "corrected four edges");
    check_edge(model, 2, -2, 2, "corrected four edges");
    check_edge(model, 3, -2, 2, "corrected four edges");
    check_edge(model, 20, -2, 8, "corrected four edges");
    model.decode(1, 0, 0, 0);
    check_edge(model, 0, -4, 0, "offset four edges");
    check_edge(model, 1, 4, 0, "offset four edges");
    check_edge(model, 20, -4, 6, "offset four edges");
  endtask

  // A capture that a faithful core would give, built from the model
  function automatic capture faithful_capture(ndb_dec_model model, int hd_bank);
    capture record = new();
    int passes = (model.layers_run + CODE_LAYERS - 1) / CODE_LAYERS + (model.check_pass_ran ? 1 : 0);
    record.first_read_cycle = 0;
    record.llr_done_count   = 1;
    for (int c = 0; c < CODE_COLUMNS; c++) record.reads[c] = 1;
    record.result.converged = model.converged;
    record.result.dp_error = 0;
    record.result.iterations = ITER_W'(model.iterations);
    record.result.synd_weight = SYND_W'(model.synd_weight);
    record.result.max_iter_cycles = CYCLE_W'(600);
    record.done_cycle = passes * 600;
    for (int n = 0; n < model.layers_run; n++) begin
      int it = n / CODE_LAYERS;
      int l = n % CODE_LAYERS;
      synd_event synd_record = new();
      for (int k = 0; k < model.layer_weight[l]; k++) begin
        int c = model.edge_column[model.layer_start[l]+k];
        trace_event post_record = new();
        trace_event msg_record = new();
        post_record.iteration = it;
        post_record.layer = l;
        post_record.column = c;
        msg_record.iteration = it;
        msg_record.layer = l;
        msg_record.column = c;
        for (int i = 0; i < CODE_Z; i++) begin
          post_record.value[i] = model.post(it, l, c, i);
          msg_record.value[i]  = model.msg(it, l, c, i);
        end
        record.posts.push_back(post_record);
        record.msgs.push_back(msg_record);
      end
      synd_record.cycle = it * 600 + l * 44;
      synd_record.iteration = it;
      synd_record.layer = l;
      synd_record.weight = model.synd(it, l);
      synd_record.flip = model.flip(it, l);
      record.synds.push_back(synd_record);
    end
    if (model.check_pass_ran) begin
      for (int l = 0; l < CODE_LAYERS; l++) begin
        synd_event synd_record = new();
        synd_record.iteration = model.cap;
        synd_record.layer = l;
        synd_record.weight = model.check_weight[l];
        synd_record.flip = 0;
        record.synds.push_back(synd_record);
      end
    end
    foreach (model.hd_writes[k]) begin
      hd_event write = new();
      write.bank   = hd_bank;
      write.column = model.hd_writes[k].column;
      write.data   = model.hd_writes[k].data;
      write.crc_ok = 1;
      record.writes.push_back(write);
    end
    return record;
  endfunction

  // The comparator must pass a faithful capture and catch each planted fault
  task automatic checker_cases(ndb_dec_model model, input string name);
    dec_checker comparator = new(1);
    capture record;
    int seen;
    int index;
    hd_event moved;

    record = faithful_capture(model, 1);
    seen   = comparator.check_decode({name, " faithful"}, model, record, 1, 0, -1);
    expect_equal(seen, 0, {name, ": mismatches on a faithful capture"});

    record = faithful_capture(model, 1);
    index = record.msgs.size() / 2;
    record.msgs[index].value[17] = record.msgs[index].value[17] + 1;
    expect_fault(comparator.check_decode({name, " message"}, model, record, 1, 0, -1), {
                 name, ": a wrong message"});

    record = faithful_capture(model, 1);
    record.posts[3].value[200] = -record.posts[3].value[200] - 1;
    expect_fault(comparator.check_decode({name, " posterior"}, model, record, 1, 0, -1), {
                 name, ": a wrong posterior"});

    record = faithful_capture(model, 1);
    record.msgs.delete(record.msgs.size() - 1);
    expect_fault(comparator.check_decode({name, " lost"}, model, record, 1, 0, -1), {
                 name, ": a lost message"});

    record = faithful_capture(model, 1);
    index = record.synds.size() - 1;
    record.synds[index].weight = record.synds[index].weight + 1;
    expect_fault(comparator.check_decode({name, " syndrome"}, model, record, 1, 0, -1), {
                 name, ": a wrong syndrome"});

    record = faithful_capture(model, 1);
    record.synds[0].flip = !record.synds[0].flip;
    expect_fault(comparator.check_decode({name, " flip"}, model, record, 1, 0, -1), {
                 name, ": a wrong flip flag"});

    record = faithful_capture(model, 1);
    record.writes[5].data[99] = !record.writes[5].data[99];
    expect_fault(comparator.check_decode({name, " write data"}, model, record, 1, 0, -1), {
                 name, ": wrong write data"});

    record = faithful_capture(model, 1);
    moved  = record.writes[0];
    record.writes.delete(0);
    record.writes.insert(60, moved);
    expect_fault(comparator.check_decode({name, " write order"}, model, record, 1, 0, -1), {
                 name, ": a write moved into the next layer"});

    record = faithful_capture(model, 1);
    moved  = record.writes[0];
    record.writes.delete(0);
    record.writes.insert(5, moved);
    seen = comparator.check_decode({name, " order inside a layer"}, model, record, 1, 0, -1);
    expect_equal(seen, 0, {name, ": mismatches with writes reordered inside a layer"});

    record = faithful_capture(model, 1);
    index  = record.writes.size() - 1;
    record.writes.delete(index);
    expect_fault(comparator.check_decode({name, " lost write"}, model, record, 1, 0, -1), {
                 name, ": a lost write"});

    record = faithful_capture(model, 1);
    record.result.iterations += 1;
    expect_fault(comparator.check_decode({name, " iterations"}, model, record, 1, 0, -1), {
                 name, ": wrong iterations"});

    record = faithful_capture(model, 1);
    record.result.max_iter_cycles = CYCLE_W'(641);
    expect_fault(comparator.check_decode({name, " slow"}, model, record, 1, 0, -1), {
                 name, ": a slow iteration"});

    record = faithful_capture(model, 0);
    expect_fault(comparator.check_decode({name, " bank"}, model, record, 1, 0, -1), {
                 name, ": a write to the wrong bank"});
  endtask

  task automatic expect_fault(input int seen, input string what);
    if (seen == 0) begin
      $display("  FAIL: the comparator missed %s", what);
      failures++;
    end
  endtask

  // Look for words of the special cases and print their seeds
  task automatic search(ndb_dec_model model, int first, int count, real sigma, int flips);
    tb_word word = new();
    for (int s = first; s < first + count; s++) begin
      int clean_synd;
      int run;
      bit mode = 1'(s % 2);
      if (flips > 0) word.build(longint'(s), CHANNEL_BSC, flips, 0.0, 0.0);
      else word.build(longint'(s), CHANNEL_SOFT, 0, 6.0, sigma);
      load(model, word);

      // A flip under a zero syndrome that delays the stop
      model.decode(16, mode, 1, 1);
      $display(
          "search: seed %0d mode %0d: %0d errors, converged %0d, iterations %0d, check pass %0d",
          s, mode, word.errors, model.converged, model.iterations, model.check_pass_ran);
      run = 0;
      clean_synd = -1;
      for (int n = 0; n < model.layers_run; n++) begin
        if (model.synd(n / CODE_LAYERS, n % CODE_LAYERS) == 0) run++;
        else run = 0;
        if (run >= 13 && clean_synd < 0) clean_synd = n;
      end
      if (model.converged && !model.check_pass_ran && clean_synd >= 0 && clean_synd < model.layers_run - 1) begin
        $display("search: HIT R2 seed %0d mode %0d: zero syndromes from layer %0d but stop at %0d",
                 s, mode, clean_synd, model.layers_run - 1);
      end

      // A cap one below the stop that converges through the check pass, and a cap of one
      if (model.converged && !model.check_pass_ran && model.iterations > 1) begin
        int stop_iterations = model.iterations;
        model.decode(stop_iterations - 1, mode, 1, 1);
        if (model.converged && model.check_pass_ran) begin
          $display(
              "search: HIT S3 seed %0d mode %0d: stops after %0d iterations, converges at cap %0d",
              s, mode, stop_iterations, model.cap);
        end
        model.decode(1, mode, 1, 1);
        if (model.converged && model.check_pass_ran) begin
          $display(
              "search: HIT R10 seed %0d mode %0d: stops after %0d iterations, converges at cap 1",
              s, mode, stop_iterations);
        end
      end
    end
  endtask

  initial begin
    automatic ndb_dec_model model = new();
    automatic tb_word word = new();
    automatic int first = 1;
    automatic int count = 0;
    automatic int flips = 0;
    automatic real sigma = 2.6;

    $display("tb_dec_model: model self-check");
    failures += model.self_check();

    // Encoder
    $display("encoder: five random words and one single-bit error");
    for (int s = 1; s <= 5; s++) begin
      automatic tb_rng rng = new(longint'(s));
      codeword_t copy;
      word.make_codeword(rng, 0);
      expect_equal(syndrome_weight(word.sent), 0, $sformatf("syndrome weight of encoded word %0d", s
                   ));
      copy = word.sent;
      copy[17][200] ^= 1'b1;
      expect_equal(syndrome_weight(copy), 4, "syndrome weight with one information bit flipped");
      copy = word.sent;
      copy[140][3] ^= 1'b1;
      expect_equal(syndrome_weight(copy), 2, "syndrome weight with one dual-diagonal bit flipped");
    end

    hand_cases(model);

    // Clean word stops at the end of the first iteration
    $display("model: clean word, hard LLRs");
    word.build(64'd7, CHANNEL_BSC, 0, 0.0, 0.0);
    load(model, word);
    model.decode(16, 0, 1, 1);
    expect_equal(model.converged, 1, "clean word converged");
    expect_equal(model.iterations, 1, "clean word iterations");
    expect_equal(model.layers_run, 13, "clean word layers");
    expect_equal(model.hd_writes.size(), 4 * CODE_INFO_COLUMNS, "clean word writes");
    expect_equal(wrong_columns(model, word), 0, "clean word columns");
    check_stop_rule(model, "clean word");

    // Correctable words in both modes
    for (int mode = 0; mode < 2; mode++) begin
      for (int s = 1; s <= 3; s++) begin
        word.build(longint'(100 + s), CHANNEL_BSC, 20 * s, 0.0, 0.0);
        load(model, word);
        model.decode(16, mode, 1, 1);
        $display("model: mode %0d, %0d errors: converged %0d after %0d iterations, %0d saturations",
                 mode, word.errors, model.converged, model.iterations, model.saturations);
        expect_equal(model.converged, 1, "correctable word converged");
        expect_equal(wrong_columns(model, word), 0, "correctable word columns");
        expect_equal(model.v2c_overflows, 0, "v2c messages within 60");
        expect_equal(model.saturations, 0, "posteriors never saturate");
        check_stop_rule(model, "correctable word");
      end
      word.build_read(longint'(200 + mode), EasySigma, 3, REFERENCE_TABLE);
      load(model, word);
      model.decode(32, mode, 1, 0);
      $display(
          "model: mode %0d, 3-level read with %0d hard errors: converged %0d after %0d iterations",
          mode, word.errors, model.converged, model.iterations);
      expect_equal(model.converged, 1, "soft word converged");
      expect_equal(wrong_columns(model, word), 0, "soft word columns");
      check_stop_rule(model, "soft word");
    end

    // Hopeless word runs to the cap and reports its check-pass weight
    word.build(64'd300, CHANNEL_BSC, 2500, 0.0, 0.0);
    load(model, word);
    model.decode(3, 0, 1, 1);
    $display("model: %0d errors at cap 3: converged %0d, iterations %0d, syndrome weight %0d",
             word.errors, model.converged, model.iterations, model.synd_weight);
    expect_equal(model.converged, 0, "hopeless word converged");
    expect_equal(model.iterations, 3, "hopeless word iterations");
    expect_equal(model.check_pass_ran, 1, "hopeless word check pass");
    if (model.synd_weight == 0) begin
      $display("  FAIL: hopeless word reports syndrome weight 0");
      failures++;
    end
    check_stop_rule(model, "hopeless word");

    // Bank-word loading and result fields give the same decode
    begin
      automatic ndb_dec_model by_word = new();
      dec_cfg_t cfg;
      dec_result_t fields;
      word.build(64'd77, CHANNEL_SOFT, 0, 6.0, 2.4);
      load(model, word);
      model.decode(12, 1, 1, 2);
      for (int c = 0; c < CODE_COLUMNS; c++) begin
        logic [LLR_WORD_W-1:0] bank_word;
        for (int i = 0; i < CODE_Z; i++) bank_word[i*LLR_W+:LLR_W] = LLR_W'(word.llr[c][i]);
        by_word.set_llr_word(c, bank_word);
      end
      cfg.iter_cap = ITER_W'(12);
      cfg.cn_mode = CN_CORRECTED;
      cfg.beta = BETA_W'(1);
      cfg.beta_c = BETA_W'(2);
      by_word.decode_cfg(cfg);
      fields = by_word.result();
      $display("model: bank-word load, converged %0d, %0d iterations", fields.converged,
               fields.iterations);
      expect_equal(fields.converged, model.converged, "bank-word load converged");
      expect_equal(fields.iterations, model.iterations, "bank-word load iterations");
      expect_equal(fields.synd_weight, model.synd_weight, "bank-word load syndrome weight");
      expect_equal(by_word.hd_writes.size(), model.hd_writes.size(), "bank-word load writes");
    end

    // Checker against planted faults
    $display("comparator: faithful and faulty captures");
    word.build(64'd13, CHANNEL_BSC, 8, 0.0, 0.0);
    load(model, word);
    model.decode(2, 1, 1, 1);
    checker_cases(model, "cap 2 check pass");
    model.decode(16, 0, 1, 1);
    checker_cases(model, "stop");

    if ($value$plusargs("search=%d", count)) begin
      void'($value$plusargs("first=%d", first));
      void'($value$plusargs("flips=%d", flips));
      void'($value$plusargs("sigma=%f", sigma));
      search(model, first, count, sigma, flips);
    end

    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d model checks failed", failures);
      $fatal(1);
    end
  end

endmodule
