// Estimator unit test

module tb_estimator;
  import ndb_pkg::*;

  localparam int unsigned NumJobs = 64;
  localparam int unsigned NumBufs = 16;
  localparam int unsigned NumCores = 2;
  // Cycle limits near twice the longest passing run of each test, so that a
  // hung refit fails fast; the harness keeps the limit of the longest test
  localparam int unsigned StatsWatchdogCycles = 160_000;
  localparam int unsigned RefitWatchdogCycles = 30_000;
  localparam int unsigned ResetWatchdogCycles = 8_000;
  localparam int unsigned WatchdogCycles = StatsWatchdogCycles;
  localparam int unsigned HalfCells = CW_BITS / 2;
  localparam int unsigned ChoiceLatency = 8;
  localparam int unsigned ActiveJobs = 6;
  localparam int unsigned SettleWindow = 12;

  typedef llr_t [NBR_TABLE_ENTRIES-1:0] table_t;
  typedef read_offsets_t row_t[RETRY_ENTRIES];

  // Choice rules, in the order the counters print them
  typedef enum int {
    RULE_BELOW,
    RULE_ABOVE,
    RULE_WITHIN,
    RULE_SIDE_EMPTY,
    RULE_NONE_LEFT,
    RULE_NO_ONES
  } rule_e;

  // Job state as the specification keeps it
  typedef struct {
    bit [RETRY_ENTRIES-1:0] tried;
    int unsigned            kind;
    bit                     ones_valid;
    int unsigned            ones;
    int                     last_key;
    int                     last_offset;
    bit                     best_valid;
    int unsigned            best_entry;
    read_offsets_t          best_offsets;
    int unsigned            best_synd;
    int unsigned            stable_cycle;
  } job_model_t;
  typedef struct {
    job_id_t                   job;
    logic [DIE_W-1:0]          die;
    page_type_e                page;
    cell_type_e                cell_type;
    sense_count_e              sense;
    bit                        nbr;
    pbuf_id_t [MAX_PLANES-1:0] pbuf;
    core_id_t                  core;
    bank_id_t                  bank;
    refit_status_e             status;
    table_t                    entries;
    bit [NBR_TABLE_ENTRIES-1:0] keep;
  } refit_model_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  events_t events;

  ndb_est_if est_if ();
  ndb_pbuf_rd_if pbuf ();
  ndb_hd_rd_if hd ();
  ndb_refit_if refit ();
  ndb_retry_if retry_if ();

  ndb_estimator #(
      .NUM_JOBS(NumJobs)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .est   (est_if.est),
      .pbuf  (pbuf.reader),
      .hd    (hd.reader),
      .refit (refit.estimator),
      .retry (retry_if.est),
      .cfg   (cfg),
      .events(events)
  );

  int unsigned seed;
  int unsigned cycle;
  string test_name;

  // Memories behind the read ports
  logic [PLANE_WORD_W-1:0] planes[NumBufs][PLANE_WORDS];
  crc_t plane_crc[NumBufs][PLANE_WORDS];
  logic [HD_WORD_W-1:0] banks[NumCores][BANKS_PER_CORE][HD_WORDS];
  crc_t bank_crc[NumCores][BANKS_PER_CORE][HD_WORDS];
  int unsigned hd_ready_percent;
  int unsigned refit_ready_percent;
  int unsigned refuse_percent;
  int unsigned refused_count;
  int unsigned done_ready_percent;

  // Statistics model
  job_model_t jobs[NumJobs];
  int unsigned ones_margin;
  bit updates_on;
  bit query_random;
  int unsigned rule_checks[6];
  int unsigned kind_checks[PAGE_KINDS];
  int unsigned walk_checks;
  int unsigned one_offset_checks;
  int unsigned ties_passed;
  int unsigned best_ties;
  int unsigned best_checks;
  int unsigned settle_max;
  int unsigned settle_changed;
  int unsigned rewrite_checks;
  int unsigned rewrite_mixed;

  // Retry table as the register block holds it
  read_offsets_t retry_entries[PAGE_KINDS][RETRY_ENTRIES];

  // Refit bookkeeping
  refit_model_t pending[$];
  int unsigned refits_done;
  int unsigned tables_seen;
  int unsigned exp_applied;
  int unsigned exp_skipped;
  int unsigned exp_dp_errors;
  int unsigned seen_applied;
  int unsigned seen_skipped;
  int unsigned seen_dp_errors;
  int unsigned status_count[3];
  int unsigned clamped_entries;
  int unsigned wide_applied;
  int unsigned wide_skipped;
  int unsigned wide_empty_bins;
  int unsigned cell_refits[2];
  int unsigned nbr_status[3];
  int unsigned nbr_wide_applied;
  int unsigned nbr_short_applied;
  int unsigned nbr_keep_some;
  int unsigned nbr_keep_half;
  int unsigned nbr_kept_entries;
  int unsigned nbr_written_entries;
  int unsigned nbr_spoiled_planes;

  function automatic crc_t crc32c(input logic [PLANE_WORD_W-1:0] word);
    crc_t state;
    state = '1;
    for (int i = 0; i < PLANE_WORD_W / 8; i++) begin
      state = state ^ crc_t'(word[8*i+:8]);
      for (int b = 0; b < 8; b++) state = state[0] ? ((state >> 1) ^ 32'h82F6_3B78) : (state >> 1);
    end
    return ~state;
  endfunction

  // Log2 in units of 1/256 from real arithmetic
  function automatic int model_log(input int unsigned x);
    int unsigned lead;
    int unsigned fraction;
    real exact;
    lead = 0;
    for (int i = 0; i < 32; i++) if ((x >> i) & 1) lead = i;
    if (lead >= LOG2_TABLE_BITS) fraction = (x >> (lead - LOG2_TABLE_BITS)) & 63;
    else fraction = (x << (LOG2_TABLE_BITS - lead)) & 63;
    exact = 256.0 * $ln(1.0 + real'(fraction) / 64.0) / $ln(2.0);
    return 256 * lead + int'($floor(exact + 0.5));
  endfunction

  // LLR of one bin as the refit formula gives it
  // The scale is ln 2 / u in units of 1/256 at the specification's unit of 0.625 nat, written here
  // rather than taken from the package so that a wrong constant in the design is caught.
  localparam int RefitScale = 284;

  function automatic int model_llr(input int unsigned n0, input int unsigned n1,
                                   input int unsigned total0, input int unsigned total1);
    int difference;
    int scaled;
    difference = model_log(n0 + 1) - model_log(n1 + 1) - model_log(total0 + 1) +
        model_log(total1 + 1);
    scaled = int'($floor((real'(RefitScale * difference) + 32768.0) / 65536.0));
    if (scaled > 15) scaled = 15;
    if (scaled < -15) scaled = -15;
    return scaled;
  endfunction


  // Thresholds of a page kind: TLC lower one, TLC middle two, QLC top three, the rest four
  function automatic bit has_threshold(input int unsigned kind, input int unsigned threshold);
    case (kind)
      0: return threshold == 0;
      1: return threshold < 2;
      6: return threshold < 3;
      default: return 1'b1;
    endcase
  endfunction

  // State boundary of each read threshold of a QLC page kind
  function automatic int unsigned boundary(input int unsigned kind, input int unsigned threshold);
    int unsigned boundaries[4][4] = '{
        '{1, 4, 6, 11},
        '{3, 7, 9, 13},
        '{5, 10, 12, 15},
        '{2, 8, 14, 0}
    };
    return boundaries[kind-3][threshold];
  endfunction

  // Reset entry: r = 0, -4, 4, -8, ... on every TLC threshold, 2 r b / 15 rounded on a QLC one
  function automatic read_offsets_t reset_entry(input int unsigned kind, input int unsigned entry);
    read_offsets_t offsets;
    int r;
    r = 4 * ((entry + 1) / 2);
    if (entry % 2 == 1) r = -r;
    for (int k = 0; k < THRESHOLDS; k++) begin
      real exact;
      int  value;
      exact = (kind < 3) ? real'(r) : 2.0 * real'(r) * real'(boundary(kind, k)) / 15.0;
      value = (exact < 0.0) ? -int'($floor(-exact + 0.5)) : int'($floor(exact + 0.5));
      offsets[k] = has_threshold(kind, k) ? read_offset_t'(value) : '0;
    end
    return offsets;
  endfunction

  // Key of a set of offsets: even thresholds added, odd ones subtracted, absent ones left out
  function automatic int offsets_key(input int unsigned kind, input read_offsets_t offsets);
    int key;
    key = 0;
    for (int k = 0; k < THRESHOLDS; k++) begin
      if (has_threshold(kind, k)) key += (k % 2 == 0) ? int'(offsets[k]) : -int'(offsets[k]);
    end
    return key;
  endfunction

  function automatic int entry_key(input int unsigned kind, input int unsigned entry);
    return offsets_key(kind, retry_entries[kind][entry]);
  endfunction

  // Clear the bytes of thresholds that the page kind does not have
  function automatic read_offsets_t kind_offsets(input int unsigned kind,
                                                 input read_offsets_t offsets);
    read_offsets_t result;
    for (int k = 0; k < THRESHOLDS; k++) result[k] = has_threshold(kind, k) ? offsets[k] : '0;
    return result;
  endfunction

  // Next hard-retry entry as the specification chooses it. With by_offset set, entries are
  // ranked by their threshold 0 offset against the last one, as by a block with one offset.
  function automatic void model_next(input job_model_t job, input bit by_offset, output bit valid,
                                     output int unsigned entry, output rule_e rule,
                                     output bit tie_passed);
    int side;
    int last;
    bit tie_seen;
    valid      = 1'b0;
    entry      = 0;
    side       = 0;
    rule       = RULE_BELOW;
    tie_passed = 1'b0;
    tie_seen   = 1'b0;
    last       = by_offset ? job.last_offset : job.last_key;
    if (!job.ones_valid) rule = RULE_NO_ONES;
    else if (job.ones > HalfCells + ones_margin) side = -1;
    else if (job.ones + ones_margin < HalfCells) side = 1;
    else rule = RULE_WITHIN;
    if (side != 0) begin
      for (int e = 1; e < RETRY_ENTRIES && !valid; e++) begin
        int rank;
        rank = by_offset ? int'(retry_entries[job.kind][e][0]) : entry_key(job.kind, e);
        if (!job.tried[e] && rank == last) tie_seen = 1'b1;
        if (!job.tried[e] && ((side < 0) ? (rank < last) : (rank > last))) begin
          valid      = 1'b1;
          entry      = e;
          rule       = (side < 0) ? RULE_BELOW : RULE_ABOVE;
          tie_passed = tie_seen;
        end
      end
      if (!valid) rule = RULE_SIDE_EMPTY;
    end
    for (int e = 1; e < RETRY_ENTRIES && !valid; e++) begin
      if (!job.tried[e]) begin
        valid = 1'b1;
        entry = e;
      end
    end
    if (!valid) rule = RULE_NONE_LEFT;
  endfunction

  function automatic void reset_model(input int unsigned settle);
    for (int j = 0; j < NumJobs; j++) begin
      jobs[j] = '{default: 0};
      jobs[j].stable_cycle = settle;
    end
  endfunction

  // Offsets of every present threshold at +a on even and -a on odd thresholds
  function automatic read_offsets_t signed_offsets(input int unsigned kind, input int even,
                                                   input int odd);
    read_offsets_t offsets;
    for (int k = 0; k < THRESHOLDS; k++) offsets[k] = read_offset_t'((k % 2 == 0) ? even : odd);
    return kind_offsets(kind, offsets);
  endfunction

  // Fill one kind's entries: random, narrow, sorted up or down by key, reset values or all alike
  function automatic void fill_kind(input int unsigned kind, input int unsigned shape);
    read_offsets_t same;
    same = kind_offsets(kind, read_offsets_t'($urandom()));
    for (int e = 0; e < RETRY_ENTRIES; e++) begin
      read_offsets_t offsets;
      case (shape)
        1:
        for (int k = 0; k < THRESHOLDS; k++) offsets[k] = read_offset_t'($urandom_range(0, 6) - 3);
        4: offsets = reset_entry(kind, e);
        5: offsets = same;
        default: offsets = read_offsets_t'($urandom());
      endcase
      retry_entries[kind][e] = kind_offsets(kind, offsets);
    end
    if (shape == 2 || shape == 3) begin
      for (int i = 1; i < RETRY_ENTRIES; i++) begin
        for (int e = RETRY_ENTRIES - 1; e >= i; e--) begin
          swap_entries(kind, e, (shape == 2) ? (entry_key(kind, e - 1) > entry_key(kind, e
                       )) : (entry_key(kind, e - 1) < entry_key(kind, e)));
        end
      end
    end
  endfunction

  function automatic void swap_entries(input int unsigned kind, input int unsigned entry,
                                       input bit swap);
    read_offsets_t held;
    if (swap) begin
      held = retry_entries[kind][entry];
      retry_entries[kind][entry] = retry_entries[kind][entry-1];
      retry_entries[kind][entry-1] = held;
    end
  endfunction

  function automatic void fill_table();
    for (int p = 0; p < PAGE_KINDS; p++) fill_kind(p, $urandom_range(0, 5));
  endfunction

  // Answer the estimator's reads from the table, as the register block does
  always_comb begin
    for (int e = 0; e < RETRY_ENTRIES; e++) begin
      retry_if.keys[e] = (int'(retry_if.key_kind) < PAGE_KINDS) ?
          retry_key_t'(entry_key(retry_if.key_kind, e)) : '0;
    end
    retry_if.rd_offsets = (int'(retry_if.rd_kind) < PAGE_KINDS) ?
        retry_entries[retry_if.rd_kind][retry_if.rd_entry] : '0;
    for (int p = 0; p < PAGE_KINDS; p++) retry_if.first[p] = retry_entries[p][0];
  end

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WatchdogCycles)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  // End a hung run at the limit of its test
  int unsigned test_watchdog = WatchdogCycles;

  always @(posedge clk) begin
    if (cycle > test_watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles of test %s", cycle, test_name);
      $fatal(1, "watchdog");
    end
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Plane buffer port with its fixed latency
  logic [1:0] pbuf_valid_q;
  logic [MAX_PLANES-1:0][PLANE_WORD_W-1:0] pbuf_data_q[2];
  crc_t [MAX_PLANES-1:0] pbuf_crc_q[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      pbuf_valid_q <= '0;
    end else begin
      pbuf_valid_q <= {pbuf_valid_q[0], pbuf.req_valid};
    end
    for (int l = 0; l < MAX_PLANES; l++) begin
      if (pbuf.req_valid && pbuf.req_level_en[l]) begin
        pbuf_data_q[0][l] <= planes[pbuf.req_pbuf[l]][pbuf.req_addr];
        pbuf_crc_q[0][l]  <= plane_crc[pbuf.req_pbuf[l]][pbuf.req_addr];
      end else begin
        pbuf_data_q[0][l] <= '0;
        pbuf_crc_q[0][l]  <= '0;
      end
    end
    pbuf_data_q[1] <= pbuf_data_q[0];
    pbuf_crc_q[1]  <= pbuf_crc_q[0];
  end

  assign pbuf.rsp_valid = pbuf_valid_q[1] && rst_n;
  assign pbuf.rsp_data  = pbuf_data_q[1];
  assign pbuf.rsp_crc   = pbuf_crc_q[1];

  // Hard-decision bank port, taking a request when it is ready
  logic hd_ready_draw;
  logic [1:0] hd_valid_q;
  logic [HD_WORD_W-1:0] hd_data_q[2];
  crc_t hd_crc_q[2];

  always @(posedge clk) hd_ready_draw <= ($urandom_range(1, 100) <= hd_ready_percent);

  assign hd.req_ready = hd_ready_draw && rst_n;

  always @(posedge clk) begin
    if (!rst_n) hd_valid_q <= '0;
    else hd_valid_q <= {hd_valid_q[0], hd.req_valid && hd.req_ready};
    if (hd.req_valid && hd.req_ready) begin
      if (hd.req_addr >= HD_WORDS) begin
        harness.fail($sformatf("bank read of word %0d", hd.req_addr));
      end else begin
        hd_data_q[0] <= banks[hd.req_core][hd.req_bank][hd.req_addr];
        hd_crc_q[0]  <= bank_crc[hd.req_core][hd.req_bank][hd.req_addr];
      end
    end
    hd_data_q[1] <= hd_data_q[0];
    hd_crc_q[1]  <= hd_crc_q[0];
  end

  assign hd.rsp_valid = hd_valid_q[1] && rst_n;
  assign hd.rsp_data  = hd_data_q[1];
  assign hd.rsp_crc   = hd_crc_q[1];

  // Output handshakes with random back-pressure
  always @(posedge clk) begin
    refit.ready       <= ($urandom_range(1, 100) <= refit_ready_percent);
    refit.refused     <= ($urandom_range(1, 100) <= refuse_percent);
    est_if.done_ready <= ($urandom_range(1, 100) <= done_ready_percent);
  end

  // Apply every update to the model at the edge that takes it

  // Apply every update to the model at the edge that takes it
  always @(posedge clk) begin
    if (rst_n && est_if.upd_valid) begin
      int unsigned j;
      j = est_if.upd_job;
      case (est_if.upd_event)
        EST_UPD_START: begin
          jobs[j]              = '{default: 0};
          jobs[j].tried        = 1;
          jobs[j].kind         = est_if.upd_kind;
          jobs[j].last_key     = offsets_key(jobs[j].kind, est_if.upd_offsets);
          jobs[j].last_offset  = int'(est_if.upd_offsets[0]);
          jobs[j].best_entry   = est_if.upd_retry;
          jobs[j].best_offsets = est_if.upd_offsets;
          jobs[j].stable_cycle = cycle + ChoiceLatency;
        end
        EST_UPD_ONES: begin
          jobs[j].ones_valid   = 1'b1;
          jobs[j].ones         = est_if.upd_ones;
          jobs[j].last_key     = offsets_key(jobs[j].kind, est_if.upd_offsets);
          jobs[j].last_offset  = int'(est_if.upd_offsets[0]);
          jobs[j].stable_cycle = cycle + ChoiceLatency;
        end
        EST_UPD_SYND: begin
          if (jobs[j].best_valid && est_if.upd_synd == jobs[j].best_synd) best_ties++;
          if (!jobs[j].best_valid || est_if.upd_synd < jobs[j].best_synd) begin
            jobs[j].best_valid   = 1'b1;
            jobs[j].best_entry   = est_if.upd_retry;
            jobs[j].best_offsets = est_if.upd_offsets;
            jobs[j].best_synd    = est_if.upd_synd;
          end
        end
        default: begin
          jobs[j].tried[est_if.upd_retry] = 1'b1;
          jobs[j].stable_cycle = cycle + ChoiceLatency;
        end
      endcase
    end
  end

  // Compare the design's choice for one job with the model, true when they agree
  function automatic bit choice_matches(input int unsigned j);
    bit valid;
    int unsigned entry;
    rule_e rule;
    bit tie_passed;
    model_next(jobs[j], 1'b0, valid, entry, rule, tie_passed);
    if (est_if.qry_next_valid !== valid) return 1'b0;
    if (!valid) return 1'b1;
    return (est_if.qry_next_retry === RETRY_INDEX_W'(entry)) &&
        (est_if.qry_next_offsets === retry_entries[jobs[j].kind][entry]);
  endfunction

  // Compare the answers for the queried job in the middle of every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      int unsigned j;
      job_model_t  job;
      j   = est_if.qry_job;
      job = jobs[j];
      if (job.tried[0]) begin
        best_checks++;
        if (est_if.qry_best_valid !== job.best_valid) begin
          harness.fail(
              $sformatf(
              "job %0d best valid %0d, expected %0d", j, est_if.qry_best_valid, job.best_valid));
        end else if (est_if.qry_best_entry !== RETRY_INDEX_W'(job.best_entry) ||
                     est_if.qry_best_offsets !== job.best_offsets ||
                     (job.best_valid && est_if.qry_best_synd !== SYND_W'(job.best_synd))) begin
          harness.fail($sformatf(
                       "job %0d best entry %0d offsets %h weight %0d, expected entry %0d offsets %h weight %0d (valid %0d)",
                       j,
                       est_if.qry_best_entry,
                       est_if.qry_best_offsets,
                       est_if.qry_best_synd,
                       job.best_entry,
                       job.best_offsets,
                       job.best_synd,
                       job.best_valid
                       ));
        end
      end
      if (cycle >= job.stable_cycle) begin
        bit valid;
        int unsigned entry;
        rule_e rule;
        bit tie_passed;
        model_next(job, 1'b0, valid, entry, rule, tie_passed);
        if (!choice_matches(j)) begin
          harness.fail($sformatf(
                       "job %0d kind %0d next valid %0d entry %0d offsets %h, expected valid %0d entry %0d offsets %h (rule %s)",
                       j,
                       job.kind,
                       est_if.qry_next_valid,
                       est_if.qry_next_retry,
                       est_if.qry_next_offsets,
                       valid,
                       entry,
                       retry_entries[job.kind][entry],
                       rule.name()
                       ));
        end
        // On a lower page the keys are the offsets, so the one-offset rule gives the same entry
        if (job.tried[0] && job.kind == 0) begin
          bit          offset_valid;
          int unsigned offset_entry;
          rule_e       offset_rule;
          bit          offset_tie;
          model_next(job, 1'b1, offset_valid, offset_entry, offset_rule, offset_tie);
          one_offset_checks++;
          if (est_if.qry_next_valid !== offset_valid ||
              (offset_valid && est_if.qry_next_retry !== RETRY_INDEX_W'(offset_entry)))
            harness.fail($sformatf(
                         "job %0d lower page next valid %0d entry %0d, one-offset rule gives %0d entry %0d",
                         j,
                         est_if.qry_next_valid,
                         est_if.qry_next_retry,
                         offset_valid,
                         offset_entry
                         ));
        end
        if (job.tried[0]) begin
          rule_checks[rule]++;
          if (job.kind < PAGE_KINDS) kind_checks[job.kind]++;
          if (tie_passed) ties_passed++;
        end
      end
    end
  end

  // Offsets that a round of the job could have sent
  function automatic read_offsets_t random_sent(input int unsigned kind);
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3, 4: return retry_entries[kind][$urandom_range(0, RETRY_ENTRIES-1)];
      5: return signed_offsets(kind, 127, -128);
      6: return signed_offsets(kind, -128, 127);
      7: return kind_offsets(kind, read_offsets_t'($urandom()));
      8: return reset_entry(kind, $urandom_range(0, RETRY_ENTRIES - 1));
      default: return signed_offsets(kind, $urandom_range(0, 6) - 3, $urandom_range(0, 6) - 3);
    endcase
  endfunction

  // Drive one random update of a job, like the ladder would, leaving out SYND when asked
  function automatic void random_update(input int unsigned j, input bit choice_only);
    int unsigned pick;
    est_if.upd_valid = 1'b1;
    est_if.upd_job   = job_id_t'(j);
    est_if.upd_kind  = page_kind_t'($urandom_range(0, PAGE_KINDS - 1));
    pick             = $urandom_range(0, 99);
    if (choice_only && pick >= 40 && pick < 70) pick = $urandom_range(0, 39);
    if (!jobs[j].tried[0] || pick < 4) begin
      est_if.upd_event   = EST_UPD_START;
      est_if.upd_retry   = '0;
      est_if.upd_offsets = retry_entries[est_if.upd_kind][0];
    end else if (pick < 40) begin
      int unsigned delta;
      delta = $urandom_range(0, 2 * ones_margin + 400);
      est_if.upd_event = EST_UPD_ONES;
      // Aim at both sides of the window and inside it
      case ($urandom_range(
          0, 2
      ))
        0: est_if.upd_ones = ONES_W'(HalfCells + ones_margin + 1 + delta);
        1:
        est_if.upd_ones = ONES_W'((HalfCells > ones_margin + 1 + delta) ? HalfCells - ones_margin - 1 - delta : 0);
        default:
        est_if.upd_ones = ONES_W'(HalfCells - ones_margin + $urandom_range(0, 2 * ones_margin));
      endcase
      est_if.upd_offsets = random_sent(jobs[j].kind);
    end else if (pick < 70) begin
      est_if.upd_event   = EST_UPD_SYND;
      est_if.upd_synd    = SYND_W'($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 6));
      est_if.upd_retry   = RETRY_INDEX_W'($urandom());
      est_if.upd_offsets = read_offsets_t'($urandom());
    end else begin
      bit valid;
      int unsigned entry;
      rule_e rule;
      bit tie_passed;
      model_next(jobs[j], 1'b0, valid, entry, rule, tie_passed);
      est_if.upd_event = EST_UPD_TRIED;
      est_if.upd_retry = (valid && $urandom_range(0, 3) != 0) ? RETRY_INDEX_W'(entry) :
          RETRY_INDEX_W'($urandom());
    end
  endfunction

  task automatic drive_updates();
    forever begin
      step();
      if (query_random) est_if.qry_job = job_id_t'($urandom_range(0, ActiveJobs + 1));
      if (updates_on) est_if.upd_valid = 1'b0;
      if (updates_on && rst_n && $urandom_range(0, 2) == 0)
        random_update($urandom_range(0, ActiveJobs - 1), 1'b0);
    end
  endtask

  // Pause the updates and let the sweep refresh every job's choice
  task automatic quiet_jobs();
    updates_on = 1'b0;
    est_if.upd_valid = 1'b0;
    step();
    for (int j = 0; j < NumJobs; j++) jobs[j].stable_cycle = cycle + NumJobs + ChoiceLatency;
    repeat (NumJobs + ChoiceLatency + 4) step();
  endtask

  // Measure how many cycles after a START, ONES or TRIED update the choice is right
  task automatic measure_settle(input int unsigned trials);
    query_random = 1'b0;
    quiet_jobs();
    for (int t = 0; t < trials; t++) begin
      int unsigned j;
      int last_wrong;
      j = $urandom_range(0, ActiveJobs - 1);
      est_if.qry_job = job_id_t'(j);
      random_update(j, 1'b1);
      step();
      est_if.upd_valid = 1'b0;
      last_wrong = -1;
      for (int k = 0; k < SettleWindow; k++) begin
        @(negedge clk);
        if (!choice_matches(j)) last_wrong = k;
        step();
      end
      // The first check is in the cycle after the update, which counts as one
      if (last_wrong >= 0) begin
        settle_changed++;
        if (last_wrong + 2 > settle_max) settle_max = last_wrong + 2;
      end
    end
    query_random = 1'b1;
  endtask

  // Rewrite a job's entries around the choice pipeline and check that the stored offsets are one
  // whole entry, as it was before or after the write
  task automatic rewrite_trials(input int unsigned trials);
    query_random = 1'b0;
    quiet_jobs();
    for (int t = 0; t < trials; t++) begin
      int unsigned j;
      int unsigned kind;
      int unsigned delay;
      row_t old_row;
      bit old_valid;
      int unsigned old_entry;
      bit new_valid;
      int unsigned new_entry;
      rule_e rule;
      bit tie_passed;
      int unsigned pick;
      j = $urandom_range(0, ActiveJobs - 1);
      est_if.qry_job = job_id_t'(j);
      random_update(j, 1'b1);
      step();
      est_if.upd_valid = 1'b0;
      delay = $urandom_range(0, ChoiceLatency - 1);
      repeat (delay) step();
      kind = jobs[j].kind;
      model_next(jobs[j], 1'b0, old_valid, old_entry, rule, tie_passed);
      old_row = retry_entries[kind];
      // Change every byte that the kind has, so a torn entry shows
      for (int e = 0; e < RETRY_ENTRIES; e++) begin
        read_offsets_t change;
        for (int k = 0; k < THRESHOLDS; k++) change[k] = read_offset_t'($urandom_range(1, 255));
        retry_entries[kind][e] = kind_offsets(kind, retry_entries[kind][e] ^ change);
      end
      model_next(jobs[j], 1'b0, new_valid, new_entry, rule, tie_passed);
      for (int i = 0; i < NumJobs; i++) jobs[i].stable_cycle = cycle + NumJobs + ChoiceLatency;
      // Check in the last cycle that the settle bound allows
      repeat (ChoiceLatency - 1 - delay) step();
      @(negedge clk);
      rewrite_checks++;
      pick = est_if.qry_next_retry;
      if (est_if.qry_next_valid !== old_valid) begin
        harness.fail($sformatf(
                     "job %0d next valid %0d after a rewrite, expected %0d",
                     j,
                     est_if.qry_next_valid,
                     old_valid
                     ));
      end else if (old_valid) begin
        if (pick != old_entry && pick != new_entry)
          harness.fail($sformatf(
                       "job %0d entry %0d after a rewrite, expected %0d (old keys) or %0d (new keys)",
                       j,
                       pick,
                       old_entry,
                       new_entry
                       ));
        else if (est_if.qry_next_offsets !== old_row[pick] &&
                 est_if.qry_next_offsets !== retry_entries[kind][pick])
          harness.fail($sformatf(
                       "job %0d entry %0d offsets %h after a rewrite, neither %h nor %h",
                       j,
                       pick,
                       est_if.qry_next_offsets,
                       old_row[pick],
                       retry_entries[kind][pick]
                       ));
        else if (pick == old_entry && old_entry != new_entry &&
                 est_if.qry_next_offsets === retry_entries[kind][pick])
          rewrite_mixed++;
      end
      step();
      quiet_jobs();
    end
    query_random = 1'b1;
  endtask

  // Compare the reset rule with words of the retry table's reset values as the interface lists them
  task automatic check_reset_rule();
    int unsigned kinds[12] = '{2, 0, 3, 4, 5, 6, 3, 6, 3, 4, 5, 6};
    int unsigned entries[12] = '{15, 3, 1, 1, 1, 1, 8, 8, 15, 15, 15, 15};
    logic [31:0] words[12] = '{
        32'hE0E0_E0E0,
        32'h0000_00F8,
        32'hFAFD_FEFF,
        32'hF9FB_FCFE,
        32'hF8FA_FBFD,
        32'h00F9_FCFF,
        32'h170D_0902,
        32'h001E_1104,
        32'hD1E6_EFFC,
        32'hC9DA_E2F3,
        32'hC0CD_D5EB,
        32'h00C4_DEF7
    };
    foreach (words[i]) begin
      if (reset_entry(kinds[i], entries[i]) !== read_offsets_t'(words[i]))
        harness.fail($sformatf(
                     "reset rule gives kind %0d entry %0d as %h, listed as %h",
                     kinds[i],
                     entries[i],
                     reset_entry(
                         kinds[i], entries[i]
                     ),
                     words[i]
                     ));
    end
    $display("tb_estimator: reset rule agrees with %0d listed reset words", $size(words));
  endtask

  // Drive one update of a job and take it away in the next cycle
  task automatic send_update(input int unsigned j, input est_upd_e upd_event,
                             input int unsigned kind, input int unsigned retry,
                             input read_offsets_t offsets, input int unsigned ones);
    est_if.upd_valid   = 1'b1;
    est_if.upd_event   = upd_event;
    est_if.upd_job     = job_id_t'(j);
    est_if.upd_kind    = page_kind_t'(kind);
    est_if.upd_retry   = RETRY_INDEX_W'(retry);
    est_if.upd_offsets = offsets;
    est_if.upd_ones    = ONES_W'(ones);
    step();
    est_if.upd_valid = 1'b0;
  endtask

  // Walk one job of every kind through its whole reset row, each read finding too few ones or
  // too many. Each choice is checked against the model, and the first ones against the order that
  // the specification gives: retention moves the four-threshold QLC pages and the TLC lower page
  // toward more ones and the QLC top page toward fewer, and they walk entries 1, 3, 5 and so on.
  task automatic reset_table_walks();
    query_random = 1'b0;
    quiet_jobs();
    for (int p = 0; p < PAGE_KINDS; p++) begin
      for (int e = 0; e < RETRY_ENTRIES; e++) retry_entries[p][e] = reset_entry(p, e);
    end
    for (int j = 0; j < NumJobs; j++) jobs[j].stable_cycle = cycle + NumJobs + ChoiceLatency;
    repeat (NumJobs + ChoiceLatency + 4) step();
    for (int p = 0; p < PAGE_KINDS; p++) begin
      for (int few = 0; few < 2; few++) begin
        int unsigned j;
        int unsigned ones;
        int unsigned sent;
        bit odd_walk;
        j = (2 * p + few) % ActiveJobs;
        ones = few ? HalfCells - ones_margin - 1 - $urandom_range(0, 500) :
            HalfCells + ones_margin + 1 + $urandom_range(0, 500);
        // Odd reset entries have keys below 0 on the TLC lower and QLC top pages, above 0 on the
        // other QLC pages, and the asked side takes them in order
        odd_walk = (p == 0 || p == 6) ? !few : (p >= 3) ? few : 1'b0;
        est_if.qry_job = job_id_t'(j);
        send_update(j, EST_UPD_START, p, 0, retry_entries[p][0], 0);
        sent = 0;
        for (int i = 0; i < RETRY_ENTRIES; i++) begin
          bit valid;
          int unsigned entry;
          rule_e rule;
          bit tie_passed;
          int unsigned listed;
          send_update(j, EST_UPD_ONES, p, sent, retry_entries[p][sent], ones);
          repeat (ChoiceLatency - 1) step();
          @(negedge clk);
          model_next(jobs[j], 1'b0, valid, entry, rule, tie_passed);
          walk_checks++;
          if (!choice_matches(j))
            harness.fail($sformatf(
                         "kind %0d walk step %0d: valid %0d entry %0d, model valid %0d entry %0d",
                         p,
                         i,
                         est_if.qry_next_valid,
                         est_if.qry_next_retry,
                         valid,
                         entry
                         ));
          if (i == RETRY_ENTRIES - 1) begin
            if (est_if.qry_next_valid !== 1'b0)
              harness.fail(
                  $sformatf(
                  "kind %0d walk offered entry %0d with every entry tried", p, est_if.qry_next_retry
                  ));
            break;
          end
          // Keys of 0 leave TLC middle and upper pages in table order
          listed = (p == 1 || p == 2) ? i + 1 : odd_walk ? 2 * i + 1 : 2 * i + 2;
          if ((p == 1 || p == 2 || (odd_walk && i < 8) || (!odd_walk && i < 7)) &&
              (est_if.qry_next_valid !== 1'b1 || est_if.qry_next_retry !== RETRY_INDEX_W'(listed)))
            harness.fail($sformatf(
                         "kind %0d with too %s ones took entry %0d at step %0d, expected %0d",
                         p,
                         few ? "few" : "many",
                         est_if.qry_next_retry,
                         i,
                         listed
                         ));
          sent = est_if.qry_next_retry;
          step();
          send_update(j, EST_UPD_TRIED, p, sent, '0, 0);
        end
      end
    end
    $display("tb_estimator: %0d choices checked on reset-table walks of every kind", walk_checks);
    fill_table();
    quiet_jobs();
    query_random = 1'b1;
  endtask

  // Fill the buffers and the bank of one refit and give the expected result. With holes set, a
  // four-level read leaves some bins without a cell. A neighbor refit also fills the neighbor and
  // parity planes: skew 0 draws class and parity at random, skew 1 and 2 put few or very few cells
  // in one half of the table.
  function automatic void prepare_refit(inout refit_model_t refit_cmd, input int unsigned shape,
                                        input bit holes, input int unsigned skew);
    int unsigned n0[NBR_TABLE_ENTRIES];
    int unsigned n1[NBR_TABLE_ENTRIES];
    int unsigned total0;
    int unsigned total1;
    int unsigned ones_wanted;
    int unsigned p_one;
    int unsigned p_flip;
    int unsigned p_soft;
    int unsigned p_class;
    int unsigned p_parity;
    int unsigned p_rare;
    bit          rare_half;
    int unsigned levels;
    int bad_level;
    int bad_word;
    int unsigned entries;
    int unsigned half;
    int unsigned plane_count;
    int unsigned planes_used[MAX_PLANES];
    logic [LLR_TABLE_ENTRIES-1:0] empty;
    levels  = int'(refit_cmd.sense);
    entries = (levels > 3) ? 16 : 8;
    half    = entries;
    if (refit_cmd.nbr) entries = 2 * entries;
    // Keep bins 0 and 1 open, where a cell of an empty bin is moved
    empty   = '0;
    if (holes) begin
      for (int b = 2; b < LLR_TABLE_ENTRIES; b++) empty[b] = ($urandom_range(0, 3) == 0);
      if (empty == '0) empty[$urandom_range(2, LLR_TABLE_ENTRIES-1)] = 1'b1;
    end
    p_one = $urandom_range(5, 95);
    p_flip = $urandom_range(1, 40);
    p_soft = $urandom_range(10, 90);
    p_class = $urandom_range(5, 95);
    p_parity = $urandom_range(5, 95);
    // Cells per million in the rare half of a skewed neighbor page
    p_rare = (skew == 1) ? $urandom_range(10000, 40000) : $urandom_range(0, 1500);
    rare_half = $urandom_range(0, 1);
    ones_wanted = (shape == 2) ? $urandom_range(1020, 1027) : 0;
    foreach (n0[b]) begin
      n0[b] = 0;
      n1[b] = 0;
    end
    for (int w = 0; w < PLANE_WORDS; w++) begin
      for (int l = 0; l < MAX_PLANES; l++) planes[refit_cmd.pbuf[l]][w] = '0;
    end
    for (int w = 0; w < HD_WORDS; w++) begin
      logic [HD_WORD_W-1:0] decoded;
      logic [MAX_PLANES-1:0][PLANE_WORD_W-1:0] word;
      word = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        bit d;
        bit h;
        bit flipped;
        bit class_bit;
        bit parity_bit;
        int unsigned bin;
        int unsigned index;
        case (shape)
          1: d = 1'b0;
          2: d = (w * LANES + lane) < ones_wanted;
          default: d = ($urandom_range(1, 100) <= p_one);
        endcase
        flipped = ($urandom_range(1, 100) <= p_flip);
        h = d ^ flipped;
        word[0][lane] = h;
        // A flipped cell is more often inside the read windows
        for (int l = 1; l < MAX_LEVELS; l++)
        word[l][lane] = $urandom_range(1, 100) <= (flipped ? 100 - p_soft : p_soft);
        bin = h + ((levels >= 2) ? 2 * word[1][lane] : 0) + ((levels >= 3) ? 4 * word[2][lane] : 0)
            + ((levels >= 4) ? 8 * word[3][lane] : 0);
        if (empty[bin]) begin
          for (int l = 1; l < MAX_LEVELS; l++) word[l][lane] = 1'b0;
          bin = h;
        end
        // Class 1 is neighbor low, parity 1 nearer an even threshold
        index = bin;
        if (refit_cmd.nbr) begin
          parity_bit = ($urandom_range(1, 100) <= p_parity);
          if (skew == 0) begin
            class_bit = ($urandom_range(1, 100) <= p_class);
          end else begin
            bit upper;
            upper = ($urandom_range(1, 1000000) <= p_rare) ? rare_half : !rare_half;
            class_bit = parity_bit ^ upper;
          end
          word[PLANE_NEIGHBOR][lane] = class_bit;
          word[PLANE_PARITY][lane] = parity_bit;
          if (class_bit != parity_bit) index = bin + half;
        end
        decoded[lane] = d;
        if (d) n1[index]++;
        else n0[index]++;
      end
      for (int l = 0; l < MAX_PLANES; l++) begin
        if (l < levels || (refit_cmd.nbr && l >= MAX_LEVELS)) planes[refit_cmd.pbuf[l]][w] = word[l];
      end
      banks[refit_cmd.core][refit_cmd.bank][w] = decoded;
      bank_crc[refit_cmd.core][refit_cmd.bank][w] = crc32c(decoded);
    end
    for (int w = 0; w < PLANE_WORDS; w++) begin
      for (int l = 0; l < MAX_PLANES; l++)
      plane_crc[refit_cmd.pbuf[l]][w] = crc32c(planes[refit_cmd.pbuf[l]][w]);
    end

    // Spoil one stored CRC, of the bank or of a plane that the refit reads
    bad_level = -1;
    bad_word  = -1;
    if (shape == 3) begin
      plane_count = 0;
      for (int l = 0; l < MAX_PLANES; l++) begin
        if (l < levels || (refit_cmd.nbr && l >= MAX_LEVELS)) planes_used[plane_count++] = l;
      end
      bad_level = $urandom_range(0, plane_count);
      bad_word  = $urandom_range(0, HD_WORDS - 1);
      if (bad_level == plane_count) begin
        bank_crc[refit_cmd.core][refit_cmd.bank][bad_word] ^= 32'h1 << $urandom_range(0, 31);
      end else begin
        if (planes_used[bad_level] >= MAX_LEVELS) nbr_spoiled_planes++;
        plane_crc[refit_cmd.pbuf[planes_used[bad_level]]][bad_word] ^= 32'h1 << $urandom_range(0, 31);
      end
    end

    total0 = 0;
    total1 = 0;
    foreach (n0[b]) begin
      total0 += n0[b];
      total1 += n1[b];
    end
    refit_cmd.entries = '0;
    refit_cmd.keep = '0;
    if (shape == 3) begin
      refit_cmd.status = REFIT_DP_ERROR;
    end else if (total0 < REFIT_MIN_COUNT || total1 < REFIT_MIN_COUNT) begin
      refit_cmd.status = REFIT_SKIPPED;
    end else begin
      refit_cmd.status = REFIT_APPLIED;
      // A table carries 0 above its own entries and in the entries it keeps
      foreach (n0[b]) begin
        if (b >= entries) continue;
        if (refit_cmd.nbr && (n0[b] + n1[b] < NBR_MIN_CELLS)) begin
          refit_cmd.keep[b] = 1'b1;
          continue;
        end
        refit_cmd.entries[b] = llr_t'(model_llr(n0[b], n1[b], total0, total1));
        if (refit_cmd.entries[b] == llr_t'(15) || refit_cmd.entries[b] == llr_t'(-15))
          clamped_entries++;
        if ((entries == 16) && !refit_cmd.nbr && (n0[b] + n1[b] == 0)) wide_empty_bins++;
      end
    end
  endfunction

  // Send one refit command and wait until it is taken
  task automatic send_refit(input refit_model_t refit_cmd);
    est_if.refit_valid     = 1'b1;
    est_if.refit_job       = refit_cmd.job;
    est_if.refit_die       = refit_cmd.die;
    est_if.refit_page_type = refit_cmd.page;
    est_if.refit_cell      = refit_cmd.cell_type;
    est_if.refit_sense     = refit_cmd.sense;
    est_if.refit_nbr       = refit_cmd.nbr;
    est_if.refit_pbuf      = refit_cmd.pbuf;
    est_if.refit_core      = refit_cmd.core;
    est_if.refit_bank      = refit_cmd.bank;
    // Sample ready in the middle of the cycle, after the inputs have settled
    forever begin
      bit taken;
      @(negedge clk);
      taken = est_if.refit_ready;
      step();
      if (taken || !rst_n) break;
    end
    est_if.refit_valid = 1'b0;
  endtask

  // A random refit, of the given sense count or of any when it is SENSE_NONE. A neighbor refit
  // reads three or four levels.
  function automatic refit_model_t random_refit(input int unsigned shape, input sense_count_e sense,
                                                input bit holes, input bit nbr = 1'b0,
                                                input int unsigned skew = 0);
    refit_model_t refit_cmd;
    int unsigned  first;
    refit_cmd.job = job_id_t'($urandom_range(0, NumJobs - 1));
    refit_cmd.die = DIE_W'($urandom());
    refit_cmd.cell_type = cell_type_e'($urandom_range(0, 1));
    refit_cmd.page = page_type_e'(
        $urandom_range(0, (refit_cmd.cell_type == CELL_QLC) ? QLC_PAGE_TYPES - 1 : PAGE_TYPES - 1));
    refit_cmd.sense = sense_count_e
        '($urandom_range(0, 4) == 0 ? SENSE_HARD : $urandom_range(SENSE_SOFT2, SENSE_SOFT4));
    if (nbr) refit_cmd.sense = sense_count_e'($urandom_range(SENSE_SOFT3, SENSE_SOFT4));
    if (sense != SENSE_NONE) refit_cmd.sense = sense;
    refit_cmd.nbr = nbr;
    refit_cmd.core = core_id_t'($urandom_range(0, NumCores - 1));
    refit_cmd.bank = bank_id_t'($urandom_range(0, BANKS_PER_CORE - 1));
    first = $urandom_range(0, NumBufs - 1);
    for (int l = 0; l < MAX_PLANES; l++) refit_cmd.pbuf[l] = pbuf_id_t'((first + 5 * l) % NumBufs);
    prepare_refit(refit_cmd, shape, holes, skew);
    return refit_cmd;
  endfunction

  // Check the table and the outcome of every refit
  always @(negedge clk) begin
    if (rst_n) begin
      // The table store refuses a neighbor table whose kept entries it cannot read
      if (refit.valid && refit.ready && refit.refused) begin
        if (pending.size() == 0) harness.fail("table refused without a refit");
        else if (pending[0].status != REFIT_APPLIED) harness.fail("table refused for a refit not sent");
        else begin
          pending[0].status = REFIT_DP_ERROR;
          refused_count++;
        end
      end else if (refit.valid && refit.ready) begin
        tables_seen++;
        if (pending.size() == 0) begin
          harness.fail("table sent without a refit");
        end else begin
          refit_model_t expected;
          expected = pending[0];
          if (expected.status != REFIT_APPLIED)
            harness.fail($sformatf(
                         "job %0d sent a table, expected status %0d", expected.job, expected.status
                         ));
          if (refit.die !== expected.die || refit.page_type !== expected.page ||
              refit.cell_type !== expected.cell_type || refit.sense !== expected.sense ||
              refit.nbr !== expected.nbr)
            harness.fail($sformatf(
                         "job %0d table for die %0d page %0d cell type %0d sense %0d neighbor %0d, expected %0d %0d %0d %0d %0d",
                         expected.job,
                         refit.die,
                         refit.page_type,
                         refit.cell_type,
                         refit.sense,
                         refit.nbr,
                         expected.die,
                         expected.page,
                         expected.cell_type,
                         expected.sense,
                         expected.nbr
                         ));
          cell_refits[expected.cell_type]++;
          for (int b = 0; b < NBR_TABLE_ENTRIES; b++) begin
            if (refit.entries[b] !== expected.entries[b] || refit.keep[b] !== expected.keep[b])
              harness.fail($sformatf(
                           "job %0d index %0d LLR %0d keep %0d, expected %0d keep %0d",
                           expected.job,
                           b,
                           refit.entries[b],
                           refit.keep[b],
                           expected.entries[b],
                           expected.keep[b]
                           ));
          end
          if (expected.nbr) begin
            int unsigned size;
            int unsigned kept;
            bit [NBR_TABLE_ENTRIES-1:0] half_mask;
            size = (expected.sense == SENSE_SOFT4) ? NBR_TABLE_ENTRIES : NBR_SHORT_ENTRIES;
            kept = $countones(expected.keep);
            nbr_kept_entries += kept;
            nbr_written_entries += size - kept;
            half_mask = (1 << (size / 2)) - 1;
            if ((expected.keep & half_mask) == half_mask || ((expected.keep >> (size / 2)) & half_mask) == half_mask)
              nbr_keep_half++;
            else if (kept != 0) nbr_keep_some++;
            if (expected.sense == SENSE_SOFT4) nbr_wide_applied++;
            else nbr_short_applied++;
          end
        end
      end
      if (est_if.done_valid && est_if.done_ready) begin
        if (pending.size() == 0) begin
          harness.fail("refit done without a refit");
        end else begin
          refit_model_t expected;
          expected = pending.pop_front();
          refits_done++;
          status_count[expected.status]++;
          if (expected.nbr) nbr_status[expected.status]++;
          if (expected.sense == SENSE_SOFT4 && expected.status == REFIT_APPLIED) wide_applied++;
          if (expected.sense == SENSE_SOFT4 && expected.status == REFIT_SKIPPED) wide_skipped++;
          if (est_if.done_job !== expected.job || est_if.done_status !== expected.status)
            harness.fail($sformatf(
                         "refit done for job %0d status %0d, expected job %0d status %0d",
                         est_if.done_job,
                         est_if.done_status,
                         expected.job,
                         expected.status
                         ));
        end
      end
      if (events.refit_applied) seen_applied++;
      if (events.refit_skipped) seen_skipped++;
      if (events.dp_error[DP_SRC_ESTIMATOR]) seen_dp_errors++;
      begin
        events_t others;
        others = events;
        others.refit_applied = 1'b0;
        others.refit_skipped = 1'b0;
        others.dp_error[DP_SRC_ESTIMATOR] = 1'b0;
        if (others != '0) harness.fail("event field of another unit set");
      end
    end
  end

  task automatic run_refits(input int unsigned count);
    for (int i = 0; i < count; i++) begin
      refit_model_t refit_cmd;
      int unsigned  shape;
      sense_count_e sense;
      bit           holes;
      // Shapes: random, all zeros, near the 1,024 limit, bad CRC
      case (i % 8)
        1: shape = 1;
        3: shape = 2;
        5, 6: shape = 3;
        default: shape = 0;
      endcase
      // Make every other pass of the shapes four-level, half of its random ones with empty bins
      sense = ((i / 8) % 2 == 1) ? SENSE_SOFT4 : SENSE_NONE;
      holes = (i % 8 == 2) || (i % 8 == 7 && sense == SENSE_SOFT4);
      refit_cmd = random_refit(shape, sense, holes);
      hd_ready_percent = $urandom_range(30, 100);
      refit_ready_percent = $urandom_range(20, 100);
      done_ready_percent = $urandom_range(20, 100);
      if (refit_cmd.status == REFIT_APPLIED) exp_applied++;
      if (refit_cmd.status == REFIT_SKIPPED) exp_skipped++;
      if (refit_cmd.status == REFIT_DP_ERROR) exp_dp_errors++;
      pending.push_back(refit_cmd);
      send_refit(refit_cmd);
      wait_refits();
    end
  endtask

  // Neighbor refits of both sense counts, with plain refits between them
  task automatic run_nbr_refits(input int unsigned count);
    for (int i = 0; i < count; i++) begin
      refit_model_t refit_cmd;
      int unsigned  shape;
      int unsigned  skew;
      sense_count_e sense;
      // Shapes: random, all zeros, near the 1,024 limit, skewed, very skewed, bad CRC, plain
      shape = 0;
      skew  = 0;
      case (i % 8)
        1: shape = 1;
        2: shape = 2;
        3: skew = 1;
        4: skew = 2;
        5, 6: shape = 3;
        default: ;
      endcase
      sense = ((i / 8) % 2 == 1) ? SENSE_SOFT4 : SENSE_SOFT3;
      if (i % 8 == 7) refit_cmd = random_refit(0, SENSE_NONE, 1'b0);
      else refit_cmd = random_refit(shape, sense, 1'b0, 1'b1, skew);
      refuse_percent = ((i % 5 == 4) && refit_cmd.nbr) ? 100 : 0;
      hd_ready_percent = $urandom_range(30, 100);
      refit_ready_percent = $urandom_range(20, 100);
      done_ready_percent = $urandom_range(20, 100);
      pending.push_back(refit_cmd);
      send_refit(refit_cmd);
      wait_refits();
    end
  endtask

  task automatic wait_refits();
    int unsigned limit;
    limit = 0;
    while (pending.size() != 0 && limit < 20000) begin
      step();
      limit++;
    end
    if (pending.size() != 0) harness.fail("refit did not finish");
  endtask

  task automatic reset_for(input int unsigned cycles);
    rst_n = 1'b0;
    est_if.refit_valid = 1'b0;
    est_if.upd_valid = 1'b0;
    repeat (cycles) step();
    pending.delete();
    reset_model(cycle + NumJobs + ChoiceLatency);
    rst_n = 1'b1;
  endtask

  // Reset in the middle of a refit, then a command in the first cycle after it
  task automatic run_reset_case();
    refit_model_t refit_cmd;
    for (int round = 0; round < 6; round++) begin
      refit_cmd = random_refit(0, SENSE_NONE, 1'b0);
      hd_ready_percent = 100;
      refit_ready_percent = 100;
      done_ready_percent = 100;
      pending.push_back(refit_cmd);
      send_refit(refit_cmd);
      repeat ($urandom_range(1, 160)) step();
      updates_on = 1'b0;
      est_if.upd_valid = 1'b0;
      reset_for($urandom_range(1, 4));
      // First cycle after reset: a refit and a job start
      refit_cmd = random_refit($urandom_range(0, 1), SENSE_NONE, 1'b0);
      if (refit_cmd.status == REFIT_APPLIED) exp_applied++;
      if (refit_cmd.status == REFIT_SKIPPED) exp_skipped++;
      pending.push_back(refit_cmd);
      est_if.upd_valid       = 1'b1;
      est_if.upd_event       = EST_UPD_START;
      est_if.upd_job         = job_id_t'(round);
      est_if.upd_kind        = page_kind_t'(round % PAGE_KINDS);
      est_if.upd_retry       = '0;
      est_if.upd_offsets     = retry_entries[round%PAGE_KINDS][0];
      est_if.refit_valid     = 1'b1;
      est_if.refit_job       = refit_cmd.job;
      est_if.refit_die       = refit_cmd.die;
      est_if.refit_page_type = refit_cmd.page;
      est_if.refit_cell      = refit_cmd.cell_type;
      est_if.refit_sense     = refit_cmd.sense;
      est_if.refit_nbr       = refit_cmd.nbr;
      est_if.refit_pbuf      = refit_cmd.pbuf;
      est_if.refit_core      = refit_cmd.core;
      est_if.refit_bank      = refit_cmd.bank;
      @(negedge clk);
      if (!est_if.refit_ready) harness.fail("refit not taken in the first cycle after reset");
      step();
      est_if.refit_valid = 1'b0;
      est_if.upd_valid   = 1'b0;
      wait_refits();
      updates_on = 1'b1;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "stats";
    void'($urandom(seed));
    $display("tb_estimator: test %s, seed %0d", test_name, seed);
    case (test_name)
      "refit", "nbr_refit": test_watchdog = RefitWatchdogCycles;
      "reset": test_watchdog = ResetWatchdogCycles;
      default: test_watchdog = StatsWatchdogCycles;
    endcase

    rst_n = 1'b0;
    updates_on = 1'b0;
    ones_margin = $urandom_range(100, 3000);
    cfg = '0;
    cfg.ones_margin = ONES_W'(ones_margin);
    fill_table();
    query_random = 1'b1;
    hd_ready_percent = 100;
    refit_ready_percent = 100;
    done_ready_percent = 100;
    est_if.upd_valid = 1'b0;
    est_if.qry_job = '0;
    est_if.refit_valid = 1'b0;
    est_if.refit_nbr = 1'b0;
    reset_model(0);
    repeat (4) step();
    reset_model(cycle + NumJobs + ChoiceLatency);
    rst_n = 1'b1;

    fork
      drive_updates();
    join_none

    case (test_name)
      "stats": begin
        check_reset_rule();
        reset_table_walks();
        // Random updates over several tables, each written while the updates pause
        for (int pass = 0; pass < 4; pass++) begin
          updates_on = 1'b1;
          repeat (10000) step();
          quiet_jobs();
          fill_table();
          for (int j = 0; j < NumJobs; j++) jobs[j].stable_cycle = cycle + NumJobs + ChoiceLatency;
          repeat (NumJobs + ChoiceLatency + 4) step();
          $display("tb_estimator: pass %0d done, table refilled", pass);
        end
        measure_settle(400);
        $display(
            "tb_estimator: choice settled %0d cycles after an update at most, %0d updates changed it",
            settle_max, settle_changed);
        rewrite_trials(200);
        $display(
            "tb_estimator: %0d rewrites checked, %0d stored new offsets for a choice of the old keys",
            rewrite_checks, rewrite_mixed);
        updates_on = 1'b1;
        repeat (10000) step();
        $display(
            "tb_estimator: choices checked below %0d above %0d within %0d side empty %0d none left %0d no ones %0d",
            rule_checks[RULE_BELOW], rule_checks[RULE_ABOVE], rule_checks[RULE_WITHIN],
            rule_checks[RULE_SIDE_EMPTY], rule_checks[RULE_NONE_LEFT], rule_checks[RULE_NO_ONES]);
        $display(
            "tb_estimator: kinds checked %0d %0d %0d %0d %0d %0d %0d, %0d equal keys passed over, %0d one-offset checks",
            kind_checks[0], kind_checks[1], kind_checks[2], kind_checks[3], kind_checks[4],
            kind_checks[5], kind_checks[6], ties_passed, one_offset_checks);
        $display("tb_estimator: best checked %0d times, %0d ties", best_checks, best_ties);
        if (rule_checks[RULE_BELOW] == 0 || rule_checks[RULE_ABOVE] == 0 || rule_checks[RULE_WITHIN] == 0 ||
            rule_checks[RULE_SIDE_EMPTY] == 0 || rule_checks[RULE_NONE_LEFT] == 0 || best_ties == 0 ||
            ties_passed == 0 || one_offset_checks == 0)
          harness.fail("a choice rule was never checked");
        foreach (kind_checks[p]) begin
          if (kind_checks[p] == 0) harness.fail($sformatf("page kind %0d was never checked", p));
        end
        if (settle_changed == 0) harness.fail("no update changed a choice, settling not measured");
        if (settle_max > ChoiceLatency)
          harness.fail($sformatf(
                       "choice settled after %0d cycles, more than %0d", settle_max, ChoiceLatency
                       ));
        if (rewrite_mixed == 0)
          harness.fail("no rewrite landed between the keys and the entry read");
        if (walk_checks == 0) harness.fail("no reset-table walk was checked");
      end
      "refit": begin
        updates_on = 1'b1;
        run_refits(48);
        $display(
            "tb_estimator: %0d refits, %0d applied, %0d skipped, %0d data-path errors, %0d clamped entries",
            refits_done, status_count[REFIT_APPLIED], status_count[REFIT_SKIPPED],
            status_count[REFIT_DP_ERROR], clamped_entries);
        $display("tb_estimator: four-level refits %0d applied, %0d skipped, %0d empty bins",
                 wide_applied, wide_skipped, wide_empty_bins);
        if (status_count[REFIT_APPLIED] == 0 || status_count[REFIT_SKIPPED] == 0 || status_count[REFIT_DP_ERROR] == 0)
          harness.fail("an outcome was never seen");
        if (wide_applied == 0 || wide_skipped == 0 || wide_empty_bins == 0)
          harness.fail("a four-level refit outcome or an empty bin was never seen");
        $display("tb_estimator: tables sent for %0d TLC and %0d QLC refits", cell_refits[CELL_TLC],
                 cell_refits[CELL_QLC]);
        if (cell_refits[CELL_TLC] == 0 || cell_refits[CELL_QLC] == 0)
          harness.fail("a table of one cell type was never sent");
      end
      "nbr_refit": begin
        updates_on = 1'b1;
        run_nbr_refits(48);
        if (refused_count == 0) harness.fail("no neighbor table was refused");
        $display(
            "tb_estimator: neighbor refits %0d applied (%0d three-level, %0d four-level), %0d skipped, %0d data-path errors",
            nbr_status[REFIT_APPLIED], nbr_short_applied, nbr_wide_applied,
            nbr_status[REFIT_SKIPPED], nbr_status[REFIT_DP_ERROR]);
        $display(
            "tb_estimator: neighbor entries %0d written, %0d kept; %0d tables kept some, %0d a whole half; %0d bad neighbor or parity CRCs",
            nbr_written_entries, nbr_kept_entries, nbr_keep_some, nbr_keep_half,
            nbr_spoiled_planes);
        if (nbr_short_applied == 0 || nbr_wide_applied == 0 || nbr_status[REFIT_SKIPPED] == 0 ||
            nbr_status[REFIT_DP_ERROR] == 0)
          harness.fail("a neighbor refit outcome was never seen");
        if (nbr_keep_some == 0 || nbr_keep_half == 0 || nbr_spoiled_planes == 0)
          harness.fail("no kept entry, kept half or bad neighbor plane was seen");
        if (status_count[REFIT_APPLIED] == nbr_status[REFIT_APPLIED])
          harness.fail("no plain refit was applied between the neighbor refits");
      end
      "reset": begin
        updates_on = 1'b1;
        run_reset_case();
        repeat (2000) step();
        $display("tb_estimator: %0d refits after reset, %0d applied, %0d skipped", refits_done,
                 status_count[REFIT_APPLIED], status_count[REFIT_SKIPPED]);
      end
      default: harness.fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) step();
    if (seen_applied != status_count[REFIT_APPLIED] || seen_skipped != status_count[REFIT_SKIPPED]
        || seen_dp_errors + refused_count != status_count[REFIT_DP_ERROR])
      harness.fail($sformatf(
                   "events: %0d applied, %0d skipped, %0d data-path errors; expected %0d, %0d, %0d",
                   seen_applied,
                   seen_skipped,
                   seen_dp_errors,
                   status_count[REFIT_APPLIED],
                   status_count[REFIT_SKIPPED],
                   status_count[REFIT_DP_ERROR]
                   ));
    if (tables_seen != status_count[REFIT_APPLIED])
      harness.fail($sformatf(
                   "%0d tables for %0d applied refits", tables_seen, status_count[REFIT_APPLIED]));
    $display("tb_estimator: test %s ended after %0d cycles", test_name, cycle);
    harness.finish("errors");
  end

endmodule
