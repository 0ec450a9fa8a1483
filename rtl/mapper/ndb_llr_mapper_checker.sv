// LLR mapper checker

module ndb_llr_mapper_checker
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_DIES = MAX_DIES,
    parameter int unsigned SLOTS    = 2,
    parameter int unsigned INDEX_W  = 9
) (
    input logic clk,
    input logic rst_n,

    input logic                     init_done,
    input logic                     cmd_valid,
    input logic                     cmd_ready,
    input sense_count_e             cmd_sense,
    input logic                     cmd_nbr,
    input logic         [DIE_W-1:0] cmd_die,
    input page_type_e               cmd_page_type,
    input cell_type_e               cmd_cell,
    input logic                     done_valid,

    input logic               load_slot,
    input logic [INDEX_W-1:0] slot_table[SLOTS],

    input logic                                 issue_slot,
    input logic                                 slot_busy     [SLOTS],
    input logic                                 slot_ready    [SLOTS],
    input llr_t [        NBR_TABLE_ENTRIES-1:0] slot_entries  [SLOTS],
    input logic                                 map_valid,
    input logic [$clog2(NBR_TABLE_ENTRIES)-1:0] lane_index    [LANES],
    input logic                                 pass_nbr_short,
    input logic                                 pass_nbr_wide,
    input logic [               MAX_PLANES-1:0] pass_levels,

    input logic                        pbuf_req_valid,
    input logic       [MAX_PLANES-1:0] pbuf_req_level_en,
    input logic                        llr_wr_valid,
    input word_addr_t                  llr_wr_addr,

    input logic tbl_req_valid,
    input logic tbl_req_ready,
    input logic tbl_rsp_valid,
    input logic tbl_rsp_error,
    input logic tbl_req_write,

    input logic                     refit_valid,
    input logic                     refit_ready,
    input logic         [DIE_W-1:0] refit_die,
    input page_type_e               refit_page_type,
    input cell_type_e               refit_cell,
    input sense_count_e             refit_sense
);

  localparam int unsigned TlcWide = NUM_DIES * PAGE_TYPES;
  localparam int unsigned TlcShort = TlcWide * SHORT_TABLE_SENSES;
  localparam int unsigned QlcWide = NUM_DIES * QLC_PAGE_TYPES;
  localparam int unsigned QlcShort = QlcWide * SHORT_TABLE_SENSES;

  logic       [1:0] passes_open;
  logic       [1:0] tbl_open;
  logic             writing_q;
  word_addr_t       next_addr_q;
  logic             cmd_page_legal;
  logic             refit_page_legal;

  // Keep ready and valid outputs low in reset, and until the defaults are in
  assert property (@(posedge clk) !rst_n |-> !cmd_ready && !done_valid && !llr_wr_valid && !tbl_req_ready
                                             && !tbl_rsp_valid && !refit_ready)
  else $error("ndb_llr_mapper: ready or valid output high in reset");

  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !cmd_ready && !tbl_req_ready && !refit_ready)
  else $error("ndb_llr_mapper: port ready before the default tables are written");

  // Commands name a real table, page type 3 on QLC dies only
  assign cmd_page_legal   = page_legal(cmd_cell, cmd_page_type);
  assign refit_page_legal = page_legal(refit_cell, refit_page_type);

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> (cmd_sense != SENSE_NONE) && (int'(cmd_sense) <= int'(SENSE_SOFT4))
                    && cmd_page_legal && (int'(cmd_die) < NUM_DIES))
  else $error("ndb_llr_mapper: command names no table");

  assert property (@(posedge clk) disable iff (!rst_n)
      refit_valid |-> (refit_sense != SENSE_NONE) && (int'(refit_sense) <= int'(SENSE_SOFT4))
                      && refit_page_legal && (int'(refit_die) < NUM_DIES))
  else $error("ndb_llr_mapper: refit names no table");

  // A neighbor pass is of sense count 3 or 4
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_nbr |-> (cmd_sense == SENSE_SOFT3) || (cmd_sense == SENSE_SOFT4))
  else $error("ndb_llr_mapper: neighbor pass of sense count %0d", cmd_sense);

  // A pass reads the planes of its sense count, and a neighbor pass the
  // neighbor and parity planes as well
  sense_count_e                  slot_sense_q   [SLOTS];
  logic                          slot_nbr_q     [SLOTS];
  logic         [MAX_PLANES-1:0] issue_planes_q;

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      slot_sense_q[load_slot] <= cmd_sense;
      slot_nbr_q[load_slot]   <= cmd_nbr;
    end
    for (int l = 0; l < MAX_PLANES; l++) begin
      issue_planes_q[l] <= (l < MAX_LEVELS) ? (l < int'(slot_sense_q[issue_slot]))
                                            : slot_nbr_q[issue_slot];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_req_valid |-> pbuf_req_level_en == issue_planes_q)
  else $error("ndb_llr_mapper: planes %b read, expected %b", pbuf_req_level_en, issue_planes_q);

  // Every lane's index lies within the pass's table
  int unsigned pass_entries;
  logic        index_in_table;

  always_comb begin
    if (pass_nbr_wide) pass_entries = NBR_TABLE_ENTRIES;
    else if (pass_nbr_short) pass_entries = NBR_SHORT_ENTRIES;
    else if (pass_levels[MAX_LEVELS-1]) pass_entries = LLR_TABLE_ENTRIES;
    else pass_entries = SHORT_TABLE_ENTRIES;
    index_in_table = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (int'(lane_index[lane]) >= pass_entries) index_in_table = 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) map_valid |-> index_in_table)
  else $error("ndb_llr_mapper: lane index past the %0d entries of the pass's table", pass_entries);

  // The table that a pass read at its start holds until the pass ends, so a
  // commit or refit never lands in the middle of a pass
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_table
    llr_t [NBR_TABLE_ENTRIES-1:0] entries_q;
    logic                         mapping_q;

    always_ff @(posedge clk) begin
      entries_q <= slot_entries[s];
      mapping_q <= slot_busy[s] && slot_ready[s];
    end

    assert property (@(posedge clk) disable iff (!rst_n) mapping_q |-> slot_entries[s] == entries_q)
    else $error("ndb_llr_mapper: table of slot %0d changed during its pass", s);
  end

  // A pass reads a table of its own cell type
  logic                     loaded_q;
  logic                     loaded_slot_q;
  cell_type_e               loaded_cell_q;
  logic                     loaded_wide_q;
  logic                     loaded_nbr_q;
  logic       [INDEX_W-1:0] loaded_index;
  logic                     loaded_in_set;
  logic                     loaded_in_nbr;
  logic                     loaded_in_plain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= cmd_valid && cmd_ready;
    end
    loaded_slot_q <= load_slot;
    loaded_cell_q <= cmd_cell;
    loaded_wide_q <= (cmd_sense == SENSE_SOFT4);
    loaded_nbr_q  <= cmd_nbr;
  end

  // Store index range of each set, QLC tables behind the TLC ones
  function automatic logic in_store_set(input cell_type_e cell_type, input logic wide,
                                        input int unsigned index);
    case ({
      cell_type, wide
    })
      2'b00:   return index < TlcShort;
      2'b01:   return index < TlcWide;
      2'b10:   return (index >= TlcShort) && (index < TlcShort + QlcShort);
      default: return (index >= TlcWide) && (index < TlcWide + QlcWide);
    endcase
  endfunction

  assign loaded_index = slot_table[loaded_slot_q];
  assign loaded_in_nbr = int'(loaded_index) < NUM_DIES * PAGE_KINDS;
  assign loaded_in_plain = in_store_set(loaded_cell_q, loaded_wide_q, int'(loaded_index));
  assign loaded_in_set = loaded_nbr_q ? loaded_in_nbr : loaded_in_plain;

  assert property (@(posedge clk) disable iff (!rst_n) loaded_q |-> loaded_in_set)
  else
    $error(
        "ndb_llr_mapper: pass of cell type %0d reads store index %0d", loaded_cell_q, loaded_index
    );

  // A refit waits for its turn, which the same-cycle rule with commits needs
  assert property (@(posedge clk) disable iff (!rst_n) refit_valid && !refit_ready |=> refit_valid)
  else $error("ndb_llr_mapper: refit withdrawn before it was taken");

  // Only a register read answers with an error
  logic tbl_write_q;

  always_ff @(posedge clk) begin
    if (tbl_req_valid && tbl_req_ready) tbl_write_q <= tbl_req_write;
  end

  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_error |-> tbl_rsp_valid && !tbl_write_q)
  else $error("ndb_llr_mapper: table error on a response that is not a read");

  // Every read asks for at least the hard plane
  assert property (@(posedge clk) disable iff (!rst_n) pbuf_req_valid |-> pbuf_req_level_en[0])
  else $error("ndb_llr_mapper: plane read without the hard plane");

  // Count passes and register accesses in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passes_open <= '0;
      tbl_open    <= '0;
      writing_q   <= 1'b0;
      next_addr_q <= '0;
    end else begin
      passes_open <= passes_open + 2'(cmd_valid && cmd_ready) - 2'(done_valid);
      tbl_open    <= tbl_open + 2'(tbl_req_valid && tbl_req_ready) - 2'(tbl_rsp_valid);
      // A pass can end in the cycle the next one writes its first word
      if (llr_wr_valid) begin
        writing_q   <= (llr_wr_addr != word_addr_t'(LLR_WORDS - 1));
        next_addr_q <= (llr_wr_addr == word_addr_t'(LLR_WORDS - 1)) ? '0 : llr_wr_addr + 1'b1;
      end else if (done_valid) begin
        writing_q   <= 1'b0;
        next_addr_q <= '0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> passes_open != '0)
  else $error("ndb_llr_mapper: done without a pass");

  assert property (@(posedge clk) disable iff (!rst_n) passes_open <= 2'd2)
  else $error("ndb_llr_mapper: more than two passes accepted");

  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_valid |-> tbl_open != '0)
  else $error("ndb_llr_mapper: table response without request");

  // Write LLR words of a pass in column order
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_wr_valid |-> (llr_wr_addr == next_addr_q) || ((!writing_q || done_valid) && (llr_wr_addr == '0)))
  else $error("ndb_llr_mapper: LLR word %0d out of order", llr_wr_addr);

  assert property (@(posedge clk) disable iff (!rst_n) llr_wr_valid |-> int'(llr_wr_addr) < LLR_WORDS)
  else $error("ndb_llr_mapper: LLR write past the bank");

endmodule
