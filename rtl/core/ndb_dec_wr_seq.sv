// Write-phase sequencer

module ndb_dec_wr_seq
  import ndb_pkg::*;
  import ndb_dec_core_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          start,
    input  logic          halt,
    input  logic          finalized,
    output logic          issue_valid,
    output wr_ctl_t       issue_ctl,
    output logic          phase_start,
    output logic          phase_active,
    output logic    [1:0] layers_ready
);

  import ndb_code_pkg::*;

  localparam int unsigned LastLayer = CODE_LAYERS - 1;

  logic         [SCHED_W-1:0] index;
  edge_t                      edge_index;
  logic         [LAYER_W-1:0] layer;
  logic         [ ITER_W-1:0] iter;
  logic         [  SEQ_W-1:0] seq;
  logic                       set;
  logic                       active;
  /* verilator lint_off UNUSEDSIGNAL */
  // The write side needs only the column, the shift and the layer end
  sched_entry_t               entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       go;

  ndb_dec_sched_walk u_walk (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start),
      .advance(go),
      .index  (index),
      .entry  (entry)
  );

  // Run a write phase once its layer is finalized, one phase after the other
  assign go = !halt && (active || (layers_ready != '0));
  assign phase_start = go && !active;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      edge_index   <= '0;
      layer        <= '0;
      iter         <= '0;
      seq          <= '0;
      set          <= 1'b0;
      active       <= 1'b0;
      layers_ready <= '0;
    end else begin
      if (go) begin
        if (entry.layer_last) begin
          active     <= 1'b0;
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
          active     <= 1'b1;
          edge_index <= edge_index + 1'b1;
        end
      end
      case ({
        finalized, phase_start
      })
        2'b10:   layers_ready <= layers_ready + 1'b1;
        2'b01:   layers_ready <= layers_ready - 1'b1;
        default: layers_ready <= layers_ready;
      endcase
    end
  end

  assign issue_valid = go;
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
  assign phase_active = active;

endmodule
