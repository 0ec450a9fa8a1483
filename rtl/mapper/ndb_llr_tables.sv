// LLR table store

module ndb_llr_tables
  import ndb_pkg::*;
#(
    parameter  int unsigned NUM_DIES    = MAX_DIES,
    localparam int unsigned TableIndexW = 8,
    localparam int unsigned StoreIndexW = $clog2(NUM_DIES * PAGE_KINDS * SHORT_TABLE_SENSES)
) (
    input logic clk,
    input logic rst_n,

    ndb_tbl_if.mapper   tbl,
    ndb_refit_if.mapper refit,

    // Defaults written
    output logic init_done,

    // Active table read at the start of a pass
    input  logic                         fetch_valid,
    output logic                         fetch_ready,
    input  logic                         fetch_wide,
    input  logic                         fetch_nbr,
    input  logic [      StoreIndexW-1:0] fetch_table,
    output logic                         fetch_rsp_valid,
    output llr_t [NBR_TABLE_ENTRIES-1:0] fetch_entries,
    output logic                         fetch_error,

    // Register access or commit that found a shadow word failing its CRC
    output logic table_error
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
  localparam int unsigned WideAddrW = $clog2(WideTables);
  localparam int unsigned NbrAddrW = $clog2(NbrTables);
  localparam int unsigned WalkW = StoreIndexW;
  localparam int unsigned ShortEntriesW = SHORT_TABLE_ENTRIES * LLR_W;
  localparam int unsigned WideEntriesW = LLR_TABLE_ENTRIES * LLR_W;
  localparam int unsigned NbrShortEntriesW = NBR_SHORT_ENTRIES * LLR_W;
  localparam int unsigned NbrWideEntriesW = NBR_TABLE_ENTRIES * LLR_W;
  localparam int unsigned ShortWordW = ShortEntriesW + CRC_W;
  localparam int unsigned WideWordW = WideEntriesW + CRC_W;
  localparam int unsigned NbrShortWordW = NbrShortEntriesW + CRC_W;
  localparam int unsigned NbrWideWordW = NbrWideEntriesW + CRC_W;
  localparam int unsigned ImageW = NBR_TABLE_ENTRIES * 8;
  localparam int unsigned EntriesPerReg = 4;
  localparam int unsigned RspEntriesW = EntriesPerReg * LLR_W;
  localparam int unsigned CommitDepth = 4;
  localparam int unsigned CommitW = TableIndexW + 3;
  localparam int unsigned CommitCountW = $clog2(CommitDepth + 1);
  localparam logic [1:0] ReadStep = 2'd0;
  localparam logic [1:0] CheckStep = 2'd1;
  localparam logic [1:0] ResultStep = 2'd2;
  localparam logic [1:0] WriteStep = 2'd3;

  typedef llr_t [NBR_TABLE_ENTRIES-1:0] table_t;

  // Every table as the engine sees it, with the entries past its size at 0
  typedef struct packed {
    crc_t   crc;
    table_t entries;
  } word_t;

  typedef enum logic [2:0] {
    OP_NONE,
    OP_COMMIT,
    OP_REFIT,
    OP_FETCH,
    OP_FW_READ,
    OP_FW_WRITE,
    OP_REFIT_NBR
  } op_e;

  // Reset magnitudes by sense count and soft bits {s3, s2, s1}
  // A combination that the read cannot produce takes the outermost cell's
  // magnitude.
  function automatic int unsigned reset_magnitude(input int unsigned sense,
                                                  input int unsigned soft_bits);
    case (sense)
      1: return 7;
      2: return (soft_bits % 4 == 0) ? 2 : 9;
      3: return (soft_bits % 4 == 0) ? 2 : ((soft_bits % 4 == 1) ? 5 : 12);
      default: begin
        case (soft_bits)
          0: return 1;
          1: return 4;
          3: return 7;
          default: return 13;
        endcase
      end
    endcase
  endfunction

  // Build the reset table of a sense count, + for a hard bit of 0
  function automatic table_t reset_table(input int unsigned sense);
    table_t entries;
    int unsigned count;
    entries = '0;
    count   = (sense == 4) ? LLR_TABLE_ENTRIES : SHORT_TABLE_ENTRIES;
    for (int unsigned bin = 0; bin < count; bin++) begin
      int magnitude;
      magnitude    = int'(reset_magnitude(sense, bin >> 1));
      entries[bin] = ((bin & 1) != 0) ? llr_t'(-magnitude) : llr_t'(magnitude);
    end
    return entries;
  endfunction

  localparam table_t ResetHard = reset_table(1);
  localparam table_t ResetSoft2 = reset_table(2);
  localparam table_t ResetSoft3 = reset_table(3);
  localparam table_t ResetSoft4 = reset_table(4);

  // Neighbor reset entries by class, neighbor low first
  // The bins with s3 set hold the outer pair of their class.
  localparam int NbrReset3Low[SHORT_TABLE_ENTRIES] = '{4, 1, 8, -2, 14, -9, 14, -9};
  localparam int NbrReset3High[SHORT_TABLE_ENTRIES] = '{-1, -4, 2, -8, 9, -14, 9, -14};
  localparam int NbrReset4Low[SHORT_TABLE_ENTRIES] = '{4, 2, 6, -1, 15, -10, 9, -4};
  localparam int NbrReset4High[SHORT_TABLE_ENTRIES] = '{-2, -4, 1, -6, 10, -15, 4, -9};
  localparam int NbrReset4Outer[2][2] = '{'{15, -10}, '{10, -15}};

  function automatic table_t nbr_reset_table(input logic wide);
    table_t entries;
    entries = '0;
    if (!wide) begin
      for (int e = 0; e < SHORT_TABLE_ENTRIES; e++) begin
        entries[e] = llr_t'(NbrReset3Low[e]);
        entries[SHORT_TABLE_ENTRIES+e] = llr_t'(NbrReset3High[e]);
      end
    end else begin
      for (int e = 0; e < SHORT_TABLE_ENTRIES; e++) begin
        entries[e] = llr_t'(NbrReset4Low[e]);
        entries[SHORT_TABLE_ENTRIES+e] = llr_t'(NbrReset4Outer[0][e%2]);
        entries[LLR_TABLE_ENTRIES+e] = llr_t'(NbrReset4High[e]);
        entries[LLR_TABLE_ENTRIES+SHORT_TABLE_ENTRIES+e] = llr_t'(NbrReset4Outer[1][e%2]);
      end
    end
    return entries;
  endfunction

  localparam table_t ResetNbr3 = nbr_reset_table(1'b0);
  localparam table_t ResetNbr4 = nbr_reset_table(1'b1);

  // Byte e of the CRC image holds entry e
  function automatic logic [ImageW-1:0] image(input table_t entries);
    logic [ImageW-1:0] bytes;
    for (int e = 0; e < NBR_TABLE_ENTRIES; e++) bytes[8*e+:8] = {3'b000, entries[e]};
    return bytes;
  endfunction

  function automatic llr_t clamp(input llr_t value);
    return (value == llr_t'(-16)) ? llr_t'(-15) : value;
  endfunction

  function automatic int unsigned entry_count(input logic nbr, input logic wide);
    int unsigned plain_count;
    int unsigned nbr_count;
    plain_count = wide ? LLR_TABLE_ENTRIES : SHORT_TABLE_ENTRIES;
    nbr_count   = wide ? NBR_TABLE_ENTRIES : NBR_SHORT_ENTRIES;
    return nbr ? nbr_count : plain_count;
  endfunction

  // Keep the entries that a table of its size holds
  function automatic table_t trim(input logic nbr, input logic wide, input table_t entries);
    table_t kept;
    kept = entries;
    for (int e = 0; e < NBR_TABLE_ENTRIES; e++) begin
      if (e >= entry_count(nbr, wide)) kept[e] = '0;
    end
    return kept;
  endfunction

  // Split a stored word into its CRC and its entries
  function automatic word_t unpack_word(input logic [NbrWideWordW-1:0] raw,
                                        input int unsigned count);
    word_t word;
    word.entries = '0;
    for (int e = 0; e < NBR_TABLE_ENTRIES; e++) begin
      if (e < count) word.entries[e] = raw[LLR_W*e+:LLR_W];
    end
    word.crc = raw[LLR_W*count+:CRC_W];
    return word;
  endfunction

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

  /* verilator lint_off UNUSEDSIGNAL */
  // Indexes past the table count are refused before any access uses them
  function automatic logic [WideAddrW-1:0] wide_address(input logic [StoreIndexW-1:0] index);
    return WideAddrW'(index);
  endfunction

  function automatic logic [NbrAddrW-1:0] nbr_address(input logic [StoreIndexW-1:0] index);
    return NbrAddrW'(index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Word that a RAM write takes
  typedef enum logic [1:0] {
    SRC_CHECK,
    SRC_WALK,
    SRC_REFIT,
    SRC_MERGED
  } source_e;

  localparam int unsigned Sources = 2 ** $bits(source_e);

  // Registered access of one RAM
  typedef struct packed {
    logic    en;
    logic    install;
    logic    we;
    source_e source;
  } access_t;

  // Keep an access only for the RAM that it selects
  function automatic access_t select_access(input access_t access, input logic selected);
    access_t kept;
    kept         = access;
    kept.en      = access.en && selected;
    kept.install = access.install && selected;
    return kept;
  endfunction

  // Reset walk
  logic                               walking_q;
  logic                               walk_wide_q;
  logic       [            WalkW-1:0] walk_ptr_q;
  logic       [                  1:0] walk_phase_q;
  table_t                             walk_default;
  logic                               walk_write_q;
  table_t                             walk_entries_q;
  crc_t                               nbr_short_reset_crc;
  crc_t                               nbr_wide_reset_crc;

  // Commits queue behind each other
  logic                               commit_push;
  logic                               commit_full;
  logic                               commit_accept;
  logic                               commit_room_q;
  logic                               commit_pop;
  logic                               commit_empty;
  logic       [          CommitW-1:0] commit_head;
  logic                               commit_head_wide;
  logic                               commit_head_nbr;
  logic       [      TableIndexW-1:0] commit_head_table;
  logic       [     CommitCountW-1:0] commit_count;
  logic       [     CommitCountW-1:0] commit_count_next;
  logic       [     CommitCountW-1:0] commits_early_q;
  cell_type_e                         commit_head_cell;
  logic       [      StoreIndexW-1:0] commit_head_index;

  // Engine
  op_e                                op_q;
  op_e                                op_d;
  logic       [                  1:0] step_q;
  logic       [                  1:0] step_d;
  logic                               op_done;
  logic                               idle;
  logic                               op_wide_q;
  logic                               op_wide_d;
  logic                               op_nbr_q;
  logic                               op_nbr_d;
  logic       [      StoreIndexW-1:0] op_table_q;
  logic       [      StoreIndexW-1:0] op_table_d;
  logic                               op_in_range_q;
  logic                               op_in_range_d;
  logic                               read_active_q;
  logic                               read_active_d;
  logic                               refit_wide;
  logic       [      StoreIndexW-1:0] refit_table;
  logic                               refit_in_range;
  table_t                             refit_entries;
  table_t                             refit_entries_q;
  logic       [NBR_TABLE_ENTRIES-1:0] refit_keep_q;
  logic                               refit_refused_q;
  logic                               refit_refused_d;
  logic                               fw_pending_q;
  logic                               fw_write_q;
  logic                               fw_wide_q;
  logic                               fw_nbr_q;
  logic       [      StoreIndexW-1:0] fw_table_q;
  logic       [ tbl.TABLE_WORD_W-1:0] fw_word_q;
  logic       [       APB_DATA_W-1:0] fw_wdata_q;
  logic                               refit_take;
  logic                               fetch_take;
  logic                               fw_take;
  logic                               commit_take;

  // RAM accesses of the next cycle
  logic                               walk_write_d;
  logic                               nbr_walk_write_d;
  logic                               refit_nbr_write_d;
  logic                               refit_install_d;
  access_t                            shadow_next;
  access_t                            active_next;
  logic                               plain_short_next;
  logic                               plain_wide_next;
  logic                               nbr_short_next;
  logic                               nbr_wide_next;
  logic       [      StoreIndexW-1:0] index_next;

  // RAM ports, each from its own registers
  /* verilator lint_off UNUSEDSIGNAL */
  // The shadow copies take no install
  (* keep *)access_t                            shadow_short_q;
  (* keep *)access_t                            shadow_wide_q;
  (* keep *)access_t                            shadow_nbr_short_q;
  (* keep *)access_t                            shadow_nbr_wide_q;
  /* verilator lint_on UNUSEDSIGNAL */
  (* keep *)access_t                            active_short_q;
  (* keep *)access_t                            active_wide_q;
  (* keep *)access_t                            active_nbr_short_q;
  (* keep *)access_t                            active_nbr_wide_q;
  (* keep *)logic       [      StoreIndexW-1:0] shadow_short_addr_q;
  (* keep *)logic       [        WideAddrW-1:0] shadow_wide_addr_q;
  (* keep *)logic       [         NbrAddrW-1:0] shadow_nbr_short_addr_q;
  (* keep *)logic       [         NbrAddrW-1:0] shadow_nbr_wide_addr_q;
  (* keep *)logic       [      StoreIndexW-1:0] active_short_addr_q;
  (* keep *)logic       [        WideAddrW-1:0] active_wide_addr_q;
  (* keep *)logic       [         NbrAddrW-1:0] active_nbr_short_addr_q;
  (* keep *)logic       [         NbrAddrW-1:0] active_nbr_wide_addr_q;
  word_t                              plain_words             [Sources];
  word_t                              nbr_short_words         [Sources];
  word_t                              nbr_wide_words          [Sources];
  word_t                              shadow_short_wdata;
  word_t                              shadow_wide_wdata;
  word_t                              shadow_nbr_short_wdata;
  word_t                              shadow_nbr_wide_wdata;
  word_t                              active_short_wdata;
  word_t                              active_wide_wdata;
  word_t                              active_nbr_short_wdata;
  word_t                              active_nbr_wide_wdata;
  logic       [       ShortWordW-1:0] shadow_short_rdata;
  logic       [        WideWordW-1:0] shadow_wide_rdata;
  logic       [    NbrShortWordW-1:0] shadow_nbr_short_rdata;
  logic       [     NbrWideWordW-1:0] shadow_nbr_wide_rdata;
  logic       [       ShortWordW-1:0] active_short_rdata;
  logic       [        WideWordW-1:0] active_wide_rdata;
  logic       [    NbrShortWordW-1:0] active_nbr_short_rdata;
  logic       [     NbrWideWordW-1:0] active_nbr_wide_rdata;
  word_t                              shadow_rdata;
  word_t                              active_rdata;

  // CRC units and results
  logic                               write_crc_in;
  table_t                             write_crc_entries;
  crc_t                               write_crc;
  logic                               check_crc_in;
  word_t                              check_word;
  word_t                              check_word_q;
  crc_t                               check_crc;
  logic                               check_bad;
  table_t                             merged;
  table_t                             merged_q;
  logic                               rsp_valid_q;
  logic                               rsp_error_q;
  logic       [      RspEntriesW-1:0] rsp_entries_q;
  logic                               fetch_rsp_q;
  logic                               fetch_bad_q;
  table_t                             fetch_entries_q;
  logic                               commit_install;
  logic                               commit_refused;
  logic                               read_refused;
  logic                               write_repair;
  logic                               refit_nbr_check;
  logic                               refit_nbr_write;
  logic                               refit_refused;
  logic                               table_error_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                               commit_almost_full;
  // Only the checker and covers look at the refit's install
  logic                               refit_install;
  // The CRC units follow the engine steps exactly
  logic                               write_crc_valid;
  logic                               check_crc_valid;
  logic                               nbr_short_reset_valid;
  logic                               nbr_wide_reset_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Walk every short table, then every wide one, one table a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking_q    <= 1'b1;
      walk_wide_q  <= 1'b0;
      walk_ptr_q   <= '0;
      walk_phase_q <= '0;
      walk_write_q <= 1'b0;
    end else begin
      walk_write_q <= walking_q;
      if (walking_q) begin
        walk_ptr_q   <= walk_ptr_q + 1'b1;
        walk_phase_q <= (walk_phase_q == 2'd2) ? 2'd0 : walk_phase_q + 1'b1;
        if (!walk_wide_q && (walk_ptr_q == WalkW'(ShortTables - 1))) begin
          walk_wide_q <= 1'b1;
          walk_ptr_q  <= '0;
        end
        if (walk_wide_q && (walk_ptr_q == WalkW'(WideTables - 1))) walking_q <= 1'b0;
      end
    end
  end

  always_comb begin
    case ({
      walk_wide_q, walk_phase_q
    })
      3'b000:  walk_default = ResetHard;
      3'b001:  walk_default = ResetSoft2;
      3'b010:  walk_default = ResetSoft3;
      default: walk_default = ResetSoft4;
    endcase
  end

  always_ff @(posedge clk) begin
    walk_entries_q <= walk_default;
  end

  // Load the neighbor tables of both sizes beside the first short tables
  assign walk_write_d = walking_q;
  assign nbr_walk_write_d = walking_q && !walk_wide_q && (int'(walk_ptr_q) < NbrTables);

  ndb_crc32c_word #(
      .DATA_W(ImageW),
      .STAGES(0)
  ) u_nbr_short_reset_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (image(ResetNbr3)),
      .out_valid(nbr_short_reset_valid),
      .out_crc  (nbr_short_reset_crc)
  );

  ndb_crc32c_word #(
      .DATA_W(ImageW),
      .STAGES(0)
  ) u_nbr_wide_reset_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (image(ResetNbr4)),
      .out_valid(nbr_wide_reset_valid),
      .out_crc  (nbr_wide_reset_crc)
  );

  assign init_done = !walking_q && !walk_write_q && rst_n;

  // Queue commits, paced by the room signal
  assign commit_push = tbl.commit_valid && rst_n;
  assign commit_accept = commit_push && !commit_full;

  ndb_fifo #(
      .WIDTH(CommitW),
      .DEPTH(CommitDepth)
  ) u_commits (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (commit_push),
      .push_data  ({tbl.commit_nbr, tbl.commit_cell, tbl.commit_wide, tbl.commit_table}),
      .full       (commit_full),
      .almost_full(commit_almost_full),
      .pop        (commit_pop),
      .pop_data   (commit_head),
      .empty      (commit_empty),
      .count      (commit_count)
  );

  assign commit_head_nbr = commit_head[TableIndexW+2];
  assign commit_head_cell = cell_type_e'(commit_head[TableIndexW+1]);
  assign commit_head_wide = commit_head[TableIndexW];
  assign commit_head_table = commit_head[TableIndexW-1:0];
  assign commit_head_index = store_index(
      commit_head_cell, commit_head_wide, commit_head_nbr, commit_head_table
  );

  // Offer room while two places are free
  // The register block sends a commit two cycles after it sees room, so the
  // room must still hold when that commit arrives.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_room_q <= 1'b1;
    end else begin
      commit_room_q <= (commit_count_next <= CommitCountW'(CommitDepth - 2));
    end
  end

  assign tbl.commit_room = commit_room_q;

  // Count the queued commits that came before the waiting refit
  // A commit that arrives while a refit waits, or in the cycle it is taken,
  // is applied after that refit, so the refit lands first when both come in
  // one cycle even if the engine is busy then.
  assign commit_count_next = commit_count + CommitCountW'(commit_accept) - CommitCountW'(commit_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commits_early_q <= '0;
    end else if (refit_take || !refit.valid) begin
      commits_early_q <= commit_count_next;
    end else begin
      commits_early_q <= commits_early_q - CommitCountW'(commit_pop);
    end
  end

  // Pick the next operation: earlier commits, the refit, pass reads, registers
  assign idle = (op_q == OP_NONE) && init_done;
  assign commit_take = idle && !commit_empty && (!refit.valid || (commits_early_q != '0));
  assign refit_take = idle && refit.valid && (commits_early_q == '0);
  assign fetch_take = idle && !commit_take && !refit_take && fetch_valid;
  assign fw_take = idle && !commit_take && !refit_take && !fetch_valid && fw_pending_q;
  assign commit_pop = commit_take;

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
  // and n = die * 7 + page kind for a neighbor table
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
    nbr_index = (StoreIndexW'(refit.die) << 3) - StoreIndexW'(refit.die) +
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
    if (walk_write_d) begin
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
    if (walk_write_d) begin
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
    if (walk_write_d) begin
      plain_short_next = !walk_wide_q;
      plain_wide_next  = walk_wide_q;
      nbr_short_next   = nbr_walk_write_d;
      nbr_wide_next    = nbr_walk_write_d;
      index_next       = walk_ptr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_short_q     <= '0;
      shadow_wide_q      <= '0;
      shadow_nbr_short_q <= '0;
      shadow_nbr_wide_q  <= '0;
      active_short_q     <= '0;
      active_wide_q      <= '0;
      active_nbr_short_q <= '0;
      active_nbr_wide_q  <= '0;
    end else begin
      shadow_short_q     <= select_access(shadow_next, plain_short_next);
      shadow_wide_q      <= select_access(shadow_next, plain_wide_next);
      shadow_nbr_short_q <= select_access(shadow_next, nbr_short_next);
      shadow_nbr_wide_q  <= select_access(shadow_next, nbr_wide_next);
      active_short_q     <= select_access(active_next, plain_short_next);
      active_wide_q      <= select_access(active_next, plain_wide_next);
      active_nbr_short_q <= select_access(active_next, nbr_short_next);
      active_nbr_wide_q  <= select_access(active_next, nbr_wide_next);
    end
  end

  always_ff @(posedge clk) begin
    shadow_short_addr_q     <= index_next;
    shadow_wide_addr_q      <= wide_address(index_next);
    shadow_nbr_short_addr_q <= nbr_address(index_next);
    shadow_nbr_wide_addr_q  <= nbr_address(index_next);
    active_short_addr_q     <= index_next;
    active_wide_addr_q      <= wide_address(index_next);
    active_nbr_short_addr_q <= nbr_address(index_next);
    active_nbr_wide_addr_q  <= nbr_address(index_next);
  end

  // Choose the word that each RAM writes
  always_comb begin
    plain_words[SRC_CHECK]    = check_word_q;
    plain_words[SRC_WALK]     = '{crc: write_crc, entries: walk_entries_q};
    plain_words[SRC_REFIT]    = '{crc: write_crc, entries: refit_entries_q};
    plain_words[SRC_MERGED]   = '{crc: write_crc, entries: merged_q};
    nbr_short_words           = plain_words;
    nbr_short_words[SRC_WALK] = '{crc: nbr_short_reset_crc, entries: ResetNbr3};
    nbr_wide_words            = plain_words;
    nbr_wide_words[SRC_WALK]  = '{crc: nbr_wide_reset_crc, entries: ResetNbr4};
    shadow_short_wdata        = plain_words[shadow_short_q.source];
    shadow_wide_wdata         = plain_words[shadow_wide_q.source];
    shadow_nbr_short_wdata    = nbr_short_words[shadow_nbr_short_q.source];
    shadow_nbr_wide_wdata     = nbr_wide_words[shadow_nbr_wide_q.source];
    active_short_wdata        = plain_words[active_short_q.source];
    active_wide_wdata         = plain_words[active_wide_q.source];
    active_nbr_short_wdata    = nbr_short_words[active_nbr_short_q.source];
    active_nbr_wide_wdata     = nbr_wide_words[active_nbr_wide_q.source];
  end

  // Short and wide copies
  ndb_ram_sp #(
      .WIDTH(ShortWordW),
      .DEPTH(ShortTables)
  ) u_shadow_short (
      .clk  (clk),
      .en   (shadow_short_q.en),
      .we   (shadow_short_q.we),
      .addr (shadow_short_addr_q),
      .wdata({shadow_short_wdata.crc, shadow_short_wdata.entries[SHORT_TABLE_ENTRIES-1:0]}),
      .rdata(shadow_short_rdata)
  );

  ndb_ram_sp #(
      .WIDTH(WideWordW),
      .DEPTH(WideTables)
  ) u_shadow_wide (
      .clk  (clk),
      .en   (shadow_wide_q.en),
      .we   (shadow_wide_q.we),
      .addr (shadow_wide_addr_q),
      .wdata({shadow_wide_wdata.crc, shadow_wide_wdata.entries[LLR_TABLE_ENTRIES-1:0]}),
      .rdata(shadow_wide_rdata)
  );

  ndb_ram_sp #(
      .WIDTH(ShortWordW),
      .DEPTH(ShortTables)
  ) u_active_short (
      .clk  (clk),
      .en   (active_short_q.en || (active_short_q.install && commit_install)),
      .we   (active_short_q.we),
      .addr (active_short_addr_q),
      .wdata({active_short_wdata.crc, active_short_wdata.entries[SHORT_TABLE_ENTRIES-1:0]}),
      .rdata(active_short_rdata)
  );

  ndb_ram_sp #(
      .WIDTH(WideWordW),
      .DEPTH(WideTables)
  ) u_active_wide (
      .clk  (clk),
      .en   (active_wide_q.en || (active_wide_q.install && commit_install)),
      .we   (active_wide_q.we),
      .addr (active_wide_addr_q),
      .wdata({active_wide_wdata.crc, active_wide_wdata.entries[LLR_TABLE_ENTRIES-1:0]}),
      .rdata(active_wide_rdata)
  );

  // Neighbor copies, written by the walk at the walk's own address
  ndb_ram_sp #(
      .WIDTH(NbrShortWordW),
      .DEPTH(NbrTables)
  ) u_shadow_nbr_short (
      .clk  (clk),
      .en   (shadow_nbr_short_q.en),
      .we   (shadow_nbr_short_q.we),
      .addr (shadow_nbr_short_addr_q),
      .wdata({shadow_nbr_short_wdata.crc, shadow_nbr_short_wdata.entries[NBR_SHORT_ENTRIES-1:0]}),
      .rdata(shadow_nbr_short_rdata)
  );

  ndb_ram_sp #(
      .WIDTH(NbrWideWordW),
      .DEPTH(NbrTables)
  ) u_shadow_nbr_wide (
      .clk  (clk),
      .en   (shadow_nbr_wide_q.en),
      .we   (shadow_nbr_wide_q.we),
      .addr (shadow_nbr_wide_addr_q),
      .wdata(shadow_nbr_wide_wdata),
      .rdata(shadow_nbr_wide_rdata)
  );

  ndb_ram_sp #(
      .WIDTH(NbrShortWordW),
      .DEPTH(NbrTables)
  ) u_active_nbr_short (
      .clk  (clk),
      .en   (active_nbr_short_q.en || (active_nbr_short_q.install && commit_install)),
      .we   (active_nbr_short_q.we),
      .addr (active_nbr_short_addr_q),
      .wdata({active_nbr_short_wdata.crc, active_nbr_short_wdata.entries[NBR_SHORT_ENTRIES-1:0]}),
      .rdata(active_nbr_short_rdata)
  );

  ndb_ram_sp #(
      .WIDTH(NbrWideWordW),
      .DEPTH(NbrTables)
  ) u_active_nbr_wide (
      .clk  (clk),
      .en   (active_nbr_wide_q.en || (active_nbr_wide_q.install && commit_install)),
      .we   (active_nbr_wide_q.we),
      .addr (active_nbr_wide_addr_q),
      .wdata(active_nbr_wide_wdata),
      .rdata(active_nbr_wide_rdata)
  );

  // Widen the word read, for the table the engine works on
  always_comb begin
    case ({
      op_nbr_q, op_wide_q
    })
      2'b00: begin
        shadow_rdata = unpack_word(NbrWideWordW'(shadow_short_rdata), SHORT_TABLE_ENTRIES);
        active_rdata = unpack_word(NbrWideWordW'(active_short_rdata), SHORT_TABLE_ENTRIES);
      end
      2'b01: begin
        shadow_rdata = unpack_word(NbrWideWordW'(shadow_wide_rdata), LLR_TABLE_ENTRIES);
        active_rdata = unpack_word(NbrWideWordW'(active_wide_rdata), LLR_TABLE_ENTRIES);
      end
      2'b10: begin
        shadow_rdata = unpack_word(NbrWideWordW'(shadow_nbr_short_rdata), NBR_SHORT_ENTRIES);
        active_rdata = unpack_word(NbrWideWordW'(active_nbr_short_rdata), NBR_SHORT_ENTRIES);
      end
      default: begin
        shadow_rdata = unpack_word(shadow_nbr_wide_rdata, NBR_TABLE_ENTRIES);
        active_rdata = unpack_word(active_nbr_wide_rdata, NBR_TABLE_ENTRIES);
      end
    endcase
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
    write_crc_in      = walking_q;
    write_crc_entries = walk_default;
    if (!walking_q) begin
      write_crc_in = refit_take
                   || (((op_q == OP_FW_WRITE) || (op_q == OP_REFIT_NBR)) && (step_q == ResultStep));
      write_crc_entries = refit_take ? refit_entries : merged;
    end
  end

  ndb_crc32c_word #(
      .DATA_W(ImageW),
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
      .DATA_W(ImageW),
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

endmodule
