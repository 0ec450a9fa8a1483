// Write-phase sequencer

module ndb_dec_wr_seq
  import ndb_pkg::*;
  import ndb_dec_core_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    // Copies of the halt, one for each copy of the advance
    input  logic    [WR_GO_COPIES-1:0] halt,
    input  logic                       finalized,
    output logic                       issue_valid,
    output wr_ctl_t                    issue_ctl,
    // Copies of issue_valid for the core's counters and each FIFO group
    output logic                       issue_count,
    output logic    [ FIFO_GROUPS-1:0] issue_fifo,
    output logic                       phase_start,
    output logic                       phase_active,
    output logic    [             1:0] layers_ready
);

  import ndb_code_pkg::*;

  localparam int unsigned LastLayer = CODE_LAYERS - 1;

  logic         [     SCHED_W-1:0] index;
  edge_t                           edge_index;
  logic         [     LAYER_W-1:0] layer;
  logic         [      ITER_W-1:0] iter;
  logic         [       SEQ_W-1:0] seq;
  logic                            set;
  /* verilator lint_off UNUSEDSIGNAL */
  // The write side needs only the column, the shift and the layer end
  sched_entry_t                    entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [WR_GO_COPIES-1:0] go;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the state group's phase leaves the module, the other copies serve
  // their own advance
  logic         [WR_GO_COPIES-1:0] active;
  logic         [WR_GO_COPIES-1:0] phase_starts;
  logic         [             1:0] ready        [WR_GO_COPIES];
  /* verilator lint_on UNUSEDSIGNAL */

  ndb_dec_sched_walk u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .advance      (go[WR_GO_ENTRY]),
      .advance_ahead(go[WR_GO_AHEAD]),
      .index        (index),
      .entry        (entry)
  );

  // Run a write phase once its layer is finalized, one phase after the other
  // The advance fans out to the walk, the sequencer state, the core's counters
  // and every FIFO tile, so each group computes its own copy from its own halt,
  // phase and ready count. The copies carry keep so that synthesis does not
  // merge them back.
  for (genvar copy = 0; copy < WR_GO_COPIES; copy++) begin : g_go
    (* keep *)logic       active_copy;
    (* keep *)logic [1:0] ready_copy;

    assign go[copy] = !halt[copy] && (active_copy || (ready_copy != '0));
    assign phase_starts[copy] = go[copy] && !active_copy;

    always_ff @(posedge clk) begin
      if (!rst_n || start) begin
        active_copy <= 1'b0;
        ready_copy  <= '0;
      end else begin
        if (go[copy]) active_copy <= !entry.layer_last;
        case ({
          finalized, phase_starts[copy]
        })
          2'b10:   ready_copy <= ready_copy + 1'b1;
          2'b01:   ready_copy <= ready_copy - 1'b1;
          default: ready_copy <= ready_copy;
        endcase
      end
    end

    assign active[copy] = active_copy;
    assign ready[copy]  = ready_copy;
  end

  // Step the layer, iteration and sequence number
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      edge_index <= '0;
      layer      <= '0;
      iter       <= '0;
      seq        <= '0;
      set        <= 1'b0;
    end else if (go[WR_GO_STATE]) begin
      if (entry.layer_last) begin
        edge_index <= '0;
        set        <= !set;
        seq        <= seq + 1'b1;
        if (layer == LAYER_W'(LastLayer)) begin
          layer <= '0;
          iter  <= iter + 1'b1;
        end else begin
          layer <= layer + 1'b1;
        end
      end else begin
        edge_index <= edge_index + 1'b1;
      end
    end
  end

  assign issue_valid = go[WR_GO_STATE];
  assign issue_count = go[WR_GO_COUNT];
  assign issue_fifo = go[WR_GO_FIFO+:FIFO_GROUPS];
  assign issue_ctl = '{
          column: entry.column,
          shift: entry.shift,
          layer_first: (edge_index == '0),
          layer_last: entry.layer_last,
          edge_index: edge_index,
          sched: index,
          set: set,
          seq: seq,
          iter: iter,
          iter_end: (layer == LAYER_W'(LastLayer))
      };
  assign phase_start = phase_starts[WR_GO_STATE];
  assign phase_active = active[WR_GO_STATE];
  assign layers_ready = ready[WR_GO_STATE];

endmodule
