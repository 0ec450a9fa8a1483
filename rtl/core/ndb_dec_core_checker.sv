// Decoder core checker

module ndb_dec_core_checker
  import ndb_dec_core_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start_valid,
    input logic                    start_ready,
    input logic                    start,
    input logic                    done_valid,
    input logic                    fifo_push,
    input logic                    fifo_pop,
    input logic [ FIFO_GROUPS-1:0] fifo_push_copies,
    input logic [ FIFO_GROUPS-1:0] fifo_pop_copies,
    input logic [WR_GO_COPIES-1:0] wr_halt_copies,
    input logic                    wr_issue_count,
    input logic                    fifo_full,
    input logic                    fifo_empty,
    input logic [    FIFO_PTR_W:0] fifo_count,
    input logic                    rd_push_issue,
    input logic [    FIFO_PTR_W:0] fifo_committed,
    input logic                    wr_issue,
    input logic                    wr_phase_start,
    input logic                    wr_phase_active,
    input logic                    fin_valid,
    input logic [             1:0] layers_ready,
    input logic                    rd_layer_end,
    input logic                    pending_hit,
    input logic                    v2c_overrange,
    input logic                    post_overrange,
    input logic                    fine_overrange,
    input logic                    llr_expected,
    input logic                    llr_rsp_valid,
    input logic                    hd_valid
);

  // Longest span from a layer's last read to its first write
  localparam int MaxReadToWrite = 40;

  logic                  gap_running;
  logic [           7:0] gap;
  logic [FIFO_PTR_W+1:0] reads_in_flight;

  // v2c FIFO
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full)
  else $error("ndb_dec_core: v2c FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty)
  else $error("ndb_dec_core: v2c FIFO underflow");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= (FIFO_PTR_W + 1)'(FIFO_DEPTH))
  else $error("ndb_dec_core: v2c FIFO count %0d past its depth", fifo_count);

  // Count reads that will push a FIFO entry, since the FIFO reservation must
  // cover exactly those and the entries already held
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      reads_in_flight <= '0;
    end else begin
      reads_in_flight <= reads_in_flight + (FIFO_PTR_W + 2)'(rd_push_issue)
                       - (FIFO_PTR_W + 2)'(fifo_push);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || start)
      (FIFO_PTR_W + 2)'(fifo_committed) == (FIFO_PTR_W + 2)'(fifo_count) + reads_in_flight)
  else $error("ndb_dec_core: FIFO reservation %0d is not the %0d entries and %0d reads in flight",
              fifo_committed, fifo_count, reads_in_flight);

  // Register copies of one control agree
  assert property (@(posedge clk) disable iff (!rst_n)
      (fifo_push_copies == '0) || (fifo_push_copies == '1))
  else $error("ndb_dec_core: v2c FIFO push copies disagree");

  assert property (@(posedge clk) disable iff (!rst_n)
      (fifo_pop_copies == {FIFO_GROUPS{wr_issue}}) && (wr_issue_count == wr_issue))
  else $error("ndb_dec_core: write sequencer advance copies disagree");

  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_halt_copies == '0) || (wr_halt_copies == '1))
  else $error("ndb_dec_core: halt copies disagree");

  // Write phases, one at a time, and the held check-node state
  assert property (@(posedge clk) disable iff (!rst_n) wr_phase_start |-> !wr_phase_active)
  else $error("ndb_dec_core: write phase started while another runs");

  assert property (@(posedge clk) disable iff (!rst_n) wr_phase_start |-> wr_issue)
  else $error("ndb_dec_core: write phase started without a circulant");

  assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid |-> (3'(layers_ready) + 3'(wr_phase_active)) < 3'd2)
  else $error("ndb_dec_core: finalize overwrote held state still in use");

  // Read-after-write hazard
  assert property (@(posedge clk) disable iff (!rst_n) !pending_hit)
  else $error("ndb_dec_core: read of a column with a pending write");

  // No message or posterior needs saturation
  assert property (@(posedge clk) disable iff (!rst_n) !v2c_overrange)
  else $error("ndb_dec_core: v2c message past the code's range");

  assert property (@(posedge clk) disable iff (!rst_n) !post_overrange)
  else $error("ndb_dec_core: posterior saturated");

  assert property (@(posedge clk) disable iff (!rst_n) !fine_overrange)
  else $error("ndb_dec_core: corrected-mode running magnitude past its range");

  // LLR bank latency
  assert property (@(posedge clk) disable iff (!rst_n) llr_expected |-> llr_rsp_valid)
  else $error("ndb_dec_core: LLR response missing at the fixed latency");

  // Start and done handshakes
  assert property (@(posedge clk) !rst_n |-> !start_ready)
  else $error("ndb_dec_core: start_ready high in reset");

  assert property (@(posedge clk) disable iff (!rst_n) start |-> start_valid && start_ready)
  else $error("ndb_dec_core: decode started without the handshake");

  assert property (@(posedge clk) disable iff (!rst_n) start_ready |-> !hd_valid)
  else $error("ndb_dec_core: hard-decision write while idle");

  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid)
  else $error("ndb_dec_core: done_valid longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !start_ready)
  else $error("ndb_dec_core: done while accepting a decode");

  // Time from a layer's last read to its first write
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      gap_running <= 1'b0;
      gap         <= '0;
    end else if (rd_layer_end && !(wr_phase_start && gap_running)) begin
      gap_running <= 1'b1;
      gap         <= '0;
    end else if (wr_phase_start) begin
      gap_running <= 1'b0;
    end else if (gap_running && (gap != '1)) begin
      gap <= gap + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      wr_phase_start && gap_running |-> gap < 8'(MaxReadToWrite))
  else $error("ndb_dec_core: %0d cycles from a layer's last read to its first write", gap);

endmodule
