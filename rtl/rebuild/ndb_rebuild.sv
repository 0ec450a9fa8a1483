// Stripe rebuild engine

module ndb_rebuild
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_JOBS = MAX_JOBS,
    parameter int unsigned NUM_DIES = MAX_DIES
) (
    input logic clk,
    input logic rst_n,

    ndb_rb_if.rebuild   rb,
    ndb_hd_rd_if.reader hd,
    ndb_hd_rd_if.banks  chk_rd,
    ndb_hd_rd_if.banks  out_rd,

    output events_t events
);

  localparam int unsigned DieIndexW = (NUM_DIES > 1) ? $clog2(NUM_DIES) : 1;
  localparam int unsigned FlightW = $clog2(NUM_DIES + 1);

  typedef logic [NUM_DIES-1:0] die_set_t;
  typedef logic [DieIndexW-1:0] die_index_t;

  // Passed member waiting for the XOR engine
  typedef struct packed {
    die_index_t die;
    core_id_t   core;
    bank_id_t   bank;
  } pass_entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Every member has at most one entry, so the queue never overflows
  logic                                  pass_full;
  logic                                  pass_almost_full;
  logic         [$clog2(NUM_DIES+1)-1:0] pass_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Buffer owner
  logic                                  grant;
  logic         [             DIE_W-1:0] grant_die;
  logic         [          STRIPE_W-1:0] grant_stripe_mask;
  logic                                  active;
  logic                                  held;
  job_id_t                               owner_job;
  /* verilator lint_off UNUSEDSIGNAL */
  // The member set is taken at the grant
  logic         [             DIE_W-1:0] owner_die;
  logic         [          STRIPE_W-1:0] owner_stripe_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [           FlightW-1:0] in_flight;
  die_set_t                              combined;
  die_set_t                              grant_members;

  // Member table
  die_set_t                              members_q;
  die_set_t                              issue_q;
  die_set_t                              soft_q;
  die_set_t                              retried_q;
  die_set_t                              flight_q;
  die_set_t                              last_failed_q;
  die_set_t                              late_q;
  die_set_t                              issue_next;
  die_set_t                              soft_next;
  die_set_t                              retried_next;
  die_set_t                              flight_next;
  die_set_t                              last_failed_next;
  die_set_t                              late_next;
  word_addr_t                            resume_q          [NUM_DIES];
  logic                                  ended_q;
  rebuild_end_e                          end_reason_q;
  logic                                  member_failed;
  logic                                  end_buffer;
  logic                                  end_rebuilt;
  logic                                  end_now;

  // Member read slot
  logic                                  mrd_valid_q;
  die_index_t                            mrd_die_q;
  logic                                  mrd_soft_q;
  logic                                  mrd_fire;
  logic                                  slot_load;
  die_index_t                            pick;
  die_index_t                            mres_die;

  // Passed members and the XOR engine
  pass_entry_t                           new_pass;
  pass_entry_t                           pass_head;
  logic                                  pass_empty;
  logic                                  pass_start;
  logic                                  pass_flush;
  die_index_t                            pass_die_q;
  core_id_t                              pass_core_q;
  bank_id_t                              pass_bank_q;
  logic                                  pass_first_q;
  logic                                  xor_busy;
  logic                                  xor_done;
  logic                                  xor_bank_error;
  logic                                  xor_buffer_error;
  word_addr_t                            xor_error_addr;
  logic                                  xor_finish;
  logic                                  xor_clean;
  logic                                  combine_valid;

  // Buffer port of the engine
  logic                                  buf_rd_en;
  word_addr_t                            buf_rd_addr;
  logic         [         HD_WORD_W-1:0] buf_rd_data;
  crc_t                                  buf_rd_crc;
  logic                                  buf_wr_en;
  word_addr_t                            buf_wr_addr;
  logic         [         HD_WORD_W-1:0] buf_wr_data;
  crc_t                                  buf_wr_crc;

  // Bank hand-back and end
  logic                                  rel_valid_q;
  core_id_t                              rel_core_q;
  bank_id_t                              rel_bank_q;
  logic                                  rel_room;
  logic                                  done_valid_q;
  logic                                  done_ok_q;
  rebuild_sum_t                          done_sum_q;
  logic                                  done_fire;
  logic                                  done_raise;
  die_set_t                              failed_set;
  logic                                  rebuilt_event_q;
  logic                                  failed_event_q;
  logic                                  dp_event_q;

  // Grant the buffer in request order
  assign done_fire = rb.done_valid && rb.done_ready;
  assign mrd_fire  = rb.mrd_valid && rb.mrd_ready;

  ndb_rebuild_owner #(
      .NUM_JOBS(NUM_JOBS),
      .NUM_DIES(NUM_DIES)
  ) u_owner (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_valid      (rb.start_valid),
      .start_ready      (rb.start_ready),
      .start_job        (rb.start_job),
      .start_die        (rb.start_die),
      .start_stripe_mask(rb.start_stripe_mask),
      .grant            (grant),
      .grant_die        (grant_die),
      .grant_stripe_mask(grant_stripe_mask),
      .active           (active),
      .held             (held),
      .owner_job        (owner_job),
      .owner_die        (owner_die),
      .owner_stripe_mask(owner_stripe_mask),
      .done_fire        (done_fire),
      .done_ok          (rb.done_ok),
      .free_valid       (rb.free_valid),
      .free_job         (rb.free_job),
      .mrd_fire         (mrd_fire),
      .mres_valid       (rb.mres_valid),
      .in_flight        (in_flight),
      .combine_valid    (combine_valid),
      .combine_die      (pass_die_q),
      .combined         (combined)
  );

  // Members are the dies of the stripe other than the job's own
  always_comb begin
    for (int d = 0; d < NUM_DIES; d++) begin
      grant_members[d] = grant_stripe_mask[d] && (grant_die != DIE_W'(d));
    end
  end

  // Pick the lowest die that waits for a read
  always_comb begin
    pick = '0;
    for (int d = NUM_DIES - 1; d >= 0; d--) begin
      if (issue_q[d]) pick = die_index_t'(d);
    end
  end

  assign mres_die = die_index_t'(rb.mres_die);

  // Settle reads and passes into the member table
  assign xor_finish = xor_done && rel_room;
  assign xor_clean = !xor_bank_error && !xor_buffer_error;
  assign combine_valid = xor_finish && !ended_q && xor_clean;
  assign end_buffer = xor_finish && !ended_q && xor_buffer_error;
  assign end_rebuilt = combine_valid && ((combined | (die_set_t'(1) << pass_die_q)) == members_q);

  always_comb begin
    issue_next       = issue_q;
    soft_next        = soft_q;
    retried_next     = retried_q;
    flight_next      = flight_q;
    last_failed_next = last_failed_q;
    late_next        = late_q;
    member_failed    = 1'b0;

    // Read sent
    if (mrd_fire) begin
      flight_next[mrd_die_q] = 1'b1;
      if (mrd_soft_q) retried_next[mrd_die_q] = 1'b1;
      if (ended_q) late_next[mrd_die_q] = 1'b1;
    end

    // Read settled: a failed first read gets one three-level read
    if (rb.mres_valid) begin
      flight_next[mres_die] = 1'b0;
      if (!ended_q) begin
        last_failed_next[mres_die] = !rb.mres_pass;
        if (!rb.mres_pass) begin
          if (soft_q[mres_die]) begin
            member_failed = 1'b1;
          end else begin
            soft_next[mres_die]  = 1'b1;
            issue_next[mres_die] = 1'b1;
          end
        end
      end
    end

    // XOR stopped on a bank word: that read is used up as well
    if (xor_finish && !ended_q && xor_bank_error && !xor_buffer_error) begin
      last_failed_next[pass_die_q] = 1'b1;
      if (soft_q[pass_die_q]) begin
        member_failed = 1'b1;
      end else begin
        soft_next[pass_die_q]  = 1'b1;
        issue_next[pass_die_q] = 1'b1;
      end
    end

    // Ended early: no more reads, and reads still out are failures
    if ((member_failed || end_buffer) && !ended_q) begin
      issue_next = '0;
      late_next  = late_next | flight_next;
    end
  end

  assign end_now = !ended_q && (member_failed || end_buffer || end_rebuilt);
  assign slot_load = active && !ended_q && !end_now && (!mrd_valid_q || mrd_fire) && (issue_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      members_q     <= '0;
      issue_q       <= '0;
      soft_q        <= '0;
      retried_q     <= '0;
      flight_q      <= '0;
      last_failed_q <= '0;
      late_q        <= '0;
      ended_q       <= 1'b0;
      end_reason_q  <= RB_END_NONE;
    end else if (grant) begin
      members_q     <= grant_members;
      issue_q       <= grant_members;
      soft_q        <= '0;
      retried_q     <= '0;
      flight_q      <= '0;
      last_failed_q <= '0;
      late_q        <= '0;
      ended_q       <= (grant_members == '0);
      end_reason_q  <= (grant_members == '0) ? RB_END_NO_MEMBERS : RB_END_NONE;
    end else begin
      issue_q       <= issue_next;
      soft_q        <= soft_next;
      retried_q     <= retried_next;
      flight_q      <= flight_next;
      last_failed_q <= last_failed_next;
      late_q        <= late_next;
      if (slot_load) issue_q[pick] <= 1'b0;
      if (end_now) begin
        ended_q <= 1'b1;
        if (end_buffer) end_reason_q <= RB_END_BUFFER_ERROR;
        else if (member_failed) end_reason_q <= RB_END_MEMBER_FAILED;
        else end_reason_q <= RB_END_REBUILT;
      end
    end
  end

  // Keep the word where a member's XOR stopped. A first member that stopped
  // wrote no complete payload, so its next pass starts again from word 0.
  always_ff @(posedge clk) begin
    if (!rst_n || grant) begin
      for (int d = 0; d < NUM_DIES; d++) resume_q[d] <= '0;
    end else if (xor_finish && xor_bank_error) begin
      resume_q[pass_die_q] <= pass_first_q ? '0 : xor_error_addr;
    end
  end

  // Offer one member read at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mrd_valid_q <= 1'b0;
      mrd_die_q   <= '0;
      mrd_soft_q  <= 1'b0;
    end else if (slot_load) begin
      mrd_valid_q <= 1'b1;
      mrd_die_q   <= pick;
      mrd_soft_q  <= soft_q[pick];
    end else if (mrd_fire) begin
      mrd_valid_q <= 1'b0;
    end
  end

  assign rb.mrd_valid = mrd_valid_q;
  assign rb.mrd_job = owner_job;
  assign rb.mrd_die = DIE_W'(mrd_die_q);
  assign rb.mrd_sense = mrd_soft_q ? SENSE_SOFT3 : SENSE_HARD;

  // Queue passed members for the XOR engine, late ones included so that
  // their banks go back in order
  assign new_pass = '{die: mres_die, core: rb.mres_core, bank: rb.mres_bank};

  ndb_fifo #(
      .WIDTH($bits(pass_entry_t)),
      .DEPTH(NUM_DIES)
  ) u_pass_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (rb.mres_valid && rb.mres_pass),
      .push_data  (new_pass),
      .full       (pass_full),
      .almost_full(pass_almost_full),
      .pop        (pass_start || pass_flush),
      .pop_data   (pass_head),
      .empty      (pass_empty),
      .count      (pass_count)
  );

  // Start a pass, or hand the bank straight back once the rebuild has ended
  assign rel_room   = !rel_valid_q || rb.rel_ready;
  assign pass_start = !pass_empty && !xor_busy && !ended_q;
  assign pass_flush = !pass_empty && !xor_busy && ended_q && rel_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_die_q   <= '0;
      pass_core_q  <= '0;
      pass_bank_q  <= '0;
      pass_first_q <= 1'b0;
    end else if (pass_start) begin
      pass_die_q   <= pass_head.die;
      pass_core_q  <= pass_head.core;
      pass_bank_q  <= pass_head.bank;
      pass_first_q <= (combined == '0);
    end
  end

  ndb_rebuild_xor u_xor (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (pass_start),
      .start_core       (pass_head.core),
      .start_bank       (pass_head.bank),
      .start_addr       (resume_q[pass_head.die]),
      .start_first      (combined == '0),
      .abort            (ended_q),
      .busy             (xor_busy),
      .done             (xor_done),
      .done_bank_error  (xor_bank_error),
      .done_buffer_error(xor_buffer_error),
      .done_addr        (xor_error_addr),
      .done_ack         (xor_finish),
      .hd               (hd),
      .buf_rd_en        (buf_rd_en),
      .buf_rd_addr      (buf_rd_addr),
      .buf_rd_data      (buf_rd_data),
      .buf_rd_crc       (buf_rd_crc),
      .buf_wr_en        (buf_wr_en),
      .buf_wr_addr      (buf_wr_addr),
      .buf_wr_data      (buf_wr_data),
      .buf_wr_crc       (buf_wr_crc)
  );

  ndb_rebuild_buffer u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .xor_busy   (xor_busy),
      .xor_rd_en  (buf_rd_en),
      .xor_rd_addr(buf_rd_addr),
      .xor_rd_data(buf_rd_data),
      .xor_rd_crc (buf_rd_crc),
      .xor_wr_en  (buf_wr_en),
      .xor_wr_addr(buf_wr_addr),
      .xor_wr_data(buf_wr_data),
      .xor_wr_crc (buf_wr_crc),
      .chk_rd     (chk_rd),
      .out_rd     (out_rd)
  );

  // Hand back each member bank once the engine is done with it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
      rel_core_q  <= '0;
      rel_bank_q  <= '0;
    end else if (xor_finish) begin
      rel_valid_q <= 1'b1;
      rel_core_q  <= pass_core_q;
      rel_bank_q  <= pass_bank_q;
    end else if (pass_flush) begin
      rel_valid_q <= 1'b1;
      rel_core_q  <= pass_head.core;
      rel_bank_q  <= pass_head.bank;
    end else if (rb.rel_ready) begin
      rel_valid_q <= 1'b0;
    end
  end

  assign rb.rel_valid = rel_valid_q;
  assign rb.rel_core = rel_core_q;
  assign rb.rel_bank = rel_bank_q;

  // Report the end once every read is settled and every bank is back
  assign failed_set = (last_failed_q | late_q) & ~combined;

  assign done_raise = active && ended_q && !done_valid_q && (in_flight == '0) && !mrd_valid_q
                    && !xor_busy && pass_empty && !rel_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_ok_q    <= 1'b0;
      done_sum_q   <= '0;
    end else if (done_raise) begin
      done_valid_q               <= 1'b1;
      done_ok_q                  <= (end_reason_q == RB_END_REBUILT);
      done_sum_q.end_reason      <= end_reason_q;
      done_sum_q.members_retried <= STRIPE_W'(retried_q);
      done_sum_q.members_passed  <= STRIPE_W'(combined);
      done_sum_q.members_failed  <= STRIPE_W'(failed_set);
    end else if (done_fire) begin
      done_valid_q <= 1'b0;
    end
  end

  assign rb.done_valid = done_valid_q;
  assign rb.done_job   = owner_job;
  assign rb.done_ok    = done_ok_q;
  assign rb.done_sum   = done_sum_q;

  // Count rebuilds and data-path errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rebuilt_event_q <= 1'b0;
      failed_event_q  <= 1'b0;
      dp_event_q      <= 1'b0;
    end else begin
      rebuilt_event_q <= done_fire && done_ok_q;
      failed_event_q  <= done_fire && !done_ok_q;
      dp_event_q      <= xor_finish && !xor_clean;
    end
  end

  always_comb begin
    events                          = '0;
    events.rebuild_done             = rebuilt_event_q;
    events.rebuild_failed           = failed_event_q;
    events.dp_error[DP_SRC_REBUILD] = dp_event_q;
  end

  // The parity member is only the sequencer's concern, and results are
  // matched to the owner by the checker
  logic unused_inputs;
  assign unused_inputs = ^{rb.start_parity_die, rb.mres_job, rb.mres_die, grant_stripe_mask, held};

endmodule
