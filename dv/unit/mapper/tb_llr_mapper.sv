// LLR mapper unit test

module tb_llr_mapper;
  import ndb_pkg::*;
  import ndb_tb_crc_pkg::*;

  localparam int unsigned NumDies = 16;
  localparam int unsigned Tables = NumDies * 9;
  localparam int unsigned WideTables = NumDies * 3;
  localparam int unsigned TlcKeys = Tables + WideTables;
  localparam int unsigned QlcTables = NumDies * 12;
  localparam int unsigned QlcWideTables = NumDies * 4;
  localparam int unsigned QlcWideKey = TlcKeys + QlcTables;
  localparam int unsigned Keys = TlcKeys + QlcTables + QlcWideTables;
  localparam int unsigned NbrTables = NumDies * 7;
  localparam int unsigned NbrWideKey = Keys + NbrTables;
  localparam int unsigned AllKeys = Keys + 2 * NbrTables;
  localparam int unsigned StoreShort = Tables + QlcTables;
  localparam int unsigned StoreWide = WideTables + QlcWideTables;
  localparam int unsigned WalkCycles = NumDies * 28 + 1;
  localparam int unsigned ShortWordW = 8 * LLR_W + 32;
  localparam int unsigned WideWordW = 16 * LLR_W + 32;
  localparam int unsigned NbrShortWordW = 16 * LLR_W + 32;
  localparam int unsigned NbrWideWordW = 32 * LLR_W + 32;
  localparam int unsigned NumBufs = 16;
  localparam int unsigned MaxVersions = 64;

  typedef llr_t [NBR_TABLE_ENTRIES-1:0] table_t;

  // One active table version and the cycles it was in force
  typedef struct {
    table_t      entries;
    int unsigned start_cycle;
    int unsigned end_cycle;
  } version_t;

  // One accepted command and what came of it
  typedef struct {
    job_id_t                   job;
    sense_count_e              sense;
    logic                      nbr;
    pbuf_id_t [MAX_PLANES-1:0] pbuf;
    int unsigned               table_index;
    core_id_t                  core;
    bank_id_t                  bank;
    int unsigned               accepted;
    int                        bad_column;
  } pass_t;

  logic clk;
  int unsigned cycle;
  logic rst_n;
  events_t events;

  ndb_map_if map_if ();
  ndb_pbuf_rd_if pbuf ();
  ndb_llr_wr_if llr_wr ();
  ndb_tbl_if tbl ();
  ndb_refit_if refit ();

  ndb_llr_mapper #(
      .NUM_DIES(NumDies)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .map   (map_if.mapper),
      .pbuf  (pbuf.reader),
      .llr_wr(llr_wr.writer),
      .tbl   (tbl.mapper),
      .refit (refit.mapper),
      .events(events)
  );

  int unsigned seed;
  string test_name;

  // Plane buffer model
  logic [PLANE_WORD_W-1:0] planes[NumBufs][PLANE_WORDS];
  logic bad_word[NumBufs][PLANE_WORDS];

  // Table model: TLC short table t at key t, TLC wide table w at key
  // Tables + w, QLC short table t at key TlcKeys + t, QLC wide table w at
  // key QlcWideKey + w, and neighbor table n of sense count 3 at Keys + n and
  // of sense count 4 at NbrWideKey + n
  table_t shadow[AllKeys];
  version_t versions[AllKeys][$];
  logic active_bad[AllKeys];

  // Pass bookkeeping
  pass_t passes[$];
  pass_t open_pass;
  logic pass_open;
  logic [LLR_WORD_W-1:0] written[LLR_WORDS];
  int unsigned written_count;
  int unsigned first_write;
  int unsigned passes_done;
  int unsigned dp_passes;
  int unsigned seen_mapper_errors;
  int unsigned seen_table_errors;
  int unsigned exp_mapper_errors;
  int unsigned exp_table_errors;
  int unsigned last_write_cycle;
  int unsigned longest_gap;
  int unsigned wide_passes;
  int unsigned nbr_passes;
  logic [31:0] side_rdata;
  logic side_error;

  function automatic crc_t crc32c(input logic [LLR_WORD_W-1:0] word, input int unsigned bytes);
    return crc32c_word(crc_word_t'(word), bytes);
  endfunction

  // Defaults as the interface tables list them, by sense count and bin
  function automatic table_t default_table(input int unsigned sense);
    int magnitudes[4][16] = '{
        '{7, 7, 7, 7, 7, 7, 7, 7, 0, 0, 0, 0, 0, 0, 0, 0},
        '{2, 2, 9, 9, 9, 9, 9, 9, 0, 0, 0, 0, 0, 0, 0, 0},
        '{2, 2, 5, 5, 12, 12, 12, 12, 0, 0, 0, 0, 0, 0, 0, 0},
        '{1, 1, 4, 4, 13, 13, 7, 7, 13, 13, 13, 13, 13, 13, 13, 13}
    };
    table_t entries;
    entries = '0;
    for (int e = 0; e < ((sense == 4) ? 16 : 8); e++) begin
      int magnitude;
      magnitude  = magnitudes[sense-1][e];
      entries[e] = (e % 2 == 1) ? llr_t'(-magnitude) : llr_t'(magnitude);
    end
    return entries;
  endfunction

  // Neighbor defaults as the specification lists them, one row of eight
  // entries at a time: the 3-level rows, then the 4-level rows
  function automatic table_t nbr_default_table(input logic wide);
    int rows[6][8] = '{
        '{4, 1, 8, -2, 14, -9, 14, -9},
        '{-1, -4, 2, -8, 9, -14, 9, -14},
        '{4, 2, 6, -1, 15, -10, 9, -4},
        '{15, -10, 15, -10, 15, -10, 15, -10},
        '{-2, -4, 1, -6, 10, -15, 4, -9},
        '{10, -15, 10, -15, 10, -15, 10, -15}
    };
    table_t entries;
    int first;
    entries = '0;
    first   = wide ? 2 : 0;
    for (int r = 0; r < (wide ? 4 : 2); r++) begin
      for (int e = 0; e < 8; e++) entries[8*r+e] = llr_t'(rows[first+r][e]);
    end
    return entries;
  endfunction

  function automatic llr_t clamp(input llr_t value);
    return (value == llr_t'(-16)) ? llr_t'(-15) : value;
  endfunction

  // Keys of the table model
  function automatic int unsigned table_of(input cell_type_e cell_type, input int unsigned die,
                                           input int unsigned page, input int unsigned sense);
    if (cell_type == CELL_QLC) begin
      return (sense == 4) ? QlcWideKey + die * 4 + page : TlcKeys + (die * 4 + page) * 3 + sense - 1;
    end
    return (sense == 4) ? Tables + die * 3 + page : (die * 3 + page) * 3 + sense - 1;
  endfunction

  function automatic logic key_nbr(input int unsigned k);
    return k >= Keys;
  endfunction

  // Page kind of a neighbor table
  function automatic int unsigned nbr_kind(input int unsigned k);
    return ((k - Keys) % NbrTables) % 7;
  endfunction

  function automatic int unsigned nbr_key(input cell_type_e cell_type, input int unsigned die,
                                          input int unsigned page, input logic wide);
    return Keys + (wide ? NbrTables : 0) + die * 7 + ((cell_type == CELL_QLC) ? 3 : 0) + page;
  endfunction

  function automatic cell_type_e key_cell(input int unsigned k);
    if (key_nbr(k)) return (nbr_kind(k) >= 3) ? CELL_QLC : CELL_TLC;
    return (k >= TlcKeys) ? CELL_QLC : CELL_TLC;
  endfunction

  function automatic logic key_wide(input int unsigned k);
    if (key_nbr(k)) return k >= NbrWideKey;
    return (k >= QlcWideKey) || ((k >= Tables) && (k < TlcKeys));
  endfunction

  // Index of the table within its set, as the registers and LLR_COMMIT name it
  function automatic int unsigned key_index(input int unsigned k);
    if (key_nbr(k)) return (k - Keys) % NbrTables;
    if (k >= QlcWideKey) return k - QlcWideKey;
    if (k >= TlcKeys) return k - TlcKeys;
    if (k >= Tables) return k - Tables;
    return k;
  endfunction

  function automatic int unsigned key_pages(input int unsigned k);
    return (key_cell(k) == CELL_QLC) ? 4 : 3;
  endfunction

  function automatic int unsigned key_die(input int unsigned k);
    if (key_nbr(k)) return key_index(k) / 7;
    return key_wide(k) ? key_index(k) / key_pages(k) : key_index(k) / (3 * key_pages(k));
  endfunction

  function automatic int unsigned key_page(input int unsigned k);
    if (key_nbr(k)) return (nbr_kind(k) >= 3) ? nbr_kind(k) - 3 : nbr_kind(k);
    return key_wide(k) ? key_index(k) % key_pages(k) : (key_index(k) / 3) % key_pages(k);
  endfunction

  function automatic int unsigned key_sense(input int unsigned k);
    if (key_nbr(k)) return key_wide(k) ? 4 : 3;
    return key_wide(k) ? 4 : key_index(k) % 3 + 1;
  endfunction

  function automatic int unsigned key_entries(input int unsigned k);
    if (key_nbr(k)) return key_wide(k) ? 32 : 16;
    return key_wide(k) ? 16 : 8;
  endfunction

  // Word of the table in its RAM, the QLC tables behind the TLC ones
  function automatic int unsigned key_word(input int unsigned k);
    if (key_nbr(k) || key_cell(k) == CELL_TLC) return key_index(k);
    return key_index(k) + (key_wide(k) ? WideTables : Tables);
  endfunction

  function automatic int unsigned random_key();
    return $urandom_range(Keys - 1);
  endfunction

  function automatic int unsigned random_wide_key();
    return ($urandom_range(1) == 0) ? Tables + $urandom_range(WideTables - 1) :
        QlcWideKey + $urandom_range(QlcWideTables - 1);
  endfunction

  function automatic int unsigned random_nbr_key();
    return Keys + $urandom_range(2 * NbrTables - 1);
  endfunction

  // Flip one stored bit of a table word
  function automatic void flip_word(input logic active, input int unsigned k,
                                    input int unsigned flip);
    int unsigned i;
    i = key_word(k);
    if (active && key_nbr(k) && key_wide(k))
      dut.u_tables.u_active_nbr_wide.g_flop.mem[i][flip] =
          !dut.u_tables.u_active_nbr_wide.g_flop.mem[i][flip];
    else if (active && key_nbr(k))
      dut.u_tables.u_active_nbr_short.g_flop.mem[i][flip] =
          !dut.u_tables.u_active_nbr_short.g_flop.mem[i][flip];
    else if (key_nbr(k) && key_wide(k))
      dut.u_tables.u_shadow_nbr_wide.g_flop.mem[i][flip] =
          !dut.u_tables.u_shadow_nbr_wide.g_flop.mem[i][flip];
    else if (key_nbr(k))
      dut.u_tables.u_shadow_nbr_short.g_flop.mem[i][flip] =
          !dut.u_tables.u_shadow_nbr_short.g_flop.mem[i][flip];
    else if (active && key_wide(k))
      dut.u_tables.u_active_wide.g_flop.mem[i][flip] = !dut.u_tables.u_active_wide.g_flop.mem[i][flip];
    else if (active)
      dut.u_tables.u_active_short.g_flop.mem[i][flip] = !dut.u_tables.u_active_short.g_flop.mem[i][flip];
    else if (key_wide(k))
      dut.u_tables.u_shadow_wide.g_flop.mem[i][flip] = !dut.u_tables.u_shadow_wide.g_flop.mem[i][flip];
    else
      dut.u_tables.u_shadow_short.g_flop.mem[i][flip] = !dut.u_tables.u_shadow_short.g_flop.mem[i][flip];
  endfunction

  function automatic int unsigned random_bit(input int unsigned k);
    if (key_nbr(k)) return $urandom_range((key_wide(k) ? NbrWideWordW : NbrShortWordW) - 1);
    return $urandom_range((key_wide(k) ? WideWordW : ShortWordW) - 1);
  endfunction

  // Apply a new active version from this cycle on
  function automatic void activate(input int unsigned t, input table_t entries);
    active_bad[t] = 1'b0;
    versions[t][$].end_cycle = cycle;
    versions[t].push_back('{entries, cycle, 32'hFFFF_FFFF});
  endfunction

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(400_000)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Random start state of the table RAMs
  initial begin
    for (int t = 0; t < StoreShort; t++) begin
      dut.u_tables.u_shadow_short.g_flop.mem[t] = {$urandom(), $urandom(), $urandom()};
      dut.u_tables.u_active_short.g_flop.mem[t] = {$urandom(), $urandom(), $urandom()};
    end
    for (int w = 0; w < StoreWide; w++) begin
      dut.u_tables.u_shadow_wide.g_flop.mem[w] = {$urandom(), $urandom(), $urandom(), $urandom()};
      dut.u_tables.u_active_wide.g_flop.mem[w] = {$urandom(), $urandom(), $urandom(), $urandom()};
    end
    for (int n = 0; n < NbrTables; n++) begin
      dut.u_tables.u_shadow_nbr_short.g_flop.mem[n] = {
        $urandom(), $urandom(), $urandom(), $urandom()
      };
      dut.u_tables.u_active_nbr_short.g_flop.mem[n] = {
        $urandom(), $urandom(), $urandom(), $urandom()
      };
      dut.u_tables.u_shadow_nbr_wide.g_flop.mem[n] = {
        $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
      };
      dut.u_tables.u_active_nbr_wide.g_flop.mem[n] = {
        $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
      };
    end
  end

  // Plane buffer port with the fixed latency
  logic [1:0] rd_valid_q;
  logic [MAX_PLANES-1:0] rd_en_q[2];
  pbuf_id_t [MAX_PLANES-1:0] rd_pbuf_q[2];
  word_addr_t rd_addr_q[2];

  always @(posedge clk) begin
    rd_valid_q   <= {rd_valid_q[0], rst_n && pbuf.req_valid};
    rd_en_q[0]   <= pbuf.req_level_en;
    rd_pbuf_q[0] <= pbuf.req_pbuf;
    rd_addr_q[0] <= pbuf.req_addr;
    rd_en_q[1]   <= rd_en_q[0];
    rd_pbuf_q[1] <= rd_pbuf_q[0];
    rd_addr_q[1] <= rd_addr_q[0];
  end

  always_comb begin
    pbuf.rsp_valid = rd_valid_q[1];
    for (int l = 0; l < MAX_PLANES; l++) begin
      logic [PLANE_WORD_W-1:0] word;
      word = planes[rd_pbuf_q[1][l]][rd_addr_q[1]];
      pbuf.rsp_data[l] = rd_en_q[1][l] ? word : '0;
      pbuf.rsp_crc[l] = crc32c(LLR_WORD_W'(word), PLANE_WORD_W / 8) ^
          (bad_word[rd_pbuf_q[1][l]][rd_addr_q[1]] ? 32'h0000_0100 : 32'h0);
    end
  end

  // Expected LLR word of a column under a table
  function automatic logic [LLR_WORD_W-1:0] expected_word(input pass_t pass, input table_t entries,
                                                          input int unsigned column);
    logic [LLR_WORD_W-1:0] word;
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned bin;
      bin = planes[pass.pbuf[0]][column][lane];
      if (pass.sense >= SENSE_SOFT2) bin += 2 * planes[pass.pbuf[1]][column][lane];
      if (pass.sense >= SENSE_SOFT3) bin += 4 * planes[pass.pbuf[2]][column][lane];
      if (pass.sense == SENSE_SOFT4) bin += 8 * planes[pass.pbuf[3]][column][lane];
      // Index a neighbor table by class XOR parity above the bin
      if (pass.nbr && (planes[pass.pbuf[PLANE_NEIGHBOR]][column][lane] !=
                       planes[pass.pbuf[PLANE_PARITY]][column][lane]))
        bin += (pass.sense == SENSE_SOFT4) ? 16 : 8;
      word[LLR_W*lane+:LLR_W] = entries[bin];
    end
    return word;
  endfunction

  // Check a finished pass against every table version of its window
  function automatic void check_pass(input pass_t pass, input logic dp_error,
                                     input int unsigned done_cycle);
    int match_count;
    int limit;
    limit = (pass.bad_column >= 0) ? pass.bad_column : LLR_WORDS;
    if ((pass.bad_column >= 0) != dp_error) begin
      harness.fail($sformatf(
                   "job %0d done with data-path error %0d, expected %0d",
                   pass.job,
                   dp_error,
                   pass.bad_column >= 0
                   ));
    end
    if (pass.bad_column >= 0) begin
      if (written_count > limit)
        harness.fail(
            $sformatf(
            "job %0d wrote %0d words past its bad column %0d", pass.job, written_count, limit));
    end else if (written_count != LLR_WORDS) begin
      harness.fail($sformatf("job %0d wrote %0d words", pass.job, written_count));
    end
    match_count = 0;
    foreach (versions[pass.table_index][v]) begin
      version_t version;
      logic same;
      version = versions[pass.table_index][v];
      if (version.start_cycle > ((written_count > 0) ? first_write : done_cycle) || version.end_cycle < pass.accepted)
        continue;
      same = 1'b1;
      for (int c = 0; c < written_count && same; c++) begin
        if (written[c] !== expected_word(pass, version.entries, c)) same = 1'b0;
      end
      if (same) match_count++;
    end
    if (written_count > 0 && match_count == 0) begin
      harness.fail($sformatf(
                   "job %0d table %0d: LLR words match no single table of the pass window",
                   pass.job,
                   pass.table_index
                   ));
    end
  endfunction

  // Collect LLR writes and completions at the falling edge
  task automatic monitor();
    forever begin
      @(negedge clk);
      if (rst_n) begin
        // A pass can end in the cycle the next one writes its first word
        if (map_if.done_valid) begin
          pass_t pass;
          pass = passes.pop_front();
          if (!pass_open) written_count = 0;
          if (map_if.done_job !== pass.job || map_if.done_core !== pass.core || map_if.done_bank !== pass.bank) begin
            harness.fail($sformatf("done for job %0d, expected %0d", map_if.done_job, pass.job));
          end
          check_pass(pass, map_if.done_dp_error, cycle);
          if (map_if.done_dp_error) dp_passes++;
          else if (pass.sense == SENSE_SOFT4) wide_passes++;
          if (!map_if.done_dp_error && pass.nbr) nbr_passes++;
          passes_done++;
          pass_open = 1'b0;
        end
        if (llr_wr.valid) begin
          if (!pass_open) begin
            if (passes.size() == 0) begin
              harness.fail("LLR write with no pass");
            end else begin
              open_pass = passes[0];
              pass_open = 1'b1;
              written_count = 0;
              first_write = cycle;
            end
          end
          if (llr_wr.core !== open_pass.core || llr_wr.bank !== open_pass.bank)
            harness.fail("LLR write to the wrong bank");
          if (int'(llr_wr.addr) != written_count)
            harness.fail($sformatf("LLR word %0d out of order", llr_wr.addr));
          if (llr_wr.crc !== crc32c(llr_wr.data, LLR_WORD_W / 8))
            harness.fail("LLR word CRC differs");
          if (written_count < LLR_WORDS) written[written_count] = llr_wr.data;
          written_count++;
          if (cycle - last_write_cycle > longest_gap && written_count > 1)
            longest_gap = cycle - last_write_cycle;
          last_write_cycle = cycle;
        end
        seen_mapper_errors += events.dp_error[DP_SRC_MAPPER];
        seen_table_errors += events.dp_error[DP_SRC_TABLES];
      end
    end
  endtask

  // Send one mapping command
  task automatic send_pass(input cell_type_e cell_type, input int unsigned die,
                           input int unsigned page, input int unsigned sense, input int bad_column,
                           input logic nbr = 1'b0);
    pass_t pass;
    int unsigned plane_list[$];
    pass.job   = job_id_t'($urandom());
    pass.sense = sense_count_e'(sense);
    pass.nbr   = nbr;
    for (int l = 0; l < MAX_PLANES; l++) pass.pbuf[l] = pbuf_id_t'($urandom_range(NumBufs - 1));
    pass.table_index = nbr ? nbr_key(cell_type, die, page, sense == 4) :
        table_of(cell_type, die, page, sense);
    for (int l = 0; l < sense; l++) plane_list.push_back(l);
    if (nbr) begin
      plane_list.push_back(PLANE_NEIGHBOR);
      plane_list.push_back(PLANE_PARITY);
    end
    pass.core            = core_id_t'($urandom());
    pass.bank            = bank_id_t'($urandom());
    pass.bad_column      = bad_column;
    map_if.cmd_valid     = 1'b1;
    map_if.cmd_job       = pass.job;
    map_if.cmd_sense     = pass.sense;
    map_if.cmd_nbr       = nbr;
    map_if.cmd_pbuf      = pass.pbuf;
    map_if.cmd_die       = DIE_W'(die);
    map_if.cmd_page_type = page_type_e'(page);
    map_if.cmd_cell      = cell_type;
    map_if.cmd_core      = pass.core;
    map_if.cmd_bank      = pass.bank;
    #4;
    while (!map_if.cmd_ready) begin
      step();
      #4;
    end
    pass.accepted = cycle;
    if (bad_column >= 0) begin
      int unsigned level;
      level = plane_list[$urandom_range(plane_list.size()-1)];
      bad_word[pass.pbuf[level]][bad_column] = 1'b1;
    end

    // The pass ends at its first bad plane word, or at once on a bad table
    pass.bad_column = -1;
    if (active_bad[pass.table_index]) begin
      pass.bad_column = 0;
      exp_table_errors++;
    end else begin
      for (int c = LLR_WORDS - 1; c >= 0; c--) begin
        foreach (plane_list[i]) if (bad_word[pass.pbuf[plane_list[i]]][c]) pass.bad_column = c;
      end
      if (pass.bad_column >= 0) exp_mapper_errors++;
    end
    passes.push_back(pass);
    step();
    map_if.cmd_valid = 1'b0;
  endtask

  task automatic wait_idle();
    while (passes.size() != 0) step();
    repeat (4) step();
  endtask

  // Register access, one at a time, that updates the shadow model on a write
  task automatic tbl_access(input logic write, input int unsigned k, input int unsigned word,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            output logic error);
    tbl.req_valid = 1'b1;
    tbl.req_write = write;
    tbl.req_wide  = key_wide(k);
    tbl.req_nbr   = key_nbr(k);
    tbl.req_cell  = key_cell(k);
    tbl.req_table = 8'(key_index(k));
    tbl.req_word  = 3'(word);
    tbl.req_wdata = wdata;
    #4;
    while (!tbl.req_ready) begin
      step();
      #4;
    end
    step();
    tbl.req_valid = 1'b0;
    if (write) begin
      for (int e = 0; e < 4; e++) shadow[k][4*word+e] = clamp(llr_t'(wdata[8*e+:5]));
    end
    while (!tbl.rsp_valid) step();
    rdata = tbl.rsp_rdata;
    error = tbl.rsp_error;
  endtask

  task automatic present_raw_commit(input cell_type_e cell_type, input logic wide,
                                    input int unsigned index, input logic nbr = 1'b0);
    tbl.commit_valid = 1'b1;
    tbl.commit_wide  = wide;
    tbl.commit_nbr   = nbr;
    tbl.commit_cell  = cell_type;
    tbl.commit_table = 8'(index);
  endtask

  task automatic present_commit(input int unsigned k);
    present_raw_commit(key_cell(k), key_wide(k), key_index(k), key_nbr(k));
  endtask

  // Send a commit once the table store has room for it
  task automatic commit(input int unsigned k);
    while (!tbl.commit_room) step();
    present_commit(k);
    step();
    tbl.commit_valid = 1'b0;
    activate(k, shadow[k]);
  endtask

  function automatic logic [31:0] random_word();
    logic [31:0] value;
    value = $urandom();
    // Put -16 in now and then to check the clamp
    if ($urandom_range(3) == 0) value[4:0] = 5'b10000;
    return value;
  endfunction

  task automatic write_table(input int unsigned k);
    logic [31:0] rdata;
    logic error;
    for (int w = 0; w < key_entries(k) / 4; w++) begin
      tbl_access(1'b1, k, w, random_word(), rdata, error);
      if (error) harness.fail($sformatf("table %0d word %0d write answered with an error", k, w));
    end
  endtask

  // Write a table that differs from the one in force, so that its commit shows
  task automatic write_new_table(input int unsigned k);
    logic [31:0] rdata;
    logic error;
    write_table(k);
    while (shadow[k] == versions[k][$].entries) begin
      tbl_access(1'b1, k, 0, random_word(), rdata, error);
      if (error) harness.fail($sformatf("table %0d word 0 write answered with an error", k));
    end
  endtask

  // Send LLR_COMMIT writes back to back with the register block's timing:
  // setup phase, wait states while there is no room, PREADY, and the commit
  // in the next cycle, which is also the next setup phase. Return with the
  // last commit presented.
  task automatic bus_commits(input int unsigned keys[$], output int unsigned waits);
    waits = 0;
    foreach (keys[i]) begin
      while (!tbl.commit_room) begin
        step();
        tbl.commit_valid = 1'b0;
        waits++;
      end
      step();
      tbl.commit_valid = 1'b0;
      step();
      present_commit(keys[i]);
      activate(keys[i], shadow[keys[i]]);
    end
  endtask

  // Compare an active table RAM word with the model
  task automatic check_active(input int unsigned k);
    logic [WideWordW-1:0] word;
    table_t entries;
    table_t want;
    entries = '0;
    if (key_nbr(k) && key_wide(k)) begin
      logic [NbrWideWordW-1:0] nbr_word;
      nbr_word = dut.u_tables.u_active_nbr_wide.g_flop.mem[key_word(k)];
      entries  = nbr_word[NbrWideWordW-33:0];
    end else if (key_nbr(k)) begin
      word = dut.u_tables.u_active_nbr_short.g_flop.mem[key_word(k)];
      entries[NBR_SHORT_ENTRIES-1:0] = word[NbrShortWordW-33:0];
    end else if (key_wide(k)) begin
      word = dut.u_tables.u_active_wide.g_flop.mem[key_word(k)];
      entries = word[WideWordW-33:0];
    end else begin
      word = WideWordW'(dut.u_tables.u_active_short.g_flop.mem[key_word(k)]);
      entries[SHORT_TABLE_ENTRIES-1:0] = word[ShortWordW-33:0];
    end
    want = versions[k][$].entries;
    if (entries !== want) begin
      harness.fail($sformatf("table %0d active %h, expected %h", k, entries, want));
    end
  endtask

  task automatic check_shadow(input int unsigned k);
    for (int w = 0; w < key_entries(k) / 4; w++) begin
      logic [31:0] rdata;
      logic [31:0] want;
      logic error;
      tbl_access(1'b0, k, w, '0, rdata, error);
      want = '0;
      for (int e = 0; e < 4; e++) want[8*e+:5] = shadow[k][4*w+e];
      if (rdata !== want || error !== 1'b0) begin
        harness.fail($sformatf(
                     "table %0d word %0d reads %h error %b, expected %h", k, w, rdata, error, want
                     ));
      end
    end
  endtask

  // Keep the entries that the table's size holds, with -16 stored as -15
  function automatic table_t stored(input int unsigned k, input table_t entries);
    table_t kept;
    kept = '0;
    for (int e = 0; e < key_entries(k); e++) kept[e] = clamp(entries[e]);
    return kept;
  endfunction

  task automatic present_refit(input int unsigned k, input table_t entries);
    refit.valid     = 1'b1;
    refit.die       = DIE_W'(key_die(k));
    refit.page_type = page_type_e'(key_page(k));
    refit.cell_type = key_cell(k);
    refit.sense     = sense_count_e'(key_sense(k));
    refit.nbr       = key_nbr(k);
    refit.entries   = entries;
    refit.keep      = '0;
  endtask

  task automatic send_refit(input int unsigned k, input table_t entries);
    present_refit(k, entries);
    #4;
    while (!refit.ready) begin
      step();
      #4;
    end
    activate(k, stored(k, entries));
    step();
    refit.valid = 1'b0;
  endtask

  // Every entry random, with -16 now and then
  function automatic table_t random_table();
    table_t entries;
    for (int e = 0; e < NBR_TABLE_ENTRIES; e++) entries[e] = llr_t'($urandom());
    return entries;
  endfunction

  task automatic send_key_pass(input int unsigned k, input int bad_column);
    send_pass(key_cell(k), key_die(k), key_page(k), key_sense(k), bad_column, key_nbr(k));
  endtask

  // Keys of tables other than k, each once
  function automatic void other_keys(input int unsigned k, input int unsigned count,
                                     output int unsigned keys[$]);
    keys.delete();
    while (keys.size() < count) begin
      int unsigned candidate;
      candidate = random_key();
      if (candidate != k && !(candidate inside {keys})) keys.push_back(candidate);
    end
  endfunction

  // Refit entries that differ from the shadow and from the table in force
  function automatic table_t distinct_refit(input int unsigned k);
    table_t entries;
    entries = stored(k, random_table());
    while (entries == shadow[k] || entries == versions[k][$].entries) begin
      entries = stored(k, random_table());
    end
    return entries;
  endfunction

  // A refit of table k waits behind queued commits of other tables, or beside
  // a mapping pass of k, while firmware commits k. Order 0 offers the refit
  // first and commits k while the refit waits, order 1 queues the commit of k
  // first and offers the refit behind it, and order 2 offers both in one
  // cycle. The last to land must be in force, the refit first on a tie.
  task automatic held_refit_round(input int unsigned order, input logic queued,
                                  input logic with_pass, output logic held);
    int unsigned k;
    int unsigned others[$];
    int unsigned waits;
    int unsigned offered;
    int unsigned taken_at;
    int unsigned commit_at;
    int unsigned delay;
    logic taken;
    logic committed;
    table_t previous;
    table_t entries;
    k = ($urandom_range(1) == 0) ? random_wide_key() : random_key();
    other_keys(k, queued ? 6 : 0, others);
    foreach (others[i]) write_new_table(others[i]);
    write_new_table(k);
    previous = versions[k][$].entries;
    entries = distinct_refit(k);
    held = 1'b0;
    taken = 1'b0;
    committed = 1'b0;
    commit_at = 0;

    // Start a pass of k and let it write its first word under the old table
    if (with_pass) begin
      send_key_pass(k, -1);
      while (!pass_open) step();
    end

    // Queue commits of other tables, and of k last in order 1
    if (order == 1) others.push_back(k);
    if (others.size() != 0) begin
      bus_commits(others, waits);
      step();
      tbl.commit_valid = 1'b0;
    end else if (order == 1) begin
      commit(k);
    end
    if (order == 1) committed = 1'b1;

    // Offer the refit, with the commit of k beside it in order 2
    if (order == 2) begin
      while (!tbl.commit_room) step();
      present_commit(k);
      committed = 1'b1;
      commit_at = cycle;
    end
    present_refit(k, entries);
    offered = cycle;
    #4;
    held  = !refit.ready;

    // Hold the refit until it is taken, committing k while it waits in order 0
    delay = $urandom_range(1, 6);
    while (!taken) begin
      if (order == 0 && !committed && tbl.commit_room && cycle >= offered + delay) begin
        present_commit(k);
        committed = 1'b1;
        commit_at = cycle;
        #4;
      end
      taken = refit.ready;
      if (taken) taken_at = cycle;
      step();
      tbl.commit_valid = 1'b0;
      #4;
      if (cycle - offered > 200) begin
        harness.fail($sformatf("refit of table %0d not taken in 200 cycles", k));
        break;
      end
    end
    refit.valid = 1'b0;
    if (!committed) begin
      // The refit went in before the commit could land
      held = 1'b0;
      commit_at = cycle;
      commit(k);
    end
    $display("[%0d] order %0d table %0d%s%s: refit offered at %0d, taken at %0d, commit at %0d",
             cycle, order, k, queued ? " behind queued commits" : "",
             with_pass ? " during a pass" : "", offered, taken_at, commit_at);

    // Model: in order 1 the refit is last, else the commit is
    if (order == 1) begin
      activate(k, entries);
    end else begin
      activate(k, entries);
      activate(k, shadow[k]);
      versions[k][$-1].end_cycle = versions[k][$-1].start_cycle;
    end

    // Let the queue drain, then check the tables and map k again
    wait_idle();
    repeat (40) step();
    check_active(k);
    foreach (others[i]) if (others[i] != k) check_active(others[i]);
    check_shadow(k);
    send_key_pass(k, -1);
    wait_idle();
    if (versions[k][$].entries == previous) harness.fail("round left the table as it was");
  endtask

  // Every order, with and without queued commits and a running pass
  task automatic held_refits();
    int unsigned held_count[3];
    int unsigned queued_rounds[3];
    $display("[%0d] refit held while firmware commits the same table", cycle);
    foreach (held_count[o]) begin
      held_count[o] = 0;
      queued_rounds[o] = 0;
    end
    for (int n = 0; n < 36; n++) begin
      int unsigned order;
      logic queued;
      logic with_pass;
      logic held;
      order = n % 3;
      queued = ((n / 3) % 4 != 3);
      with_pass = ((n / 3) % 2 == 1) || !queued;
      held_refit_round(order, queued, with_pass, held);
      if (queued) begin
        queued_rounds[order]++;
        if (held) held_count[order]++;
      end
    end
    foreach (held_count[o]) begin
      $display("[%0d] order %0d: refit held in %0d of %0d rounds behind queued commits", cycle, o,
               held_count[o], queued_rounds[o]);
      if (held_count[o] == 0) harness.fail($sformatf("order %0d never held the refit", o));
    end
  endtask

  // TLC and QLC tables of one die, page type and sense count, given distinct
  // entries, committed and refitted in turn: each pass must map with the
  // table of its own cell type
  task automatic qlc_tables();
    $display("[%0d] QLC tables beside the TLC tables of the same die", cycle);
    for (int n = 0; n < 32; n++) begin
      int unsigned die;
      int unsigned page;
      int unsigned sense;
      int unsigned k_tlc;
      int unsigned k_qlc;
      int unsigned k_refit;
      int unsigned k_other;
      logic [31:0] rdata;
      logic error;
      table_t entries;
      die   = $urandom_range(NumDies - 1);
      page  = $urandom_range(2);
      sense = n % 4 + 1;
      k_tlc = table_of(CELL_TLC, die, page, sense);
      k_qlc = table_of(CELL_QLC, die, page, sense);

      // Write both shadow tables with entries that tell them apart
      write_new_table(k_tlc);
      write_new_table(k_qlc);
      while (stored(
          k_qlc, shadow[k_qlc]
      ) == stored(
          k_tlc, shadow[k_tlc]
      )) begin
        tbl_access(1'b1, k_qlc, 0, random_word(), rdata, error);
      end
      check_shadow(k_tlc);
      check_shadow(k_qlc);

      // Commit both, in either order, and map with each cell type
      if (n % 2 == 0) begin
        commit(k_tlc);
        commit(k_qlc);
      end else begin
        commit(k_qlc);
        commit(k_tlc);
      end
      wait_idle();
      repeat (12) step();
      check_active(k_tlc);
      check_active(k_qlc);
      send_key_pass(k_tlc, -1);
      send_key_pass(k_qlc, -1);
      wait_idle();

      // Refit one of the two, which leaves the other as it was
      k_refit = (n % 4 < 2) ? k_qlc : k_tlc;
      k_other = (k_refit == k_qlc) ? k_tlc : k_qlc;
      entries = distinct_refit(k_refit);
      while (entries == versions[k_other][$].entries) entries = distinct_refit(k_refit);
      send_refit(k_refit, entries);
      repeat (4) step();
      check_active(k_tlc);
      check_active(k_qlc);
      send_key_pass(k_other, -1);
      send_key_pass(k_refit, -1);
      wait_idle();
    end

    // The top page, which only QLC dies have, with commits landing during its passes
    $display("[%0d] QLC top page tables", cycle);
    for (int n = 0; n < 16; n++) begin
      int unsigned k;
      int unsigned delay;
      k = table_of(CELL_QLC, $urandom_range(NumDies - 1), 3, n % 4 + 1);
      write_new_table(k);
      delay = $urandom_range(0, 320);
      fork
        begin
          repeat (delay) step();
          commit(k);
        end
        begin
          send_key_pass(k, -1);
          send_key_pass(k, -1);
        end
      join
      wait_idle();
      check_active(k);
      send_refit(k, distinct_refit(k));
      repeat (4) step();
      send_key_pass(k, -1);
      wait_idle();
      check_active(k);
    end
  endtask

  // LLR_COMMIT of the first and the last table of each set, bit 9 choosing
  // the cell type: each lands on its own table and leaves the other set's
  // tables of the same index as they were
  task automatic commit_ranges();
    int unsigned counts[4] = '{Tables, WideTables, QlcTables, QlcWideTables};
    int unsigned firsts[4] = '{0, Tables, TlcKeys, QlcWideKey};
    $display("[%0d] LLR_COMMIT at the ends of the four sets", cycle);
    for (int set = 0; set < 4; set++) begin
      cell_type_e cell_type;
      logic wide;
      int unsigned ends[2];
      cell_type = cell_type_e'(set / 2);
      wide = (set % 2 == 1);
      ends[0] = firsts[set];
      ends[1] = firsts[set] + counts[set] - 1;
      foreach (ends[i]) begin
        int unsigned k;
        k = ends[i];
        if (key_cell(
                k
            ) != cell_type || key_wide(
                k
            ) != wide || key_index(
                k
            ) != ((i == 0) ? 0 : counts[set] - 1)) begin
          harness.fail($sformatf("table model puts key %0d outside set %0d", k, set));
        end
      end

      // Give every table of this size new shadow entries, then commit the two ends
      for (int k = 0; k < Keys; k++) begin
        if (key_wide(k) == wide && versions[k][$].entries == shadow[k]) write_new_table(k);
      end
      foreach (ends[i]) commit(ends[i]);
      wait_idle();
      repeat (12) step();
      $display("[%0d] set %0d (cell type %0d, wide %0d): indexes 0 and %0d committed", cycle, set,
               cell_type, wide, counts[set] - 1);
      for (int k = 0; k < Keys; k++) if (key_wide(k) == wide) check_active(k);
      foreach (ends[i]) send_key_pass(ends[i], -1);
      wait_idle();
    end
  endtask

  // Send a neighbor refit with a keep mask and check its answer. Kept entries
  // take the table in force, the others the refit's entries.
  task automatic send_nbr_refit(input int unsigned k, input table_t entries,
                                input logic [NBR_TABLE_ENTRIES-1:0] keep,
                                input logic expect_refused);
    table_t merged;
    int unsigned offered;
    logic kept_any;
    kept_any = 1'b0;
    for (int e = 0; e < key_entries(k); e++) if (keep[e]) kept_any = 1'b1;
    merged = stored(k, entries);
    for (int e = 0; e < key_entries(k); e++) if (keep[e]) merged[e] = versions[k][$].entries[e];
    present_refit(k, entries);
    refit.keep = keep;
    offered = cycle;
    #4;
    while (!refit.ready && cycle - offered < 64) begin
      step();
      #4;
    end
    if (!refit.ready) harness.fail($sformatf("neighbor refit of table %0d not answered", k));
    if (refit.refused !== expect_refused) begin
      harness.fail($sformatf(
                   "neighbor refit of table %0d keeping %0d: refused %b, expected %b",
                   k,
                   kept_any,
                   refit.refused,
                   expect_refused
                   ));
    end
    if (!expect_refused) activate(k, merged);
    step();
    refit.valid = 1'b0;
    refit.nbr   = 1'b0;
    refit.keep  = '0;
  endtask

  function automatic logic [NBR_TABLE_ENTRIES-1:0] random_keep(input int unsigned n);
    case (n % 4)
      0: return '0;
      1: return '1;
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  // Neighbor tables: register access and commit, passes that index by class
  // XOR parity, refits that keep entries, and the CRC rules
  task automatic neighbor_tables();
    int unsigned ends[4];
    $display("[%0d] neighbor tables: write, read back and commit", cycle);
    for (int n = 0; n < 48; n++) begin
      int unsigned k;
      k = (n < 4) ? ((n % 2 == 0) ? Keys : NbrWideKey) + (n / 2) * (NbrTables - 1) :
          random_nbr_key();
      write_new_table(k);
      check_shadow(k);
      commit(k);
      wait_idle();
      repeat (8) step();
      check_active(k);
    end

    // LLR_COMMIT of the ends of both sets leaves the plain tables of the same index alone
    ends = '{Keys, Keys + NbrTables - 1, NbrWideKey, NbrWideKey + NbrTables - 1};
    foreach (ends[i]) begin
      write_new_table(ends[i]);
      commit(ends[i]);
    end
    wait_idle();
    repeat (12) step();
    foreach (ends[i]) check_active(ends[i]);
    for (int k = 0; k < Keys; k++)
      if (key_index(k) < 2 || key_index(k) + 1 == NbrTables) check_active(k);

    // Passes of both sense counts on every page kind, back to back
    $display("[%0d] neighbor passes back to back", cycle);
    begin
      int unsigned start;
      int unsigned count;
      start = cycle;
      count = 0;
      for (int kind = 0; kind < 7; kind++) begin
        for (int wide = 0; wide < 2; wide++) begin
          send_pass((kind >= 3) ? CELL_QLC : CELL_TLC, $urandom_range(NumDies - 1),
                    (kind >= 3) ? kind - 3 : kind, wide ? 4 : 3, -1, 1'b1);
          count++;
        end
      end
      wait_idle();
      $display("[%0d] %0d neighbor passes in %0d cycles", cycle, count, cycle - start);
      if (cycle - start > count * LLR_WORDS + 40)
        harness.fail("back-to-back neighbor passes left idle cycles");
    end

    // Neighbor and plain passes mixed, with commits landing around them
    $display("[%0d] neighbor commits around passes", cycle);
    for (int n = 0; n < 24; n++) begin
      int unsigned k;
      int unsigned delay;
      k = random_nbr_key();
      write_new_table(k);
      delay = $urandom_range(0, 320);
      fork
        begin
          repeat (delay) step();
          commit(k);
        end
        begin
          send_key_pass(k, -1);
          send_key_pass(random_key(), -1);
          send_key_pass(k, -1);
        end
      join
      if ($urandom_range(1) == 0) wait_idle();
    end
    wait_idle();

    // Plane words that fail their CRC, the neighbor and parity planes included
    $display("[%0d] neighbor pass plane word errors", cycle);
    for (int n = 0; n < 12; n++) begin
      send_key_pass(random_nbr_key(), $urandom_range(LLR_WORDS - 1));
      send_key_pass(random_nbr_key(), -1);
      wait_idle();
      for (int b = 0; b < NumBufs; b++) for (int w = 0; w < PLANE_WORDS; w++) bad_word[b][w] = 1'b0;
    end

    // Refits with keep masks: none, all, and random
    $display("[%0d] neighbor refits with kept entries", cycle);
    for (int n = 0; n < 24; n++) begin
      int unsigned k;
      k = random_nbr_key();
      if (n % 3 == 0) begin
        write_new_table(k);
        commit(k);
      end
      send_nbr_refit(k, random_table(), random_keep(n), 1'b0);
      repeat (4) step();
      check_active(k);
      send_key_pass(k, -1);
      wait_idle();
    end

    // A refit that keeps an entry of an active table failing its CRC writes
    // nothing and counts an error; one that keeps nothing repairs the table
    $display("[%0d] neighbor refits over a bad active table", cycle);
    for (int n = 0; n < 6; n++) begin
      int unsigned k;
      int unsigned errors_before;
      logic [NBR_TABLE_ENTRIES-1:0] keep;
      k = random_nbr_key();
      flip_word(1'b1, k, random_bit(k));
      active_bad[k] = 1'b1;
      keep = '0;
      keep[$urandom_range(key_entries(k)-1)] = 1'b1;
      if (n % 2 == 1) keep = '1;
      errors_before = seen_table_errors;
      exp_table_errors++;
      send_nbr_refit(k, random_table(), keep, 1'b1);
      repeat (8) step();
      if (seen_table_errors != errors_before + 1)
        harness.fail(
            $sformatf(
            "table %0d: refused refit counted %0d errors", k, seen_table_errors - errors_before));
      send_key_pass(k, -1);
      wait_idle();

      // Bits past the table's size keep nothing
      keep = '0;
      if (!key_wide(k)) keep[NBR_TABLE_ENTRIES-1:NBR_SHORT_ENTRIES] = '1;
      send_nbr_refit(k, random_table(), keep, 1'b0);
      repeat (4) step();
      check_active(k);
      send_key_pass(k, -1);
      wait_idle();
    end

    // Shadow words that fail their CRC: a read answers with an error, a
    // commit installs nothing, and a write repairs over zeros
    $display("[%0d] neighbor shadow table word errors", cycle);
    for (int n = 0; n < 4; n++) begin
      int unsigned k;
      int unsigned word;
      logic [31:0] rdata;
      logic error;
      k = random_nbr_key();
      word = $urandom_range(key_entries(k) / 4 - 1);
      write_new_table(k);
      flip_word(1'b0, k, random_bit(k));
      exp_table_errors++;
      tbl_access(1'b0, k, word, '0, rdata, error);
      if (error !== 1'b1 || rdata !== '0)
        harness.fail($sformatf("table %0d read of a bad word: error %b data %h", k, error, rdata));
      exp_table_errors++;
      present_commit(k);
      step();
      tbl.commit_valid = 1'b0;
      repeat (8) step();
      send_key_pass(k, -1);
      wait_idle();
      exp_table_errors++;
      for (int e = 0; e < NBR_TABLE_ENTRIES; e++) shadow[k][e] = '0;
      tbl_access(1'b1, k, word, random_word(), rdata, error);
      check_shadow(k);
      commit(k);
      send_key_pass(k, -1);
      wait_idle();
    end

    // A refit and a commit of one neighbor table in one cycle: the commit lands last
    $display("[%0d] neighbor refit and commit in one cycle", cycle);
    for (int n = 0; n < 6; n++) begin
      int unsigned k;
      table_t entries;
      table_t merged;
      logic [NBR_TABLE_ENTRIES-1:0] keep;
      k = random_nbr_key();
      write_new_table(k);
      keep = random_keep(n + 2);
      entries = random_table();
      merged = stored(k, entries);
      for (int e = 0; e < key_entries(k); e++) if (keep[e]) merged[e] = versions[k][$].entries[e];
      present_refit(k, entries);
      refit.keep = keep;
      present_commit(k);
      step();
      tbl.commit_valid = 1'b0;
      #4;
      while (!refit.ready) begin
        step();
        #4;
      end
      if (refit.refused) harness.fail("neighbor refit beside a commit refused");
      activate(k, merged);
      step();
      refit.valid = 1'b0;
      refit.nbr   = 1'b0;
      activate(k, shadow[k]);
      versions[k][$-1].end_cycle = versions[k][$-1].start_cycle;
      wait_idle();
      repeat (8) step();
      check_active(k);
      send_key_pass(k, -1);
      wait_idle();
    end
    if (nbr_passes == 0) harness.fail("no neighbor pass finished");
  endtask

  // Counts that every run checks at its end
  task automatic end_checks();
    if (seen_mapper_errors != exp_mapper_errors) begin
      harness.fail(
          $sformatf(
          "%0d mapper data-path errors counted, expected %0d", seen_mapper_errors, exp_mapper_errors
          ));
    end
    if (seen_table_errors != exp_table_errors)
      harness.fail($sformatf(
                   "%0d table errors counted, expected %0d", seen_table_errors, exp_table_errors));
    if (wide_passes == 0) harness.fail("no pass of sense count 4 finished");
    $display("[%0d] %0d passes, %0d with data-path errors, %0d wide passes, %0d neighbor passes",
             cycle, passes_done, dp_passes, wide_passes, nbr_passes);
    harness.finish("mismatches");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    $display("tb_llr_mapper: seed %0d, test %s", seed, test_name);
    pass_open = 1'b0;
    passes_done = 0;
    dp_passes = 0;
    wide_passes = 0;
    nbr_passes = 0;
    seen_mapper_errors = 0;
    seen_table_errors = 0;
    exp_mapper_errors = 0;
    exp_table_errors = 0;
    last_write_cycle = 0;
    longest_gap = 0;
    for (int b = 0; b < NumBufs; b++) begin
      for (int w = 0; w < PLANE_WORDS; w++) begin
        for (int k = 0; k < PLANE_WORD_W; k += 32) planes[b][w][k+:32] = $urandom();
        bad_word[b][w] = 1'b0;
      end
    end
    for (int k = 0; k < AllKeys; k++) begin
      shadow[k] = key_nbr(k) ? nbr_default_table(key_wide(k)) : default_table(key_sense(k));
      active_bad[k] = 1'b0;
      versions[k].push_back('{shadow[k], 0, 32'hFFFF_FFFF});
    end
    map_if.cmd_valid = 1'b0;
    map_if.cmd_nbr = 1'b0;
    tbl.req_valid = 1'b0;
    tbl.req_nbr = 1'b0;
    tbl.commit_valid = 1'b0;
    tbl.commit_nbr = 1'b0;
    refit.valid = 1'b0;
    refit.nbr = 1'b0;
    refit.keep = '0;
    rst_n = 1'b0;
    fork
      monitor();
    join_none
    repeat (5) step();
    rst_n = 1'b1;

    // The reset walk holds register accesses and passes for NUM_DIES x 28 + 1
    // clock edges after reset is released
    begin
      int unsigned start;
      start = cycle;
      while (!tbl.req_ready && cycle - start <= 2 * WalkCycles) begin
        if (map_if.cmd_ready) harness.fail("mapping command taken during the reset walk");
        step();
      end
      if (!map_if.cmd_ready) harness.fail("mapping commands still held after the reset walk");
      $display("[%0d] tables ready %0d cycles after reset, %0d tables, expected %0d cycles", cycle,
               cycle - start, AllKeys, WalkCycles);
      if (cycle - start != WalkCycles)
        harness.fail($sformatf("reset walk took %0d cycles", cycle - start));
    end

    // Defaults after reset, every table, a QLC one as the TLC one of its
    // sense count, and every neighbor table as the specification gives it
    $display("[%0d] default tables", cycle);
    for (int k = 0; k < AllKeys; k++) begin
      check_shadow(k);
      check_active(k);
    end
    for (int p = 0; p < 8; p++) begin
      cell_type_e  cell_type;
      int unsigned page;
      cell_type = cell_type_e'(p / 4);
      page = $urandom_range((cell_type == CELL_QLC) ? 3 : 2);
      send_pass(cell_type, $urandom_range(NumDies - 1), page, p % 4 + 1, -1);
    end
    wait_idle();

    // QLC tables alone
    if (test_name == "qlc") begin
      qlc_tables();
      commit_ranges();
      end_checks();
    end

    // Held refits alone
    if (test_name == "held_refit") begin
      held_refits();
      end_checks();
    end

    // Neighbor tables alone
    if (test_name == "nbr") begin
      neighbor_tables();
      end_checks();
    end

    neighbor_tables();

    qlc_tables();
    commit_ranges();

    // Firmware writes, read-back and commit of every table
    $display("[%0d] write, read and commit every table", cycle);
    for (int k = 0; k < Keys; k++) begin
      write_table(k);
      check_shadow(k);
      commit(k);
    end

    // A pass on every table, back to back
    $display("[%0d] back-to-back passes on every table", cycle);
    begin
      int unsigned start;
      start = cycle;
      for (int k = 0; k < Keys; k++) send_key_pass(k, -1);
      wait_idle();
      $display("[%0d] %0d passes in %0d cycles, longest gap between writes %0d", cycle, Keys,
               cycle - start, longest_gap);
      if (cycle - start > Keys * LLR_WORDS + 40)
        harness.fail("back-to-back passes left idle cycles");
    end

    // Commits landing before, during and after passes of one table, short or wide
    $display("[%0d] commits around passes", cycle);
    for (int n = 0; n < 40; n++) begin
      int unsigned k;
      int unsigned delay;
      k = (n % 2 == 0) ? $urandom_range(3) : random_wide_key();
      write_table(k);
      delay = $urandom_range(0, 320);
      fork
        begin
          repeat (delay) step();
          commit(k);
        end
        begin
          send_key_pass(k, -1);
          send_key_pass(k, -1);
        end
      join
      if ($urandom_range(1) == 0) wait_idle();
    end
    wait_idle();

    // Refits of both sizes, and a refit meeting a firmware commit of the same table
    $display("[%0d] refits", cycle);
    for (int n = 0; n < 16; n++) begin
      int unsigned k;
      k = (n % 4 < 2) ? random_wide_key() : random_key();
      if (n % 2 == 0) begin
        send_refit(k, random_table());
      end else begin
        table_t entries;
        write_table(k);
        entries = random_table();
        present_refit(k, entries);
        present_commit(k);
        #4;
        if (!refit.ready) harness.fail("refit not taken beside a commit");
        activate(k, stored(k, entries));
        step();
        refit.valid = 1'b0;
        tbl.commit_valid = 1'b0;
        activate(k, shadow[k]);
        versions[k][$-1].end_cycle = versions[k][$-1].start_cycle;
      end
      repeat (4) step();
      send_key_pass(k, -1);
    end
    wait_idle();

    // A refit and a firmware commit in one cycle: of one table, where the
    // commit lands last and the shadow table ends up active, and of two tables
    // of one die or of two dies, where each takes effect. Every third round
    // keeps the table engine busy with a register read in that cycle.
    $display("[%0d] refit and commit in one cycle", cycle);
    for (int n = 0; n < 30; n++) begin
      int unsigned k_refit;
      int unsigned k_commit;
      logic busy;
      logic taken;
      table_t entries;
      k_refit = (n % 2 == 0) ? random_wide_key() : random_key();
      case (n % 3)
        0: k_commit = k_refit;
        1: k_commit = random_key();
        default: k_commit = random_wide_key();
      endcase
      busy = ((n / 3) % 3 == 2);
      write_table(k_commit);
      entries = stored(k_refit, random_table());

      // Make the refit differ from the shadow, so that the order shows
      if (entries == shadow[k_commit]) entries[0] = (entries[0] == 5'sd3) ? 5'sd4 : 5'sd3;
      if (busy) begin
        fork
          tbl_access(1'b0, random_key(), 0, '0, side_rdata, side_error);
        join_none
        #4;
        while (!(tbl.req_valid && tbl.req_ready)) begin
          step();
          #4;
        end

        // The engine takes the read in the next cycle and runs it in the one after
        step();
        step();
      end
      present_refit(k_refit, entries);
      present_commit(k_commit);
      #4;
      if (!busy && !refit.ready)
        harness.fail($sformatf("refit of table %0d not taken beside a commit", k_refit));
      if (busy && refit.ready) harness.fail("refit taken while a register access ran");
      taken = refit.ready;
      step();
      tbl.commit_valid = 1'b0;

      // Hold the refit until the engine takes it
      if (!taken) begin
        #4;
        while (!refit.ready) begin
          step();
          #4;
        end
        step();
      end
      refit.valid = 1'b0;
      activate(k_refit, entries);
      activate(k_commit, shadow[k_commit]);

      // The refit of a committed table is never in force on its own
      if (k_commit == k_refit)
        versions[k_refit][$-1].end_cycle = versions[k_refit][$-1].start_cycle;
      wait_idle();
      check_shadow(k_commit);
      check_shadow(k_refit);
      repeat (4) step();
      send_key_pass(k_commit, -1);
      if (k_commit != k_refit) send_key_pass(k_refit, -1);
      wait_idle();
    end

    // Plane words that fail their CRC, on every sense count
    $display("[%0d] plane word errors", cycle);
    for (int n = 0; n < 8; n++) begin
      int unsigned k;
      k = (n % 2 == 0) ? random_wide_key() : random_key();
      send_key_pass(k, $urandom_range(LLR_WORDS - 1));
      send_key_pass(k, -1);
      wait_idle();
      for (int b = 0; b < NumBufs; b++) for (int w = 0; w < PLANE_WORDS; w++) bad_word[b][w] = 1'b0;
    end

    // A flipped bit in an active table word fails the pass
    $display("[%0d] active table word errors", cycle);
    for (int n = 0; n < 4; n++) begin
      int unsigned k;
      k = (n % 2 == 0) ? random_wide_key() : random_key();
      flip_word(1'b1, k, random_bit(k));
      active_bad[k] = 1'b1;
      send_key_pass(k, -1);
      wait_idle();
      commit(k);
      send_key_pass(k, -1);
      wait_idle();
    end

    // A flipped bit in a shadow table word: a register read answers with an
    // error and 0, a commit installs nothing, and a register write stores
    // the written entries over zeros with a fresh CRC
    $display("[%0d] shadow table word errors", cycle);
    for (int n = 0; n < 8; n++) begin
      int unsigned k;
      int unsigned word;
      int unsigned errors_before;
      logic [31:0] rdata;
      logic [31:0] wdata;
      logic error;
      k = (n % 2 == 0) ? random_wide_key() : random_key();
      word = $urandom_range(key_entries(k) / 4 - 1);
      write_table(k);
      flip_word(1'b0, k, random_bit(k));

      // Register read of the corrupted table
      errors_before = seen_table_errors;
      exp_table_errors++;
      tbl_access(1'b0, k, word, '0, rdata, error);
      if (error !== 1'b1 || rdata !== '0)
        harness.fail($sformatf("table %0d read of a bad word: error %b data %h", k, error, rdata));
      repeat (8) step();
      if (seen_table_errors != errors_before + 1) begin
        harness.fail($sformatf(
                     "table %0d: register read counted %0d data-path errors, expected 1",
                     k,
                     seen_table_errors - errors_before
                     ));
      end

      // A commit of the corrupted table installs nothing
      errors_before = seen_table_errors;
      exp_table_errors++;
      present_commit(k);
      step();
      tbl.commit_valid = 1'b0;
      repeat (8) step();
      if (seen_table_errors != errors_before + 1)
        harness.fail(
            $sformatf(
            "table %0d: refused commit counted %0d errors", k, seen_table_errors - errors_before));
      send_key_pass(k, -1);
      wait_idle();

      // A register write repairs the word, with the other entries at 0
      errors_before = seen_table_errors;
      exp_table_errors++;
      wdata = random_word();
      for (int e = 0; e < NBR_TABLE_ENTRIES; e++) shadow[k][e] = '0;
      tbl_access(1'b1, k, word, wdata, rdata, error);
      if (error !== 1'b0) harness.fail("register write answered with an error");
      repeat (8) step();
      if (seen_table_errors != errors_before + 1)
        harness.fail(
            $sformatf(
            "table %0d: repairing write counted %0d errors", k, seen_table_errors - errors_before));
      check_shadow(k);
      commit(k);
      send_key_pass(k, -1);
      wait_idle();
    end

    // LLR_COMMIT writes back to back at register-bus pace, faster than the
    // engine installs them, with a refit of another table offered in the cycle
    // after the last commit: wide tables 0 to 23, then 24 short tables, then
    // 32 of both sizes
    $display("[%0d] back-to-back commits at register-bus pace", cycle);
    for (int round = 0; round < 3; round++) begin
      int unsigned keys[$];
      int unsigned k_refit;
      int unsigned waits;
      int unsigned start;
      table_t entries;
      keys.delete();
      case (round)
        0: begin
          for (int i = 0; i < 24; i++) keys.push_back(Tables + i);
          k_refit = Tables - 1;
        end
        1: begin
          for (int i = 0; i < 24; i++) keys.push_back(5 * i);
          k_refit = Keys - 1;
        end
        default: begin
          for (int i = 0; i < 32; i++)
          keys.push_back((i % 2 == 0) ? 3 * i + 1 : Tables + 24 + i / 2);
          k_refit = Tables - 2;
        end
      endcase
      foreach (keys[i]) write_new_table(keys[i]);
      entries = stored(k_refit, random_table());
      if (entries == versions[k_refit][$].entries)
        entries[0] = (entries[0] == 5'sd3) ? 5'sd4 : 5'sd3;
      start = cycle;
      bus_commits(keys, waits);
      $display("[%0d] %0d commits sent in %0d cycles with %0d wait states", cycle, keys.size(),
               cycle - start, waits);
      if (waits == 0) harness.fail("back-to-back commits met no wait state");

      // Offer the refit in the cycle after the last commit
      step();
      tbl.commit_valid = 1'b0;
      present_refit(k_refit, entries);
      start = cycle;
      #4;
      while (!refit.ready && cycle - start < 64) begin
        step();
        #4;
      end
      // Withdraw a refit that was never taken, to go on to the table checks
      if (refit.ready) begin
        activate(k_refit, entries);
      end else begin
        harness.fail($sformatf("refit of table %0d not taken in 64 cycles", k_refit));
      end
      step();
      refit.valid = 1'b0;
      wait_idle();

      // Every committed table and the refit are in force
      foreach (keys[i]) check_active(keys[i]);
      check_active(k_refit);
      foreach (keys[i]) send_key_pass(keys[i], -1);
      send_key_pass(k_refit, -1);
      wait_idle();
    end

    // Random mix
    $display("[%0d] random mix", cycle);
    for (int n = 0; n < 80; n++) begin
      int unsigned k;
      int unsigned kind;
      k = random_key();
      kind = $urandom_range(5);
      case (kind)
        0: write_table(k);
        1: commit(k);
        2: send_refit(k, random_table());
        default: send_key_pass(k, -1);
      endcase
      repeat ($urandom_range(0, 20)) step();
    end
    wait_idle();

    end_checks();
  end

endmodule
