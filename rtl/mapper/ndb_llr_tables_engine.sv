// LLR table access engine

module ndb_llr_tables_engine
  import ndb_pkg::*;
  import ndb_llr_tables_pkg::*;
#(
    parameter  int unsigned NUM_DIES    = MAX_DIES,
    localparam int unsigned TableIndexW = 8,
    localparam int unsigned StoreIndexW = $clog2(NUM_DIES * PAGE_KINDS * SHORT_TABLE_SENSES)
) (
    input logic clk,
    input logic rst_n,

    ndb_tbl_if.mapper   tbl,
    ndb_refit_if.mapper refit,

    // Reset walk
    input logic                     init_done,
    input logic                     walking,
    input logic                     walk_wide,
    input logic   [StoreIndexW-1:0] walk_ptr,
    input logic                     nbr_walk_write,
    input table_t                   walk_default,

    // Oldest queued commit
    input  logic                            commit_empty,
    input  logic                            commit_head_nbr,
    input  cell_type_e                      commit_head_cell,
    input  logic                            commit_head_wide,
    input  logic       [   TableIndexW-1:0] commit_head_table,
    input  logic       [COMMIT_COUNT_W-1:0] commits_early,
    output logic                            commit_take,
    output logic                            refit_take,

    // Active table read at the start of a pass
    input  logic                         fetch_valid,
    output logic                         fetch_ready,
    input  logic                         fetch_wide,
    input  logic                         fetch_nbr,
    input  logic [      StoreIndexW-1:0] fetch_table,
    output logic                         fetch_rsp_valid,
    output llr_t [NBR_TABLE_ENTRIES-1:0] fetch_entries,
    output logic                         fetch_error,
    output logic                         table_error,

    // RAM accesses of the next cycle
    output access_t                   shadow_next,
    output access_t                   active_next,
    output logic                      plain_short_next,
    output logic                      plain_wide_next,
    output logic                      nbr_short_next,
    output logic                      nbr_wide_next,
    output logic    [StoreIndexW-1:0] index_next,
    output logic                      commit_install,

    // Table of the operation, its words read and the words to write
    output logic   op_wide,
    output logic   op_nbr,
    input  word_t  shadow_rdata,
    input  word_t  active_rdata,
    output word_t  checked_word,
    output crc_t   write_crc,
    output table_t refit_held,
    output table_t merged_held
);

  // TLC tables first, then QLC tables, in each copy, and the neighbor
  // tables by die and page kind
  localparam int unsigned TlcWideTables = NUM_DIES * PAGE_TYPES;
  localparam int unsigned TlcShortTables = TlcWideTables * SHORT_TABLE_SENSES;
  localparam int unsigned QlcWideTables = NUM_DIES * QLC_PAGE_TYPES;
  localparam int unsigned QlcShortTables = QlcWideTables * SHORT_TABLE_SENSES;
  localparam int unsigned WideTables = TlcWideTables + QlcWideTables;
  localparam int unsigned ShortTables = TlcShortTables + QlcShortTables;
  localparam int unsigned NbrTables = NUM_DIES * PAGE_KINDS;
  localparam int unsigned EntriesPerReg = 4;
  localparam int unsigned RspEntriesW = EntriesPerReg * LLR_W;
  localparam logic [1:0] ReadStep = 2'd0;
  localparam logic [1:0] CheckStep = 2'd1;
  localparam logic [1:0] ResultStep = 2'd2;
  localparam logic [1:0] WriteStep = 2'd3;

  // Place a QLC table behind the TLC tables of its size
  // The register block passes only indexes below the table count of their
  // set, for accesses and commits alike, so they are not checked again here.
  // A neighbor table index already names its die and page kind.
  function automatic logic [StoreIndexW-1:0] store_index(input cell_type_e cell_type,
                                                         input logic wide, input logic nbr,
                                                         input logic [TableIndexW-1:0] index);
    logic [StoreIndexW-1:0] base;
    base = wide ? StoreIndexW'(TlcWideTables) : StoreIndexW'(TlcShortTables);
    if (nbr) base = '0;
    return (cell_type == CELL_QLC) ? base + StoreIndexW'(index) : StoreIndexW'(index);
  endfunction

  function automatic logic fetch_in_range(input logic nbr, input logic wide,
                                          input logic [StoreIndexW-1:0] index);
    int unsigned count;
    count = wide ? WideTables : ShortTables;
    return int'(index) < (nbr ? NbrTables : count);
  endfunction

  // Engine
  op_e                            op_q;
  op_e                            op_d;
  logic   [                  1:0] step_q;
  logic   [                  1:0] step_d;
  logic                           op_done;
  logic                           idle;
  logic                           op_wide_q;
  logic                           op_wide_d;
  logic                           op_nbr_q;
  logic                           op_nbr_d;
  logic   [      StoreIndexW-1:0] op_table_q;
  logic   [      StoreIndexW-1:0] op_table_d;
  logic                           op_in_range_q;
  logic                           op_in_range_d;
  logic                           read_active_q;
  logic                           read_active_d;
  logic                           refit_wide;
  logic   [      StoreIndexW-1:0] refit_table;
  logic                           refit_in_range;
  table_t                         refit_entries;
  table_t                         refit_entries_q;
  logic   [NBR_TABLE_ENTRIES-1:0] refit_keep_q;
  logic                           refit_refused_q;
  logic                           refit_refused_d;
  logic                           fw_pending_q;
  logic                           fw_write_q;
  logic                           fw_wide_q;
  logic                           fw_nbr_q;
  logic   [      StoreIndexW-1:0] fw_table_q;
  logic   [ tbl.TABLE_WORD_W-1:0] fw_word_q;
  logic   [       APB_DATA_W-1:0] fw_wdata_q;
  logic                           fetch_take;
  logic                           fw_take;
  logic   [      StoreIndexW-1:0] commit_head_index;

  // RAM accesses of the next cycle
  logic                           refit_nbr_write_d;
  logic                           refit_install_d;

  // CRC units and results
  logic                           write_crc_in;
  table_t                         write_crc_entries;
  logic                           check_crc_in;
  word_t                          check_word;
  word_t                          check_word_q;
  crc_t                           check_crc;
  logic                           check_bad;
  table_t                         merged;
  table_t                         merged_q;
  logic                           rsp_valid_q;
  logic                           rsp_error_q;
  logic   [      RspEntriesW-1:0] rsp_entries_q;
  logic                           fetch_rsp_q;
  logic                           fetch_bad_q;
  table_t                         fetch_entries_q;
  logic                           commit_refused;
  logic                           read_refused;
  logic                           write_repair;
  logic                           refit_nbr_check;
  logic                           refit_nbr_write;
  logic                           refit_refused;
  logic                           table_error_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the checker and covers look at the refit's install
  logic                           refit_install;
  // The CRC units follow the engine steps exactly
  logic                           write_crc_valid;
  logic                           check_crc_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Place the oldest commit in the store
  assign commit_head_index = store_index(
      commit_head_cell, commit_head_wide, commit_head_nbr, commit_head_table
  );

  // Pick the next operation: earlier commits, the refit, pass reads, registers
  assign idle = (op_q == OP_NONE) && init_done;
  assign commit_take = idle && !commit_empty && (!refit.valid || (commits_early != '0));
  assign refit_take = idle && refit.valid && (commits_early == '0);
  assign fetch_take = idle && !commit_take && !refit_take && fetch_valid;
  assign fw_take = idle && !commit_take && !refit_take && !fetch_valid && fw_pending_q;

  // Answer a plain refit as it is taken, a neighbor refit once its kept
  // entries are checked
  assign refit.ready = ((refit_take && !refit.nbr) || refit_nbr_write) && rst_n;
  assign refit.refused = refit_nbr_write && refit_refused_q;
  assign fetch_ready = fetch_take;

  // Take one register access at a time
  assign tbl.req_ready = init_done && !fw_pending_q && (op_q != OP_FW_READ) && (op_q != OP_FW_WRITE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fw_pending_q <= 1'b0;
    end else if (tbl.req_valid && tbl.req_ready) begin
      fw_pending_q <= 1'b1;
    end else if (fw_take) begin
      fw_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl.req_valid && tbl.req_ready) begin
      fw_write_q <= tbl.req_write;
      fw_wide_q  <= tbl.req_wide;
      fw_nbr_q   <= tbl.req_nbr;
      fw_table_q <= store_index(tbl.req_cell, tbl.req_wide, tbl.req_nbr, tbl.req_table);
      fw_word_q  <= tbl.req_word;
      fw_wdata_q <= tbl.req_wdata;
    end
  end

  // Step the engine: a plain refit writes at step 0. Every other operation
  // reads its word at step 0 and checks it at step 2, and a register write
  // or a neighbor refit stores the merged word at step 3.
  // Reads start from the engine's registers and not from the take, so no
  // RAM address waits on the choice of the next operation.
  always_comb begin
    case (op_q)
      OP_REFIT:                  op_done = 1'b1;
      OP_FW_WRITE, OP_REFIT_NBR: op_done = (step_q == WriteStep);
      default:                   op_done = (step_q == ResultStep);
    endcase
  end

  always_comb begin
    op_d   = op_q;
    step_d = step_q + 1'b1;
    if (op_q == OP_NONE) begin
      step_d = '0;
      if (commit_take) op_d = OP_COMMIT;
      else if (refit_take) op_d = refit.nbr ? OP_REFIT_NBR : OP_REFIT;
      else if (fetch_take) op_d = OP_FETCH;
      else if (fw_take) op_d = fw_write_q ? OP_FW_WRITE : OP_FW_READ;
    end else if (op_done) begin
      op_d = OP_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_q   <= OP_NONE;
      step_q <= '0;
    end else begin
      op_q   <= op_d;
      step_q <= step_d;
    end
  end

  // Name the refitted table: t = (die * pages + page type) * 3 + sense - 1
  // for a short table, w = die * pages + page type for a wide one, with 3
  // pages on a TLC die and 4 on a QLC die, each set behind the TLC tables,
  // and n = die * page kinds + page kind for a neighbor table
  always_comb begin
    logic [StoreIndexW-1:0] die_pages;
    logic [StoreIndexW-1:0] die_page;
    logic [StoreIndexW-1:0] short_base;
    logic [StoreIndexW-1:0] wide_base;
    logic [StoreIndexW-1:0] nbr_index;
    die_pages = (refit.cell_type == CELL_QLC) ? StoreIndexW'(refit.die) << 2
              : (StoreIndexW'(refit.die) << 1) + StoreIndexW'(refit.die);
    die_page = die_pages + StoreIndexW'(refit.page_type);
    short_base = (refit.cell_type == CELL_QLC) ? StoreIndexW'(TlcShortTables) : '0;
    wide_base = (refit.cell_type == CELL_QLC) ? StoreIndexW'(TlcWideTables) : '0;
    nbr_index = StoreIndexW'(refit.die) * StoreIndexW'(PAGE_KINDS) +
        StoreIndexW'(page_kind(refit.cell_type, refit.page_type));
    refit_wide = (refit.sense == SENSE_SOFT4);
    if (refit.nbr) refit_table = nbr_index;
    else if (refit_wide) refit_table = wide_base + die_page;
    else refit_table = short_base + (die_page << 1) + die_page + StoreIndexW'(refit.sense) - 1'b1;
    refit_in_range = (int'(refit.die) < NUM_DIES) && page_legal(refit.cell_type, refit.page_type);
    for (int e = 0; e < NBR_TABLE_ENTRIES; e++) refit_entries[e] = clamp(refit.entries[e]);
    refit_entries = trim(refit.nbr, refit_wide, refit_entries);
  end

  always_comb begin
    op_wide_d     = op_wide_q;
    op_nbr_d      = op_nbr_q;
    op_table_d    = op_table_q;
    op_in_range_d = op_in_range_q;
    read_active_d = read_active_q;
    if (op_q == OP_NONE) begin
      if (commit_take) begin
        op_wide_d     = commit_head_wide;
        op_nbr_d      = commit_head_nbr;
        op_table_d    = commit_head_index;
        op_in_range_d = 1'b1;
        read_active_d = 1'b0;
      end else if (refit_take) begin
        op_wide_d     = refit_wide;
        op_nbr_d      = refit.nbr;
        op_table_d    = refit_table;
        op_in_range_d = refit_in_range;
        read_active_d = refit.nbr;
      end else if (fetch_take) begin
        op_wide_d     = fetch_wide;
        op_nbr_d      = fetch_nbr;
        op_table_d    = fetch_table;
        op_in_range_d = fetch_in_range(fetch_nbr, fetch_wide, fetch_table);
        read_active_d = 1'b1;
      end else begin
        op_wide_d     = fw_wide_q;
        op_nbr_d      = fw_nbr_q;
        op_table_d    = fw_table_q;
        op_in_range_d = 1'b1;
        read_active_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    op_wide_q     <= op_wide_d;
    op_nbr_q      <= op_nbr_d;
    op_table_q    <= op_table_d;
    op_in_range_q <= op_in_range_d;
    read_active_q <= read_active_d;
    if (refit_take) begin
      refit_entries_q <= refit_entries;
      refit_keep_q    <= '0;
      if (refit.nbr && refit_wide) refit_keep_q <= refit.keep;
      else if (refit.nbr) refit_keep_q[NBR_SHORT_ENTRIES-1:0] <= refit.keep[NBR_SHORT_ENTRIES-1:0];
    end
  end

  // Work out the RAM accesses of the next cycle from the engine's next state
  // Every RAM pin then comes from a register, because the address, enable
  // and write enable each drive every macro of the RAM. Only the commit's
  // install waits on the check of its own cycle.
  assign refit_refused_d = refit_nbr_check ? refit_refused : refit_refused_q;
  assign refit_nbr_write_d = (op_d == OP_REFIT_NBR) && (step_d == WriteStep);
  assign refit_install_d = ((op_d == OP_REFIT) || (refit_nbr_write_d && !refit_refused_d))
                         && op_in_range_d;

  // Shadow port: walk, commit read, register read and write-back
  always_comb begin
    shadow_next = '{en: 1'b0, install: 1'b0, we: 1'b0, source: SRC_MERGED};
    if (walking) begin
      shadow_next = '{en: 1'b1, install: 1'b0, we: 1'b1, source: SRC_WALK};
    end else if (((op_d == OP_COMMIT) || (op_d == OP_FW_READ) || (op_d == OP_FW_WRITE))
                 && (step_d == ReadStep)) begin
      shadow_next.en = 1'b1;
    end else if ((op_d == OP_FW_WRITE) && (step_d == WriteStep)) begin
      shadow_next.en = op_in_range_d;
      shadow_next.we = 1'b1;
    end
  end

  // Active port: walk, commit write, refit write, pass read, kept entries read
  always_comb begin
    active_next = '{en: 1'b0, install: 1'b0, we: 1'b0, source: SRC_CHECK};
    if (walking) begin
      active_next = '{en: 1'b1, install: 1'b0, we: 1'b1, source: SRC_WALK};
    end else if ((op_d == OP_COMMIT) && (step_d == ResultStep)) begin
      active_next.install = 1'b1;
      active_next.we      = 1'b1;
    end else if (op_d == OP_REFIT) begin
      active_next = '{en: refit_install_d, install: 1'b0, we: 1'b1, source: SRC_REFIT};
    end else if (refit_nbr_write_d) begin
      active_next = '{en: refit_install_d, install: 1'b0, we: 1'b1, source: SRC_MERGED};
    end else if (((op_d == OP_FETCH) || (op_d == OP_REFIT_NBR)) && (step_d == ReadStep)) begin
      active_next.en = op_in_range_d;
    end
  end

  // Pick the RAMs of the table size, or of the walk
  always_comb begin
    plain_short_next = !op_nbr_d && !op_wide_d;
    plain_wide_next  = !op_nbr_d && op_wide_d;
    nbr_short_next   = op_nbr_d && !op_wide_d;
    nbr_wide_next    = op_nbr_d && op_wide_d;
    index_next       = op_table_d;
    if (walking) begin
      plain_short_next = !walk_wide;
      plain_wide_next  = walk_wide;
      nbr_short_next   = nbr_walk_write;
      nbr_wide_next    = nbr_walk_write;
      index_next       = walk_ptr;
    end
  end

  // Merge a register write into the stored table, or into zeros when the
  // stored table failed its check, so a full rewrite always repairs it.
  // Merge a neighbor refit over the active entries that it keeps. A pass
  // read, the other operation on the active copy, uses neither.
  always_comb begin
    if (read_active_q) begin
      for (int e = 0; e < NBR_TABLE_ENTRIES; e++) begin
        merged[e] = refit_keep_q[e] ? check_word_q.entries[e] : refit_entries_q[e];
      end
    end else begin
      merged = check_bad ? '0 : check_word_q.entries;
      for (int e = 0; e < EntriesPerReg; e++) begin
        merged[EntriesPerReg*fw_word_q+e] = clamp(fw_wdata_q[8*e+:LLR_W]);
      end
      merged = trim(op_nbr_q, op_wide_q, merged);
    end
  end

  // Make the CRC of a word about to be written
  always_comb begin
    write_crc_in      = walking;
    write_crc_entries = walk_default;
    if (!walking) begin
      write_crc_in = refit_take
                   || (((op_q == OP_FW_WRITE) || (op_q == OP_REFIT_NBR)) && (step_q == ResultStep));
      write_crc_entries = refit_take ? refit_entries : merged;
    end
  end

  ndb_crc32c_word #(
      .DATA_W(IMAGE_W),
      .STAGES(1)
  ) u_write_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_crc_in),
      .in_data  (image(write_crc_entries)),
      .out_valid(write_crc_valid),
      .out_crc  (write_crc)
  );

  always_ff @(posedge clk) begin
    merged_q <= merged;
  end

  // Check the stored CRC of every word read, one cycle after the read
  always_comb begin
    check_crc_in = (op_q != OP_NONE) && (op_q != OP_REFIT) && (step_q == CheckStep);
    check_word   = read_active_q ? active_rdata : shadow_rdata;
  end

  ndb_crc32c_word #(
      .DATA_W(IMAGE_W),
      .STAGES(1)
  ) u_check_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_crc_in),
      .in_data  (image(check_word.entries)),
      .out_valid(check_crc_valid),
      .out_crc  (check_crc)
  );

  always_ff @(posedge clk) begin
    if (step_q == CheckStep) check_word_q <= check_word;
  end

  assign check_bad = (check_crc != check_word_q.crc) || !op_in_range_q;

  // Outcomes of the check
  assign commit_install = (op_q == OP_COMMIT) && (step_q == ResultStep) && !check_bad;
  assign commit_refused = (op_q == OP_COMMIT) && (step_q == ResultStep) && check_bad;
  assign read_refused = (op_q == OP_FW_READ) && (step_q == ResultStep) && check_bad;
  assign write_repair = (op_q == OP_FW_WRITE) && (step_q == ResultStep) && check_bad;
  assign refit_nbr_check = (op_q == OP_REFIT_NBR) && (step_q == ResultStep);
  assign refit_refused = refit_nbr_check && check_bad && (refit_keep_q != '0) && op_in_range_q;
  assign refit_nbr_write = (op_q == OP_REFIT_NBR) && (step_q == WriteStep);
  assign refit_install = ((op_q == OP_REFIT) || (refit_nbr_write && !refit_refused_q))
                       && op_in_range_q;

  always_ff @(posedge clk) begin
    refit_refused_q <= refit_refused_d;
  end

  // Answer register accesses and pass reads after the check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q   <= 1'b0;
      rsp_error_q   <= 1'b0;
      fetch_rsp_q   <= 1'b0;
      table_error_q <= 1'b0;
    end else begin
      rsp_valid_q   <= ((op_q == OP_FW_READ) && (step_q == ResultStep))
                     || ((op_q == OP_FW_WRITE) && (step_q == WriteStep));
      rsp_error_q <= read_refused;
      fetch_rsp_q <= (op_q == OP_FETCH) && (step_q == ResultStep);
      table_error_q <= commit_refused || read_refused || write_repair || refit_refused;
    end
  end

  always_ff @(posedge clk) begin
    rsp_entries_q <= '0;
    if ((op_q == OP_FW_READ) && !check_bad) begin
      for (int e = 0; e < EntriesPerReg; e++) begin
        rsp_entries_q[LLR_W*e+:LLR_W] <= check_word_q.entries[EntriesPerReg*fw_word_q+e];
      end
    end
    if (op_q == OP_FETCH) begin
      fetch_entries_q <= check_word_q.entries;
      fetch_bad_q     <= check_bad;
    end
  end

  // Place each entry in the low bits of its byte
  always_comb begin
    tbl.rsp_rdata = '0;
    for (int e = 0; e < EntriesPerReg; e++) begin
      tbl.rsp_rdata[8*e+:LLR_W] = rsp_entries_q[LLR_W*e+:LLR_W];
    end
  end

  assign tbl.rsp_valid   = rsp_valid_q && rst_n;
  assign tbl.rsp_error   = rsp_error_q;
  assign fetch_rsp_valid = fetch_rsp_q && rst_n;
  assign fetch_entries   = fetch_entries_q;
  assign fetch_error     = fetch_bad_q;
  assign table_error     = table_error_q;

  // Hand the table and its words to the RAM set
  assign op_wide         = op_wide_q;
  assign op_nbr          = op_nbr_q;
  assign checked_word    = check_word_q;
  assign refit_held      = refit_entries_q;
  assign merged_held     = merged_q;

endmodule
