// Post-decode checker unit test
module tb_checker;
  import ndb_pkg::*;
  import tb_payload_pkg::*;

  localparam int unsigned Banks = 4;
  localparam int unsigned MaxCommands = 128;
  localparam int unsigned RandomCommands = 64;
  localparam int unsigned BurstCommands = 8;

  // Faults a command's payload or fields can carry
  typedef struct packed {
    logic word_data;
    logic word_crc;
    logic payload_crc;
    logic guard;
    logic ref_tag;
    logic app_tag;
    logic app_tag_masked_out;
  } faults_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  ndb_chk_if chk_if ();
  ndb_hd_rd_if hd_if ();
  events_t events;

  ndb_checker u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .chk   (chk_if.chk),
      .hd_rd (hd_if.reader),
      .events(events)
  );

  // Commands and their expected verdicts, in issue order
  job_id_t cmd_job[MaxCommands];
  check_result_e cmd_expect[MaxCommands];
  string cmd_name[MaxCommands];
  int unsigned issued;
  int unsigned answered;
  int unsigned dp_expected;
  int unsigned dp_events;
  int unsigned result_seen[8];

  // Read issue during the back-to-back phase
  bit rate_window;
  int unsigned rate_reads;
  int unsigned rate_first;
  int unsigned rate_last;

  // Bank contents
  logic [HD_WORD_W-1:0] bank_data[Banks][HD_WORDS];
  crc_t bank_crc[Banks][HD_WORDS];
  bit bank_busy[Banks];
  data_source_e bank_source[Banks];
  int unsigned source_reads[2];

  int unsigned bank_ready_pct = 70;
  int unsigned res_ready_pct = 70;
  int unsigned gap_max = 10;

  logic [31:0] gen_state;
  logic [31:0] bank_state;
  logic [31:0] seq_state;
  logic [31:0] source_state;

  function automatic int unsigned roll(inout logic [31:0] state, input int unsigned range);
    return next_random(state) % range;
  endfunction

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(500_000)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  // Expected verdict from the bank contents and the command, by the rules
  function automatic check_result_e model_verdict(
      input int unsigned b, input check_kind_e kind, input logic [31:0] ref_tag,
      input logic [15:0] app_tag, input logic [15:0] app_mask);
    payload_t p;
    bit dp;
    bit crc_fail;
    bit guard_fail;
    bit ref_fail;
    bit app_fail;
    logic [31:0] stored_crc;
    logic [15:0] stored_guard;
    logic [15:0] stored_app;
    logic [31:0] stored_ref;
    dp = 1'b0;
    for (int unsigned w = 0; w < Words; w++) begin
      if (word_crc32c(bank_data[b][w]) != bank_crc[b][w]) dp = 1'b1;
      for (int k = 0; k < WordBytes; k++) p[WordBytes*w+k] = bank_data[b][w][8*k+:8];
    end
    for (int i = 0; i < 4; i++) stored_crc[8*i+:8] = p[CrcOffset+i];
    stored_guard = {p[GuardOffset], p[GuardOffset+1]};
    stored_app   = {p[AppTagOffset], p[AppTagOffset+1]};
    for (int i = 0; i < 4; i++) stored_ref[31-8*i-:8] = p[RefTagOffset+i];
    crc_fail   = payload_crc32c(p, CrcOffset) != stored_crc;
    guard_fail = payload_guard(p) != stored_guard;
    ref_fail   = stored_ref != ref_tag;
    app_fail   = ((stored_app ^ app_tag) & app_mask) != '0;
    if (kind == CHECK_PARITY) begin
      crc_fail   = 1'b0;
      guard_fail = 1'b0;
    end
    if (kind != CHECK_FULL) begin
      ref_fail = 1'b0;
      app_fail = 1'b0;
    end
    if (dp) return CHK_DP_ERR;
    if (crc_fail) return CHK_CRC_FAIL;
    if (guard_fail) return CHK_GUARD_FAIL;
    if (ref_fail) return CHK_REF_TAG_FAIL;
    if (app_fail) return CHK_APP_TAG_FAIL;
    return CHK_PASS;
  endfunction

  // Hard-decision bank with random acceptance and the fixed latency
  logic bank_stage1_valid;
  logic bank_stage2_valid;
  logic [1:0] bank_stage1_bank;
  logic [1:0] bank_stage2_bank;
  word_addr_t bank_stage1_addr;
  word_addr_t bank_stage2_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      hd_if.req_ready   <= 1'b0;
      bank_stage1_valid <= 1'b0;
      bank_stage2_valid <= 1'b0;
    end else begin
      hd_if.req_ready   <= roll(bank_state, 100) < bank_ready_pct;
      bank_stage1_valid <= hd_if.req_valid && hd_if.req_ready;
      bank_stage1_bank  <= {hd_if.req_core, hd_if.req_bank};
      bank_stage1_addr  <= hd_if.req_addr;
      bank_stage2_valid <= bank_stage1_valid;
      bank_stage2_bank  <= bank_stage1_bank;
      bank_stage2_addr  <= bank_stage1_addr;
    end
  end

  assign hd_if.rsp_valid = bank_stage2_valid;
  assign hd_if.rsp_data  = bank_data[bank_stage2_bank][bank_stage2_addr%HD_WORDS];
  assign hd_if.rsp_crc   = bank_crc[bank_stage2_bank][bank_stage2_addr%HD_WORDS];

  // Check that every read names the source of its command
  always @(posedge clk) begin
    data_source_e wanted;
    if (rst_n && hd_if.req_valid && hd_if.req_ready) begin
      wanted = bank_source[{hd_if.req_core, hd_if.req_bank}];
      if (hd_if.req_source != wanted) begin
        harness.fail($sformatf(
                     "read from %s for a command from %s", hd_if.req_source.name(), wanted.name()));
      end
      if (hd_if.req_source == SRC_REBUILD) source_reads[1]++;
      else source_reads[0]++;
    end
  end

  // Note the first and last read accepted while the rate is measured
  always @(posedge clk) begin
    if (rate_window && hd_if.req_valid && hd_if.req_ready) begin
      if (rate_reads == 0) rate_first = cycle;
      rate_last = cycle;
      rate_reads++;
    end
  end

  // Verdicts, in order
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_if.res_ready <= 1'b0;
    end else begin
      if (chk_if.res_valid && chk_if.res_ready) begin
        int unsigned n;
        n = answered;
        if (n >= issued) begin
          harness.fail("verdict with no command open");
        end else begin
          if (chk_if.res_job != cmd_job[n]) begin
            harness.fail(
                $sformatf(
                "command %0d verdict for job %0d, expected job %0d", n, chk_if.res_job, cmd_job[n]
                ));
          end
          if (chk_if.res_result != cmd_expect[n]) begin
            harness.fail($sformatf(
                         "command %0d (%s) verdict %s, expected %s",
                         n,
                         cmd_name[n],
                         chk_if.res_result.name(),
                         cmd_expect[n].name()
                         ));
          end
          result_seen[chk_if.res_result]++;
          bank_busy[n%Banks] = 1'b0;
        end
        answered <= answered + 1;
      end
      if (events.dp_error[DP_SRC_CHECKER]) dp_events++;
      if (events != '0 && events.dp_error != (1 << DP_SRC_CHECKER))
        harness.fail("unexpected event");
      chk_if.res_ready <= roll(seq_state, 100) < res_ready_pct;
    end
  end

  // Build a payload with the given faults into a bank, and offer the command.
  // Inputs change and outputs are read at the falling edge.
  task automatic issue(input string name, input check_kind_e kind, input faults_t faults,
                       input bit immediate = 1'b0);
    payload_t p;
    int unsigned n;
    int unsigned b;
    int unsigned index;
    int unsigned bit_index;
    logic [63:0] lba;
    logic [15:0] app_tag;
    logic [15:0] app_mask;
    logic [31:0] ref_tag;
    logic [15:0] guard;
    logic [31:0] crc;

    n = issued;
    b = n % Banks;
    if (!immediate) begin
      while (bank_busy[b]) @(negedge clk);
      repeat (roll(seq_state, gap_max + 1)) @(negedge clk);
      @(negedge clk);
    end

    // Clean payload
    for (int unsigned i = 0; i < PayloadBytes; i++) p[i] = 8'(roll(gen_state, 256));
    lba[63:32] = next_random(gen_state);
    lba[31:0] = next_random(gen_state);
    app_tag = 16'(next_random(gen_state));
    app_mask = 16'(next_random(gen_state)) | 16'h0001;
    seal_payload(p, app_tag, lba[31:0]);
    ref_tag = lba[31:0];

    // Faults that keep the stored CRCs consistent
    if (faults.guard) begin
      guard = {p[GuardOffset], p[GuardOffset+1]} ^ 16'(1 << roll(gen_state, 16));
      p[GuardOffset] = guard[15:8];
      p[GuardOffset+1] = guard[7:0];
      crc = payload_crc32c(p, CrcOffset);
      for (int i = 0; i < 4; i++) p[CrcOffset+i] = crc[8*i+:8];
    end
    if (faults.payload_crc) begin
      index = roll(gen_state, CrcOffset + 4);
      if (index < UserBytes) index = MetaOffset + roll(gen_state, CrcOffset + 4 - MetaOffset);
      p[index] = p[index] ^ 8'(1 << roll(gen_state, 8));
    end
    if (faults.ref_tag) ref_tag = ref_tag ^ (32'h1 << roll(gen_state, 32));
    if (faults.app_tag) begin
      bit_index = roll(gen_state, 16);
      while (!app_mask[bit_index]) bit_index = roll(gen_state, 16);
      app_tag = app_tag ^ 16'(1 << bit_index);
    end
    if (faults.app_tag_masked_out) begin
      app_mask[15] = 1'b0;
      app_tag = app_tag ^ 16'h8000;
    end

    // Store the words with their CRCs, then corrupt one if asked
    for (int unsigned w = 0; w < Words; w++) begin
      bank_data[b][w] = payload_word(p, w);
      bank_crc[b][w]  = word_crc32c(bank_data[b][w]);
    end
    if (faults.word_data) begin
      index = roll(gen_state, Words);
      bit_index = roll(gen_state, HD_WORD_W);
      bank_data[b][index][bit_index] = !bank_data[b][index][bit_index];
    end
    if (faults.word_crc) begin
      index = roll(gen_state, Words);
      bit_index = roll(gen_state, CRC_W);
      bank_crc[b][index][bit_index] = !bank_crc[b][index][bit_index];
    end

    cmd_job[n] = job_id_t'(roll(gen_state, 64));
    cmd_name[n] = name;
    cmd_expect[n] = model_verdict(b, kind, ref_tag, app_tag, app_mask);
    if (cmd_expect[n] == CHK_DP_ERR) dp_expected++;
    bank_busy[b] = 1'b1;
    bank_source[b] = (roll(source_state, 2) == 0) ? SRC_HD_BANK : SRC_REBUILD;

    chk_if.cmd_valid = 1'b1;
    chk_if.cmd_job = cmd_job[n];
    chk_if.cmd_kind = kind;
    chk_if.cmd_source = bank_source[b];
    chk_if.cmd_core = core_id_t'(b / 2);
    chk_if.cmd_bank = bank_id_t'(b % 2);
    chk_if.cmd_ref_tag = ref_tag;
    chk_if.cmd_app_tag = app_tag;
    chk_if.cmd_app_mask = app_mask;
    issued++;
    if (immediate) begin
      #1;
      if (!chk_if.cmd_ready) harness.fail($sformatf("command %0d refused in the first cycle", n));
    end
    while (!chk_if.cmd_ready) @(negedge clk);
    @(negedge clk);
    chk_if.cmd_valid = 1'b0;
  endtask

  task automatic wait_idle();
    while (answered != issued) @(negedge clk);
  endtask

  // Directed case: one fault alone and the verdict that the rules give
  task automatic directed(input string name, input check_kind_e kind, input faults_t faults,
                          input check_result_e wanted);
    issue(name, kind, faults);
    if (cmd_expect[issued-1] != wanted) begin
      harness.fail(
          $sformatf(
          "%s: model gives %s, the case needs %s", name, cmd_expect[issued-1].name(), wanted.name()
          ));
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned start_cycle;
    int unsigned burst_cycles;
    faults_t none;
    faults_t f;
    check_kind_e kind;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    gen_state = 32'h1234_5678 ^ seed;
    bank_state = 32'h7F4A_7C15 ^ (seed * 13);
    seq_state = 32'h2545_F491 ^ (seed * 31);
    source_state = 32'h5BD1_E995 ^ (seed * 7);
    $display("tb_checker: seed %0d", seed);

    issued = 0;
    answered = 0;
    dp_expected = 0;
    dp_events = 0;
    rate_window = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      bank_busy[b]   = 1'b0;
      bank_source[b] = SRC_HD_BANK;
    end
    for (int r = 0; r < 8; r++) result_seen[r] = 0;
    source_reads = '{0, 0};
    none = '0;
    chk_if.cmd_valid = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    $display("phase 1: each mismatch alone, with reader backpressure");
    directed("clean full check", CHECK_FULL, none, CHK_PASS);
    f = none;
    f.payload_crc = 1'b1;
    directed("payload CRC", CHECK_FULL, f, CHK_CRC_FAIL);
    f = none;
    f.guard = 1'b1;
    directed("guard", CHECK_FULL, f, CHK_GUARD_FAIL);
    f = none;
    f.ref_tag = 1'b1;
    directed("reference tag", CHECK_FULL, f, CHK_REF_TAG_FAIL);
    f = none;
    f.app_tag = 1'b1;
    directed("application tag", CHECK_FULL, f, CHK_APP_TAG_FAIL);
    f = none;
    f.app_tag_masked_out = 1'b1;
    directed("masked-out application tag", CHECK_FULL, f, CHK_PASS);
    f = none;
    f.word_data = 1'b1;
    directed("word data", CHECK_FULL, f, CHK_DP_ERR);
    f = none;
    f.word_crc = 1'b1;
    directed("stored word CRC", CHECK_FULL, f, CHK_DP_ERR);
    f = none;
    f.ref_tag = 1'b1;
    f.app_tag = 1'b1;
    directed("data check ignores tags", CHECK_DATA, f, CHK_PASS);
    f = none;
    f.guard = 1'b1;
    directed("data check guard", CHECK_DATA, f, CHK_GUARD_FAIL);
    f = none;
    f.payload_crc = 1'b1;
    f.guard = 1'b1;
    directed("parity check ignores sums", CHECK_PARITY, f, CHK_PASS);
    f = none;
    f.word_crc = 1'b1;
    directed("parity check word CRC", CHECK_PARITY, f, CHK_DP_ERR);
    f = none;
    f.payload_crc = 1'b1;
    f.guard = 1'b1;
    directed("payload CRC ahead of guard", CHECK_FULL, f, CHK_CRC_FAIL);
    f = none;
    f.guard = 1'b1;
    f.ref_tag = 1'b1;
    f.app_tag = 1'b1;
    directed("guard ahead of tags", CHECK_FULL, f, CHK_GUARD_FAIL);
    f = none;
    f.ref_tag = 1'b1;
    f.app_tag = 1'b1;
    directed("reference ahead of application tag", CHECK_FULL, f, CHK_REF_TAG_FAIL);
    wait_idle();

    $display("phase 2: back-to-back commands at full rate");
    bank_ready_pct = 100;
    res_ready_pct = 100;
    gap_max = 0;
    start_cycle = cycle;
    rate_reads = 0;
    rate_window = 1'b1;
    for (int unsigned i = 0; i < BurstCommands; i++) issue("back-to-back", CHECK_FULL, none);
    wait_idle();
    rate_window  = 1'b0;
    burst_cycles = cycle - start_cycle;
    $display("cycle %0d: %0d commands in %0d cycles, %0d reads over %0d cycles", cycle,
             BurstCommands, burst_cycles, rate_reads, rate_last - rate_first + 1);
    if (rate_reads != BurstCommands * Words || rate_last - rate_first + 1 != rate_reads) begin
      harness.fail("reads of back-to-back commands not one word a cycle");
    end

    $display("phase 3: random faults, kinds and backpressure");
    bank_ready_pct = 60;
    res_ready_pct = 40;
    gap_max = 4;
    for (int unsigned i = 0; i < RandomCommands; i++) begin
      f = none;
      f.word_data = roll(gen_state, 12) == 0;
      f.word_crc = roll(gen_state, 12) == 0;
      f.payload_crc = roll(gen_state, 6) == 0;
      f.guard = roll(gen_state, 6) == 0;
      f.ref_tag = roll(gen_state, 5) == 0;
      f.app_tag = roll(gen_state, 5) == 0;
      f.app_tag_masked_out = roll(gen_state, 4) == 0;
      case (roll(
          gen_state, 4
      ))
        0: kind = CHECK_DATA;
        1: kind = CHECK_PARITY;
        default: kind = CHECK_FULL;
      endcase
      issue("random", kind, f);
      if (i % 16 == 15) $display("cycle %0d: %0d random commands issued", cycle, i + 1);
    end
    wait_idle();

    $display("phase 4: reset in mid-traffic, then a command in the first cycle after it");
    for (int unsigned i = 0; i < 3; i++) issue("before reset", CHECK_FULL, none);
    repeat (20 + roll(seq_state, 200)) @(negedge clk);
    $display("cycle %0d: reset with %0d commands open", cycle, issued - answered);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    for (int b = 0; b < Banks; b++) bank_busy[b] = 1'b0;
    for (int unsigned n = answered; n < issued; n++) begin
      if (cmd_expect[n] == CHK_DP_ERR) dp_expected--;
    end
    answered = issued;
    rst_n = 1'b1;
    f = none;
    f.ref_tag = 1'b1;
    issue("first after reset", CHECK_FULL, f, 1'b1);
    issue("after reset", CHECK_FULL, none);
    f = none;
    f.word_crc = 1'b1;
    issue("after reset", CHECK_FULL, f);
    wait_idle();
    repeat (20) @(posedge clk);

    // Totals
    if (dp_events != dp_expected) begin
      harness.fail($sformatf("%0d checker data-path events, expected %0d", dp_events, dp_expected));
    end
    $display("reads: %0d from the banks, %0d from the rebuild buffer", source_reads[0],
             source_reads[1]);
    if (source_reads[0] == 0 || source_reads[1] == 0) harness.fail("a read source never used");
    $display("verdicts: pass %0d, dp %0d, crc %0d, guard %0d, ref %0d, app %0d",
             result_seen[CHK_PASS], result_seen[CHK_DP_ERR], result_seen[CHK_CRC_FAIL],
             result_seen[CHK_GUARD_FAIL], result_seen[CHK_REF_TAG_FAIL],
             result_seen[CHK_APP_TAG_FAIL]);

    harness.finish("errors");
  end

endmodule
