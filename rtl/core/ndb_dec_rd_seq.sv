// Read-phase sequencer

module ndb_dec_rd_seq
  import ndb_pkg::*;
  import ndb_dec_core_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic    [ITER_W-1:0] iter_cap,
    input  logic                 halt,
    // Posterior writes that release a column
    input  logic                 clear_valid,
    input  logic    [ COL_W-1:0] clear_column,
    // Room downstream
    input  logic                 fifo_room,
    input  logic                 held_room,
    output logic                 issue_valid,
    output rd_ctl_t              issue_ctl,
    output logic                 issue_iter_start,
    output logic    [ITER_W-1:0] issue_iter,
    output logic                 issue_layer_end,
    output logic                 pending_hit,
    output logic                 hazard_stall
);

  import ndb_code_pkg::*;

  localparam int unsigned LastIndex = CODE_CIRCULANTS - 1;
  localparam int unsigned LastLayer = CODE_LAYERS - 1;

  logic                            active;
  logic                            check;
  logic         [     SCHED_W-1:0] index;
  edge_t                           edge_index;
  logic         [     LAYER_W-1:0] layer;
  logic         [      ITER_W-1:0] iter;
  logic         [CODE_COLUMNS-1:0] pending;
  logic         [  (1<<COL_W)-1:0] pending_padded;
  /* verilator lint_off UNUSEDSIGNAL */
  // The read side has no use for the last_in_iter flag
  sched_entry_t                    entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            from_llr;
  logic                            column_pending;
  logic                            go;

  // Walk the schedule entries
  ndb_dec_sched_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .advance      (go),
      .advance_ahead(go),
      .index        (index),
      .entry        (entry)
  );

  // Hold back a column whose write is pending, and keep room in the FIFO and the held sets
  // The pending bits are padded to every column number, so no select leaves them.
  assign from_llr = (iter == '0) && entry.first_in_iter && !check;
  assign pending_padded = (1 << COL_W)'(pending);
  assign column_pending = pending_padded[entry.column];
  assign hazard_stall = active && !halt && !from_llr && column_pending;
  assign go = active && !halt && !hazard_stall
      && (check || (fifo_room && (held_room || !entry.layer_last)));

  // Walk the schedule, then the check pass after the last iteration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      check      <= 1'b0;
      edge_index <= '0;
      layer      <= '0;
      iter       <= '0;
    end else if (start) begin
      active     <= 1'b1;
      check      <= 1'b0;
      edge_index <= '0;
      layer      <= '0;
      iter       <= '0;
    end else begin
      if (halt) active <= 1'b0;
      if (go) begin
        if (entry.layer_last) begin
          edge_index <= '0;
          layer      <= (layer == LAYER_W'(LastLayer)) ? '0 : layer + 1'b1;
        end else begin
          edge_index <= edge_index + 1'b1;
        end
        if (index == SCHED_W'(LastIndex)) begin
          if (check) active <= 1'b0;
          else if (iter + 1'b1 == iter_cap) check <= 1'b1;
          else iter <= iter + 1'b1;
        end
      end
    end
  end

  // Mark a column from its read until its write lands
  for (genvar column = 0; column < CODE_COLUMNS; column++) begin : g_pending
    always_ff @(posedge clk) begin
      if (!rst_n || start) pending[column] <= 1'b0;
      else if (go && !check && (entry.column == COL_W'(column))) pending[column] <= 1'b1;
      else if (clear_valid && (clear_column == COL_W'(column))) pending[column] <= 1'b0;
    end
  end

  assign issue_valid = go;
  assign issue_ctl = '{
          column: entry.column,
          rot: check ? entry.shift_check : (from_llr ? entry.shift : entry.shift_rel),
          from_llr: from_llr,
          check: check,
          iter0: (iter == '0) && !check,
          layer_first: (edge_index == '0),
          layer_last: entry.layer_last,
          edge_index: edge_index,
          sched: index,
          layer: layer
      };
  assign issue_iter_start = go && !check && (index == '0);
  assign issue_iter = iter;
  assign issue_layer_end = go && !check && entry.layer_last;
  assign pending_hit = go && !from_llr && column_pending;

endmodule
