// Estimator checker

module ndb_estimator_checker
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_JOBS = MAX_JOBS
) (
    input logic clk,
    input logic rst_n,

    input logic                              upd_valid,
    input est_upd_e                          upd_event,
    input job_id_t                           upd_job,
    input page_kind_t                        upd_kind,
    input read_offsets_t                     upd_offsets,
    input logic                              qry_next_valid,
    input logic          [RETRY_INDEX_W-1:0] qry_next_retry,

    input logic          refit_valid,
    input logic          refit_ready,
    input job_id_t       refit_job,
    input cell_type_e    refit_cell,
    input sense_count_e  refit_sense,
    input logic          refit_nbr,
    input logic          done_valid,
    input logic          done_ready,
    input job_id_t       done_job,
    input refit_status_e done_status,

    input logic                        hd_req_valid,
    input logic                        hd_req_ready,
    input word_addr_t                  hd_req_addr,
    input logic                        hd_rsp_valid,
    input logic                        pbuf_req_valid,
    input logic       [MAX_PLANES-1:0] pbuf_req_level_en,
    input word_addr_t                  pbuf_req_addr,
    input logic                        pbuf_rsp_valid,

    input logic                                 table_valid,
    input logic                                 table_ready,
    input logic                                 table_refused,
    input llr_t         [NBR_TABLE_ENTRIES-1:0] table_entries,
    input logic         [NBR_TABLE_ENTRIES-1:0] table_keep,
    input logic                                 table_nbr,
    input logic         [            DIE_W-1:0] table_die,
    input page_type_e                           table_page_type,
    input cell_type_e                           table_cell,
    input sense_count_e                         table_sense,
    input logic         [           ONES_W-1:0] cell_zeros     [NBR_TABLE_ENTRIES],
    input logic         [           ONES_W-1:0] cell_ones      [NBR_TABLE_ENTRIES]
);

  localparam int unsigned OpenW = 2;
  localparam int unsigned ReadsW = 3;

  logic                         refit_open_q;
  job_id_t                      refit_job_q;
  logic            [ReadsW-1:0] hd_reads_q;
  logic            [ReadsW-1:0] pbuf_reads_q;
  logic                         table_sent_q;
  cell_type_e                   refit_cell_q;
  logic                         refit_nbr_q;
  int unsigned                  table_size;
  logic                         kind_known_q  [NUM_JOBS];
  page_kind_t                   kind_q        [NUM_JOBS];
  page_kind_t                   offsets_kind;
  threshold_mask_t              offsets_mask;
  logic                         offsets_known;

  // Keep ready and valid outputs low in reset
  assert property (@(posedge clk) !rst_n |-> !refit_ready && !done_valid && !hd_req_valid && !pbuf_req_valid
                                             && !table_valid)
  else $error("ndb_estimator: ready or valid output high in reset");

  // Statistics name a job of the build, and entry 0 is never offered again
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> int'(upd_job) < NUM_JOBS)
  else $error("ndb_estimator: update of job %0d past the job table", upd_job);

  assert property (@(posedge clk) disable iff (!rst_n) qry_next_valid |-> qry_next_retry != '0)
  else $error("ndb_estimator: entry 0 offered as a retry");

  // Keep the kind of every started job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < NUM_JOBS; j++) kind_known_q[j] <= 1'b0;
    end else if (upd_valid && (upd_event == EST_UPD_START)) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (upd_job == JOB_ID_W'(j)) kind_known_q[j] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid && (upd_event == EST_UPD_START)) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (upd_job == JOB_ID_W'(j)) kind_q[j] <= upd_kind;
      end
    end
  end

  // Look up the kind that the update's offsets belong to
  always_comb begin
    offsets_kind  = upd_kind;
    offsets_known = (upd_event == EST_UPD_START);
    if (upd_event != EST_UPD_START) begin
      for (int j = 0; j < NUM_JOBS; j++) begin
        if (upd_job == JOB_ID_W'(j)) begin
          offsets_kind  = kind_q[j];
          offsets_known = kind_known_q[j];
        end
      end
    end
  end

  assign offsets_mask = threshold_mask(offsets_kind);

  assert property (@(posedge clk) disable iff (!rst_n)
      upd_valid && (upd_event == EST_UPD_START) |-> int'(upd_kind) < PAGE_KINDS)
  else $error("ndb_estimator: job %0d started with page kind %0d", upd_job, upd_kind);

  // The last key is taken unmasked, so the sent offsets of thresholds that
  // the page lacks must arrive as 0
  for (genvar k = 0; k < THRESHOLDS; k++) begin : g_absent_offset
    assert property (@(posedge clk) disable iff (!rst_n)
        upd_valid && ((upd_event == EST_UPD_START) || (upd_event == EST_UPD_ONES)) && offsets_known
        && !offsets_mask[k] |-> upd_offsets[k] == '0)
    else
      $error(
          "ndb_estimator: job %0d kind %0d sent offset %0d on absent threshold %0d",
          upd_job,
          offsets_kind,
          upd_offsets[k],
          k
      );
  end

  // Track the refit in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refit_open_q <= 1'b0;
      table_sent_q <= 1'b0;
    end else begin
      if (refit_valid && refit_ready) begin
        refit_open_q <= 1'b1;
        table_sent_q <= 1'b0;
      end else if (done_valid && done_ready) begin
        refit_open_q <= 1'b0;
      end
      if (table_valid && table_ready && !table_refused) table_sent_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (refit_valid && refit_ready) begin
      refit_job_q  <= refit_job;
      refit_cell_q <= refit_cell;
      refit_nbr_q  <= refit_nbr;
    end
  end

  // One refit at a time, each with one done
  assert property (@(posedge clk) disable iff (!rst_n) refit_ready |-> !refit_open_q)
  else $error("ndb_estimator: second refit taken while one is open");

  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> refit_open_q && (done_job == refit_job_q))
  else $error("ndb_estimator: done for job %0d without its refit", done_job);

  assert property (@(posedge clk) disable iff (!rst_n) refit_valid && refit_ready |-> refit_sense != SENSE_NONE)
  else $error("ndb_estimator: refit without a sense count");

  // A neighbor round reads three or four levels
  assert property (@(posedge clk) disable iff (!rst_n)
      refit_valid && refit_ready && refit_nbr |-> (refit_sense == SENSE_SOFT3) || (refit_sense == SENSE_SOFT4))
  else $error("ndb_estimator: neighbor refit of sense count %0d", refit_sense);

  // A table is sent only by an applied refit, before its done
  assert property (@(posedge clk) disable iff (!rst_n) table_valid |-> refit_open_q && !table_sent_q)
  else $error("ndb_estimator: table offered outside a refit");

  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> (done_status != 2'd3) && (table_sent_q == (done_status == REFIT_APPLIED)))
  else $error("ndb_estimator: done status %0d disagrees with the table sent", done_status);

  // Hold a valid and its payload until ready
  assert property (@(posedge clk) disable iff (!rst_n)
      table_valid && !table_ready |=> table_valid && $stable(
      table_entries
  ) && $stable(
      table_die
  ) && $stable(
      table_page_type
  ) && $stable(
      table_cell
  ) && $stable(
      table_sense
  ) && $stable(
      table_nbr
  ) && $stable(
      table_keep
  ))
  else $error("ndb_estimator: table dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done_job
  ) && $stable(
      done_status
  ))
  else $error("ndb_estimator: done dropped or changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      hd_req_valid && !hd_req_ready |=> hd_req_valid && $stable(
      hd_req_addr
  ))
  else $error("ndb_estimator: bank read dropped or moved before ready");

  // A table names the cell type of its refit
  assert property (@(posedge clk) disable iff (!rst_n) table_valid |-> table_cell == refit_cell_q)
  else $error("ndb_estimator: table for cell type %0d, refit of %0d", table_cell, refit_cell_q);

  // A table is of the refit's kind, plain or neighbor
  assert property (@(posedge clk) disable iff (!rst_n) table_valid |-> table_nbr == refit_nbr_q)
  else $error("ndb_estimator: table neighbor flag %0d, refit of %0d", table_nbr, refit_nbr_q);

  // Size the table: 8 or 16 plain entries, 16 or 32 neighbor
  always_comb begin
    if (table_nbr)
      table_size = (table_sense == SENSE_SOFT4) ? NBR_TABLE_ENTRIES : NBR_SHORT_ENTRIES;
    else table_size = (table_sense == SENSE_SOFT4) ? LLR_TABLE_ENTRIES : SHORT_TABLE_ENTRIES;
  end

  // Table entries stay in the channel LLR range
  for (genvar b = 0; b < NBR_TABLE_ENTRIES; b++) begin : g_entry
    assert property (@(posedge clk) disable iff (!rst_n)
        table_valid |-> (table_entries[b] >= -llr_t'(LLR_MAX)) && (table_entries[b] <= llr_t'(LLR_MAX)))
    else $error("ndb_estimator: bin %0d LLR %0d out of range", b, table_entries[b]);

    // Leave the entries above the table at 0, and never keep them
    assert property (@(posedge clk) disable iff (!rst_n)
        table_valid && (b >= table_size) |-> (table_entries[b] == '0) && !table_keep[b])
    else
      $error(
          "ndb_estimator: table of %0d entries with bin %0d LLR %0d",
          table_size,
          b,
          table_entries[b]
      );

    // Keep exactly the neighbor indexes that too few cells reached
    assert property (@(posedge clk) disable iff (!rst_n)
        table_valid && table_nbr && (b < table_size)
        |-> (table_keep[b] == ((ONES_W + 1)'(cell_zeros[b]) + (ONES_W + 1)'(cell_ones[b])
            < (ONES_W + 1)'(NBR_MIN_CELLS))))
    else
      $error(
          "ndb_estimator: bin %0d keep %0d with %0d and %0d cells",
          b,
          table_keep[b],
          cell_zeros[b],
          cell_ones[b]
      );

    // A kept entry carries 0, and only a neighbor table keeps entries
    assert property (@(posedge clk) disable iff (!rst_n)
        table_valid && table_keep[b] |-> table_nbr && (table_entries[b] == '0))
    else
      $error("ndb_estimator: bin %0d kept in a plain table or with LLR %0d", b, table_entries[b]);
  end

  // Read only the information words, with the hard plane, inside a refit
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_req_valid |-> refit_open_q && (int'(hd_req_addr) < HD_WORDS))
  else $error("ndb_estimator: bank read of word %0d", hd_req_addr);

  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_req_valid |-> refit_open_q && pbuf_req_level_en[0] && (int'(pbuf_req_addr) < HD_WORDS))
  else $error("ndb_estimator: plane read of word %0d", pbuf_req_addr);

  // Read the neighbor and parity planes exactly in a neighbor refit
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_req_valid |-> (pbuf_req_level_en[PLANE_NEIGHBOR] == refit_nbr_q)
                         && (pbuf_req_level_en[PLANE_PARITY] == refit_nbr_q))
  else
    $error(
        "ndb_estimator: plane read enables %b in a refit with neighbor flag %0d",
        pbuf_req_level_en,
        refit_nbr_q
    );

  // Count reads in flight, which end before the refit does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hd_reads_q   <= '0;
      pbuf_reads_q <= '0;
    end else begin
      hd_reads_q   <= hd_reads_q + ReadsW'(hd_req_valid && hd_req_ready) - ReadsW'(hd_rsp_valid);
      pbuf_reads_q <= pbuf_reads_q + ReadsW'(pbuf_req_valid) - ReadsW'(pbuf_rsp_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) hd_rsp_valid |-> hd_reads_q != '0)
  else $error("ndb_estimator: bank word without a read");

  assert property (@(posedge clk) disable iff (!rst_n) pbuf_rsp_valid |-> pbuf_reads_q != '0)
  else $error("ndb_estimator: plane word without a read");

  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> (hd_reads_q == '0) && (pbuf_reads_q == '0))
  else $error("ndb_estimator: refit done with reads in flight");

endmodule
