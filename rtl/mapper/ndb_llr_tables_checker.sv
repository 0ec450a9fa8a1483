// LLR table store checker

module ndb_llr_tables_checker
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_DIES      = MAX_DIES,
    parameter int unsigned DEPTH         = 4,
    parameter int unsigned COUNT_W       = 3,
    parameter int unsigned INDEX_W       = 9,
    parameter int unsigned TABLE_INDEX_W = 8,
    parameter int unsigned TABLE_WORD_W  = 3,
    parameter int unsigned WIDE_ADDR_W   = 7,
    parameter int unsigned NBR_ADDR_W    = 6
) (
    input logic clk,
    input logic rst_n,

    input logic               commit_push,
    input logic               commit_full,
    input logic               commit_room,
    input logic [COUNT_W-1:0] commit_count,
    input logic [COUNT_W-1:0] commits_early,

    input logic                           tbl_req_valid,
    input cell_type_e                     tbl_req_cell,
    input logic                           tbl_req_wide,
    input logic                           tbl_req_nbr,
    input logic       [TABLE_INDEX_W-1:0] tbl_req_table,
    input logic       [ TABLE_WORD_W-1:0] tbl_req_word,
    input logic                           tbl_commit_valid,
    input cell_type_e                     tbl_commit_cell,
    input logic                           tbl_commit_wide,
    input logic                           tbl_commit_nbr,
    input logic       [TABLE_INDEX_W-1:0] tbl_commit_table,

    input logic                     commit_take,
    input cell_type_e               commit_cell,
    input logic                     commit_wide,
    input logic                     commit_nbr,
    input logic                     refit_take,
    input cell_type_e               refit_cell,
    input logic                     refit_wide,
    input logic                     refit_nbr,
    input logic                     commit_install,
    input logic                     refit_install,
    input logic       [INDEX_W-1:0] op_table,

    input logic                         refit_ready,
    input logic                         refit_refused,
    input logic [NBR_TABLE_ENTRIES-1:0] refit_keep,

    // Engine state that the RAM accesses follow
    input logic               walk_wide,
    input logic [INDEX_W-1:0] walk_ptr,
    input logic               walk_write,
    input logic               op_commit,
    input logic               op_refit,
    input logic               op_fetch,
    input logic               op_fw_read,
    input logic               op_fw_write,
    input logic               op_refit_nbr,
    input logic [        1:0] step,
    input logic               op_wide,
    input logic               op_nbr,
    input logic               op_in_range,

    // RAM pins
    input logic shadow_short_en,
    input logic shadow_short_we,
    input logic [INDEX_W-1:0] shadow_short_addr,
    input logic shadow_wide_en,
    input logic shadow_wide_we,
    input logic [WIDE_ADDR_W-1:0] shadow_wide_addr,
    input logic shadow_nbr_short_en,
    input logic shadow_nbr_short_we,
    input logic [NBR_ADDR_W-1:0] shadow_nbr_short_addr,
    input logic shadow_nbr_wide_en,
    input logic shadow_nbr_wide_we,
    input logic [NBR_ADDR_W-1:0] shadow_nbr_wide_addr,
    input logic active_short_en,
    input logic active_short_we,
    input logic [INDEX_W-1:0] active_short_addr,
    input logic active_wide_en,
    input logic active_wide_we,
    input logic [WIDE_ADDR_W-1:0] active_wide_addr,
    input logic active_nbr_short_en,
    input logic active_nbr_short_we,
    input logic [NBR_ADDR_W-1:0] active_nbr_short_addr,
    input logic active_nbr_wide_en,
    input logic active_nbr_wide_we,
    input logic [NBR_ADDR_W-1:0] active_nbr_wide_addr,

    // Active neighbor words read
    input logic [NBR_SHORT_ENTRIES*LLR_W+CRC_W-1:0] active_nbr_short_rdata,
    input logic [NBR_TABLE_ENTRIES*LLR_W+CRC_W-1:0] active_nbr_wide_rdata
);

  localparam int unsigned TlcWide = NUM_DIES * PAGE_TYPES;
  localparam int unsigned TlcShort = TlcWide * SHORT_TABLE_SENSES;
  localparam int unsigned QlcWide = NUM_DIES * QLC_PAGE_TYPES;
  localparam int unsigned QlcShort = QlcWide * SHORT_TABLE_SENSES;
  localparam int unsigned NbrTables = NUM_DIES * PAGE_KINDS;
  localparam int unsigned EntriesPerReg = 4;

  cell_type_e op_cell_q;
  logic       op_wide_q;
  logic       op_nbr_q;

  // Store index range of each set, QLC tables behind the TLC ones, and the
  // neighbor tables by die and page kind
  function automatic logic in_store_set(input cell_type_e cell_type, input logic wide,
                                        input logic nbr, input int unsigned index);
    if (nbr) return index < NbrTables;
    case ({
      cell_type, wide
    })
      2'b00:   return index < TlcShort;
      2'b01:   return index < TlcWide;
      2'b10:   return (index >= TlcShort) && (index < TlcShort + QlcShort);
      default: return (index >= TlcWide) && (index < TlcWide + QlcWide);
    endcase
  endfunction

  // Register-side index below the table count of its set
  function automatic logic in_set(input cell_type_e cell_type, input logic wide, input logic nbr,
                                  input int unsigned index);
    if (nbr) return index < NbrTables;
    case ({
      cell_type, wide
    })
      2'b00:   return index < TlcShort;
      2'b01:   return index < TlcWide;
      2'b10:   return index < QlcShort;
      default: return index < QlcWide;
    endcase
  endfunction

  // The register block ignores accesses and commits past the table count
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req_valid |-> in_set(
      tbl_req_cell, tbl_req_wide, tbl_req_nbr, int'(tbl_req_table)
  ))
  else
    $error(
        "ndb_llr_tables: register access to table %0d of cell type %0d wide %0d",
        tbl_req_table,
        tbl_req_cell,
        tbl_req_wide
    );

  assert property (@(posedge clk) disable iff (!rst_n) tbl_commit_valid |-> in_set(
      tbl_commit_cell, tbl_commit_wide, tbl_commit_nbr, int'(tbl_commit_table)
  ))
  else
    $error(
        "ndb_llr_tables: commit of table %0d of cell type %0d wide %0d",
        tbl_commit_table,
        tbl_commit_cell,
        tbl_commit_wide
    );

  // A neighbor table has four registers of sense count 3, eight of 4
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_req_valid && tbl_req_nbr |->
          int'(tbl_req_word) * EntriesPerReg < (tbl_req_wide ? NBR_TABLE_ENTRIES : NBR_SHORT_ENTRIES))
  else $error("ndb_llr_tables: register %0d of a neighbor table past its entries", tbl_req_word);

  // Every commit finds a free place in the queue
  assert property (@(posedge clk) disable iff (!rst_n) commit_push |-> !commit_full)
  else $error("ndb_llr_tables: commit pushed into a full queue");

  // Room is offered only with two places free
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_room |-> int'(commit_count) <= int'(DEPTH) - 2)
  else $error("ndb_llr_tables: commit room offered with %0d commits queued", commit_count);

  // The commits counted ahead of a refit are all in the queue
  assert property (@(posedge clk) disable iff (!rst_n) commits_early <= commit_count)
  else
    $error(
        "ndb_llr_tables: %0d commits ahead of the refit, %0d queued", commits_early, commit_count
    );

  // Keep the set of the commit or refit that the engine took
  always_ff @(posedge clk) begin
    if (commit_take) begin
      op_cell_q <= commit_cell;
      op_wide_q <= commit_wide;
      op_nbr_q  <= commit_nbr;
    end else if (refit_take) begin
      op_cell_q <= refit_cell;
      op_wide_q <= refit_wide;
      op_nbr_q  <= refit_nbr;
    end
  end

  // Installed tables lie in the set that the commit or refit named
  assert property (@(posedge clk) disable iff (!rst_n) commit_install |-> in_store_set(
      op_cell_q, op_wide_q, op_nbr_q, int'(op_table)
  ))
  else
    $error(
        "ndb_llr_tables: commit installed at store index %0d, outside cell type %0d wide %0d",
        op_table,
        op_cell_q,
        op_wide_q
    );

  assert property (@(posedge clk) disable iff (!rst_n) refit_install |-> in_store_set(
      op_cell_q, op_wide_q, op_nbr_q, int'(op_table)
  ))
  else
    $error(
        "ndb_llr_tables: refit installed at store index %0d, outside cell type %0d wide %0d",
        op_table,
        op_cell_q,
        op_wide_q
    );

  // Rebuild each RAM's access from the engine state of its own cycle
  // The store registers every RAM pin a cycle ahead, so each access must land
  // in exactly the cycle that the step and the walk name.
  localparam int unsigned ShadowShort = 0;
  localparam int unsigned ShadowWide = 1;
  localparam int unsigned ShadowNbrShort = 2;
  localparam int unsigned ShadowNbrWide = 3;
  localparam int unsigned ActiveShort = 4;
  localparam int unsigned ActiveWide = 5;
  localparam int unsigned ActiveNbrShort = 6;
  localparam int unsigned ActiveNbrWide = 7;
  localparam logic [1:0] ReadStep = 2'd0;
  localparam logic [1:0] WriteStep = 2'd3;

  logic               walk_wide_q;
  logic [INDEX_W-1:0] walk_addr_q;
  logic               nbr_walk;
  logic               shadow_en;
  logic               shadow_we;
  logic               active_en;
  logic               active_we;
  logic               size_wide;
  logic               size_nbr;
  logic [INDEX_W-1:0] index;
  logic [        7:0] ram_en;
  logic [        7:0] ram_we;
  logic [        7:0] en_expected;
  logic [        7:0] we_expected;

  // Gather the pins, shadow copies low
  assign ram_en = {
    active_nbr_wide_en,
    active_nbr_short_en,
    active_wide_en,
    active_short_en,
    shadow_nbr_wide_en,
    shadow_nbr_short_en,
    shadow_wide_en,
    shadow_short_en
  };
  assign ram_we = {
    active_nbr_wide_we,
    active_nbr_short_we,
    active_wide_we,
    active_short_we,
    shadow_nbr_wide_we,
    shadow_nbr_short_we,
    shadow_wide_we,
    shadow_short_we
  };

  always_ff @(posedge clk) begin
    walk_wide_q <= walk_wide;
    walk_addr_q <= walk_ptr;
  end

  always_comb begin
    nbr_walk = walk_write && !walk_wide_q && (int'(walk_addr_q) < NbrTables);
    shadow_en = walk_write
              || ((op_commit || op_fw_read || op_fw_write) && (step == ReadStep))
              || (op_fw_write && (step == WriteStep) && op_in_range);
    shadow_we = walk_write || (op_fw_write && (step == WriteStep));
    active_en = walk_write || commit_install || refit_install
              || ((op_fetch || op_refit_nbr) && (step == ReadStep) && op_in_range);
    active_we = walk_write || commit_install || op_refit || (op_refit_nbr && (step == WriteStep));
    size_wide = walk_write ? walk_wide_q : op_wide;
    size_nbr = !walk_write && op_nbr;
    index = walk_write ? walk_addr_q : op_table;
    en_expected[ShadowShort] = shadow_en && !size_nbr && !size_wide;
    en_expected[ShadowWide] = shadow_en && !size_nbr && size_wide;
    en_expected[ShadowNbrShort] = walk_write ? nbr_walk : (shadow_en && size_nbr && !size_wide);
    en_expected[ShadowNbrWide] = walk_write ? nbr_walk : (shadow_en && size_nbr && size_wide);
    en_expected[ActiveShort] = active_en && !size_nbr && !size_wide;
    en_expected[ActiveWide] = active_en && !size_nbr && size_wide;
    en_expected[ActiveNbrShort] = walk_write ? nbr_walk : (active_en && size_nbr && !size_wide);
    en_expected[ActiveNbrWide] = walk_write ? nbr_walk : (active_en && size_nbr && size_wide);
    we_expected = {{4{active_we}}, {4{shadow_we}}};
  end

  assert property (@(posedge clk) disable iff (!rst_n) ram_en == en_expected)
  else $error("ndb_llr_tables: RAM enables differ from the engine step");

  assert property (@(posedge clk) disable iff (!rst_n) (ram_we & ram_en) == (we_expected & ram_en))
  else $error("ndb_llr_tables: RAM write enables differ from the engine step");

  assert property (@(posedge clk) disable iff (!rst_n)
      (!ram_en[ShadowShort] || (shadow_short_addr == index))
      && (!ram_en[ShadowWide] || (shadow_wide_addr == WIDE_ADDR_W'(index)))
      && (!ram_en[ShadowNbrShort] || (shadow_nbr_short_addr == NBR_ADDR_W'(index)))
      && (!ram_en[ShadowNbrWide] || (shadow_nbr_wide_addr == NBR_ADDR_W'(index)))
      && (!ram_en[ActiveShort] || (active_short_addr == index))
      && (!ram_en[ActiveWide] || (active_wide_addr == WIDE_ADDR_W'(index)))
      && (!ram_en[ActiveNbrShort] || (active_nbr_short_addr == NBR_ADDR_W'(index)))
      && (!ram_en[ActiveNbrWide] || (active_nbr_wide_addr == NBR_ADDR_W'(index))))
  else $error("ndb_llr_tables: RAM address differs from the store index");

  // Only a neighbor refit that keeps entries is refused, and only as it is answered
  assert property (@(posedge clk) disable iff (!rst_n)
      refit_refused |-> refit_ready && op_nbr_q && (refit_keep != '0))
  else $error("ndb_llr_tables: refit refused without a kept entry");

  // Check the active word of a neighbor refit with a CRC of its own
  localparam int unsigned NbrWideWordW = NBR_TABLE_ENTRIES * LLR_W + CRC_W;
  localparam logic [1:0] CheckStep = 2'd1;
  localparam crc_t Crc32cPoly = 32'h82F6_3B78;

  logic nbr_word_failed_q;

  // Compare a stored word's CRC with the CRC-32C of its entries, one byte each
  function automatic logic word_failed(input logic [NbrWideWordW-1:0] word,
                                       input int unsigned count);
    crc_t       state;
    logic [7:0] value;
    logic       feedback;
    state = '1;
    for (int e = 0; e < NBR_TABLE_ENTRIES; e++) begin
      value = (e < count) ? 8'(word[LLR_W*e+:LLR_W]) : 8'h00;
      for (int b = 0; b < 8; b++) begin
        feedback = state[0] ^ value[b];
        state    = state >> 1;
        if (feedback) state = state ^ Crc32cPoly;
      end
    end
    return ~state != word[LLR_W*count+:CRC_W];
  endfunction

  always_ff @(posedge clk) begin
    if (op_refit_nbr && (step == CheckStep)) begin
      nbr_word_failed_q <= op_wide ? word_failed(active_nbr_wide_rdata, NBR_TABLE_ENTRIES) :
          word_failed(NbrWideWordW'(active_nbr_short_rdata), NBR_SHORT_ENTRIES);
    end
  end

  // A refused neighbor refit read an active word that failed its CRC, and
  // writes no active RAM
  assert property (@(posedge clk) disable iff (!rst_n)
      refit_refused |-> nbr_word_failed_q && !refit_install
          && ((ram_en[ActiveNbrWide:ActiveShort] & ram_we[ActiveNbrWide:ActiveShort]) == '0))
  else $error("ndb_llr_tables: neighbor refit refused without a failed word, or written");

  // A neighbor refit that keeps entries of a word passing its CRC is installed
  assert property (@(posedge clk) disable iff (!rst_n)
      refit_ready && op_refit_nbr && op_in_range && (refit_keep != '0) && !nbr_word_failed_q
          |-> !refit_refused && refit_install)
  else $error("ndb_llr_tables: neighbor refit of a sound word refused or not installed");

endmodule
