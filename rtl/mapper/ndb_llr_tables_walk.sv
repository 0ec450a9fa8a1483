// LLR table reset walk and commit queue

module ndb_llr_tables_walk
  import ndb_pkg::*;
  import ndb_llr_tables_pkg::*;
#(
    parameter  int unsigned NUM_DIES    = MAX_DIES,
    parameter  int unsigned TABLE_INDEX_W = 8,
    localparam int unsigned StoreIndexW = $clog2(NUM_DIES * PAGE_KINDS * SHORT_TABLE_SENSES)
) (
    input logic clk,
    input logic rst_n,

    // Reset walk, one table a cycle
    output logic                     walking,
    output logic                     walk_wide,
    output logic   [StoreIndexW-1:0] walk_ptr,
    output logic                     nbr_walk_write,
    output table_t                   walk_default,
    output table_t                   walk_entries,
    output crc_t                     nbr_short_reset_crc,
    output crc_t                     nbr_wide_reset_crc,
    output logic                     init_done,

    // Commits from the register block
    input  logic                           commit_valid,
    input  logic                           commit_nbr,
    input  cell_type_e                     commit_cell,
    input  logic                           commit_wide,
    input  logic       [TABLE_INDEX_W-1:0] commit_table,
    output logic                           commit_room,

    // Oldest commit, and the commits queued ahead of the waiting refit
    output logic                            commit_empty,
    output logic                            commit_head_nbr,
    output cell_type_e                      commit_head_cell,
    output logic                            commit_head_wide,
    output logic       [ TABLE_INDEX_W-1:0] commit_head_table,
    output logic       [COMMIT_COUNT_W-1:0] commits_early,
    input  logic                            commit_pop,
    input  logic                            refit_valid,
    input  logic                            refit_take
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
  localparam int unsigned WalkW = StoreIndexW;
  localparam int unsigned CommitW = TABLE_INDEX_W + 3;
  localparam int unsigned CommitCountW = COMMIT_COUNT_W;

  // Reset walk
  logic                         walking_q;
  logic                         walk_wide_q;
  logic [            WalkW-1:0] walk_ptr_q;
  logic [                  1:0] walk_phase_q;
  logic                         walk_write_q;
  llr_t [LLR_TABLE_ENTRIES-1:0] walk_entries_q;

  // Commits queue behind each other
  logic                         commit_push;
  logic                         commit_full;
  logic                         commit_accept;
  logic                         commit_room_q;
  logic [          CommitW-1:0] commit_head;
  logic [     CommitCountW-1:0] commit_count;
  logic [     CommitCountW-1:0] commit_count_next;
  logic [     CommitCountW-1:0] commits_early_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic                         commit_almost_full;
  // The reset CRCs are constant
  logic                         nbr_short_reset_valid;
  logic                         nbr_wide_reset_valid;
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
      3'b000:  walk_default = RESET_HARD;
      3'b001:  walk_default = RESET_SOFT2;
      3'b010:  walk_default = RESET_SOFT3;
      default: walk_default = RESET_SOFT4;
    endcase
  end

  // Hold only the plain tables' entries, since the walk loads no wider table
  always_ff @(posedge clk) begin
    walk_entries_q <= walk_default[LLR_TABLE_ENTRIES-1:0];
  end

  assign walking        = walking_q;
  assign walk_wide      = walk_wide_q;
  assign walk_ptr       = walk_ptr_q;
  assign walk_entries   = table_t'(walk_entries_q);

  // Load the neighbor tables of both sizes beside the first short tables
  assign nbr_walk_write = walking_q && !walk_wide_q && (int'(walk_ptr_q) < NbrTables);

  ndb_crc32c_word #(
      .DATA_W(IMAGE_W),
      .STAGES(0)
  ) u_nbr_short_reset_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (image(RESET_NBR3)),
      .out_valid(nbr_short_reset_valid),
      .out_crc  (nbr_short_reset_crc)
  );

  ndb_crc32c_word #(
      .DATA_W(IMAGE_W),
      .STAGES(0)
  ) u_nbr_wide_reset_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .in_data  (image(RESET_NBR4)),
      .out_valid(nbr_wide_reset_valid),
      .out_crc  (nbr_wide_reset_crc)
  );

  assign init_done = !walking_q && !walk_write_q && rst_n;

  // Queue commits, paced by the room signal
  assign commit_push = commit_valid && rst_n;
  assign commit_accept = commit_push && !commit_full;

  ndb_fifo #(
      .WIDTH(CommitW),
      .DEPTH(COMMIT_DEPTH)
  ) u_commits (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (commit_push),
      .push_data  ({commit_nbr, commit_cell, commit_wide, commit_table}),
      .full       (commit_full),
      .almost_full(commit_almost_full),
      .pop        (commit_pop),
      .pop_data   (commit_head),
      .empty      (commit_empty),
      .count      (commit_count)
  );

  assign commit_head_nbr   = commit_head[TABLE_INDEX_W+2];
  assign commit_head_cell  = cell_type_e'(commit_head[TABLE_INDEX_W+1]);
  assign commit_head_wide  = commit_head[TABLE_INDEX_W];
  assign commit_head_table = commit_head[TABLE_INDEX_W-1:0];

  // Offer room while two places are free
  // The register block sends a commit two cycles after it sees room, so the
  // room must still hold when that commit arrives.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_room_q <= 1'b1;
    end else begin
      commit_room_q <= (commit_count_next <= CommitCountW'(COMMIT_DEPTH - 2));
    end
  end

  assign commit_room = commit_room_q;

  // Count the queued commits that came before the waiting refit
  // A commit that arrives while a refit waits, or in the cycle it is taken,
  // is applied after that refit, so the refit lands first when both come in
  // one cycle even if the engine is busy then.
  assign commit_count_next = commit_count + CommitCountW'(commit_accept) - CommitCountW'(commit_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commits_early_q <= '0;
    end else if (refit_take || !refit_valid) begin
      commits_early_q <= commit_count_next;
    end else begin
      commits_early_q <= commits_early_q - CommitCountW'(commit_pop);
    end
  end

  assign commits_early = commits_early_q;

endmodule
