// Escalation queue unit test

module tb_escalation;
  import ndb_pkg::*;

  parameter int NUM_JOBS = 64;
  parameter int NUM_ESC_ENTRIES = 16;
  parameter int NUM_DIES = 16;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int SUMMARY_ROUND = 12;
  localparam int RECORD_W = ROUND_REC_W;
  localparam int FIRST_RECORD_WORD = 12;
  localparam int FIRST_OFFSET_WORD = 36;
  localparam int FIRST_NEIGHBOR_WORD = 48;
  localparam int REPORT_WORDS = 60;
  localparam int ENTRY_WORDS = 64;
  localparam int RING_PAIRS = REPORT_WORDS / 2;
  localparam int PAGE_TYPE_REPORT_CYCLES = 100;

  // One report as the sequencer asks for it, with the history it reads
  typedef struct {
    job_id_t             job;
    esc_reason_e         reason;
    int                  rounds;
    job_desc_t           desc;
    cell_type_e          cell_type;
    logic [RECORD_W-1:0] records[13];
    bit                  record_error[13];
  } report_t;

  logic clk;
  logic rst_n = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  cfg_t cfg;
  logic [ESC_ID_W:0] esc_tail;
  events_t esc_events;

  ndb_tbl_if tbl ();
  ndb_esc_rd_if esc_rd ();
  ndb_esc_if esc ();
  ndb_hist_if hist ();
  ndb_retry_if retry ();

  int seed = 1;
  int unsigned cycle;
  time last_bus_time = -1;

  ndb_escalation #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_ESC_ENTRIES(NUM_ESC_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .esc(esc.esc),
      .hist(hist.reader),
      .esc_rd(esc_rd.esc),
      .cfg(cfg),
      .esc_tail(esc_tail),
      .events(esc_events)
  );

  ndb_regs #(
      .NUM_CORES(2),
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES),
      .NUM_READ_CTX(16),
      .NUM_PLANE_BUFS(16),
      .NUM_ESC_ENTRIES(NUM_ESC_ENTRIES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(4'hF),
      .pprot(3'b000),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg),
      .retry(retry),
      .tbl(tbl.regs),
      .esc_rd(esc_rd.regs),
      .cpl_tail('0),
      .esc_tail(esc_tail),
      .events(esc_events)
  );

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .PRINT_LIMIT(1_000_000)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  // The retry table is not read here
  assign retry.key_kind  = '0;
  assign retry.rd_kind   = '0;
  assign retry.rd_entry  = '0;

  // The table window is not used here: answer at once
  assign tbl.req_ready   = 1'b1;
  assign tbl.commit_room = 1'b1;
  always @(posedge clk) begin
    tbl.rsp_valid <= tbl.req_valid;
    tbl.rsp_rdata <= '0;
    tbl.rsp_error <= 1'b0;
  end

  // Model: the report layout of the specification
  function automatic logic [31:0] report_word(report_t r, int word);
    rebuild_sum_t summary = rebuild_sum_t'(r.records[SUMMARY_ROUND][$bits(rebuild_sum_t)-1:0]);
    bit history_error = 1'b0;
    for (int i = 0; i < r.rounds; i++) history_error |= r.record_error[i];
    history_error |= r.record_error[SUMMARY_ROUND];
    case (word)
      0: return {4'(r.rounds), 4'(r.reason), 2'b00, 6'(r.job), r.desc.host_tag};
      1:
      return {
        r.desc.stripe_mask,
        r.desc.parity_die,
        2'b00,
        1'(r.cell_type),
        r.desc.rebuild_en,
        r.desc.cw_index,
        2'(r.desc.page_type),
        r.desc.die
      };
      2: return {8'h00, r.desc.row};
      3: return r.desc.lba[31:0];
      4: return r.desc.lba[63:32];
      5: return {r.desc.app_mask, r.desc.app_tag};
      6: return r.desc.data_addr[31:0];
      7: return r.desc.data_addr[63:32];
      8: return r.desc.meta_addr[31:0];
      9: return r.desc.meta_addr[63:32];
      10: return {summary.members_failed, summary.members_passed};
      11: return {summary.members_retried, 12'h000, summary.end_reason, history_error};
      default: begin
        int round;
        if (word >= FIRST_RECORD_WORD && word < FIRST_OFFSET_WORD) begin
          round = (word - FIRST_RECORD_WORD) / 2;
          if (round >= r.rounds) return 32'h0;
          return ((word % 2) == 0) ? r.records[round][31:0] : r.records[round][63:32];
        end
        if (word >= FIRST_OFFSET_WORD && word < FIRST_NEIGHBOR_WORD) begin
          round = word - FIRST_OFFSET_WORD;
          if (round >= r.rounds) return 32'h0;
          return r.records[round][95:64];
        end
        // Neighbor word: [15:0] zeros count, [16] neighbor round, [17] neighbor erased
        if (word >= FIRST_NEIGHBOR_WORD && word < REPORT_WORDS) begin
          round_rec_t rec;
          round = word - FIRST_NEIGHBOR_WORD;
          if (round >= r.rounds) return 32'h0;
          rec = round_rec_t'(r.records[round]);
          return {14'h0, rec.nbr_erased, rec.nbr_round, rec.nbr_zeros};
        end
        return 32'h0;
      end
    endcase
  endfunction

  // A round record as the sequencer writes it, with four offsets that are
  // nonzero and differ from every other offset of the report, so a swapped
  // byte, word or round shows. The neighbor fields and the pad above them
  // are random, so a pad bit that leaks into the neighbor word shows.
  function automatic logic [RECORD_W-1:0] random_record(ref bit used_bytes[256]);
    logic [RECORD_W-1:0] record;
    record = '0;
    record[3:0] = 4'($urandom());
    record[54:8] = 47'({$urandom(), $urandom()});
    for (int k = 0; k < THRESHOLDS; k++) begin
      int value;
      do value = $urandom_range(1, 255); while (used_bytes[value]);
      used_bytes[value] = 1'b1;
      record[64+8*k+:8] = 8'(value);
    end
    record[RECORD_W-1:96] = 24'($urandom());
    return record;
  endfunction

  function automatic report_t random_report(int rounds, int error_round);
    report_t r;
    bit used_bytes[256];
    foreach (used_bytes[i]) used_bytes[i] = 1'b0;
    r.job = job_id_t'($urandom_range(0, NUM_JOBS - 1));
    r.reason = esc_reason_e'($urandom_range(1, 5));
    r.rounds = rounds;
    r.desc.host_tag = 16'($urandom());
    r.desc.die = 4'($urandom());
    r.desc.row = 24'($urandom());
    r.desc.cw_index = 2'($urandom());
    r.cell_type = cell_type_e'($urandom_range(0, 1));
    r.desc.page_type = page_type_e'($urandom_range(0, (r.cell_type == CELL_QLC) ? 3 : 2));
    r.desc.lba = {32'($urandom()), 32'($urandom())};
    r.desc.app_tag = 16'($urandom());
    r.desc.app_mask = 16'($urandom());
    r.desc.data_addr = {32'($urandom()), 32'($urandom())};
    r.desc.meta_addr = {32'($urandom()), 32'($urandom())};
    r.desc.stripe_mask = 16'($urandom());
    r.desc.parity_die = 4'($urandom());
    r.desc.rebuild_en = 1'($urandom());
    for (int i = 0; i < 13; i++) begin
      r.records[i] = random_record(used_bytes);
      r.record_error[i] = (i == error_round);
    end
    // The rebuild account: end reason, members read twice, passed, failed
    r.records[SUMMARY_ROUND] = RECORD_W'({
      3'($urandom_range(0, 5)), 16'($urandom()), 16'($urandom()), 16'($urandom())
    });
    return r;
  endfunction

  // APB master: consecutive calls run back to back with no idle cycle
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit error);
    if ($time != last_bus_time) begin
      @(posedge clk);
      #1;
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    while (!pready) @(negedge clk);
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    last_bus_time = $time;
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    bit error;
    apb(1'b0, addr, '0, data, error);
    if (error) harness.fail($sformatf("read of 0x%04h got PSLVERR", addr));
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    bit error;
    logic [31:0] unused;
    apb(1'b1, addr, data, unused, error);
    if (error) harness.fail($sformatf("write of 0x%04h got PSLVERR", addr));
  endtask

  // History store stand-in: answers in order with a random latency
  report_t current;
  bit current_valid = 1'b0;
  int expected_round = 0;
  int history_reads = 0;
  typedef struct {
    int round;
    logic [RECORD_W-1:0] data;
    bit error;
    longint ready_cycle;
  } hist_answer_t;
  hist_answer_t hist_queue[$];

  always @(posedge clk) begin
    if (rst_n && hist.rd_valid) begin
      hist_answer_t answer;
      int round;
      round = int'(hist.rd_round);
      history_reads <= history_reads + 1;
      if (!current_valid) harness.fail("history read with no report under way");
      else begin
        if (hist.rd_job !== current.job)
          harness.fail($sformatf("history read of job %0d", hist.rd_job));
        if (round != expected_round) begin
          harness.fail($sformatf("history read of round %0d, expected %0d", round, expected_round));
        end
        expected_round = (expected_round + 1 >= current.rounds) ? SUMMARY_ROUND
                                                                : expected_round + 1;
        answer.round = round;
        answer.data = current.records[round];
        answer.error = current.record_error[round];
        answer.ready_cycle = cycle + longint'($urandom_range(1, 6));
        hist_queue.push_back(answer);
      end
    end
  end

  initial begin
    hist.rsp_valid = 1'b0;
    hist.rsp_data  = '0;
    hist.rsp_error = 1'b0;
    forever begin
      @(negedge clk);
      hist.rsp_valid = 1'b0;
      hist.rsp_error = 1'b0;
      if (!rst_n) hist_queue.delete();
      else if (hist_queue.size() > 0 && hist_queue[0].ready_cycle <= cycle) begin
        hist_answer_t answer;
        answer = hist_queue.pop_front();
        hist.rsp_valid = 1'b1;
        hist.rsp_data = answer.data;
        hist.rsp_error = answer.error;
      end
    end
  end

  // Sequencer stand-in
  report_t ring_model[$];
  int done_count = 0;
  int accepted_count = 0;

  task automatic request(report_t r);
    int reads_before;
    @(posedge clk);
    #1;
    esc.req_valid  = 1'b1;
    esc.req_job    = r.job;
    esc.req_reason = r.reason;
    esc.req_rounds = round_t'(r.rounds);
    esc.req_desc   = r.desc;
    esc.req_cell   = r.cell_type;
    @(negedge clk);
    while (!esc.req_ready) @(negedge clk);
    @(posedge clk);
    current = r;
    current_valid = 1'b1;
    expected_round = (r.rounds == 0) ? SUMMARY_ROUND : 0;
    reads_before = history_reads;
    ring_model.push_back(r);
    accepted_count++;
    #1;
    esc.req_valid = 1'b0;
    esc.req_desc  = '0;
    @(negedge clk);
    while (!esc.done_valid) @(negedge clk);
    if (esc.done_job !== r.job)
      harness.fail($sformatf("done for job %0d, expected %0d", esc.done_job, r.job));
    if (!esc_events.job_escalated) harness.fail("job_escalated does not pulse with done");
    // Read each record and the summary exactly once
    if (history_reads - reads_before != r.rounds + 1) begin
      harness.fail(
          $sformatf(
          "%0d history reads for a report of %0d rounds", history_reads - reads_before, r.rounds));
    end
    done_count++;
    @(posedge clk);
    current_valid = 1'b0;
  endtask

  initial begin
    esc.req_valid  = 1'b0;
    esc.req_job    = '0;
    esc.req_reason = ESC_LADDER_DONE;
    esc.req_rounds = '0;
    esc.req_desc   = '0;
    esc.req_cell   = CELL_TLC;
  end

  // Firmware stand-in: read the oldest report and free it
  int freed = 0;

  task automatic check_entry(int entry, report_t r);
    logic [31:0] data;
    for (int word = 0; word < ENTRY_WORDS; word++) begin
      reg_read(16'(32'h1000 + 256 * entry + 4 * word), data);
      if (data !== report_word(r, word)) begin
        harness.fail(
            $sformatf(
            "entry %0d word %0d = 0x%08h, expected 0x%08h", entry, word, data, report_word(r, word)
            ));
      end
    end
  endtask

  task automatic consume_one();
    report_t r = ring_model.pop_front();
    check_entry(freed % NUM_ESC_ENTRIES, r);
    freed++;
    reg_write(16'h038, 32'(freed % (2 * NUM_ESC_ENTRIES)));
  endtask

  task automatic expect_reg(logic [15:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== value) harness.fail($sformatf("%s = 0x%08h, expected 0x%08h", what, data, value));
  endtask

  // Test: report contents for every round count
  task automatic test_contents();
    $display("[contents] reports of 0 to 12 rounds");
    for (int rounds = 0; rounds <= 12; rounds++) begin
      request(random_report(rounds, -1));
      expect_reg(16'h034, 32'(done_count % (2 * NUM_ESC_ENTRIES)), "ESC_TAIL");
      consume_one();
    end
    expect_reg(16'h108, 32'(done_count), "JOBS_ESCALATED");
    expect_reg(16'h040, 32'h2, "IRQ_STATUS");
    reg_write(16'h040, 32'h2);
  endtask

  // Test: word 1 carries the cell type of reports of both cell types
  task automatic test_cell_type();
    $display("[cell type] reports of 12 rounds from TLC and QLC jobs");
    for (int i = 0; i < 4; i++) begin
      report_t r = random_report(12, -1);
      r.cell_type = cell_type_e'(i % 2);
      r.desc.page_type = page_type_e'((r.cell_type == CELL_QLC) ? PAGE_TOP : PAGE_UPPER);
      request(r);
      consume_one();
    end
  endtask

  // Test: page type 3 on a TLC die is reported with reason 6 and no round. Only the rebuild
  // summary is read, the record and offset words read 0, and the report does not wait.
  task automatic test_page_type();
    $display("[page type] reason 6 reports with no round");
    for (int i = 0; i < 3; i++) begin
      report_t r = random_report(0, (i == 2) ? SUMMARY_ROUND : -1);
      int unsigned start;
      r.reason = ESC_PAGE_TYPE;
      r.cell_type = CELL_TLC;
      r.desc.page_type = PAGE_TOP;
      r.desc.rebuild_en = 1'b0;
      start = cycle;
      request(r);
      if (cycle - start > PAGE_TYPE_REPORT_CYCLES)
        harness.fail($sformatf("reason 6 report took %0d cycles", cycle - start));
      consume_one();
    end
    reg_write(16'h040, 32'h3F);
  endtask

  // Test: a full ring holds the next request until firmware frees an entry
  task automatic test_full();
    report_t waiting;
    logic [31:0] data;
    $display("[full] request waits on a full ring");
    for (int i = 0; i < NUM_ESC_ENTRIES; i++) request(random_report($urandom_range(0, 12), -1));
    waiting = random_report($urandom_range(1, 12), -1);
    fork
      request(waiting);
      begin
        repeat (300) @(posedge clk);
        if (done_count != accepted_count)
          harness.fail("a request was taken while the ring was full");
        if (esc.req_ready) harness.fail("ready high while the ring is full");
        reg_read(16'h034, data);
        if (int'(data) != done_count % (2 * NUM_ESC_ENTRIES)) harness.fail("tail moved while full");
        consume_one();
      end
    join
    while (ring_model.size() > 0) consume_one();
  endtask

  // Test: producer and firmware run at once over several wraps
  task automatic test_wrap();
    int total = 3 * NUM_ESC_ENTRIES + 5;
    $display("[wrap] %0d reports while firmware drains", total);
    fork
      begin
        for (int i = 0; i < total; i++) request(random_report($urandom_range(0, 12), -1));
      end
      begin
        int consumed = 0;
        while (consumed < total) begin
          logic [31:0] data;
          reg_read(16'h034, data);
          if (int'(data) != (freed % (2 * NUM_ESC_ENTRIES))) begin
            consume_one();
            consumed++;
          end
          repeat ($urandom_range(0, 40)) @(posedge clk);
          last_bus_time = -1;
        end
      end
    join
  endtask

  // Test: history read errors set word 11 and count as data-path errors
  task automatic test_history_error();
    int dp_before;
    logic [31:0] data;
    $display("[history error] CRC mismatch on a round record and on the summary");
    reg_read(16'h124, data);
    dp_before = int'(data);
    reg_write(16'h040, 32'h3F);
    request(random_report(5, 2));
    request(random_report(3, SUMMARY_ROUND));
    request(random_report(4, 7));
    consume_one();
    consume_one();
    consume_one();
    expect_reg(16'h124, 32'(dp_before + 2), "DP_ERRORS after history errors");
    expect_reg(16'h040, 32'h6, "IRQ_STATUS after history errors");
    reg_write(16'h040, 32'h3F);
  endtask

  // Test: a flipped stored bit makes the window answer PSLVERR
  task automatic test_ring_crc();
    report_t r;
    logic [31:0] data;
    bit error;
    int entry;
    int dp_before;
    int corrupted_words[4] = '{6, 7, 38, 39};
    int clean_words[3] = '{8, 37, 40};
    $display("[ring crc] corrupted header pair and offset pair in the ring");
    r = random_report(6, -1);
    request(r);
    entry = (done_count - 1) % NUM_ESC_ENTRIES;
    reg_read(16'h124, data);
    dp_before = int'(data);

    // Flip a bit of pair 3 (words 6 and 7) and of pair 19 (words 38 and 39)
    // in the RAM behind the wrapper
    @(negedge clk);
    dut.u_ring.u_ram.g_flop.mem[entry*RING_PAIRS+3][45] =
        ~dut.u_ring.u_ram.g_flop.mem[entry*RING_PAIRS+3][45];
    dut.u_ring.u_ram.g_flop.mem[entry*RING_PAIRS+19][7] =
        ~dut.u_ring.u_ram.g_flop.mem[entry*RING_PAIRS+19][7];
    last_bus_time = -1;
    foreach (corrupted_words[i]) begin
      apb(1'b0, 16'(32'h1000 + 256 * entry + 4 * corrupted_words[i]), '0, data, error);
      if (!error)
        harness.fail($sformatf("corrupted word %0d read without PSLVERR", corrupted_words[i]));
    end
    foreach (clean_words[i]) begin
      apb(1'b0, 16'(32'h1000 + 256 * entry + 4 * clean_words[i]), '0, data, error);
      if (error || data !== report_word(r, clean_words[i]))
        harness.fail($sformatf("word %0d beside a corrupted pair", clean_words[i]));
    end
    expect_reg(16'h124, 32'(dp_before + 4), "DP_ERRORS after ring errors");
    apb(1'b1, 16'(32'h1000 + 256 * entry), 32'h0, data, error);
    if (!error) harness.fail("ring write without PSLVERR");
    void'(ring_model.pop_front());
    freed++;
    reg_write(16'h038, 32'(freed % (2 * NUM_ESC_ENTRIES)));
  endtask

  // Test: reset in the middle of a report leaves no report and an empty ring
  task automatic test_reset_mid_report();
    report_t r = random_report(12, -1);
    $display("[reset] reset while a report is written");
    fork
      begin
        @(posedge clk);
        #1;
        esc.req_valid  = 1'b1;
        esc.req_job    = r.job;
        esc.req_reason = r.reason;
        esc.req_rounds = 4'd12;
        esc.req_desc   = r.desc;
        esc.req_cell   = r.cell_type;
        current = r;
        current_valid = 1'b1;
        expected_round = 0;
        @(negedge clk iff esc.req_ready);
        @(posedge clk);
        #1;
        esc.req_valid = 1'b0;
      end
      begin
        repeat (12) @(posedge clk);
        #1;
        rst_n = 1'b0;
      end
    join
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    current_valid = 1'b0;
    ring_model.delete();
    freed = 0;
    done_count = 0;
    accepted_count = 0;
    last_bus_time = $time;
    expect_reg(16'h034, 32'h0, "ESC_TAIL after reset");
    expect_reg(16'h108, 32'h0, "JOBS_ESCALATED after reset");
    repeat (100) @(posedge clk);
    if (esc.done_valid) harness.fail("done after reset");
    request(random_report(2, -1));
    consume_one();
  endtask

  // Count every done pulse, to catch one that no request asked for
  int done_pulses = 0;
  always @(negedge clk) begin
    if (!rst_n) done_pulses = 0;
    else if (esc.done_valid) done_pulses++;
  end

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    last_bus_time = $time;
    expect_reg(16'h034, 32'h0, "ESC_TAIL at reset");
    test_contents();
    test_cell_type();
    test_page_type();
    test_full();
    test_wrap();
    test_history_error();
    test_ring_crc();
    test_reset_mid_report();
    expect_reg(16'h108, 32'(done_count), "JOBS_ESCALATED at the end");
    if (done_pulses != done_count)
      harness.fail($sformatf("%0d done pulses for %0d reports", done_pulses, done_count));
    harness.finish("errors");
  end

endmodule
