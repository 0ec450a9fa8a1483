// Decode scheduler checker

module ndb_dec_sched_checker
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_CORES = MAX_CORES
) (
    input logic clk,
    input logic rst_n,

    // Bank state, two bits a bank
    input logic [NUM_CORES-1:0][BANKS_PER_CORE-1:0][1:0] llr_state,
    input logic [NUM_CORES-1:0][BANKS_PER_CORE-1:0][1:0] hd_state,

    input logic            map_cmd_valid,
    input logic            map_cmd_ready,
    input logic     [63:0] map_cmd_payload,
    input logic            map_done_valid,
    input core_id_t        map_done_core,
    input bank_id_t        map_done_bank,

    input logic     llr_wr_valid,
    input core_id_t llr_wr_core,
    input bank_id_t llr_wr_bank,
    input logic     llr_rd_valid[NUM_CORES],
    input bank_id_t llr_rd_bank [NUM_CORES],
    input logic     hd_wr_valid [NUM_CORES],
    input bank_id_t hd_wr_bank  [NUM_CORES],

    input logic     start_valid   [NUM_CORES],
    input logic     start_ready   [NUM_CORES],
    input bank_id_t start_llr_bank[NUM_CORES],
    input bank_id_t start_hd_bank [NUM_CORES],
    input job_id_t  start_job     [NUM_CORES],
    input logic     llr_done      [NUM_CORES],
    input logic     done_valid    [NUM_CORES],

    input logic     rd_valid    [4],
    input logic     rd_ready    [4],
    input core_id_t rd_core     [4],
    input bank_id_t rd_bank     [4],
    input logic     rd_rsp_valid[4],

    input logic     rel_valid,
    input core_id_t rel_core,
    input bank_id_t rel_bank,

    input logic       req_ready,
    input logic       map_evt_valid,
    input logic       dec_evt_valid,
    input logic       hist_rsp_valid,
    input logic [4:0] hist_queue_count
);

  localparam logic [1:0] LlrFree = 2'd0;
  localparam logic [1:0] LlrMapping = 2'd1;
  localparam logic [1:0] LlrFilled = 2'd2;
  localparam logic [1:0] LlrDecoding = 2'd3;
  localparam logic [1:0] HdDecoding = 2'd1;
  localparam logic [1:0] HdOwned = 2'd2;

  function automatic logic any_state(input logic [BANKS_PER_CORE-1:0][1:0] states,
                                     input logic [1:0] state);
    logic hit;
    hit = 1'b0;
    for (int b = 0; b < BANKS_PER_CORE; b++) hit = hit | (states[b] == state);
    return hit;
  endfunction

  // Keep ready and valid outputs low in reset
  assert property (@(posedge clk) !rst_n |-> !req_ready && !map_cmd_valid && !map_evt_valid && !dec_evt_valid
                                             && !hist_rsp_valid)
  else $error("ndb_dec_sched: ready or valid output high in reset");

  // Hold a mapping command until it is taken
  assert property (@(posedge clk) disable iff (!rst_n)
      map_cmd_valid && !map_cmd_ready |=> map_cmd_valid && $stable(
      map_cmd_payload
  ))
  else $error("ndb_dec_sched: mapping command dropped or changed before it was taken");

  // The mapper writes and finishes only a bank that is being mapped
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_wr_valid |-> llr_state[llr_wr_core][llr_wr_bank] == LlrMapping)
  else $error("ndb_dec_sched: LLR write to a bank that is not being mapped");

  assert property (@(posedge clk) disable iff (!rst_n)
      map_done_valid |-> llr_state[map_done_core][map_done_bank] == LlrMapping)
  else $error("ndb_dec_sched: mapping done for a bank that is not being mapped");

  // History queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n) hist_queue_count <= 5'd16)
  else $error("ndb_dec_sched: history queue overflow");

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    logic [2*BANK_ID_W+JOB_ID_W-1:0] start_word;
    logic [2*BANK_ID_W+JOB_ID_W-1:0] start_word_q;

    // Keep the last start payload, to compare across a wait
    assign start_word = {start_llr_bank[c], start_hd_bank[c], start_job[c]};

    always_ff @(posedge clk) start_word_q <= start_word;

    assert property (@(posedge clk) !rst_n |-> !start_valid[c])
    else $error("ndb_dec_sched: start valid in reset");

    // Hold a start until the core takes it
    assert property (@(posedge clk) disable iff (!rst_n)
        start_valid[c] && !start_ready[c] |=> start_valid[c]
        && (start_word == start_word_q))
    else $error("ndb_dec_sched: start of core %0d dropped or changed before it was taken", c);

    // A start names banks reserved for it
    assert property (@(posedge clk) disable iff (!rst_n)
        start_valid[c] |-> llr_state[c][start_llr_bank[c]] == LlrDecoding
                           && hd_state[c][start_hd_bank[c]] == HdDecoding)
    else $error("ndb_dec_sched: start of core %0d with banks it does not own", c);

    // The core reads and writes only banks of its decodes
    assert property (@(posedge clk) disable iff (!rst_n)
        llr_rd_valid[c] |-> llr_state[c][llr_rd_bank[c]] == LlrDecoding)
    else $error("ndb_dec_sched: core %0d reads an LLR bank it does not decode", c);

    assert property (@(posedge clk) disable iff (!rst_n)
        hd_wr_valid[c] |-> hd_state[c][hd_wr_bank[c]] == HdDecoding)
    else $error("ndb_dec_sched: core %0d writes a hard-decision bank it does not decode", c);

    assert property (@(posedge clk) disable iff (!rst_n) llr_done[c] |-> any_state(
        llr_state[c], LlrDecoding
    ))
    else $error("ndb_dec_sched: LLR done of core %0d with no decode", c);

    assert property (@(posedge clk) disable iff (!rst_n) done_valid[c] |-> any_state(
        hd_state[c], HdDecoding
    ))
    else $error("ndb_dec_sched: result of core %0d with no decode", c);

    // Both banks of one core never both map at once with the core idle
    assert property (@(posedge clk) disable iff (!rst_n)
        llr_wr_valid && (llr_wr_core == core_id_t'(c)) && llr_rd_valid[c] |-> llr_wr_bank != llr_rd_bank[c])
    else $error("ndb_dec_sched: LLR bank of core %0d read and written at once", c);
  end

  for (genvar r = 0; r < 4; r++) begin : g_reader
    assert property (@(posedge clk) !rst_n |-> !rd_ready[r])
    else $error("ndb_dec_sched: reader %0d ready or response in reset", r);

    // Readers see only banks that their job owns
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid[r] && rd_ready[r] |-> (int'(rd_core[r]) < NUM_CORES) && hd_state[rd_core[r]][rd_bank[r]] == HdOwned)
    else $error("ndb_dec_sched: reader %0d reads a hard-decision bank that no job owns", r);

    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid[r] && rd_ready[r] |-> ##(HD_RD_LATENCY) rd_rsp_valid[r])
    else $error("ndb_dec_sched: reader %0d not answered in time", r);

    assert property (@(posedge clk) disable iff (!rst_n) rd_ready[r] |-> rd_valid[r])
    else $error("ndb_dec_sched: ready without request on reader %0d", r);
  end

  // Release only an owned bank
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> (int'(rel_core) < NUM_CORES) && hd_state[rel_core][rel_bank] == HdOwned)
  else $error("ndb_dec_sched: release of a hard-decision bank that no job owns");

  // Keep an LLR bank free while nothing maps into it
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_wr_valid |-> llr_state[llr_wr_core][llr_wr_bank] != LlrFree)
  else $error("ndb_dec_sched: LLR write to a free bank");

  // Map onto the free core that holds the fewest codewords, the lower on a tie
  function automatic int unsigned held(input logic [BANKS_PER_CORE-1:0][1:0] llr,
                                       input logic [BANKS_PER_CORE-1:0][1:0] hd);
    int unsigned count;
    count = 0;
    for (int b = 0; b < BANKS_PER_CORE; b++) begin
      if (llr[b] == LlrMapping || llr[b] == LlrFilled) count++;
      if (hd[b] == HdDecoding) count++;
    end
    return count;
  endfunction

  int unsigned held_q   [NUM_CORES];
  logic        free_q   [NUM_CORES];
  logic        mapping_q[NUM_CORES];
  logic        map_start[NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_pick
    always_ff @(posedge clk) begin
      held_q[c]    <= held(llr_state[c], hd_state[c]);
      free_q[c]    <= any_state(llr_state[c], LlrFree);
      mapping_q[c] <= any_state(llr_state[c], LlrMapping);
    end

    assign map_start[c] = any_state(llr_state[c], LlrMapping) && !mapping_q[c];

    for (genvar k = 0; k < NUM_CORES; k++) begin : g_other
      if (k != c) begin : g_check
        assert property (@(posedge clk) disable iff (!rst_n) $past(
            rst_n
        ) && map_start[c] && free_q[k] |-> (k < c) ? held_q[k] > held_q[c] : held_q[k] >= held_q[c])
        else $error("ndb_dec_sched: codeword mapped onto core %0d while core %0d held fewer", c, k);
      end
    end
  end

endmodule
