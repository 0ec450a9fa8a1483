// Register block unit test

module tb_regs;
  import ndb_pkg::*;

  parameter int NUM_CORES = 2;
  parameter int NUM_JOBS = 64;
  parameter int NUM_DIES = 16;
  parameter int NUM_ESC_ENTRIES = 16;
  localparam int NUM_TABLES = NUM_DIES * 9;
  localparam int NUM_WIDE_TABLES = NUM_DIES * 3;
  localparam int NUM_QLC_TABLES = NUM_DIES * 12;
  localparam int NUM_QLC_WIDE_TABLES = NUM_DIES * 4;
  localparam int NUM_NBR_TABLES = NUM_DIES * 7;
  localparam logic [15:0] TABLE_BASE = 16'h800;
  localparam logic [15:0] TABLE4_BASE = 16'h2000;
  localparam logic [15:0] QLC_TABLE_BASE = 16'h3000;
  localparam logic [15:0] QLC_TABLE4_BASE = 16'h3800;
  localparam logic [15:0] NBR_TABLE_BASE = 16'h4000;
  localparam logic [15:0] NBR_TABLE4_BASE = 16'h4800;
  localparam logic [15:0] CTRL_ADDR = 16'h008;
  localparam logic [15:0] CELL_TYPE_ADDR = 16'h04C;
  localparam logic [15:0] BLOCK_ROWS_ADDR = 16'h054;
  localparam int BlockRowsMax = 24;
  localparam int NbrCtrlBit = 4;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int JobCounters = 16;
  localparam int IrqBits = 7;
  localparam int RetryKinds = 7;
  localparam int RetryEntries = 16;
  localparam logic [15:0] RETRY_BASE = 16'h400;
  localparam logic [31:0] CellTypeMask = 32'((64'd1 << NUM_DIES) - 1);

  // Access types of the register map
  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO
  } access_e;

  typedef struct {
    string           name;
    logic [15:0]     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_spec_t;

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
  logic [RING_INDEX_W-1:0] cpl_tail = '0;
  logic [ESC_ID_W:0] esc_tail = '0;
  events_t events = '0;

  ndb_retry_if retry_if ();
  ndb_tbl_if tbl ();
  ndb_esc_rd_if esc_rd ();

  int seed = 1;
  int unsigned cycle;
  time last_bus_time = -1;

  ndb_regs #(
      .NUM_CORES(NUM_CORES),
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES),
      .NUM_READ_CTX(16),
      .NUM_PLANE_BUFS(16),
      .NUM_ESC_ENTRIES(NUM_ESC_ENTRIES)
  ) dut (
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
      .retry(retry_if.regs),
      .tbl(tbl.regs),
      .esc_rd(esc_rd.regs),
      .cpl_tail(cpl_tail),
      .esc_tail(esc_tail),
      .events(events)
  );

  // Narrow copy of the counter
  localparam int NARROW_W = 8;
  localparam longint NARROW_MAX = (64'd1 << NARROW_W) - 1;
  logic narrow_clear = 1'b0;
  logic [ITER_W-1:0] narrow_amount = '0;
  logic [NARROW_W-1:0] narrow_value;

  ndb_regs_counter #(
      .WIDTH(NARROW_W),
      .AMOUNT_W(ITER_W)
  ) u_narrow_counter (
      .clk(clk),
      .rst_n(rst_n),
      .clear(narrow_clear),
      .amount(narrow_amount),
      .value(narrow_value)
  );

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES),
      .PRINT_LIMIT(1_000_000)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  // Model: the retry table as the specification gives it. A kind has one to
  // four read thresholds, one byte each from the low byte up, at the state
  // boundaries of the table of cells and pages.
  function automatic int kind_boundary(int kind, int k);
    int boundaries[7][4] = '{
        '{4, 0, 0, 0},
        '{2, 6, 0, 0},
        '{1, 3, 5, 7},
        '{1, 4, 6, 11},
        '{3, 7, 9, 13},
        '{5, 10, 12, 15},
        '{2, 8, 14, 0}
    };
    return boundaries[kind][k];
  endfunction

  function automatic int kind_thresholds(int kind);
    int count = 0;
    for (int k = 0; k < 4; k++) if (kind_boundary(kind, k) != 0) count++;
    return count;
  endfunction

  function automatic logic [31:0] kind_mask(int kind);
    return (kind_thresholds(kind) == 4) ?
        32'hFFFF_FFFF : (32'h1 << (8 * kind_thresholds(kind))) - 1;
  endfunction

  function automatic logic [15:0] retry_addr(int kind, int entry);
    return 16'(int'(RETRY_BASE) + 64 * kind + 4 * entry);
  endfunction

  // Entry e has r = (-1)^e x 4 x ceil(e / 2). A TLC entry holds r on every
  // threshold of its kind, a QLC entry 2 r b / 15 rounded to nearest on the
  // threshold at boundary b, taken here in real arithmetic.
  function automatic logic [31:0] retry_reset_word(int kind, int entry);
    int r = 4 * ((entry + 1) / 2);
    logic [31:0] value = '0;
    if (entry % 2 == 1) r = -r;
    for (int k = 0; k < kind_thresholds(kind); k++) begin
      int offset = (kind < 3) ? r : int'(2.0 * real'(r) * real'(kind_boundary(kind, k)) / 15.0);
      value[8*k+:8] = 8'(offset);
    end
    return value;
  endfunction

  // Check the reset rule against entries of the interface specification's
  // reset table, each given as kind, entry and value
  function automatic void check_reset_rule();
    logic [39:0] points[12] = '{
        {4'd0, 4'd15, 32'h0000_00E0},
        {4'd1, 4'd6, 32'h0000_0C0C},
        {4'd2, 4'd9, 32'hECEC_ECEC},
        {4'd3, 4'd1, 32'hFAFD_FEFF},
        {4'd3, 4'd12, 32'h2313_0D03},
        {4'd4, 4'd2, 32'h0705_0402},
        {4'd4, 4'd13, 32'hCFDE_E6F5},
        {4'd5, 4'd7, 32'hE0E6_EBF5},
        {4'd5, 4'd15, 32'hC0CD_D5EB},
        {4'd6, 4'd3, 32'h00F1_F7FE},
        {4'd6, 4'd12, 32'h002D_1A06},
        {4'd6, 4'd15, 32'h00C4_DEF7}
    };
    foreach (points[i]) begin
      int kind = int'(points[i][39:36]);
      int entry = int'(points[i][35:32]);
      logic [31:0] value = retry_reset_word(kind, entry);
      if (value !== points[i][31:0]) begin
        harness.fail($sformatf(
                     "reset rule gives kind %0d entry %0d 0x%08h, the table 0x%08h",
                     kind,
                     entry,
                     value,
                     points[i][31:0]
                     ));
      end
    end
  endfunction

  // Key: o0 - o1 + o2 - o3 over the thresholds of the kind
  function automatic int retry_key_of(int kind, logic [31:0] word);
    int key = 0;
    for (int k = 0; k < kind_thresholds(kind); k++) begin
      int offset = int'($signed(word[8*k+:8]));
      key += (k % 2 == 0) ? offset : -offset;
    end
    return key;
  endfunction

  logic [31:0] retry_model[RetryKinds][RetryEntries];

  function automatic void retry_model_reset();
    for (int p = 0; p < RetryKinds; p++) begin
      for (int e = 0; e < RetryEntries; e++) retry_model[p][e] = retry_reset_word(p, e);
    end
  endfunction

  reg_spec_t regs_model[$];

  function automatic void build_model();
    regs_model.push_back('{"ID", 16'h000, ACC_RO, 32'h4E44_4201, 32'h0});
    regs_model.push_back('{"BUILD", 16'h004, ACC_RO,
                         32'(
                         NUM_CORES
                         ) | (
                         32'(NUM_JOBS) << 8
                         ) | (
                         32'(NUM_DIES) << 16
                         ) | (
                         32'(NUM_ESC_ENTRIES) << 24
                         ),
                         32'h0});
    regs_model.push_back('{"CTRL", CTRL_ADDR, ACC_RW, 32'h6, 32'h1F});
    regs_model.push_back('{"ITER_CAP", 16'h00C, ACC_RW, 32'h1F, 32'h1F});
    regs_model.push_back('{"OFFSETS", 16'h010, ACC_RW, 32'h1, 32'h0F0F});
    regs_model.push_back('{"ERASED_THRESHOLD", 16'h014, ACC_RW, 32'h40, 32'hFFFF});
    regs_model.push_back('{"ROUND_TIMEOUT", 16'h018, ACC_RW, 32'h4_0000, 32'hFFFF_FFFF});
    regs_model.push_back('{"RETRY_CTRL", 16'h01C, ACC_RW, 32'h9, 32'hFFFF_000F});
    regs_model.push_back('{"CPL_BASE_LO", 16'h020, ACC_RW, 32'h0, 32'hFFFF_FFF0});
    regs_model.push_back('{"CPL_BASE_HI", 16'h024, ACC_RW, 32'h0, 32'hFFFF_FFFF});
    regs_model.push_back('{"CPL_SIZE", 16'h028, ACC_RW, 32'h10, 32'hFFFF});
    regs_model.push_back('{"CPL_TAIL", 16'h02C, ACC_RO, 32'h0, 32'h0});
    regs_model.push_back('{"CPL_HEAD", 16'h030, ACC_RW, 32'h0, 32'hFFFF});
    regs_model.push_back('{"ESC_TAIL", 16'h034, ACC_RO, 32'h0, 32'h0});
    regs_model.push_back('{"ESC_HEAD", 16'h038, ACC_RW, 32'h0, 32'(2 * NUM_ESC_ENTRIES - 1)});
    regs_model.push_back('{"LLR_COMMIT", 16'h03C, ACC_WO, 32'h0, 32'h0});
    regs_model.push_back('{"IRQ_STATUS", 16'h040, ACC_W1C, 32'h0, 32'h7F});
    regs_model.push_back('{"IRQ_ENABLE", 16'h044, ACC_RW, 32'h0, 32'h7F});
    regs_model.push_back('{"CNT_CLEAR", 16'h048, ACC_WO, 32'h0, 32'h0});
    regs_model.push_back('{"CELL_TYPE", CELL_TYPE_ADDR, ACC_RW, 32'h0, CellTypeMask});
    regs_model.push_back('{"FEATURES", 16'h050, ACC_RO, 32'h7, 32'h0});
    regs_model.push_back('{"BLOCK_ROWS", BLOCK_ROWS_ADDR, ACC_RW, 32'h8, 32'h1F});
    for (int c = 0; c < JobCounters; c++) begin
      regs_model.push_back('{$sformatf("COUNTER%0d", c), 16'(16'h100 + 4 * c), ACC_RO, 0, 0});
    end
    for (int c = 0; c < 2 * NUM_CORES; c++) begin
      regs_model.push_back('{$sformatf("CORE_COUNTER%0d", c), 16'(16'h140 + 4 * c), ACC_RO, 0, 0});
    end
    for (int p = 0; p < RetryKinds; p++) begin
      for (int e = 0; e < RetryEntries; e++) begin
        regs_model.push_back('{$sformatf("RETRY_TABLE kind %0d entry %0d", p, e), retry_addr(p, e),
                             ACC_RW, retry_reset_word(p, e), kind_mask(p)});
      end
    end
  endfunction

  // Expected read-back after a write of value to a RW register
  function automatic logic [31:0] rw_expect(reg_spec_t spec, logic [31:0] value);
    logic [31:0] result = value & spec.mask;
    if (spec.addr == 16'h01C && result[3:0] > 4'd9) result[3:0] = 4'd9;
    if (spec.addr == BLOCK_ROWS_ADDR && int'(result[4:0]) > BlockRowsMax)
      result[4:0] = 5'(BlockRowsMax);
    return result;
  endfunction

  // APB master: consecutive calls run back to back with no idle cycle
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit error, output int waits);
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
    waits   = 0;
    @(negedge clk);
    while (!pready) begin
      waits++;
      @(negedge clk);
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    last_bus_time = $time;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data, output bit error);
    int waits;
    apb(1'b0, addr, '0, data, error, waits);
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data, output bit error);
    int waits;
    logic [31:0] unused;
    apb(1'b1, addr, data, unused, error, waits);
  endtask

  task automatic expect_read(logic [15:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    bit error;
    reg_read(addr, data, error);
    if (error) harness.fail($sformatf("%s: read of 0x%03h got PSLVERR", what, addr));
    else if (data !== value) begin
      harness.fail($sformatf("%s: read 0x%03h = 0x%08h, expected 0x%08h", what, addr, data, value));
    end
  endtask

  task automatic expect_write_ok(logic [15:0] addr, logic [31:0] value, string what);
    bit error;
    reg_write(addr, value, error);
    if (error) harness.fail($sformatf("%s: write of 0x%03h got PSLVERR", what, addr));
  endtask

  // Table window stand-in for the mapper: shadow words of the six table
  // sets, wait states, late responses, and an error answer on the words
  // marked bad. A set is numbered 2 x cell type + wide, and the neighbor
  // sets 4 (sense count 3) and 5 (sense count 4).
  localparam int SetSpan = 4096;
  localparam int NumSets = 6;
  localparam int NbrSet = 4;
  logic [31:0] shadow_mem[int];
  bit bad_mem[int];
  int table_requests = 0;
  int table_commits = 0;
  int last_commit = -1;
  bit last_commit_wide = 0;
  bit last_commit_nbr = 0;
  cell_type_e last_commit_cell = CELL_TLC;
  int last_req_set = -1;
  int last_req_table = -1;
  int last_req_word = -1;
  int table_walk_cycles = NUM_DIES * 28 + 1;
  int walk_left = NUM_DIES * 28 + 1;

  function automatic int set_tables(int set);
    case (set)
      0: return NUM_TABLES;
      1: return NUM_WIDE_TABLES;
      2: return NUM_QLC_TABLES;
      3: return NUM_QLC_WIDE_TABLES;
      default: return NUM_NBR_TABLES;
    endcase
  endfunction

  // Registers of a table: 8 or 16 entries, and 16 or 32 for a neighbor table
  function automatic int set_words(int set);
    if (set >= NbrSet) return (set == NbrSet) ? 4 : 8;
    return (set % 2 == 1) ? 4 : 2;
  endfunction

  function automatic logic [15:0] set_base(int set);
    case (set)
      0: return TABLE_BASE;
      1: return TABLE4_BASE;
      2: return QLC_TABLE_BASE;
      3: return QLC_TABLE4_BASE;
      4: return NBR_TABLE_BASE;
      default: return NBR_TABLE4_BASE;
    endcase
  endfunction

  // LLR_COMMIT value of a table of a set, and the code of the commit that it
  // sends: bit 10 neighbor, bit 9 QLC (ignored with bit 10), bit 8 wide
  function automatic logic [31:0] commit_value(int set, int table_index);
    if (set >= NbrSet) return 32'h400 | 32'(256 * (set - NbrSet) + table_index);
    return 32'(256 * set + table_index);
  endfunction

  function automatic int commit_code(int set, int table_index);
    return int'(commit_value(set, table_index));
  endfunction

  function automatic logic [15:0] table_addr(int set, int table_index, int word);
    return 16'(int'(set_base(set)) + 4 * set_words(set) * table_index + 4 * word);
  endfunction

  // Word of a set as the stand-in holds it, a pattern until written
  function automatic logic [31:0] shadow_word(int set, int index);
    int key = set * SetSpan + index;
    if (shadow_mem.exists(key)) return shadow_mem[key];
    return 32'hA500_0000 | (32'(set) << 16) | 32'(index);
  endfunction

  // Hold the window off while the stand-in walks its defaults after reset
  always @(posedge clk) begin
    if (!rst_n) walk_left <= table_walk_cycles;
    else if (walk_left > 0) walk_left <= walk_left - 1;
  end

  initial begin
    tbl.req_ready = 1'b0;
    tbl.rsp_valid = 1'b0;
    tbl.rsp_error = 1'b0;
    tbl.rsp_rdata = '0;
    forever begin
      @(negedge clk);
      // Take no request in reset, where the outputs start at random values
      if (rst_n && tbl.req_valid && walk_left == 0) begin
        int set;
        int index;
        bit in_range;
        logic [31:0] rdata;
        bit write;
        bit bad;
        repeat ($urandom_range(0, 3)) @(negedge clk);
        tbl.req_ready = 1'b1;
        write = tbl.req_write;
        set = int'(tbl.req_wide);
        set += tbl.req_nbr ? NbrSet : 2 * int'(tbl.req_cell);
        index = set_words(set) * int'(tbl.req_table) + int'(tbl.req_word);
        in_range = int'(tbl.req_table) < set_tables(set) && int'(tbl.req_word) < set_words(set);
        last_req_set = set;
        last_req_table = int'(tbl.req_table);
        last_req_word = int'(tbl.req_word);
        if (!in_range) begin
          harness.fail($sformatf(
                       "set %0d request for table %0d word %0d", set, tbl.req_table, tbl.req_word));
        end else if (write) shadow_mem[set*SetSpan+index] = tbl.req_wdata;
        rdata = (write || !in_range) ? 32'hDEAD_BEEF : shadow_word(set, index);
        bad   = !write && bad_mem.exists(set * SetSpan + index);
        table_requests++;
        @(negedge clk);
        tbl.req_ready = 1'b0;
        repeat ($urandom_range(0, 3)) @(negedge clk);
        tbl.rsp_valid = 1'b1;
        tbl.rsp_error = bad;
        tbl.rsp_rdata = bad ? 32'h1F1F_1F1F : rdata;
        @(negedge clk);
        tbl.rsp_valid = 1'b0;
        tbl.rsp_error = 1'b0;
        tbl.rsp_rdata = '0;
      end
    end
  end

  // Commit queue stand-in: four places, one commit taken every three cycles
  // unless held, and room while two places are free, as the table store gives it
  localparam int CommitDepth = 4;
  localparam int CommitCycles = 3;
  int commit_queue[$];
  int expected_commits[$];
  bit check_commits = 0;
  bit commit_hold = 0;
  int commit_timer = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_queue.delete();
      commit_timer    <= 0;
      tbl.commit_room <= 1'b1;
    end else begin
      if (commit_queue.size() > 0 && !commit_hold && commit_timer == 0) begin
        void'(commit_queue.pop_front());
        commit_timer <= CommitCycles - 1;
      end else if (commit_timer > 0) begin
        commit_timer <= commit_timer - 1;
      end
      if (tbl.commit_valid) begin
        int sent;
        // The cell type of a neighbor commit is not part of what it names
        sent = tbl.commit_nbr ? 1024 + 256 * int'(tbl.commit_wide) + int'(tbl.commit_table)
            : 512 * int'(tbl.commit_cell) + 256 * int'(tbl.commit_wide) + int'(tbl.commit_table);
        if (commit_queue.size() == CommitDepth)
          harness.fail($sformatf("commit of 0x%03h sent to a full queue", sent));
        else commit_queue.push_back(sent);
        if (check_commits) begin
          if (expected_commits.size() == 0)
            harness.fail($sformatf("commit of 0x%03h not written", sent));
          else if (expected_commits[0] != sent)
            harness.fail($sformatf("commit of 0x%03h, expected 0x%03h", sent, expected_commits[0]));
          if (expected_commits.size() > 0) void'(expected_commits.pop_front());
        end
      end
      tbl.commit_room <= (commit_queue.size() <= CommitDepth - 2);
    end
  end

  always @(posedge clk) begin
    if (rst_n && tbl.commit_valid) begin
      table_commits    <= table_commits + 1;
      last_commit      <= int'(tbl.commit_table);
      last_commit_wide <= tbl.commit_wide;
      last_commit_nbr  <= tbl.commit_nbr;
      last_commit_cell <= tbl.commit_cell;
    end
  end

  // Ring window stand-in: data from entry and word, an error on one word
  int ring_requests = 0;

  function automatic logic [31:0] ring_word(int entry, int word);
    return 32'h5A00_0000 | (32'(entry) << 8) | 32'(word);
  endfunction

  initial begin
    esc_rd.rsp_valid = 1'b0;
    esc_rd.rsp_rdata = '0;
    esc_rd.rsp_error = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && esc_rd.req_valid) begin
        int entry;
        int word;
        entry = int'(esc_rd.req_entry);
        word  = int'(esc_rd.req_word);
        ring_requests++;
        repeat ($urandom_range(0, 4)) @(negedge clk);
        esc_rd.rsp_valid = 1'b1;
        esc_rd.rsp_error = (entry == 3 && word == 7);
        esc_rd.rsp_rdata = ring_word(entry, word);
        @(negedge clk);
        esc_rd.rsp_valid = 1'b0;
        esc_rd.rsp_error = 1'b0;
      end
    end
  end

  // Check reset behaviour of the outputs
  always @(negedge clk) begin
    if (!rst_n && cycle > 1) begin
      if (pready !== 1'b0 || irq !== 1'b0 || tbl.req_valid !== 1'b0 || esc_rd.req_valid !== 1'b0)
        harness.fail("an output is not low in reset");
    end
  end

  // Test: an access in the first cycle after reset, then every reset value
  task automatic test_reset_values();
    $display("[reset] first access and reset values");
    foreach (regs_model[i]) begin
      expect_read(regs_model[i].addr, regs_model[i].reset, regs_model[i].name);
    end
    if (cfg.dec.iter_cap !== 6'd32) harness.fail($sformatf("cfg iter cap %0d", cfg.dec.iter_cap));
    if (cfg.dec.cn_mode !== CN_OFFSET_MIN_SUM || cfg.dec.beta !== 4'd1 || cfg.dec.beta_c !== 4'd0)
      harness.fail("cfg decoder reset values");
    if (cfg.soft_en !== 1'b1 || cfg.rebuild_en !== 1'b1) harness.fail("cfg ctrl reset values");
    if (cfg.retry_count !== 4'd9 || cfg.round_timeout !== 32'h4_0000)
      harness.fail("cfg retry/timeout");
    if (cfg.cpl_size !== 16'd16 || cfg.erased_threshold !== 16'h40)
      harness.fail("cfg cpl size/erased");
    if (cfg.cell_type !== '0) harness.fail($sformatf("cfg cell type 0x%04h", cfg.cell_type));
    if (cfg.nbr_en !== 1'b0 || int'(cfg.block_log2) != 8)
      harness.fail($sformatf("cfg neighbor read %b, block size %0d", cfg.nbr_en, cfg.block_log2));
    check_reset_rule();
    retry_model_reset();
    check_retry_port("reset");
  endtask

  // Check the retry table port against the model: the keys of every kind,
  // every entry of every kind, and entry 0 of each kind. Kind 7 reads 0.
  task automatic check_retry_port(string what);
    for (int p = 0; p <= RetryKinds; p++) begin
      retry_if.key_kind = 3'(p);
      #1;
      for (int e = 0; e < RetryEntries; e++) begin
        int expected = (p < RetryKinds) ? retry_key_of(p, retry_model[p][e]) : 0;
        if (int'(retry_if.keys[e]) != expected) begin
          harness.fail($sformatf(
                       "%s: key of kind %0d entry %0d = %0d, expected %0d",
                       what,
                       p,
                       e,
                       int'(retry_if.keys[e]),
                       expected
                       ));
        end
      end
      for (int e = 0; e < RetryEntries; e++) begin
        logic [31:0] expected = (p < RetryKinds) ? retry_model[p][e] : '0;
        retry_if.rd_kind  = 3'(p);
        retry_if.rd_entry = 4'(e);
        #1;
        if (retry_if.rd_offsets !== expected) begin
          harness.fail($sformatf(
                       "%s: offsets of kind %0d entry %0d = 0x%08h, expected 0x%08h",
                       what,
                       p,
                       e,
                       retry_if.rd_offsets,
                       expected
                       ));
        end
      end
    end
    for (int p = 0; p < RetryKinds; p++) begin
      if (retry_if.first[p] !== retry_model[p][0]) begin
        harness.fail($sformatf(
                     "%s: entry 0 of kind %0d = 0x%08h, expected 0x%08h",
                     what,
                     p,
                     retry_if.first[p],
                     retry_model[p][0]
                     ));
      end
    end
  endtask

  // Read every retry register back with one wait state each
  task automatic check_retry_reads(string what);
    logic [31:0] data;
    bit error;
    int waits;
    for (int p = 0; p < RetryKinds; p++) begin
      for (int e = 0; e < RetryEntries; e++) begin
        apb(1'b0, retry_addr(p, e), '0, data, error, waits);
        if (error || data !== retry_model[p][e]) begin
          harness.fail($sformatf(
                       "%s: kind %0d entry %0d read 0x%08h%s, expected 0x%08h",
                       what,
                       p,
                       e,
                       data,
                       error ? " with PSLVERR" : "",
                       retry_model[p][e]
                       ));
        end
        if (waits != 1) harness.fail($sformatf("%s: retry read with %0d wait states", what, waits));
      end
    end
  endtask

  // Write one retry entry and follow the model
  task automatic retry_write(int kind, int entry, logic [31:0] value, string what);
    logic [31:0] data;
    bit error;
    int waits;
    apb(1'b1, retry_addr(kind, entry), value, data, error, waits);
    if (error)
      harness.fail($sformatf("%s: retry write of kind %0d entry %0d got PSLVERR", what, kind, entry
                   ));
    if (waits != 1) harness.fail($sformatf("%s: retry write with %0d wait states", what, waits));
    retry_model[kind][entry] = value & kind_mask(kind);
  endtask

  // Watch the chosen entry on the port: its key is always the key of the
  // offsets shown beside it, so an entry and its key never change apart
  bit retry_watch = 1'b0;
  int retry_watch_cycles = 0;

  always @(negedge clk) begin
    if (rst_n && retry_watch && retry_if.key_kind == retry_if.rd_kind && int'(retry_if.rd_kind) < RetryKinds)
    begin
      int expected;
      expected = retry_key_of(int'(retry_if.rd_kind), retry_if.rd_offsets);
      retry_watch_cycles++;
      if (int'(retry_if.keys[retry_if.rd_entry]) != expected) begin
        harness.fail($sformatf(
                     "kind %0d entry %0d shows key %0d beside offsets 0x%08h (key %0d)",
                     retry_if.rd_kind,
                     retry_if.rd_entry,
                     int'(retry_if.keys[retry_if.rd_entry]),
                     retry_if.rd_offsets,
                     expected
                     ));
      end
    end
  end

  // Test: retry entries written with absent bytes set, read back, and seen on
  // the table port
  task automatic test_retry_table();
    $display("[retry] writes with absent thresholds set, read-back and table port");
    for (int p = 0; p < RetryKinds; p++) begin
      for (int e = 0; e < RetryEntries; e++) begin
        logic [31:0] value = $urandom();
        // Set every byte, so the absent ones are never 0 in the write
        for (int k = 0; k < 4; k++) if (value[8*k+:8] == 8'h00) value[8*k+:8] = 8'h5A;
        retry_write(p, e, value, "retry fill");
      end
    end
    check_retry_reads("retry fill");
    check_retry_port("retry fill");

    // Keys at the ends of their range
    $display("[retry] keys at the ends of their range");
    retry_write(0, 3, 32'hFFFF_FF80, "key range");
    retry_write(0, 4, 32'h0000_007F, "key range");
    retry_write(1, 5, 32'h1234_807F, "key range");
    retry_write(1, 6, 32'h0000_7F80, "key range");
    retry_write(2, 7, 32'h807F_807F, "key range");
    retry_write(2, 8, 32'h7F80_7F80, "key range");
    retry_write(5, 9, 32'h807F_807F, "key range");
    retry_write(6, 10, 32'h807F_807F, "key range");
    retry_write(6, 11, 32'h7F80_7F80, "key range");
    if (retry_key_of(2, retry_model[2][7]) != 510 || retry_key_of(2, retry_model[2][8]) != -510)
      harness.fail("key range model");
    if (retry_key_of(
            5, retry_model[5][9]
        ) != 510 || retry_key_of(
            6, retry_model[6][10]
        ) != 382 || retry_key_of(
            6, retry_model[6][11]
        ) != -383)
      harness.fail("QLC key range model");
    check_retry_port("key range");

    // An entry and its key change in the same cycle
    $display("[retry] entry and key change together");
    retry_watch = 1'b1;
    for (int i = 0; i < 60; i++) begin
      int p = $urandom_range(0, RetryKinds - 1);
      int e = $urandom_range(0, RetryEntries - 1);
      logic [31:0] value = $urandom();
      retry_if.key_kind = 3'(p);
      retry_if.rd_kind = 3'(p);
      retry_if.rd_entry = 4'(e);
      // Change at least one present threshold
      value[7:0] = retry_model[p][e][7:0] ^ 8'(1 + $urandom_range(0, 254));
      retry_write(p, e, value, "retry change");
      if (retry_if.rd_offsets !== retry_model[p][e] || int'(retry_if.keys[e]) != retry_key_of(
              p, retry_model[p][e]
          )) begin
        harness.fail($sformatf("kind %0d entry %0d not on the port after its write", p, e));
      end
    end
    retry_watch = 1'b0;
    // Every write spans at least three falling edges
    if (retry_watch_cycles < 3 * 60) begin
      harness.fail($sformatf("entry watch ran %0d cycles only", retry_watch_cycles));
    end
    check_retry_reads("retry change");
    check_retry_port("retry change");
  endtask

  // Test: the addresses past the retry table are not mapped
  task automatic test_retry_unmapped();
    logic [31:0] data;
    bit error;
    int waits;
    int holes = 0;
    $display("[retry] PSLVERR from 0x5C0 to 0x7FC");
    for (int addr = 16'h5C0; addr <= 16'h7FC; addr += 4) begin
      apb(1'b0, 16'(addr), '0, data, error, waits);
      if (!error || data !== '0) harness.fail($sformatf("read of unmapped 0x%03h", addr));
      apb(1'b1, 16'(addr), 32'hFFFF_FFFF, data, error, waits);
      if (!error) harness.fail($sformatf("write of unmapped 0x%03h without PSLVERR", addr));
      holes++;
    end
    if (holes != 144) harness.fail($sformatf("%0d addresses past the retry table", holes));
    check_retry_reads("after unmapped writes");
    check_retry_port("after unmapped writes");
  endtask

  // Test: access type of every register
  task automatic test_access_types();
    logic [31:0] data;
    bit error;
    $display("[access] write patterns to every register");
    foreach (regs_model[i]) begin
      reg_spec_t spec = regs_model[i];
      logic [31:0] pattern = $urandom();
      case (spec.access)
        ACC_RO: begin
          reg_write(spec.addr, pattern, error);
          if (!error)
            harness.fail($sformatf("%s: write to read-only register without PSLVERR", spec.name));
          expect_read(spec.addr, spec.reset, {spec.name, " after refused write"});
        end
        ACC_RW: begin
          expect_write_ok(spec.addr, pattern, spec.name);
          expect_read(spec.addr, rw_expect(spec, pattern), spec.name);
          expect_write_ok(spec.addr, 32'hFFFF_FFFF, spec.name);
          expect_read(spec.addr, rw_expect(spec, 32'hFFFF_FFFF), spec.name);
          expect_write_ok(spec.addr, spec.reset, spec.name);
          expect_read(spec.addr, spec.reset, spec.name);
        end
        ACC_WO: begin
          if (spec.addr == 16'h03C) pattern = 32'hFF;
          expect_write_ok(spec.addr, spec.addr == 16'h048 ? 32'h0 : pattern, spec.name);
          expect_read(spec.addr, 32'h0, spec.name);
        end
        ACC_W1C: begin
          expect_write_ok(spec.addr, 32'hFFFF_FFFF, spec.name);
          expect_read(spec.addr, 32'h0, spec.name);
        end
        default: ;
      endcase
    end
  endtask

  // Test: settings reach the units as the specification defines them
  task automatic test_cfg_outputs();
    $display("[cfg] settings outputs");
    for (int cap = 0; cap < 32; cap += 7) begin
      expect_write_ok(16'h00C, 32'(cap), "ITER_CAP");
      if (int'(cfg.dec.iter_cap) != cap + 1)
        harness.fail($sformatf("iter cap %0d", cfg.dec.iter_cap));
    end
    expect_write_ok(16'h00C, 32'd31, "ITER_CAP");
    expect_write_ok(16'h008, 32'h1, "CTRL");
    if (cfg.dec.cn_mode !== CN_CORRECTED || cfg.soft_en || cfg.rebuild_en || cfg.soft4_en
        || cfg.nbr_en)
      harness.fail("cfg ctrl");
    expect_write_ok(16'h008, 32'h8, "CTRL");
    if (cfg.dec.cn_mode !== CN_OFFSET_MIN_SUM || cfg.soft_en || cfg.rebuild_en || !cfg.soft4_en
        || cfg.nbr_en)
      harness.fail("cfg ctrl deepest soft read");
    expect_write_ok(16'h008, 32'h10, "CTRL");
    if (cfg.dec.cn_mode !== CN_OFFSET_MIN_SUM || cfg.soft_en || cfg.rebuild_en || cfg.soft4_en
        || !cfg.nbr_en)
      harness.fail("cfg ctrl neighbor read");
    expect_read(16'h008, 32'h10, "CTRL neighbor read");
    expect_write_ok(16'h008, 32'hFFFF_FFFE, "CTRL");
    if (!cfg.soft_en || !cfg.rebuild_en || !cfg.soft4_en || !cfg.nbr_en)
      harness.fail("cfg ctrl all set");
    expect_read(16'h008, 32'h1E, "CTRL upper bits");
    expect_write_ok(16'h008, 32'h6, "CTRL");
    if (cfg.soft4_en || cfg.nbr_en)
      harness.fail("cfg ctrl deepest soft and neighbor read after clear");
    expect_write_ok(16'h010, 32'h0000_0A05, "OFFSETS");
    if (cfg.dec.beta !== 4'd5 || cfg.dec.beta_c !== 4'hA) harness.fail("cfg offsets");
    expect_write_ok(16'h020, 32'h1234_5678, "CPL_BASE_LO");
    expect_write_ok(16'h024, 32'h9ABC_DEF0, "CPL_BASE_HI");
    if (cfg.cpl_base !== 64'h9ABC_DEF0_1234_5670)
      harness.fail($sformatf("cfg cpl base %h", cfg.cpl_base));
    expect_write_ok(16'h030, 32'h0001_0007, "CPL_HEAD");
    if (cfg.cpl_head !== 16'd7) harness.fail("cfg cpl head");
    expect_write_ok(16'h038, 32'h0000_0035, "ESC_HEAD");
    if (int'(cfg.esc_head) != (32'h35 % (2 * NUM_ESC_ENTRIES))) harness.fail("cfg esc head");
    expect_write_ok(16'h01C, 32'h0123_0004, "RETRY_CTRL");
    if (cfg.ones_margin !== 16'h0123 || cfg.retry_count !== 4'd4) harness.fail("cfg retry ctrl");
  endtask

  // Test: writes of 10 to 15 store 9
  task automatic test_retry_clamp();
    $display("[clamp] retry count");
    for (int value = 0; value < 16; value++) begin
      int expected = value > 9 ? 9 : value;
      expect_write_ok(16'h01C, 32'hABCD_0000 | 32'(value), "RETRY_CTRL");
      expect_read(16'h01C, 32'hABCD_0000 | 32'(expected), "RETRY_CTRL clamp");
      if (int'(cfg.retry_count) != expected)
        harness.fail($sformatf("cfg retry count %0d", cfg.retry_count));
    end
  endtask

  // Test: unmapped addresses give PSLVERR and change nothing
  task automatic test_unmapped();
    logic [15:0] holes[$] = '{
        16'h04E,
        16'h056,
        16'h058,
        16'h0FC,
        16'h150,
        16'h3FC,
        16'h5C0,
        16'h5FC,
        16'h7FC,
        16'(TABLE_BASE + 8 * NUM_TABLES),
        16'(TABLE4_BASE + 16 * NUM_WIDE_TABLES),
        16'(TABLE4_BASE + 16 * NUM_WIDE_TABLES + 12),
        16'(TABLE4_BASE + 16'h0FFC),
        16'(TABLE4_BASE + 2),
        16'(QLC_TABLE_BASE + 8 * NUM_QLC_TABLES),
        16'(QLC_TABLE_BASE + 16'h07FC),
        16'(QLC_TABLE_BASE + 1),
        16'(QLC_TABLE4_BASE + 16 * NUM_QLC_WIDE_TABLES),
        16'(QLC_TABLE4_BASE + 16 * NUM_QLC_WIDE_TABLES + 12),
        16'(QLC_TABLE4_BASE + 16'h07FC),
        16'(QLC_TABLE4_BASE + 3),
        16'(NBR_TABLE_BASE + 16 * NUM_NBR_TABLES),
        16'(NBR_TABLE_BASE + 16 * NUM_NBR_TABLES + 12),
        16'h47FC,
        16'(NBR_TABLE_BASE + 2),
        16'(NBR_TABLE4_BASE + 32 * NUM_NBR_TABLES),
        16'(NBR_TABLE4_BASE + 32 * NUM_NBR_TABLES + 28),
        16'(NBR_TABLE4_BASE + 1),
        16'h5FFC,
        16'h6000,
        16'h7FFC,
        16'h0FFC,
        16'hFFFC,
        16'h0001,
        16'h0402,
        16'h0803,
        16'h1001
    };
    logic [31:0] data;
    bit error;
    int table_before;
    int ring_before;
    // The ring window ends at 0x1FFF, where the wide tables start
    if (NUM_ESC_ENTRIES < 16) holes.push_back(16'(16'h1000 + 256 * NUM_ESC_ENTRIES));
    if (NUM_CORES == 1) begin
      holes.push_back(16'h148);
      holes.push_back(16'h14C);
    end
    $display("[unmapped] PSLVERR on %0d holes", holes.size());
    table_before = table_requests;
    ring_before  = ring_requests;
    foreach (holes[i]) begin
      reg_read(holes[i], data, error);
      if (!error) harness.fail($sformatf("read of unmapped 0x%04h without PSLVERR", holes[i]));
      reg_write(holes[i], 32'hFFFF_FFFF, error);
      if (!error) harness.fail($sformatf("write of unmapped 0x%04h without PSLVERR", holes[i]));
    end
    if (table_requests != table_before || ring_requests != ring_before) begin
      harness.fail("an unmapped access reached a window");
    end
    expect_read(16'h008, 32'h6, "CTRL after unmapped writes");
  endtask

  // Test: table window with wait states, and commits
  task automatic test_table_window();
    logic [31:0] expected[int];
    logic [31:0] data;
    bit error;
    int waits;
    $display("[table] table window with wait states");
    for (int i = 0; i < 40; i++) begin
      int t = $urandom_range(0, NUM_TABLES - 1);
      int w = $urandom_range(0, 1);
      logic [31:0] value = $urandom();
      apb(1'b1, table_addr(0, t, w), value, data, error, waits);
      if (error) harness.fail("table write PSLVERR");
      if (waits < 2) harness.fail($sformatf("table write with only %0d wait states", waits));
      expected[2*t+w] = value;
    end
    foreach (expected[index]) begin
      apb(1'b0, 16'(TABLE_BASE + 4 * index), '0, data, error, waits);
      if (error || data !== expected[index]) begin
        harness.fail($sformatf(
                     "table word %0d read 0x%08h, expected 0x%08h", index, data, expected[index]));
      end
      if (waits < 2) harness.fail("table read without wait states");
    end
    expect_write_ok(16'h03C, 32'(NUM_TABLES - 1), "LLR_COMMIT");
    repeat (2) @(posedge clk);
    if (table_commits != 1 || last_commit != NUM_TABLES - 1 || last_commit_wide)
      harness.fail("commit not sent");
    expect_write_ok(16'h03C, 32'(NUM_TABLES), "LLR_COMMIT out of range");
    repeat (2) @(posedge clk);
    if (table_commits != 1) harness.fail("commit of a table out of range was sent");

    // Wide tables: four registers a table from their own base
    $display("[table] wide table window");
    expected.delete();
    for (int i = 0; i < 40; i++) begin
      int w = (i == 0) ? NUM_WIDE_TABLES - 1 : $urandom_range(0, NUM_WIDE_TABLES - 1);
      int k = (i == 0) ? 3 : $urandom_range(0, 3);
      logic [31:0] value = $urandom();
      apb(1'b1, 16'(TABLE4_BASE + 16 * w + 4 * k), value, data, error, waits);
      if (error) harness.fail("wide table write PSLVERR");
      if (waits < 2) harness.fail($sformatf("wide table write with only %0d wait states", waits));
      expected[4*w+k] = value;
    end
    foreach (expected[index]) begin
      apb(1'b0, 16'(TABLE4_BASE + 4 * index), '0, data, error, waits);
      if (error || data !== expected[index]) begin
        harness.fail(
            $sformatf(
            "wide table word %0d read 0x%08h, expected 0x%08h", index, data, expected[index]));
      end
    end

    // A wide table above NUM_DIES x 3 is not mapped
    for (int k = 0; k < 4; k++) begin
      apb(1'b0, 16'(TABLE4_BASE + 16 * NUM_WIDE_TABLES + 4 * k), '0, data, error, waits);
      if (!error || data !== '0) harness.fail("read above the last wide table without PSLVERR");
    end

    // Wide commits, checked against NUM_DIES x 3
    expect_write_ok(16'h03C, 32'h100 | 32'(NUM_WIDE_TABLES - 1), "LLR_COMMIT wide");
    repeat (2) @(posedge clk);
    if (table_commits != 2 || last_commit != NUM_WIDE_TABLES - 1 || !last_commit_wide)
      harness.fail("wide commit not sent");
    expect_write_ok(16'h03C, 32'h100 | 32'(NUM_WIDE_TABLES), "LLR_COMMIT wide out of range");
    repeat (2) @(posedge clk);
    if (table_commits != 2) harness.fail("commit of a wide table out of range was sent");
    expect_write_ok(16'h03C, 32'hFFFF_F800 | 32'(NUM_WIDE_TABLES), "LLR_COMMIT short, upper bits");
    repeat (2) @(posedge clk);
    if (table_commits != 3 || last_commit != NUM_WIDE_TABLES || last_commit_wide
        || last_commit_cell != CELL_TLC || last_commit_nbr)
      harness.fail("short commit with upper bits set not sent");

    // Bit 10 names the neighbor tables, whatever bit 9 holds
    expect_write_ok(16'h03C, 32'hFFFF_FF00 | 32'(NUM_NBR_TABLES - 1), "LLR_COMMIT neighbor");
    repeat (2) @(posedge clk);
    if (table_commits != 4 || last_commit != NUM_NBR_TABLES - 1 || !last_commit_wide
        || !last_commit_nbr)
      harness.fail("neighbor commit with bits 31:8 set not sent");
    expect_write_ok(16'h03C, 32'h600 | 32'(NUM_NBR_TABLES), "LLR_COMMIT neighbor out of range");
    repeat (2) @(posedge clk);
    if (table_commits != 4) harness.fail("commit of a neighbor table out of range was sent");

    // A table word failing its CRC answers with PSLVERR and 0, on both windows
    $display("[table] table word errors");
    begin
      int t = $urandom_range(0, NUM_TABLES - 1);
      int w = $urandom_range(0, NUM_WIDE_TABLES - 1);
      int errors_before = table_requests;
      bad_mem[2*t+1] = 1;
      bad_mem[SetSpan+4*w+2] = 1;
      apb(1'b0, table_addr(0, t, 1), '0, data, error, waits);
      if (!error || data !== '0)
        harness.fail("bad short table word read without PSLVERR or with data");
      apb(1'b0, 16'(TABLE4_BASE + 16 * w + 8), '0, data, error, waits);
      if (!error || data !== '0)
        harness.fail("bad wide table word read without PSLVERR or with data");
      apb(1'b0, 16'(TABLE4_BASE + 16 * w + 4), '0, data, error, waits);
      if (error || data !== shadow_word(1, 4 * w + 1))
        harness.fail("good wide table word beside a bad one");
      apb(1'b1, table_addr(0, t, 1), 32'h0102_0304, data, error, waits);
      if (error) harness.fail("write of a bad table word answered with PSLVERR");
      if (table_requests != errors_before + 4) harness.fail("table error accesses not all sent");
      bad_mem.delete();
    end
  endtask

  // Access one word of a table set and check what reached the stand-in
  task automatic window_access(int set, int table_index, int word, bit write, string what);
    logic [31:0] value = $urandom();
    logic [31:0] data;
    bit error;
    int waits;
    int requests = table_requests;
    apb(write, table_addr(set, table_index, word), value, data, error, waits);
    if (error) begin
      harness.fail($sformatf(
                   "%s: set %0d table %0d word %0d got PSLVERR", what, set, table_index, word));
    end
    if (table_requests != requests + 1 || last_req_set != set || last_req_table != table_index
        || last_req_word != word) begin
      harness.fail($sformatf(
                   "%s: set %0d table %0d word %0d reached set %0d table %0d word %0d",
                   what,
                   set,
                   table_index,
                   word,
                   last_req_set,
                   last_req_table,
                   last_req_word
                   ));
    end
    if (!write && data !== shadow_word(set, set_words(set) * table_index + word)) begin
      harness.fail($sformatf(
                   "%s: set %0d table %0d word %0d read 0x%08h, expected 0x%08h",
                   what,
                   set,
                   table_index,
                   word,
                   data,
                   shadow_word(
                       set, set_words(set) * table_index + word
                   )
                   ));
    end
  endtask

  // Expect PSLVERR and no table request on an address
  task automatic window_refused(logic [15:0] addr, string what);
    logic [31:0] data;
    bit error;
    int waits;
    int requests = table_requests;
    apb(1'b0, addr, '0, data, error, waits);
    if (!error || data !== '0) harness.fail($sformatf("%s: read of 0x%04h accepted", what, addr));
    apb(1'b1, addr, $urandom(), data, error, waits);
    if (!error) harness.fail($sformatf("%s: write of 0x%04h accepted", what, addr));
    if (table_requests != requests) begin
      harness.fail($sformatf("%s: 0x%04h reached the table store", what, addr));
    end
  endtask

  // Test: the edges of the six table windows, the set and cell type that
  // each sends, and the QLC windows read back
  task automatic test_table_sets();
    $display("[table sets] first and last table of each window, and the first one past it");
    for (int set = 0; set < NumSets; set++) begin
      int last = set_tables(set) - 1;
      $display("[table sets] set %0d: tables 0 to %0d at 0x%04h", set, last, set_base(set));
      for (int word = 0; word < set_words(set); word++) begin
        window_access(set, 0, word, 1'b1, "first table write");
        window_access(set, 0, word, 1'b0, "first table read");
        window_access(set, last, word, 1'b1, "last table write");
        window_access(set, last, word, 1'b0, "last table read");
        window_refused(table_addr(set, last + 1, word), "first table past the window");
      end
    end

    // The TLC wide window ends at 0x2FFF and the QLC short one takes 0x3000 on
    $display("[table sets] 0x3000 and above belong to the QLC windows");
    for (int w = 0; w < NUM_WIDE_TABLES; w += 5) begin
      window_access(2, 2 * w, 0, 1'b0, "QLC short table at a TLC wide offset");
    end
    window_access(2, 0, 1, 1'b0, "QLC short table word 1");
    window_refused(16'h2FFC, "last word of the TLC wide window");

    // Random words of the QLC windows, written then read back
    $display("[table sets] QLC tables written and read back");
    for (int i = 0; i < 40; i++) begin
      int set = 2 + (i % 2);
      int table_index = $urandom_range(0, set_tables(set) - 1);
      int word = $urandom_range(0, set_words(set) - 1);
      window_access(set, table_index, word, 1'b1, "QLC table fill");
      window_access(set, table_index, word, 1'b0, "QLC table read-back");
    end
  endtask

  // Test: the neighbor windows, addressed as the register map gives them,
  // n = die x 7 + page kind, register k at 0x4000 + 16 n + 4 k for sense
  // count 3 and at 0x4800 + 32 n + 4 k for sense count 4
  task automatic test_nbr_windows();
    logic [31:0] data;
    bit error;
    int waits;
    $display("[neighbor tables] both windows by die, page kind and register");
    for (int i = 0; i < 60; i++) begin
      bit four = (i % 2 == 1);
      int die = (i < 2) ? NUM_DIES - 1 : $urandom_range(0, NUM_DIES - 1);
      int kind = (i < 2) ? 6 : $urandom_range(0, 6);
      int table_index = die * 7 + kind;
      int word = (i < 2) ? (four ? 7 : 3) : $urandom_range(0, four ? 7 : 3);
      logic [15:0] addr = four ? 16'(16'h4800 + 32 * table_index + 4 * word)
                               : 16'(16'h4000 + 16 * table_index + 4 * word);
      logic [31:0] value = $urandom();
      int requests = table_requests;
      apb(1'b1, addr, value, data, error, waits);
      if (error) harness.fail($sformatf("neighbor table write of 0x%04h got PSLVERR", addr));
      if (waits < 2)
        harness.fail($sformatf("neighbor table write of 0x%04h with %0d wait states", addr, waits));
      if (table_requests != requests + 1 || last_req_set != NbrSet + int'(four)
          || last_req_table != table_index || last_req_word != word) begin
        harness.fail($sformatf(
                     "0x%04h (die %0d kind %0d word %0d) reached set %0d table %0d word %0d",
                     addr,
                     die,
                     kind,
                     word,
                     last_req_set,
                     last_req_table,
                     last_req_word
                     ));
      end
      apb(1'b0, addr, '0, data, error, waits);
      if (error || data !== value)
        harness.fail($sformatf("neighbor table 0x%04h read 0x%08h, wrote 0x%08h", addr, data, value
                     ));
    end

    // The 4-level window starts at 0x4800, and the words between it and the
    // last 3-level table are not mapped
    window_access(NbrSet + 1, 0, 0, 1'b0, "first 4-level neighbor table at 0x4800");
    window_refused(16'h47FC, "gap below the 4-level neighbor window");
    window_refused(16'h47F0, "gap below the 4-level neighbor window");
  endtask

  // Write CTRL or BLOCK_ROWS and watch the neighbor read settings through the
  // access: they keep the old value up to the end of the PREADY cycle
  task automatic nbr_setting_write(logic [15:0] addr, logic [31:0] value, string what);
    logic held_en = cfg.nbr_en;
    logic [BLOCK_LOG2_W-1:0] held_rows = cfg.block_log2;
    logic expected_en = held_en;
    int expected_rows = int'(held_rows);
    logic [31:0] unused;
    bit error;
    int waits;
    bit ready_seen = 0;
    if (addr == CTRL_ADDR) expected_en = value[NbrCtrlBit];
    else expected_rows = (int'(value[4:0]) > BlockRowsMax) ? BlockRowsMax : int'(value[4:0]);
    fork
      apb(1'b1, addr, value, unused, error, waits);
      begin
        while (!ready_seen) begin
          @(negedge clk);
          ready_seen = psel && penable && pready;
          if (psel && (cfg.nbr_en !== held_en || cfg.block_log2 !== held_rows))
            harness.fail($sformatf("%s: setting changed before the write completed", what));
        end
      end
    join
    if (error) harness.fail($sformatf("%s: write got PSLVERR", what));
    if (cfg.nbr_en !== expected_en || int'(cfg.block_log2) != expected_rows) begin
      harness.fail($sformatf(
                   "%s: neighbor read %b, block size %0d after writing 0x%08h, expected %b, %0d",
                   what,
                   cfg.nbr_en,
                   cfg.block_log2,
                   value,
                   expected_en,
                   expected_rows
                   ));
    end
  endtask

  // Test: CTRL bit 4 and every BLOCK_ROWS field value, with the bits above it
  // set, read back and on the settings outputs
  task automatic test_nbr_settings();
    $display("[neighbor settings] CTRL bit 4, BLOCK_ROWS values and clamp");
    nbr_setting_write(CTRL_ADDR, 32'h0000_0016, "CTRL bit 4 set");
    expect_read(CTRL_ADDR, 32'h16, "CTRL bit 4 set");
    for (int value = 0; value < 32; value++) begin
      logic [31:0] word = (value % 2 == 1) ? (32'hFFFF_FFE0 | 32'(value)) : 32'(value);
      int expected = (value > BlockRowsMax) ? BlockRowsMax : value;
      nbr_setting_write(BLOCK_ROWS_ADDR, word, $sformatf("BLOCK_ROWS %0d", value));
      expect_read(BLOCK_ROWS_ADDR, 32'(expected), "BLOCK_ROWS read-back");
      expect_read(CTRL_ADDR, 32'h16, "CTRL beside BLOCK_ROWS");
    end
    nbr_setting_write(CTRL_ADDR, 32'hFFFF_FFEF, "CTRL all but bit 4");
    expect_read(CTRL_ADDR, 32'h0F, "CTRL all but bit 4");
    nbr_setting_write(BLOCK_ROWS_ADDR, 32'h0000_0008, "BLOCK_ROWS back to 8");
    nbr_setting_write(CTRL_ADDR, 32'h0000_0006, "CTRL back to its reset value");
  endtask

  // Test: LLR_COMMIT of each set, bit 9 naming the cell type, bit 10 the
  // neighbor tables, and the index bounded by the tables of the set
  task automatic test_commit_sets();
    $display("[commit sets] first, last and first-past-the-end index of each set");
    repeat (16) @(posedge clk);
    check_commits = 1'b1;
    for (int set = 0; set < NumSets; set++) begin
      int count = set_tables(set);
      int indexes[3] = '{0, count - 1, count};
      foreach (indexes[i]) begin
        int index = indexes[i];
        int commits_before = table_commits;
        logic [31:0] value = commit_value(set, index);
        bit in_range = index < count && index < 256;
        if (in_range) expected_commits.push_back(commit_code(set, index));
        // Bits 31:11 are ignored, and bit 9 with bit 10 set
        if (i == 1) value |= 32'hFFFF_F800;
        if (set >= NbrSet && i != 0) value |= 32'h200;
        expect_write_ok(16'h03C, value, $sformatf("LLR_COMMIT set %0d", set));
        repeat (3) @(posedge clk);
        if (table_commits != commits_before + int'(in_range)) begin
          harness.fail($sformatf(
                       "LLR_COMMIT of set %0d index %0d sent %0d commits",
                       set,
                       index,
                       table_commits - commits_before
                       ));
        end else if (in_range && (last_commit != index || last_commit_wide != (set % 2 == 1)
                     || last_commit_nbr != (set >= NbrSet)
                     || (set < NbrSet && last_commit_cell != cell_type_e'(set / 2)))) begin
          harness.fail($sformatf(
                       "LLR_COMMIT of set %0d index %0d sent table %0d wide %0d cell %0d nbr %0d",
                       set,
                       index,
                       last_commit,
                       last_commit_wide,
                       last_commit_cell,
                       last_commit_nbr
                       ));
        end
      end
    end
    repeat (16) @(posedge clk);
    if (expected_commits.size() != 0) harness.fail("an LLR_COMMIT of a set sent no commit");
    check_commits = 1'b0;
  endtask

  // Write CELL_TYPE and watch its output through the access: it keeps the
  // old value up to the end of the PREADY cycle and takes the new one after
  task automatic cell_type_write(logic [31:0] value, string what);
    logic [MAX_DIES-1:0] held = cfg.cell_type;
    logic [MAX_DIES-1:0] expected = MAX_DIES'(value & CellTypeMask);
    logic [31:0] unused;
    bit error;
    int waits;
    int watched = 0;
    bit ready_seen = 0;
    fork
      apb(1'b1, CELL_TYPE_ADDR, value, unused, error, waits);
      begin
        while (!ready_seen) begin
          @(negedge clk);
          if (psel) begin
            watched++;
            ready_seen = penable && pready;
            if (cfg.cell_type !== held) begin
              harness.fail($sformatf(
                           "%s: cell type 0x%04h before the write completed, held 0x%04h",
                           what,
                           cfg.cell_type,
                           held
                           ));
            end
          end
        end
      end
    join
    if (error) harness.fail($sformatf("%s: CELL_TYPE write got PSLVERR", what));
    if (watched < 3)
      harness.fail($sformatf("%s: CELL_TYPE write watched %0d cycles", what, watched));
    if (cfg.cell_type !== expected) begin
      harness.fail($sformatf(
                   "%s: cell type 0x%04h after writing 0x%08h, expected 0x%04h",
                   what,
                   cfg.cell_type,
                   value,
                   expected
                   ));
    end
    expect_read(CELL_TYPE_ADDR, value & CellTypeMask, what);
  endtask

  // Test: CELL_TYPE writes, the bits of dies past the build, and the cycle
  // in which the output changes
  task automatic test_cell_type();
    $display("[cell type] writes, bits past NUM_DIES and the change after PREADY");
    cell_type_write(32'hFFFF_FFFF, "all ones");
    cell_type_write(32'h0000_0000, "all zeros");
    cell_type_write(32'hFFFF_FFFF & ~CellTypeMask, "bits past the build only");
    cell_type_write(32'(1) << (NUM_DIES - 1), "last die");
    for (int i = 0; i < 12; i++) cell_type_write($urandom(), "random");
    cell_type_write(32'h0000_0000, "cleared");
  endtask

  // Test: ring window with wait states, errors and read-only writes
  task automatic test_ring_window();
    logic [31:0] data;
    bit error;
    int waits;
    int request_count;
    $display("[ring] ring window with wait states");
    for (int i = 0; i < 30; i++) begin
      int entry = $urandom_range(0, NUM_ESC_ENTRIES - 1);
      int word = (i == 0) ? 7 : $urandom_range(0, 63);
      if (i == 0) entry = 3;
      apb(1'b0, 16'(32'h1000 + 256 * entry + 4 * word), '0, data, error, waits);
      if (entry == 3 && word == 7) begin
        if (!error) harness.fail("ring error not passed on as PSLVERR");
      end else if (error || data !== ring_word(entry, word)) begin
        harness.fail($sformatf("ring %0d word %0d read 0x%08h", entry, word, data));
      end
      if (waits < 1) harness.fail("ring read without wait states");
    end
    request_count = ring_requests;
    reg_write(16'h1000, 32'h1, error);
    if (!error) harness.fail("ring write without PSLVERR");
    if (ring_requests != request_count) harness.fail("ring write reached the ring");
  endtask

  // Test: back-to-back accesses of every kind
  task automatic test_back_to_back();
    logic [31:0] data;
    bit error;
    int waits;
    $display("[back-to-back] mixed accesses with no idle cycle");
    for (int i = 0; i < 60; i++) begin
      int kind = $urandom_range(0, 4);
      logic [31:0] value = $urandom();
      case (kind)
        0: begin
          apb(1'b1, 16'h014, value, data, error, waits);
          apb(1'b0, 16'h014, '0, data, error, waits);
          if (error || data !== (value & 32'hFFFF)) harness.fail("back-to-back ERASED_THRESHOLD");
        end
        1: begin
          apb(1'b0, 16'h000, '0, data, error, waits);
          if (error || data !== 32'h4E44_4201 || waits != 1) harness.fail("back-to-back ID");
        end
        2: begin
          apb(1'b1, 16'h0FC, value, data, error, waits);
          if (!error) harness.fail("back-to-back unmapped");
        end
        3: begin
          apb(1'b0, 16'(16'h1000 + 4 * (i % 36)), '0, data, error, waits);
          if (error || data !== ring_word(0, i % 36)) harness.fail("back-to-back ring");
        end
        default: begin
          apb(1'b1, 16'h00C, 32'(i % 32), data, error, waits);
          apb(1'b0, 16'h00C, '0, data, error, waits);
          if (error || data !== 32'(i % 32)) harness.fail("back-to-back ITER_CAP");
        end
      endcase
    end
  endtask

  // Test: back-to-back LLR_COMMIT writes wait for room in the commit queue
  task automatic test_commit_pace();
    logic [31:0] data;
    bit error;
    int waits;
    int total_waits;
    int commits_before;
    $display("[commit pace] back-to-back LLR_COMMIT writes");
    check_commits = 1'b1;
    commits_before = table_commits;
    total_waits = 0;
    for (int i = 0; i < 48; i++) begin
      int set = (i < 24) ? 1 : (i % 4 == 1) ? NbrSet : (i % 4 == 3) ? NbrSet + 1 : 0;
      int index = (5 * i) % set_tables(set);
      expected_commits.push_back(commit_code(set, index));
      apb(1'b1, 16'h03C, commit_value(set, index), data, error, waits);
      if (error) harness.fail($sformatf("LLR_COMMIT %0d got PSLVERR", i));
      total_waits += waits;
    end
    repeat (16) @(posedge clk);
    $display("[commit pace] 48 commits with %0d wait states", total_waits);
    if (total_waits < 48) harness.fail("a back-to-back LLR_COMMIT write had no wait state");
    if (expected_commits.size() != 0)
      harness.fail($sformatf("%0d LLR_COMMIT writes sent no commit", expected_commits.size()));
    if (table_commits != commits_before + 48)
      harness.fail($sformatf("%0d commits for 48 writes", table_commits - commits_before));

    // With the queue held, the write that finds one free place stays in wait
    // states until the hold ends
    $display("[commit pace] LLR_COMMIT writes against a held queue");
    commit_hold = 1'b1;
    for (int i = 0; i < CommitDepth; i++) begin
      fork
        begin
          repeat (40) @(posedge clk);
          commit_hold = 1'b0;
        end
      join_none
      expected_commits.push_back(i);
      apb(1'b1, 16'h03C, 32'(i), data, error, waits);
      if (error) harness.fail("LLR_COMMIT against a held queue got PSLVERR");
      if (i < CommitDepth - 1 && waits != 1)
        harness.fail($sformatf("LLR_COMMIT %0d with room took %0d wait states", i, waits));
      if (i == CommitDepth - 1 && waits < 30)
        harness.fail($sformatf("LLR_COMMIT %0d into a held queue took %0d wait states", i, waits));
      disable fork;
      commit_hold = 1'b1;
    end
    commit_hold = 1'b0;
    repeat (16) @(posedge clk);
    if (expected_commits.size() != 0) harness.fail("LLR_COMMIT write against a held queue lost");
    check_commits = 1'b0;
  endtask

  // Expected counters
  longint expected_count[JobCounters + 2 * NUM_CORES];
  logic [IrqBits-1:0] expected_status;

  function automatic int popcount(logic [DP_SRCS-1:0] value);
    int count = 0;
    for (int i = 0; i < DP_SRCS; i++) count += int'(value[i]);
    return count;
  endfunction

  function automatic void model_event(events_t e);
    expected_count[0] += e.job_accepted;
    expected_count[1] += e.job_completed;
    expected_count[2] += e.job_escalated;
    expected_count[3] += e.miscorrection;
    expected_count[4] += e.xfer_error;
    expected_count[5] += e.nand_error;
    expected_count[6] += e.timeout;
    expected_count[7] += e.stale_beat;
    expected_count[8] += e.stale_response;
    expected_count[9] += longint'(popcount(e.dp_error));
    expected_count[10] += e.erased_page;
    expected_count[11] += e.round_issued;
    expected_count[12] += e.rebuild_done;
    expected_count[13] += e.rebuild_failed;
    expected_count[14] += e.refit_applied;
    expected_count[15] += e.refit_skipped;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (e.decode_done[c]) begin
        expected_count[JobCounters+2*c] += 1;
        expected_count[JobCounters+1+2*c] += longint'(e.decode_iterations[c]);
      end
    end
    for (int i = 0; i < JobCounters + 2 * NUM_CORES; i++) begin
      if (expected_count[i] > 64'hFFFF_FFFF) expected_count[i] = 64'hFFFF_FFFF;
    end
    if (e.job_completed) expected_status[0] = 1'b1;
    if (e.job_escalated) expected_status[1] = 1'b1;
    if (|e.dp_error) expected_status[2] = 1'b1;
    if (e.xfer_error || e.nand_error || e.timeout) expected_status[3] = 1'b1;
    if (e.miscorrection) expected_status[4] = 1'b1;
    if (e.stale_beat || e.stale_response) expected_status[5] = 1'b1;
    if (e.rebuild_failed) expected_status[6] = 1'b1;
  endfunction

  function automatic events_t random_events();
    events_t e = '0;
    e.job_accepted   = ($urandom_range(0, 3) == 0);
    e.job_completed  = ($urandom_range(0, 3) == 0);
    e.job_escalated  = ($urandom_range(0, 7) == 0);
    e.miscorrection  = ($urandom_range(0, 7) == 0);
    e.xfer_error     = ($urandom_range(0, 7) == 0);
    e.nand_error     = ($urandom_range(0, 7) == 0);
    e.stale_beat     = ($urandom_range(0, 3) == 0);
    e.stale_response = ($urandom_range(0, 7) == 0);
    e.timeout        = ($urandom_range(0, 7) == 0);
    e.erased_page    = ($urandom_range(0, 7) == 0);
    e.round_issued   = ($urandom_range(0, 2) == 0);
    e.rebuild_done   = ($urandom_range(0, 5) == 0);
    e.rebuild_failed = ($urandom_range(0, 7) == 0);
    e.refit_applied  = ($urandom_range(0, 5) == 0);
    e.refit_skipped  = ($urandom_range(0, 7) == 0);
    e.dp_error       = ($urandom_range(0, 3) == 0) ? DP_SRCS'($urandom()) : '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      e.decode_done[c] = ($urandom_range(0, 2) == 0);
      e.decode_iterations[c] = 6'($urandom_range(1, 32));
    end
    return e;
  endfunction

  // Drive one event word for exactly one cycle, from just after a rising edge
  task automatic pulse_events(events_t e);
    @(posedge clk);
    #1;
    events = e;
    model_event(e);
    @(posedge clk);
    #1;
    events = '0;
    // Counters take the registered amount one edge later
    @(posedge clk);
    #1;
    last_bus_time = $time;
  endtask

  task automatic check_counters(string what);
    for (int i = 0; i < JobCounters + 2 * NUM_CORES; i++) begin
      logic [15:0] addr = (i < JobCounters) ? 16'(16'h100 + 4 * i)
                                             : 16'(16'h140 + 4 * (i - JobCounters));
      expect_read(addr, 32'(expected_count[i]), $sformatf("%s counter %0d", what, i));
    end
  endtask

  // Test: counters and status bits from random events
  task automatic test_counters();
    bit error;
    $display("[counters] random events");
    expect_write_ok(16'h048, 32'h1, "CNT_CLEAR");
    expect_write_ok(16'h040, 32'h7F, "IRQ_STATUS");
    foreach (expected_count[i]) expected_count[i] = 0;
    expected_status = '0;
    for (int i = 0; i < 300; i++) pulse_events(random_events());
    check_counters("random");
    expect_read(16'h040, 32'(expected_status), "IRQ_STATUS after events");
    reg_write(16'h048, 32'h0, error);
    check_counters("clear with 0 written");
  endtask

  // Test: saturation on a narrow copy of the counter, which reaches its top in a
  // few cycles. The 32-bit counters in the block use the same module.
  task automatic test_saturation();
    longint model = 0;
    longint pending = 0;
    int saturated_cycles = 0;
    int clear_hits = 0;
    $display("[saturation] narrow counter, random amounts and clears");
    @(posedge clk);
    #1;
    narrow_clear  = 1'b1;
    narrow_amount = '0;
    @(posedge clk);
    #1;
    for (int i = 0; i < 2000; i++) begin
      narrow_clear  = ($urandom_range(0, 60) == 0) || (i % 97 == 96);
      narrow_amount = 6'($urandom_range(0, 3) == 0 ? $urandom_range(0, 63) : 0);
      if (i % 97 == 96) narrow_amount = 6'($urandom_range(1, 63));
      if (narrow_clear && narrow_amount != 0) clear_hits++;
      // The amount is registered first, and a clear drops the registered one
      if (narrow_clear) begin
        model   = 0;
        pending = 0;
      end else begin
        model   = model + pending;
        pending = longint'(narrow_amount);
      end
      if (model > NARROW_MAX) model = NARROW_MAX;
      @(negedge clk);
      @(posedge clk);
      #1;
      if (narrow_value !== NARROW_W'(model)) begin
        harness.fail($sformatf("narrow counter %0d, expected %0d", narrow_value, model));
      end
      if (model == NARROW_MAX) saturated_cycles++;
    end
    narrow_clear  = 1'b0;
    narrow_amount = '0;
    if (saturated_cycles < 10 || clear_hits < 3) begin
      harness.fail($sformatf(
                   "narrow counter test saturated %0d cycles, %0d clears met an event",
                   saturated_cycles,
                   clear_hits
                   ));
    end
    last_bus_time = -1;
  endtask

  // Run a write access and put an event word on the cycle that completes it
  task automatic write_meeting_event(logic [15:0] addr, logic [31:0] value, events_t e,
                                     output bit error);
    int waits;
    logic [31:0] unused;
    fork
      apb(1'b1, addr, value, unused, error, waits);
      begin
        @(negedge clk iff (psel && penable && pready));
        events = e;
        @(posedge clk);
        #1;
        events = '0;
      end
    join
  endtask

  // Test: a clear meeting an event loses the event
  task automatic test_clear_meets_event();
    events_t e = '0;
    bit error;
    $display("[clear] CNT_CLEAR meeting events");
    for (int i = 0; i < 5; i++) pulse_events(random_events());
    e.stale_beat = 1'b1;
    e.round_issued = 1'b1;
    e.dp_error = 8'h81;
    write_meeting_event(16'h048, 32'h1, e, error);
    if (error) harness.fail("CNT_CLEAR PSLVERR");
    foreach (expected_count[i]) expected_count[i] = 0;
    check_counters("clear meeting an event");
    pulse_events(e);
    check_counters("event after the clear");
  endtask

  // Test: a W1C meeting its event keeps the bit; irq follows status and enable
  task automatic test_irq();
    events_t e = '0;
    bit error;
    $display("[irq] W1C meeting its event, irq level");
    expect_write_ok(16'h040, 32'h7F, "IRQ_STATUS");
    expect_write_ok(16'h044, 32'h0, "IRQ_ENABLE");
    expected_status = '0;
    for (int bit_index = 0; bit_index < IrqBits; bit_index++) begin
      e = '0;
      case (bit_index)
        0: e.job_completed = 1'b1;
        1: e.job_escalated = 1'b1;
        2: e.dp_error[DP_SRC_TABLES] = 1'b1;
        3: e.timeout = 1'b1;
        4: e.miscorrection = 1'b1;
        5: e.stale_response = 1'b1;
        default: e.rebuild_failed = 1'b1;
      endcase
      pulse_events(e);
      expect_read(16'h040, 32'(1 << bit_index), "IRQ_STATUS set");
      @(negedge clk);
      if (irq !== 1'b0) harness.fail("irq high with no bit enabled");
      expect_write_ok(16'h044, 32'(1 << bit_index), "IRQ_ENABLE");
      @(negedge clk);
      if (irq !== 1'b1) harness.fail($sformatf("irq low with bit %0d set and enabled", bit_index));
      write_meeting_event(16'h040, 32'(1 << bit_index), e, error);
      model_event(e);
      expect_read(16'h040, 32'(1 << bit_index), "IRQ_STATUS clear meeting its event");
      expect_write_ok(16'h040, 32'(1 << bit_index), "IRQ_STATUS");
      expect_read(16'h040, 32'h0, "IRQ_STATUS cleared");
      @(negedge clk);
      if (irq !== 1'b0) harness.fail("irq high after clear");
      expect_write_ok(16'h044, 32'h0, "IRQ_ENABLE");
    end
  endtask

  // Test: completion tail and its pass bit
  task automatic test_cpl_tail();
    int tail = 0;
    int pass = 0;
    $display("[cpl tail] tail and pass bit over three wraps");
    expect_write_ok(16'h028, 32'd5, "CPL_SIZE");
    for (int i = 0; i < 16; i++) begin
      @(posedge clk);
      #1;
      tail = (tail + 1) % 5;
      if (tail == 0) pass ^= 1;
      cpl_tail = 16'(tail);
      esc_tail = 5'(i % (2 * NUM_ESC_ENTRIES));
      last_bus_time = -1;
      expect_read(16'h02C, (32'(pass) << 16) | 32'(tail), "CPL_TAIL");
      expect_read(16'h034, 32'(i % (2 * NUM_ESC_ENTRIES)), "ESC_TAIL");
    end
  endtask

  // Test: table accesses wait for the reset walk
  task automatic test_table_after_reset();
    logic [31:0] data;
    bit error;
    int waits;
    $display("[table walk] table read right after reset");
    apb(1'b0, 16'h800, '0, data, error, waits);
    if (error) harness.fail("table read after reset PSLVERR");
    if (waits < table_walk_cycles)
      harness.fail($sformatf("table read waited %0d cycles only", waits));
  endtask

  initial begin
    retry_if.key_kind = '0;
    retry_if.rd_kind  = '0;
    retry_if.rd_entry = '0;
  end

  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    build_model();
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    last_bus_time = $time;
    test_reset_values();
    test_access_types();
    test_cfg_outputs();
    test_nbr_settings();
    test_retry_clamp();
    test_unmapped();
    test_retry_table();
    test_retry_unmapped();
    test_table_window();
    test_table_sets();
    test_nbr_windows();
    test_commit_sets();
    test_cell_type();
    test_ring_window();
    test_back_to_back();
    test_commit_pace();
    test_counters();
    test_saturation();
    test_clear_meets_event();
    test_irq();
    test_cpl_tail();

    // Reset again and try the table window at once
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    last_bus_time = $time;
    test_table_after_reset();
    expect_read(16'h008, 32'h6, "CTRL after second reset");
    expect_read(BLOCK_ROWS_ADDR, 32'h8, "BLOCK_ROWS after second reset");
    expect_read(16'h100, 32'h0, "counter after second reset");
    retry_model_reset();
    check_retry_reads("after second reset");
    check_retry_port("after second reset");

    harness.finish("errors");
  end

endmodule
