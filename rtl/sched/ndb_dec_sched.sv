// Decode scheduler

module ndb_dec_sched
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_CORES = MAX_CORES,
    parameter int unsigned NUM_JOBS  = MAX_JOBS
) (
    input logic clk,
    input logic rst_n,

    ndb_dec_req_if.sched req,
    ndb_map_if.sched     map,
    ndb_llr_wr_if.banks  llr_wr,
    ndb_llr_rd_if.banks  llr_rd,
    ndb_dec_if.sched     dec,
    ndb_hd_wr_if.banks   hd_wr,
    ndb_hd_rd_if.banks   chk_rd,
    ndb_hd_rd_if.banks   out_rd,
    ndb_hd_rd_if.banks   est_rd,
    ndb_hd_rd_if.banks   rb_rd,
    ndb_hist_if.store    hist,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the decoder settings are used here
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output events_t events
);

  localparam int unsigned Banks = BANKS_PER_CORE;
  localparam int unsigned MapEventDepth = 4;
  localparam int unsigned MapCountW = $clog2(MapEventDepth + 1);
  localparam int unsigned HeldCountW = $clog2(2 * Banks + 1);

  typedef enum logic [1:0] {
    LLR_FREE,
    LLR_MAPPING,
    LLR_FILLED,
    LLR_DECODING
  } llr_state_e;

  typedef enum logic [1:0] {
    HD_FREE,
    HD_DECODING,
    HD_OWNED
  } hd_state_e;

  // A waiting decode request
  typedef struct packed {
    job_id_t                   job;
    sense_count_e              sense;
    logic                      nbr;
    pbuf_id_t [MAX_PLANES-1:0] pbuf;
    logic [DIE_W-1:0]          die;
    page_type_e                page_type;
    cell_type_e                cell_type;
    member_t                   member;
  } wait_req_t;

  typedef struct packed {
    job_id_t job;
    logic    dp_error;
    member_t member;
  } map_evt_t;

  typedef struct packed {
    job_id_t     job;
    core_id_t    core;
    bank_id_t    bank;
    dec_result_t result;
    member_t     member;
  } dec_evt_t;

  // A decode event as its core's queue holds it, without the core
  typedef struct packed {
    job_id_t     job;
    bank_id_t    bank;
    dec_result_t result;
    member_t     member;
  } dec_entry_t;

  // LLR states padded to every core number, so no select by a reported core
  // leaves the array
  typedef llr_state_e [(1<<$bits(core_id_t))-1:0][Banks-1:0] llr_cores_t;

  // Queue flags that the bank counts make redundant
  /* verilator lint_off UNUSEDSIGNAL */
  // Every job has at most one request, and the event queues are sized for
  // every bank, so these flags only feed the checkers
  logic                                            queue_almost_full;
  logic       [$clog2(NUM_JOBS+1)-1:0]             queue_count;
  logic                                            map_evt_full;
  logic                                            map_evt_almost_full;
  logic                                            dec_evt_full        [NUM_CORES];
  logic                                            dec_evt_almost_full [NUM_CORES];
  logic       [   $clog2(Banks+1)-1:0]             dec_evt_count       [NUM_CORES];
  /* verilator lint_on UNUSEDSIGNAL */

  // Request queue
  wait_req_t                                       new_req;
  wait_req_t                                       queue_head;
  logic                                            queue_empty;
  logic                                            queue_full;
  logic                                            queue_pop;

  // Bank ownership
  llr_state_e [         NUM_CORES-1:0][ Banks-1:0] llr_state_q;
  job_id_t                                         llr_job_q           [NUM_CORES] [Banks];
  member_t                                         llr_member_q        [NUM_CORES] [Banks];
  member_t                                         hd_member_q         [NUM_CORES] [Banks];
  bank_id_t                                        filled_first_q      [NUM_CORES];
  bank_id_t                                        decode_first_q      [NUM_CORES];
  hd_state_e  [         NUM_CORES-1:0][ Banks-1:0] hd_state_q;
  llr_cores_t                                      llr_state_padded;
  bank_id_t                                        hd_first_q          [NUM_CORES];

  // Mapping dispatch
  logic                                            map_cmd_valid_q;
  logic                                            map_load;
  logic                                            core_found;
  core_id_t                                        pick_core;
  bank_id_t                                        pick_bank;
  logic       [        HeldCountW-1:0]             core_held           [NUM_CORES];
  logic                                            core_has_free       [NUM_CORES];
  bank_id_t                                        core_free_bank      [NUM_CORES];
  logic       [         MapCountW-1:0]             mapping_count;

  // Decode start
  logic                                            start_valid_q       [NUM_CORES];
  logic                                            start_raise         [NUM_CORES];
  bank_id_t                                        start_llr           [NUM_CORES];
  bank_id_t                                        start_hd            [NUM_CORES];
  logic                                            start_fire          [NUM_CORES];

  // Events to the sequencer
  logic                                            map_evt_empty;
  map_evt_t                                        map_evt_head;
  logic       [         MapCountW-1:0]             map_evt_count;
  logic                                            dec_evt_empty       [NUM_CORES];
  logic                                            dec_evt_pop         [NUM_CORES];
  dec_entry_t                                      dec_evt_data        [NUM_CORES];
  dec_entry_t                                      new_dec_evt         [NUM_CORES];
  logic                                            dec_evt_any;
  logic                                            dec_evt_first       [NUM_CORES];
  dec_evt_t                                        dec_evt_head;
  logic       [         NUM_CORES-1:0]             done_q;
  logic       [         NUM_CORES-1:0]             dp_error_q;
  logic       [         NUM_CORES-1:0][ITER_W-1:0] iterations_q;

  // Queue requests in arrival order
  assign new_req = '{
          job: req.req_job,
          sense: req.req_sense,
          nbr: req.req_nbr,
          pbuf: req.req_pbuf,
          die: req.req_die,
          page_type: req.req_page_type,
          cell_type: req.req_cell,
          member: req.req_member
      };

  ndb_fifo #(
      .WIDTH($bits(wait_req_t)),
      .DEPTH(NUM_JOBS)
  ) u_req_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (req.req_valid && req.req_ready),
      .push_data  (new_req),
      .full       (queue_full),
      .almost_full(queue_almost_full),
      .pop        (queue_pop),
      .pop_data   (queue_head),
      .empty      (queue_empty),
      .count      (queue_count)
  );

  assign req.req_ready = !queue_full && rst_n;

  // Count the codewords that each core holds
  // A decode frees its LLR bank once it has read every column but runs on,
  // so a codeword counts from its mapping pass until its decode ends, by its
  // LLR bank while mapped and by its hard-decision bank while decoded.
  always_comb begin
    mapping_count = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      core_held[c]      = '0;
      core_has_free[c]  = 1'b0;
      core_free_bank[c] = '0;
      for (int b = Banks - 1; b >= 0; b--) begin
        if (llr_state_q[c][b] == LLR_FREE) begin
          core_has_free[c]  = 1'b1;
          core_free_bank[c] = bank_id_t'(b);
        end
        if ((llr_state_q[c][b] == LLR_MAPPING) || (llr_state_q[c][b] == LLR_FILLED)) begin
          core_held[c] = core_held[c] + 1'b1;
        end
        if (hd_state_q[c][b] == HD_DECODING) core_held[c] = core_held[c] + 1'b1;
        if (llr_state_q[c][b] == LLR_MAPPING) mapping_count = mapping_count + 1'b1;
      end
    end
  end

  // Pick the core with a free bank and the fewest codewords held, the lower on a tie
  always_comb begin
    core_found = 1'b0;
    pick_core  = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_has_free[c] && (!core_found || (core_held[c] < core_held[pick_core]))) begin
        core_found = 1'b1;
        pick_core  = core_id_t'(c);
      end
    end
    pick_bank = core_free_bank[pick_core];
  end

  // Load the next mapping pass when the event queue has room for its result
  assign map_load = (!map_cmd_valid_q || map.cmd_ready) && !queue_empty && core_found
                  && ((MapCountW'(map_evt_count) + mapping_count) < MapCountW'(MapEventDepth));
  assign queue_pop = map_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_cmd_valid_q <= 1'b0;
    end else if (map_load) begin
      map_cmd_valid_q <= 1'b1;
    end else if (map.cmd_ready) begin
      map_cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (map_load) begin
      map.cmd_job       <= queue_head.job;
      map.cmd_sense     <= queue_head.sense;
      map.cmd_nbr       <= queue_head.nbr;
      map.cmd_pbuf      <= queue_head.pbuf;
      map.cmd_die       <= queue_head.die;
      map.cmd_page_type <= queue_head.page_type;
      map.cmd_cell      <= queue_head.cell_type;
      map.cmd_core      <= pick_core;
      map.cmd_bank      <= pick_bank;
    end
  end

  assign map.cmd_valid = map_cmd_valid_q && rst_n;

  // Offer the oldest filled bank of each core once a hard-decision bank is free
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      logic filled_any;
      logic hd_free;
      filled_any = 1'b0;
      hd_free    = 1'b0;
      start_llr[c] = filled_first_q[c];
      start_hd[c]  = '0;
      for (int b = Banks - 1; b >= 0; b--) begin
        if (llr_state_q[c][b] == LLR_FILLED) filled_any = 1'b1;
        if (hd_state_q[c][b] == HD_FREE) begin
          hd_free     = 1'b1;
          start_hd[c] = bank_id_t'(b);
        end
      end
      start_raise[c] = !start_valid_q[c] && filled_any && hd_free
                     && (llr_state_q[c][filled_first_q[c]] == LLR_FILLED);
      start_fire[c] = start_valid_q[c] && dec.start_ready[c];
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_start
    always_ff @(posedge clk) begin
      if (!rst_n) start_valid_q[c] <= 1'b0;
      else if (start_raise[c]) start_valid_q[c] <= 1'b1;
      else if (start_fire[c]) start_valid_q[c] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (start_raise[c]) begin
        dec.start_llr_bank[c] <= start_llr[c];
        dec.start_hd_bank[c]  <= start_hd[c];
        dec.start_job[c]      <= llr_job_q[c][start_llr[c]];
      end
    end

    assign dec.start_valid[c] = start_valid_q[c] && rst_n;
    assign dec.start_cfg[c]   = cfg.dec;
  end

  assign llr_state_padded = llr_cores_t'(llr_state_q);

  // Move bank ownership on every event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int b = 0; b < Banks; b++) begin
          llr_state_q[c][b] <= LLR_FREE;
          llr_job_q[c][b]   <= '0;
          hd_state_q[c][b]  <= HD_FREE;
        end
        filled_first_q[c] <= '0;
        decode_first_q[c] <= '0;
        hd_first_q[c]     <= '0;
      end
    end else begin
      // Mapping passes
      if (map_load) begin
        llr_state_q[pick_core][pick_bank] <= LLR_MAPPING;
        llr_job_q[pick_core][pick_bank]   <= queue_head.job;
      end
      if (map.done_valid) begin
        if (map.done_dp_error) begin
          llr_state_q[map.done_core][map.done_bank] <= LLR_FREE;
        end else begin
          llr_state_q[map.done_core][map.done_bank] <= LLR_FILLED;
          if (llr_state_padded[map.done_core][!map.done_bank] != LLR_FILLED) begin
            filled_first_q[map.done_core] <= map.done_bank;
          end
        end
      end

      for (int c = 0; c < NUM_CORES; c++) begin
        // Decode offered: reserve both banks
        if (start_raise[c]) begin
          llr_state_q[c][start_llr[c]] <= LLR_DECODING;
          hd_state_q[c][start_hd[c]]   <= HD_DECODING;
          filled_first_q[c]            <= !start_llr[c];
          if (llr_state_q[c][!start_llr[c]] != LLR_DECODING) decode_first_q[c] <= start_llr[c];
          if (hd_state_q[c][!start_hd[c]] != HD_DECODING) hd_first_q[c] <= start_hd[c];
        end

        // Every LLR column read: free the oldest decoding bank
        if (dec.llr_done[c]) begin
          llr_state_q[c][decode_first_q[c]] <= LLR_FREE;
          decode_first_q[c] <= !decode_first_q[c];
        end

        // Result: the hard-decision bank passes to the job
        if (dec.done_valid[c]) begin
          hd_state_q[c][hd_first_q[c]] <= HD_OWNED;
          hd_first_q[c] <= !hd_first_q[c];
        end
      end

      // Released by its last reader
      if (req.rel_valid) hd_state_q[req.rel_core][req.rel_bank] <= HD_FREE;
    end
  end

  // Carry the stripe member of each pass beside its banks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int b = 0; b < Banks; b++) begin
          llr_member_q[c][b] <= '0;
          hd_member_q[c][b]  <= '0;
        end
      end
    end else begin
      if (map_load) llr_member_q[pick_core][pick_bank] <= queue_head.member;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (start_raise[c]) hd_member_q[c][start_hd[c]] <= llr_member_q[c][start_llr[c]];
      end
    end
  end

  // Pad the members to every core number, so no select by a reported core
  // leaves the array
  member_t member_padded[1<<$bits(core_id_t)][Banks];

  for (genvar c = 0; c < (1 << $bits(core_id_t)); c++) begin : g_member_pad
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      if (c < NUM_CORES) begin : g_core
        assign member_padded[c][b] = llr_member_q[c][b];
      end else begin : g_none
        assign member_padded[c][b] = '0;
      end
    end
  end

  // Report mapping passes
  ndb_fifo #(
      .WIDTH($bits(map_evt_t)),
      .DEPTH(MapEventDepth)
  ) u_map_events (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (map.done_valid),
      .push_data  ({map.done_job, map.done_dp_error, member_padded[map.done_core][map.done_bank]}),
      .full       (map_evt_full),
      .almost_full(map_evt_almost_full),
      .pop        (req.map_valid && req.map_ready),
      .pop_data   (map_evt_head),
      .empty      (map_evt_empty),
      .count      (map_evt_count)
  );

  assign req.map_valid    = !map_evt_empty && rst_n;
  assign req.map_job      = map_evt_head.job;
  assign req.map_dp_error = map_evt_head.dp_error;
  assign req.map_member   = map_evt_head.member;

  // Queue decode results per core, then offer the lowest core first. A core
  // finishes at most one decode in hundreds of cycles, so neither starves.
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_dec_events
    assign new_dec_evt[c] = '{
            job: dec.done_job[c],
            bank: hd_first_q[c],
            result: dec.done_result[c],
            member: hd_member_q[c][hd_first_q[c]]
        };

    ndb_fifo #(
        .WIDTH($bits(dec_entry_t)),
        .DEPTH(Banks)
    ) u_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .push       (dec.done_valid[c]),
        .push_data  (new_dec_evt[c]),
        .full       (dec_evt_full[c]),
        .almost_full(dec_evt_almost_full[c]),
        .pop        (dec_evt_pop[c]),
        .pop_data   (dec_evt_data[c]),
        .empty      (dec_evt_empty[c]),
        .count      (dec_evt_count[c])
    );
  end

  always_comb begin
    logic found;
    found        = 1'b0;
    dec_evt_head = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      dec_evt_first[c] = 1'b0;
      if (!found && !dec_evt_empty[c]) begin
        found = 1'b1;
        dec_evt_head = '{
            job: dec_evt_data[c].job,
            core: core_id_t'(c),
            bank: dec_evt_data[c].bank,
            result: dec_evt_data[c].result,
            member: dec_evt_data[c].member
        };
        dec_evt_first[c] = 1'b1;
      end
    end
    dec_evt_any = found;
  end

  // Pop apart from the pick, so the ready path stays out of it
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) dec_evt_pop[c] = dec_evt_first[c] && req.dec_ready;
  end

  assign req.dec_valid  = dec_evt_any && rst_n;
  assign req.dec_job    = dec_evt_head.job;
  assign req.dec_core   = dec_evt_head.core;
  assign req.dec_bank   = dec_evt_head.bank;
  assign req.dec_result = dec_evt_head.result;
  assign req.dec_member = dec_evt_head.member;

  // Bank storage
  ndb_sched_llr_banks #(
      .NUM_CORES(NUM_CORES)
  ) u_llr_banks (
      .clk   (clk),
      .rst_n (rst_n),
      .llr_wr(llr_wr),
      .llr_rd(llr_rd)
  );

  ndb_sched_hd_banks #(
      .NUM_CORES(NUM_CORES)
  ) u_hd_banks (
      .clk   (clk),
      .rst_n (rst_n),
      .hd_wr (hd_wr),
      .chk_rd(chk_rd),
      .out_rd(out_rd),
      .est_rd(est_rd),
      .rb_rd (rb_rd)
  );

  // Every read that reaches the banks is a bank read
  logic unused_sources;
  assign unused_sources = ^{
    chk_rd.req_source, out_rd.req_source, est_rd.req_source, rb_rd.req_source
  };

  ndb_job_history #(
      .NUM_JOBS(NUM_JOBS)
  ) u_history (
      .clk  (clk),
      .rst_n(rst_n),
      .hist (hist)
  );

  // Count decode results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q       <= '0;
      dp_error_q   <= '0;
      iterations_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        done_q[c]       <= dec.done_valid[c];
        dp_error_q[c]   <= dec.done_valid[c] && dec.done_result[c].dp_error;
        iterations_q[c] <= dec.done_valid[c] ? dec.done_result[c].iterations : '0;
      end
    end
  end

  always_comb begin
    events = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      events.decode_done[c]           = done_q[c];
      events.decode_iterations[c]     = iterations_q[c];
      events.dp_error[DP_SRC_CORE0+c] = dp_error_q[c];
    end
  end

endmodule
