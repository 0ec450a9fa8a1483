// LLR table store

module ndb_llr_tables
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
  localparam int unsigned ShortEntriesW = SHORT_TABLE_ENTRIES * LLR_W;
  localparam int unsigned WideEntriesW = LLR_TABLE_ENTRIES * LLR_W;
  localparam int unsigned NbrShortEntriesW = NBR_SHORT_ENTRIES * LLR_W;
  localparam int unsigned NbrWideEntriesW = NBR_TABLE_ENTRIES * LLR_W;
  localparam int unsigned ShortWordW = ShortEntriesW + CRC_W;
  localparam int unsigned WideWordW = WideEntriesW + CRC_W;
  localparam int unsigned NbrShortWordW = NbrShortEntriesW + CRC_W;
  localparam int unsigned NbrWideWordW = NbrWideEntriesW + CRC_W;

  /* verilator lint_off UNUSEDSIGNAL */
  // Indexes past the table count are refused before any access uses them
  function automatic logic [WideAddrW-1:0] wide_address(input logic [StoreIndexW-1:0] index);
    return WideAddrW'(index);
  endfunction

  function automatic logic [NbrAddrW-1:0] nbr_address(input logic [StoreIndexW-1:0] index);
    return NbrAddrW'(index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset walk
  logic                            walking;
  logic                            walk_wide;
  logic       [   StoreIndexW-1:0] walk_ptr;
  logic                            nbr_walk_write;
  table_t                          walk_default;
  table_t                          walk_entries;
  crc_t                            nbr_short_reset_crc;
  crc_t                            nbr_wide_reset_crc;

  // Oldest queued commit
  logic                            commit_empty;
  logic                            commit_head_nbr;
  cell_type_e                      commit_head_cell;
  logic                            commit_head_wide;
  logic       [   TableIndexW-1:0] commit_head_table;
  logic       [COMMIT_COUNT_W-1:0] commits_early;
  logic                            commit_take;
  logic                            refit_take;

  // RAM accesses of the next cycle
  access_t                         shadow_next;
  access_t                         active_next;
  logic                            plain_short_next;
  logic                            plain_wide_next;
  logic                            nbr_short_next;
  logic                            nbr_wide_next;
  logic       [   StoreIndexW-1:0] index_next;
  logic                            commit_install;

  // Table of the operation, its words read and the words to write
  logic                            op_wide;
  logic                            op_nbr;
  word_t                           checked_word;
  crc_t                            write_crc;
  table_t                          refit_held;
  table_t                          merged_held;

  // RAM ports, each from its own registers
  /* verilator lint_off UNUSEDSIGNAL */
  // The shadow copies take no install
  (* keep *)access_t                         shadow_short_q;
  (* keep *)access_t                         shadow_wide_q;
  (* keep *)access_t                         shadow_nbr_short_q;
  (* keep *)access_t                         shadow_nbr_wide_q;
  /* verilator lint_on UNUSEDSIGNAL */
  (* keep *)access_t                         active_short_q;
  (* keep *)access_t                         active_wide_q;
  (* keep *)access_t                         active_nbr_short_q;
  (* keep *)access_t                         active_nbr_wide_q;
  (* keep *)logic       [   StoreIndexW-1:0] shadow_short_addr_q;
  (* keep *)logic       [     WideAddrW-1:0] shadow_wide_addr_q;
  (* keep *)logic       [      NbrAddrW-1:0] shadow_nbr_short_addr_q;
  (* keep *)logic       [      NbrAddrW-1:0] shadow_nbr_wide_addr_q;
  (* keep *)logic       [   StoreIndexW-1:0] active_short_addr_q;
  (* keep *)logic       [     WideAddrW-1:0] active_wide_addr_q;
  (* keep *)logic       [      NbrAddrW-1:0] active_nbr_short_addr_q;
  (* keep *)logic       [      NbrAddrW-1:0] active_nbr_wide_addr_q;
  word_t                           plain_words             [SOURCES];
  word_t                           nbr_short_words         [SOURCES];
  word_t                           nbr_wide_words          [SOURCES];
  word_t                           shadow_short_wdata;
  word_t                           shadow_wide_wdata;
  word_t                           shadow_nbr_short_wdata;
  word_t                           shadow_nbr_wide_wdata;
  word_t                           active_short_wdata;
  word_t                           active_wide_wdata;
  word_t                           active_nbr_short_wdata;
  word_t                           active_nbr_wide_wdata;
  logic       [    ShortWordW-1:0] shadow_short_rdata;
  logic       [     WideWordW-1:0] shadow_wide_rdata;
  logic       [ NbrShortWordW-1:0] shadow_nbr_short_rdata;
  logic       [  NbrWideWordW-1:0] shadow_nbr_wide_rdata;
  logic       [    ShortWordW-1:0] active_short_rdata;
  logic       [     WideWordW-1:0] active_wide_rdata;
  logic       [ NbrShortWordW-1:0] active_nbr_short_rdata;
  logic       [  NbrWideWordW-1:0] active_nbr_wide_rdata;
  word_t                           shadow_rdata;
  word_t                           active_rdata;

  ndb_llr_tables_walk #(
      .NUM_DIES     (NUM_DIES),
      .TABLE_INDEX_W(TableIndexW)
  ) u_walk (
      .clk                (clk),
      .rst_n              (rst_n),
      .walking            (walking),
      .walk_wide          (walk_wide),
      .walk_ptr           (walk_ptr),
      .nbr_walk_write     (nbr_walk_write),
      .walk_default       (walk_default),
      .walk_entries       (walk_entries),
      .nbr_short_reset_crc(nbr_short_reset_crc),
      .nbr_wide_reset_crc (nbr_wide_reset_crc),
      .init_done          (init_done),
      .commit_valid       (tbl.commit_valid),
      .commit_nbr         (tbl.commit_nbr),
      .commit_cell        (tbl.commit_cell),
      .commit_wide        (tbl.commit_wide),
      .commit_table       (tbl.commit_table),
      .commit_room        (tbl.commit_room),
      .commit_empty       (commit_empty),
      .commit_head_nbr    (commit_head_nbr),
      .commit_head_cell   (commit_head_cell),
      .commit_head_wide   (commit_head_wide),
      .commit_head_table  (commit_head_table),
      .commits_early      (commits_early),
      .commit_pop         (commit_take),
      .refit_valid        (refit.valid),
      .refit_take         (refit_take)
  );

  ndb_llr_tables_engine #(
      .NUM_DIES(NUM_DIES)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .tbl              (tbl),
      .refit            (refit),
      .init_done        (init_done),
      .walking          (walking),
      .walk_wide        (walk_wide),
      .walk_ptr         (walk_ptr),
      .nbr_walk_write   (nbr_walk_write),
      .walk_default     (walk_default),
      .commit_empty     (commit_empty),
      .commit_head_nbr  (commit_head_nbr),
      .commit_head_cell (commit_head_cell),
      .commit_head_wide (commit_head_wide),
      .commit_head_table(commit_head_table),
      .commits_early    (commits_early),
      .commit_take      (commit_take),
      .refit_take       (refit_take),
      .fetch_valid      (fetch_valid),
      .fetch_ready      (fetch_ready),
      .fetch_wide       (fetch_wide),
      .fetch_nbr        (fetch_nbr),
      .fetch_table      (fetch_table),
      .fetch_rsp_valid  (fetch_rsp_valid),
      .fetch_entries    (fetch_entries),
      .fetch_error      (fetch_error),
      .table_error      (table_error),
      .shadow_next      (shadow_next),
      .active_next      (active_next),
      .plain_short_next (plain_short_next),
      .plain_wide_next  (plain_wide_next),
      .nbr_short_next   (nbr_short_next),
      .nbr_wide_next    (nbr_wide_next),
      .index_next       (index_next),
      .commit_install   (commit_install),
      .op_wide          (op_wide),
      .op_nbr           (op_nbr),
      .shadow_rdata     (shadow_rdata),
      .active_rdata     (active_rdata),
      .checked_word     (checked_word),
      .write_crc        (write_crc),
      .refit_held       (refit_held),
      .merged_held      (merged_held)
  );

  // Register every RAM pin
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
    plain_words[SRC_CHECK]    = checked_word;
    plain_words[SRC_WALK]     = '{crc: write_crc, entries: walk_entries};
    plain_words[SRC_REFIT]    = '{crc: write_crc, entries: refit_held};
    plain_words[SRC_MERGED]   = '{crc: write_crc, entries: merged_held};
    nbr_short_words           = plain_words;
    nbr_short_words[SRC_WALK] = '{crc: nbr_short_reset_crc, entries: RESET_NBR3};
    nbr_wide_words            = plain_words;
    nbr_wide_words[SRC_WALK]  = '{crc: nbr_wide_reset_crc, entries: RESET_NBR4};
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
      op_nbr, op_wide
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

endmodule
