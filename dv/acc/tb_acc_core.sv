// Decoder core accuracy harness

module tb_acc_core;
  import ndb_pkg::*;

  localparam int MaxCap = 32;
  localparam int IterationBudget = 640;
  localparam int DecodeMargin = 2000;
  localparam int LinesPerWord = CW_COLUMNS + INFO_COLUMNS;
  localparam int BinDigits = LANES;
  localparam int SentDigits = LANES / 4;

  // Bins of up to four planes, so a table has 8 or 16 entries
  localparam int BinBits = 4;
  localparam int MaxEntries = 1 << BinBits;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   harness_errors = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  tb_dec_bench bench (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Count LLR reads outside bank 0
  int stray_reads = 0;

  always @(posedge clk) begin
    if (rst_n && bench.llr_rd_if.req_valid[0] &&
        (bench.llr_rd_if.req_bank[0] != '0 || int'(bench.llr_rd_if.req_addr[0]) >= CW_COLUMNS))
      stray_reads++;
  end

  // Hard-decision bank 0
  logic [HD_WORD_W-1:0] hd_mem[INFO_COLUMNS];
  bit hd_written[INFO_COLUMNS];
  int bad_writes = 0;

  always @(posedge clk) begin
    if (rst_n && bench.hd_wr_if.valid[0]) begin
      if (bench.hd_wr_if.bank[0] != '0 || int'(bench.hd_wr_if.addr[0]) >= INFO_COLUMNS || bench.crc32c(
              LLR_WORD_W'(bench.hd_wr_if.data[0]), HD_WORD_W
          ) != bench.hd_wr_if.crc[0]) begin
        bad_writes++;
      end else begin
        hd_mem[bench.hd_wr_if.addr[0]] <= bench.hd_wr_if.data[0];
        hd_written[bench.hd_wr_if.addr[0]] <= 1'b1;
      end
    end
  end

  // Start handshakes and results
  int accepted_starts = 0;
  int results_seen = 0;
  dec_result_t result;

  always @(posedge clk) begin
    if (rst_n && bench.dec_if.start_valid[0] && bench.dec_if.start_ready[0])
      accepted_starts <= accepted_starts + 1;
    if (rst_n && bench.dec_if.done_valid[0]) begin
      results_seen <= results_seen + 1;
      result <= bench.dec_if.done_result[0];
    end
  end

  // Words file and settings
  int fd;
  string words_path;
  int first_word;
  int word_count;
  int cap;
  int mode;
  int beta;
  int beta_c;
  int table_entries;
  int table_llr[MaxEntries];
  logic [CW_COLUMNS-1:0][LANES-1:0][BinBits-1:0] cell_bins;
  logic [INFO_COLUMNS-1:0][LANES-1:0] sent;

  function automatic int hex_value(byte character);
    int code = int'(character);
    if (code >= int'("0") && code <= int'("9")) return code - int'("0");
    if (code >= int'("a") && code <= int'("f")) return code - int'("a") + 10;
    return -1;
  endfunction

  // Read one line of the given number of hex digits, lane 255 first
  task automatic read_line(input int digits, input int line_number, output string line);
    int length = $fgets(line, fd);
    if (length < digits || line.len() < digits) begin
      $display("TEST FAILED: %s line %0d: %0d characters, expected %0d digits", words_path,
               line_number, length, digits);
      $fatal(1);
    end
  endtask

  task automatic read_word(input int index);
    string line;
    int base_line = 2 + index * LinesPerWord;

    // Take the bins, one digit a lane
    for (int c = 0; c < CW_COLUMNS; c++) begin
      read_line(BinDigits, base_line + c, line);
      for (int lane = 0; lane < LANES; lane++) begin
        int value = hex_value(line[BinDigits-1-lane]);
        if (value < 0 || value >= table_entries) begin
          $display("TEST FAILED: %s line %0d: bin digit outside the %0d-entry table", words_path,
                   base_line + c, table_entries);
          $fatal(1);
        end
        cell_bins[c][lane] = BinBits'(value);
      end
    end

    // Take the sent information bits, four lanes a digit
    for (int c = 0; c < INFO_COLUMNS; c++) begin
      read_line(SentDigits, base_line + CW_COLUMNS + c, line);
      for (int digit = 0; digit < SentDigits; digit++) begin
        int value = hex_value(line[SentDigits-1-digit]);
        if (value < 0) begin
          $display("TEST FAILED: %s line %0d: bad hex digit", words_path,
                   base_line + CW_COLUMNS + c);
          $fatal(1);
        end
        sent[c][digit*4+:4] = 4'(value);
      end
    end
  endtask

  // Map the bins through the table into bank 0
  task automatic fill_bank();
    for (int c = 0; c < CW_COLUMNS; c++) begin
      logic [LLR_WORD_W-1:0] data;
      for (int lane = 0; lane < LANES; lane++)
      data[lane*LLR_W+:LLR_W] = LLR_W'(table_llr[cell_bins[c][lane]]);
      bench.write_llr(0, c, data);
    end
  endtask

  task automatic decode_word(input int index, output bit corrected);
    dec_cfg_t cfg;
    int waited = 0;
    int limit = (cap + 2) * IterationBudget + DecodeMargin;
    int unwritten = 0;
    int wrong_columns = 0;
    int accepted_before = accepted_starts;
    int results_before = results_seen;

    fill_bank();
    for (int c = 0; c < INFO_COLUMNS; c++) hd_written[c] = 1'b0;

    // Offer the start until it is taken
    cfg.iter_cap = ITER_W'(cap);
    cfg.cn_mode = mode != 0 ? CN_CORRECTED : CN_OFFSET_MIN_SUM;
    cfg.beta = BETA_W'(beta);
    cfg.beta_c = BETA_W'(beta_c);
    @(negedge clk);
    bench.dec_if.start_valid[0] = 1'b1;
    bench.dec_if.start_llr_bank[0] = '0;
    bench.dec_if.start_hd_bank[0] = '0;
    bench.dec_if.start_cfg[0] = cfg;
    bench.dec_if.start_job[0] = job_id_t'(index);
    while (accepted_starts == accepted_before) begin
      @(negedge clk);
      if (++waited > limit) begin
        $display("TEST FAILED: watchdog, start of word %0d not taken after %0d cycles", index,
                 waited);
        $fatal(1);
      end
    end
    bench.dec_if.start_valid[0] = 1'b0;

    // Wait for the result under the cycle watchdog
    while (results_seen == results_before) begin
      @(negedge clk);
      if (++waited > limit) begin
        $display("TEST FAILED: watchdog, word %0d has no result after %0d cycles", index, waited);
        $fatal(1);
      end
    end

    // Compare the bank with the sent word
    for (int c = 0; c < INFO_COLUMNS; c++) begin
      if (!hd_written[c]) unwritten++;
      else if (hd_mem[c] != sent[c]) wrong_columns++;
    end
    if (unwritten != 0 || result.dp_error) begin
      $display("  FAIL word %0d: %0d information columns never written, dp_error %0d", index,
               unwritten, result.dp_error);
      harness_errors++;
    end
    corrected = result.converged && !result.dp_error && unwritten == 0 && wrong_columns == 0;
    $display(
        "word %0d: converged %0d iterations %0d synd_weight %0d wrong_columns %0d corrected %0d",
        index, result.converged, result.iterations, result.synd_weight, wrong_columns, corrected);

    // Flush each result so that the driver sees it while the run goes on
    $fflush();
  endtask

  initial begin
    automatic string header;
    automatic int corrected_words = 0;

    // Take the settings
    if (!$value$plusargs("words=%s", words_path)) begin
      $display("TEST FAILED: no +words=FILE given");
      $fatal(1);
    end
    if (!$value$plusargs("first=%d", first_word)) first_word = 0;
    if (!$value$plusargs("count=%d", word_count)) word_count = 1;
    if (!$value$plusargs("cap=%d", cap)) cap = MaxCap;
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("beta=%d", beta)) beta = 1;
    if (!$value$plusargs("beta_c=%d", beta_c)) beta_c = 0;
    if (!$value$plusargs("entries=%d", table_entries)) table_entries = 8;
    if (table_entries != 8 && table_entries != MaxEntries) begin
      $display("TEST FAILED: +entries=%0d, expected 8 or %0d", table_entries, MaxEntries);
      $fatal(1);
    end
    for (int b = 0; b < table_entries; b++) begin
      if (!$value$plusargs($sformatf("llr%0d=%%d", b), table_llr[b])) begin
        $display("TEST FAILED: no +llr%0d=VALUE given", b);
        $fatal(1);
      end
      if (table_llr[b] < -int'(LLR_MAX) || table_llr[b] > int'(LLR_MAX)) begin
        $display("TEST FAILED: LLR %0d of bin %0d out of range", table_llr[b], b);
        $fatal(1);
      end
    end
    $display("tb_acc_core: words %0d to %0d of %s, cap %0d, mode %0d, beta %0d, beta_c %0d",
             first_word, first_word + word_count - 1, words_path, cap, mode, beta, beta_c);
    begin
      automatic string text = "";
      for (int b = 0; b < table_entries; b++) text = {text, $sformatf(" %0d", table_llr[b])};
      $display("tb_acc_core: table of %0d entries:%s", table_entries, text);
    end

    // Open the words and pass over those before the range
    fd = $fopen(words_path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", words_path);
      $fatal(1);
    end
    if ($fgets(header, fd) == 0) begin
      $display("TEST FAILED: %s is empty", words_path);
      $fatal(1);
    end
    for (int n = 0; n < first_word * LinesPerWord; n++) begin
      automatic string skipped;
      if ($fgets(skipped, fd) == 0) begin
        $display("TEST FAILED: %s ends before word %0d", words_path, first_word);
        $fatal(1);
      end
    end

    bench.dec_if.start_valid[0] = 1'b0;
    bench.dec_if.start_llr_bank[0] = '0;
    bench.dec_if.start_hd_bank[0] = '0;
    bench.dec_if.start_cfg[0] = '0;
    bench.dec_if.start_job[0] = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Decode the range
    for (int index = first_word; index < first_word + word_count; index++) begin
      bit corrected;
      read_word(index);
      decode_word(index, corrected);
      if (corrected) corrected_words++;
    end
    $fclose(fd);

    repeat (20) @(posedge clk);
    if (stray_reads != 0 || bad_writes != 0) begin
      $display("  FAIL: %0d LLR reads outside bank 0, %0d bad hard-decision writes", stray_reads,
               bad_writes);
      harness_errors++;
    end
    $display("tb_acc_core: %0d of %0d words corrected", corrected_words, word_count);
    if (harness_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d harness errors", harness_errors);
      $fatal(1);
    end
  end

endmodule
