// Escalation queue against its mutated copy

module ndb_escalation_miter
  import ndb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shared inputs
    input logic                          req_valid,
    input job_id_t                       req_job,
    input esc_reason_e                   req_reason,
    input round_t                        req_rounds,
    input job_desc_t                     req_desc,
    input cell_type_e                    req_cell,
    input logic                          rsp_valid,
    input logic        [ROUND_REC_W-1:0] rsp_data,
    input logic                          rsp_error,
    input logic                          rd_req_valid,
    input logic        [   ESC_ID_W-1:0] rd_req_entry,
    input logic        [            5:0] rd_req_word,
    input cfg_t                          cfg,

    // Read data of both ring RAMs
    input logic [CRC_W+64-1:0] ram_rdata
);

  ndb_esc_if gold_esc ();
  ndb_hist_if gold_hist ();
  ndb_esc_rd_if gold_rd ();
  ndb_esc_if mutant_esc ();
  ndb_hist_if mutant_hist ();
  ndb_esc_rd_if mutant_rd ();

  logic    [ESC_ID_W:0] gold_tail;
  logic    [ESC_ID_W:0] mutant_tail;
  events_t              gold_events;
  events_t              mutant_events;

  // Only this flag has an initial value, so reset is forced in the first cycle
  logic                 first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  // Drive both copies alike
  assign gold_esc.req_valid    = req_valid;
  assign gold_esc.req_job      = req_job;
  assign gold_esc.req_reason   = req_reason;
  assign gold_esc.req_rounds   = req_rounds;
  assign gold_esc.req_desc     = req_desc;
  assign gold_esc.req_cell     = req_cell;
  assign gold_hist.rsp_valid   = rsp_valid;
  assign gold_hist.rsp_data    = rsp_data;
  assign gold_hist.rsp_error   = rsp_error;
  assign gold_rd.req_valid     = rd_req_valid;
  assign gold_rd.req_entry     = rd_req_entry;
  assign gold_rd.req_word      = rd_req_word;
  assign mutant_esc.req_valid  = req_valid;
  assign mutant_esc.req_job    = req_job;
  assign mutant_esc.req_reason = req_reason;
  assign mutant_esc.req_rounds = req_rounds;
  assign mutant_esc.req_desc   = req_desc;
  assign mutant_esc.req_cell   = req_cell;
  assign mutant_hist.rsp_valid = rsp_valid;
  assign mutant_hist.rsp_data  = rsp_data;
  assign mutant_hist.rsp_error = rsp_error;
  assign mutant_rd.req_valid   = rd_req_valid;
  assign mutant_rd.req_entry   = rd_req_entry;
  assign mutant_rd.req_word    = rd_req_word;

  ndb_escalation u_gold (
      .clk     (clk),
      .rst_n   (rst_n),
      .esc     (gold_esc),
      .hist    (gold_hist),
      .esc_rd  (gold_rd),
      .cfg     (cfg),
      .esc_tail(gold_tail),
      .events  (gold_events)
  );

  ndb_escalation_mutant u_mutant (
      .clk     (clk),
      .rst_n   (rst_n),
      .esc     (mutant_esc),
      .hist    (mutant_hist),
      .esc_rd  (mutant_rd),
      .cfg     (cfg),
      .esc_tail(mutant_tail),
      .events  (mutant_events)
  );

  // Compare every output
  logic outputs_same;

  assign outputs_same = (gold_esc.req_ready == mutant_esc.req_ready)
                      && (gold_esc.done_valid == mutant_esc.done_valid)
                      && (gold_esc.done_job == mutant_esc.done_job)
                      && (gold_hist.rd_valid == mutant_hist.rd_valid)
                      && (gold_hist.rd_job == mutant_hist.rd_job)
                      && (gold_hist.rd_round == mutant_hist.rd_round)
                      && (gold_rd.rsp_valid == mutant_rd.rsp_valid)
                      && (gold_rd.rsp_rdata == mutant_rd.rsp_rdata)
                      && (gold_rd.rsp_error == mutant_rd.rsp_error)
                      && (gold_tail == mutant_tail) && (gold_events == mutant_events);

  // Compare the RAM ports, which justifies tying the free read data
  logic ram_same;

  assign ram_same = (u_gold.u_ring.ram_en == u_mutant.u_ring.ram_en)
                  && (u_gold.u_ring.ram_we == u_mutant.u_ring.ram_we)
                  && (u_gold.u_ring.ram_addr == u_mutant.u_ring.ram_addr)
                  && (u_gold.u_ring.stage_word_q == u_mutant.u_ring.stage_word_q);

  // Compare every flop but the round part
  logic state_same;

  assign state_same = (u_gold.busy_q == u_mutant.busy_q)
                    && (u_gold.finishing_q == u_mutant.finishing_q)
                    && (u_gold.job_q == u_mutant.job_q)
                    && (u_gold.reason_q == u_mutant.reason_q)
                    && (u_gold.rounds_q == u_mutant.rounds_q)
                    && (u_gold.desc_q == u_mutant.desc_q)
                    && (u_gold.cell_q == u_mutant.cell_q)
                    && (u_gold.tail_q == u_mutant.tail_q)
                    && (u_gold.rd_valid_q == u_mutant.rd_valid_q)
                    && (u_gold.rd_round_q == u_mutant.rd_round_q)
                    && (u_gold.rd_next_q == u_mutant.rd_next_q)
                    && (u_gold.rd_outstanding_q == u_mutant.rd_outstanding_q)
                    && (u_gold.rd_all_issued_q == u_mutant.rd_all_issued_q)
                    && (u_gold.hold_valid_q == u_mutant.hold_valid_q)
                    && (u_gold.hold_data_q == u_mutant.hold_data_q)
                    && (u_gold.even_offsets_q == u_mutant.even_offsets_q)
                    && (u_gold.even_neighbor_q == u_mutant.even_neighbor_q)
                    && (u_gold.summary_done_q == u_mutant.summary_done_q)
                    && (u_gold.summary_q == u_mutant.summary_q)
                    && (u_gold.hist_error_q == u_mutant.hist_error_q)
                    && (u_gold.step_q == u_mutant.step_q)
                    && (u_gold.done_valid_q == u_mutant.done_valid_q)
                    && (u_gold.hist_error_pulse_q == u_mutant.hist_error_pulse_q)
                    && (u_gold.u_ring.filled_q == u_mutant.u_ring.filled_q)
                    && (u_gold.u_ring.stage_valid_q == u_mutant.u_ring.stage_valid_q)
                    && (u_gold.u_ring.stage_addr_q == u_mutant.u_ring.stage_addr_q)
                    && (u_gold.u_ring.stage_word_q == u_mutant.u_ring.stage_word_q)
                    && (u_gold.u_ring.read_valid_q == u_mutant.u_ring.read_valid_q)
                    && (u_gold.u_ring.read_from_ram_q == u_mutant.u_ring.read_from_ram_q)
                    && (u_gold.u_ring.read_high_q == u_mutant.u_ring.read_high_q)
                    && (u_gold.u_ring.rsp_valid_q == u_mutant.u_ring.rsp_valid_q)
                    && (u_gold.u_ring.rsp_rdata_q == u_mutant.u_ring.rsp_rdata_q)
                    && (u_gold.u_ring.rsp_error_q == u_mutant.u_ring.rsp_error_q);

  // The round parts may differ only before the first pair of a report
  logic part_same;
  logic part_hidden;

  assign part_same   = (u_gold.part_q == u_mutant.part_q);
  assign part_hidden = (u_gold.step_q == '0);

  // Start both copies from one power-up state, then reset them
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
      assume (state_same && part_same);
    end
  end

  // Outputs, RAM ports and the invariants that carry the induction
  always_comb begin
    assert (outputs_same);
    assert (ram_same);
    assert (state_same);
    assert (part_same || part_hidden);
  end

endmodule
