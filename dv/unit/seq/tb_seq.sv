// Recovery sequencer test
module tb_seq;
  import ndb_pkg::*;

  localparam int unsigned NumJobs = 8;
  localparam int unsigned NumDies = 8;
  localparam int unsigned NumCtx = 4;
  localparam int unsigned NumBufs = 6;
  localparam int unsigned NumBanks = MAX_CORES * BANKS_PER_CORE;
  localparam int unsigned MaxInst = 512;
  localparam int unsigned RowBase = 24'h10_0000;
  localparam int unsigned Timeout = 600;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned JobSlots = 2 ** JOB_ID_W;
  localparam int unsigned HalfCells = CW_BITS / 2;
  localparam int unsigned NextSettle = 8;
  // Counter events follow the table's judgement by two cycles, which puts them one cycle behind
  // the ingress's stale-beat events for an item of the same port cycle, as the register map's
  // counter latencies of 7 and 6 cycles require
  localparam int unsigned EventDelay = 2;
  // A mapping pass reads every plane word of its round, so it never ends sooner
  localparam int unsigned MapPassCycles = PLANE_WORDS;

  // Per-round behaviour of the outside units
  typedef enum int {
    X_OK,
    X_CRC,
    X_NAND,
    X_LOST_PLANE,
    X_LOST_RSP,
    X_ERASED
  } xfer_kind_e;

  typedef struct {
    xfer_kind_e    xfer;
    bit            map_dp;
    bit            dec_dp;
    bit            converge;
    check_result_e check;
    int unsigned   iters;
    int unsigned   synd;
    int unsigned   ones;
    bit            nbr_erased;
    int unsigned   nbr_zeros;
    // A round placed at port cycles counted from its request, 16'hFFFF for an item not sent,
    // and whether its hard and neighbor planes arrive intact before it ends
    bit                                timed;
    logic [MAX_PLANES-1:0][15:0]       plane_port;
    logic [MAX_PLANES-1:0][3:0]        plane_status;
    logic [15:0]                       rsp_port;
    rsp_status_e                       rsp_status;
    bit                                hard_kept;
    bit                                nbr_kept;
  } scen_t;

  typedef enum int {
    END_NONE,
    END_COMPLETE,
    END_ERASED,
    END_ESCALATE
  } end_kind_e;

  // Queued deliveries of the models
  typedef struct {
    longint       due;
    int           inst;
    int           ctx;
    int           gen;
    int           level;
    xfer_status_e status;
    int unsigned  ones;
    int unsigned  zeros;
    bit           erased;
    bit           filter;
    bit           exact;
  } plane_t;

  typedef struct {
    longint      due;
    int          tag;
    rsp_status_e status;
    bit          exact;
  } rsp_t;

  typedef struct {
    longint due;
    int     slot;
    int     inst;
    int     extra;
    int     mdie1;
  } item_t;

  logic                            clk;
  logic                            rst_n;

  // DUT ports
  logic                            job_valid;
  logic                            job_ready;
  job_desc_t                       job_desc;
  logic                            rd_req_valid;
  logic          [      TAG_W-1:0] rd_req_tag;
  logic          [      DIE_W-1:0] rd_req_die;
  logic          [      ROW_W-1:0] rd_req_row;
  logic          [ CW_INDEX_W-1:0] rd_req_cw_index;
  logic          [PAGE_TYPE_W-1:0] rd_req_page_type;
  logic                            rd_req_qlc;
  logic          [  OFFSETS_W-1:0] rd_req_offsets;
  logic          [    SENSE_W-1:0] rd_req_sense_count;
  logic                           rd_req_neighbor;
  logic                            rd_credit;
  logic                            rd_rsp_valid;
  logic                            rd_rsp_ready;
  logic          [      TAG_W-1:0] rd_rsp_tag;
  logic          [            1:0] rd_rsp_status;
  cfg_t                            cfg;
  cfg_t                            cfg_dut;
  logic                            soft4_drive;
  logic                            nbr_drive;
  logic          [   MAX_DIES-1:0] cell_drive;
  events_t                         events;

  // Retry table as the register block holds it, 0 on thresholds that a kind does not have
  read_offsets_t                   retry_entries      [PAGE_KINDS][RETRY_ENTRIES];

  ndb_rd_ctx_if ctx_if ();
  ndb_dec_req_if dec_if ();
  ndb_chk_if chk_if ();
  ndb_out_if out_if ();
  ndb_esc_if esc_if ();
  ndb_hist_if hist_if ();
  ndb_est_if est_if ();
  ndb_rb_if rb_if ();
  ndb_retry_if retry_if ();

  always_comb begin
    for (int k = 0; k < PAGE_KINDS; k++) retry_if.first[k] = retry_entries[k][0];
  end

  ndb_sequencer #(
      .NUM_JOBS      (NumJobs),
      .NUM_DIES      (NumDies),
      .NUM_READ_CTX  (NumCtx),
      .NUM_PLANE_BUFS(NumBufs)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job_desc          (job_desc),
      .rd_req_valid      (rd_req_valid),
      .rd_req_tag        (rd_req_tag),
      .rd_req_die        (rd_req_die),
      .rd_req_row        (rd_req_row),
      .rd_req_cw_index   (rd_req_cw_index),
      .rd_req_page_type  (rd_req_page_type),
      .rd_req_qlc        (rd_req_qlc),
      .rd_req_offsets    (rd_req_offsets),
      .rd_req_sense_count(rd_req_sense_count),
      .rd_req_neighbor(rd_req_neighbor),
      .rd_credit         (rd_credit),
      .rd_rsp_valid      (rd_rsp_valid),
      .rd_rsp_ready      (rd_rsp_ready),
      .rd_rsp_tag        (rd_rsp_tag),
      .rd_rsp_status     (rd_rsp_status),
      .ctx               (ctx_if.seq),
      .dec               (dec_if.seq),
      .chk               (chk_if.seq),
      .out               (out_if.seq),
      .esc               (esc_if.seq),
      .hist              (hist_if.seq),
      .est               (est_if.seq),
      .rb                (rb_if.seq),
      .retry             (retry_if.seq),
      .cfg               (cfg_dut),
      .events            (events)
  );

  // CTRL bit 3 and CELL_TYPE as the job port offers each job, everything else from the test
  always_comb begin
    cfg_dut           = cfg;
    cfg_dut.soft4_en  = soft4_drive;
    cfg_dut.nbr_en    = nbr_drive;
    cfg_dut.cell_type = cell_drive;
  end

  // Test settings
  string         test_name;
  int unsigned   seed;
  int unsigned   delay_max;
  int unsigned   ready_pct;
  int unsigned   credit_limit;
  bit            credits_on;
  bit            unfiltered;
  int unsigned   stale_show_pct;
  bit            depth_toggle;
  bit            cell_toggle;
  bit            map_hold               [       MaxInst];

  // Job instances and their expected ends
  job_desc_t     inst_desc              [       MaxInst];
  scen_t         inst_scen              [       MaxInst] [   MAX_ROUNDS];
  out_status_e   inst_out               [       MaxInst];
  int            inst_slot              [       MaxInst];
  int            inst_reqs              [       MaxInst];
  int            inst_records           [       MaxInst];
  end_kind_e     inst_end               [       MaxInst];
  bit            inst_dead              [       MaxInst];
  bit            inst_accepted          [       MaxInst];
  bit            inst_desc_err          [       MaxInst];
  int            inst_forced_sense      [       MaxInst];
  bit            inst_soft4             [       MaxInst];
  bit            inst_nbr_en            [       MaxInst];
  bit            inst_may_nbr           [       MaxInst];
  cell_type_e    inst_cell              [       MaxInst];
  end_kind_e     exp_end                [       MaxInst];
  esc_reason_e   exp_reason             [       MaxInst];
  int            exp_rounds             [       MaxInst];
  read_offsets_t exp_offsets            [       MaxInst] [   MAX_ROUNDS];
  int            exp_entry              [       MaxInst] [   MAX_ROUNDS];
  int            exp_sense              [       MaxInst] [   MAX_ROUNDS];
  bit            exp_nbr                [       MaxInst] [   MAX_ROUNDS];
  bit            exp_soft               [       MaxInst];
  int            inst_pbuf              [       MaxInst] [   MAX_PLANES];
  int            inst_refits            [       MaxInst];
  read_offsets_t sent_offsets           [       MaxInst] [   MAX_ROUNDS];
  int            sent_sense             [       MaxInst] [   MAX_ROUNDS];
  bit            sent_nbr               [       MaxInst] [   MAX_ROUNDS];
  bit            inst_forced_nbr        [       MaxInst];
  bit            inst_refit_done        [       MaxInst];
  int            num_inst;
  int            submit_queue           [             $];
  int            slot_inst              [       NumJobs];

  // Stripe rebuild: member scripts, expected outcome and what the engine model sent
  bit            inst_is_member         [       MaxInst];
  int            inst_parent            [       MaxInst];
  scen_t         member_scen            [       MaxInst] [      NumDies] [2];
  check_result_e inst_rb_check          [       MaxInst];
  bit            exp_rb                 [       MaxInst];
  bit            rb_done_seen           [       MaxInst];
  bit            rb_ok_sent             [       MaxInst];
  rebuild_sum_t  rb_sum_sent            [       MaxInst];
  longint        inst_accept_cycle      [       MaxInst];
  longint        inst_end_cycle         [       MaxInst];
  int            member_inst            [       NumDies];

  // Model state
  plane_t        planes                 [             $];
  rsp_t          rsps                   [             $];
  item_t         maps                   [             $];
  item_t         decs                   [             $];
  item_t         checks                 [             $];
  item_t         outs                   [             $];
  item_t         escs                   [             $];
  int            bank_owner             [      NumBanks];
  int            credit_balance;
  int            reads_in_channel;
  int unsigned   cycle;
  int unsigned   stale_seen;
  int unsigned   dp_seen;
  int unsigned   stale_expected;
  int unsigned   stale_reused;
  int unsigned   live_errors;
  int unsigned   timeouts_seen;
  int unsigned   timeouts_expected;
  int unsigned   nand_seen;
  int unsigned   nand_expected;
  int unsigned   forward_hits;
  int unsigned   ready_low_full;
  int unsigned   issue_order            [             $];
  int unsigned   soft4_rounds_sent;
  int unsigned   member_reads_by_sense  [  MAX_LEVELS+1];
  int unsigned   both_depths_cycles;
  int unsigned   four_plane_waits;
  int unsigned   six_plane_waits;
  int unsigned   nbr_rounds_sent;
  int unsigned   nbr_refits;
  int unsigned   nbr_maps;
  int unsigned   member_offsets_checked;
  int unsigned   first_writes;
  int unsigned   cell_writes_at_accept;
  int unsigned   page_type_escalations;
  int unsigned   qlc_reads_by_page      [QLC_PAGE_TYPES];
  int unsigned   qlc_member_reads;
  int unsigned   qlc_refits;
  read_offsets_t member_first           [    PAGE_KINDS];

  // Read-context table, which judges in cycle x the items of port cycle x - 4
  bit            rc_open                [        NumCtx];
  bit            rc_ended               [        NumCtx];
  int            rc_gen                 [        NumCtx];
  int            rc_inst                [        NumCtx];
  int            rc_round               [        NumCtx];
  longint        rc_request             [        NumCtx];
  longint        rc_timeout             [        NumCtx];
  plane_mask_t   rc_need                [        NumCtx];
  plane_mask_t   rc_intact              [        NumCtx];
  bit            rc_rsp_ok              [        NumCtx];
  rsp_t          rsps_taken             [             $];

  // Cycles of the counter events, expected from the table model and seen
  longint        stale_rsp_at           [             $];
  longint        nand_at                [             $];
  longint        timeout_at             [             $];
  longint        seen_stale_rsp_at      [             $];
  longint        seen_nand_at           [             $];
  longint        seen_timeout_at        [             $];

  // Estimator model, per job slot, written from the estimator rules
  bit            est_tried              [      JobSlots] [RETRY_ENTRIES];
  int            est_page               [      JobSlots];
  int            est_ones               [      JobSlots];
  int            est_last_key           [      JobSlots];
  int            est_entry              [      JobSlots];
  bit            est_best_valid         [      JobSlots];
  int            est_best_entry         [      JobSlots];
  read_offsets_t est_best_offsets       [      JobSlots];
  int            est_best_synd          [      JobSlots];
  longint        est_settle_due         [      JobSlots];
  bit            ans_next_valid         [      JobSlots];
  int            ans_next_retry         [      JobSlots];
  read_offsets_t ans_next_offsets       [      JobSlots];
  item_t         refits                 [             $];
  bit            refit_hold             [       NumBufs];
  int unsigned   refit_delay;
  int unsigned   refits_done;
  int unsigned   reads_during_hold;
  int unsigned   refit_status_seen      [             3];

  // Rebuild engine model, written from the rebuild port's rules
  int            rb_wait                [             $];
  int            rb_owner;
  int            rb_state;
  bit            rb_is_member           [       NumDies];
  int            rb_tries               [       NumDies];
  bit            rb_need                [       NumDies];
  bit            rb_flight              [       NumDies];
  longint        rb_flight_since        [       NumDies];
  int            rb_issue_seq           [       NumDies];
  bit            rb_passed              [       NumDies];
  bit            rb_last_failed         [       NumDies];
  bit            rb_retried             [       NumDies];
  bit            rb_late                [       NumDies];
  bit            rb_ended;
  rebuild_end_e  rb_end;
  item_t         rb_banks               [             $];
  bit            engine_released        [      NumBanks];
  int            rb_pending_rel;
  int            rb_issue_count;
  int unsigned   rb_max_member_wait;
  int unsigned   rb_mrd_count;
  int unsigned   rb_mres_count;
  int unsigned   rb_out_of_order;
  int unsigned   rb_late_results;
  int unsigned   rb_retries_seen;
  int unsigned   rb_rel_count;
  int unsigned   rb_dones;

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WatchdogCycles),
      .PRINT_LIMIT(30)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  function automatic int rand_delay();
    return (delay_max == 0) ? 0 : $urandom_range(delay_max);
  endfunction

  function automatic bit rand_ready();
    return ($urandom_range(99) < ready_pct);
  endfunction

  // Page kind of a job: TLC lower to upper 0 to 2, QLC lower to top 3 to 6
  function automatic int kind_of(int i);
    return (inst_cell[i] == CELL_QLC) ? 3 + int'(inst_desc[i].page_type) :
        int'(inst_desc[i].page_type);
  endfunction

  // A TLC die has no top page
  function automatic bit readable(int i);
    return (inst_cell[i] == CELL_QLC) || (inst_desc[i].page_type != PAGE_TOP);
  endfunction

  // Read thresholds of a page kind: one on a TLC lower page, two on a middle page, three on a
  // QLC top page and four on the others
  function automatic bit has_threshold(int kind, int t);
    case (kind)
      0: return t < 1;
      1: return t < 2;
      6: return t < 3;
      default: return 1'b1;
    endcase
  endfunction

  // State boundary of read threshold t of a QLC kind, from the QLC Gray code
  function automatic int boundary_of(int kind, int t);
    int lower[4] = '{1, 4, 6, 11};
    int middle[4] = '{3, 7, 9, 13};
    int upper[4] = '{5, 10, 12, 15};
    int top[4] = '{2, 8, 14, 0};
    case (kind)
      3: return lower[t];
      4: return middle[t];
      5: return upper[t];
      default: return top[t];
    endcase
  endfunction

  // Key of an entry: thresholds 0 and 2 added, 1 and 3 subtracted
  function automatic int key_of(read_offsets_t offsets);
    return int'(offsets[0]) - int'(offsets[1]) + int'(offsets[2]) - int'(offsets[3]);
  endfunction

  // Write one entry as the register block does, dropping absent thresholds
  function automatic void write_entry(int kind, int e, read_offsets_t offsets);
    for (int t = 0; t < THRESHOLDS; t++) if (!has_threshold(kind, t)) offsets[t] = '0;
    retry_entries[kind][e] = offsets;
  endfunction

  // Next hard-retry entry by the estimator rules, -1 when every entry was tried
  function automatic int pick_entry(int kind, bit tried[RETRY_ENTRIES], int ones, int last_key);
    int margin;
    margin = int'(cfg.ones_margin);
    if (ones > int'(HalfCells) + margin) begin
      for (int e = 1; e < RETRY_ENTRIES; e++) begin
        if (!tried[e] && key_of(retry_entries[kind][e]) < last_key) return e;
      end
    end else if (ones < int'(HalfCells) - margin) begin
      for (int e = 1; e < RETRY_ENTRIES; e++) begin
        if (!tried[e] && key_of(retry_entries[kind][e]) > last_key) return e;
      end
    end
    for (int e = 1; e < RETRY_ENTRIES; e++) if (!tried[e]) return e;
    return -1;
  endfunction

  // The hard and neighbor planes of a round arrive intact before the round ends
  function automatic bit hard_kept(scen_t s);
    if (s.timed) return s.hard_kept;
    return s.xfer == X_OK || s.xfer == X_ERASED || s.xfer == X_LOST_RSP;
  endfunction

  function automatic bit nbr_kept(scen_t s);
    if (s.timed) return s.nbr_kept;
    return s.xfer == X_OK || s.xfer == X_ERASED || s.xfer == X_LOST_RSP;
  endfunction

  // How the read-context table ends a scripted round
  function automatic xfer_status_e round_status(scen_t s);
    case (s.xfer)
      X_OK, X_ERASED: return XFER_OK;
      X_CRC:          return XFER_CRC_ERR;
      X_NAND:         return XFER_NAND_ERR;
      default:        return XFER_TIMEOUT;
    endcase
  endfunction

  // Reference ladder, written from the recovery rules
  function automatic void compute_expected(int i);
    int rounds;
    int retry;
    int kind;
    int step;
    int entry;
    read_offsets_t offsets;
    int last_ones;
    int last_key;
    bit best_valid;
    int best_entry;
    read_offsets_t best_offsets;
    int best_synd;
    bit tried[RETRY_ENTRIES];
    bit leave_hard;
    bit in_nbr;
    int deepest;
    int block;
    kind = kind_of(i);
    // The last row of a block, its low BLOCK_ROWS bits all ones, never runs step 3
    block = 1 << int'(cfg.block_log2);
    inst_may_nbr[i] = inst_nbr_en[i] && (int'(inst_desc[i].row) % block != block - 1);
    deepest = inst_soft4[i] ? 4 : 3;
    in_nbr = 1'b0;
    rounds = 0;
    retry = 0;
    step = 1;
    entry = 0;
    offsets = retry_entries[kind][0];
    last_ones = int'(HalfCells);
    last_key = key_of(offsets);
    best_valid = 1'b0;
    best_entry = 0;
    best_offsets = offsets;
    best_synd = 0;
    foreach (tried[e]) tried[e] = (e == 0);
    exp_end[i]  = END_NONE;
    exp_soft[i] = 1'b0;
    exp_rb[i]   = 1'b0;

    // A top page on a TLC die is not read: reason 6 at once, with no round
    if (!readable(i)) begin
      exp_end[i]    = END_ESCALATE;
      exp_reason[i] = ESC_PAGE_TYPE;
      exp_rounds[i] = 0;
      return;
    end
    while (exp_end[i] == END_NONE) begin
      scen_t s;
      exp_offsets[i][rounds] = offsets;
      exp_entry[i][rounds] = entry;
      exp_sense[i][rounds] = step;
      exp_nbr[i][rounds] = in_nbr;
      s = inst_scen[i][rounds];
      rounds++;
      if (hard_kept(s)) begin
        last_ones = int'(s.ones);
        last_key  = key_of(offsets);
      end
      if (s.xfer == X_OK && !s.map_dp && !s.dec_dp) begin
        int weight;
        weight = s.converge ? 0 : int'(s.synd);
        if (!best_valid || weight < best_synd) begin
          best_valid   = 1'b1;
          best_entry   = entry;
          best_offsets = offsets;
          best_synd    = weight;
        end
      end
      leave_hard = 1'b0;
      if (s.xfer != X_OK && s.xfer != X_ERASED || s.xfer == X_OK && (s.map_dp || s.dec_dp)
          || s.xfer == X_OK && s.converge && s.check == CHK_DP_ERR) begin
        // Channel or data-path failure, same step and copy again
        if (rounds >= MAX_ROUNDS) begin
          exp_end[i] = END_ESCALATE;
          exp_reason[i] = ESC_LADDER_DONE;
        end
      end else if (s.xfer == X_ERASED || s.converge && s.check == CHK_PASS) begin
        // The writer's outcome ends the job, erased or not
        exp_soft[i] = (s.xfer != X_ERASED) && (step > 1);
        if (inst_out[i] == OUT_OK) begin
          exp_end[i] = (s.xfer == X_ERASED) ? END_ERASED : END_COMPLETE;
        end else begin
          exp_end[i] = END_ESCALATE;
          exp_reason[i] = (inst_out[i] == OUT_BUS_ERR) ? ESC_HOST_WRITE_ERR : ESC_OUT_DP_ERR;
        end
      end else if (step == 1) begin
        int pick;
        pick = -1;
        // One round is kept for each soft read of step 2, and one for step 3
        if (retry < int'(cfg.retry_count) && retry < int'(MAX_HARD_RETRIES)
            && rounds <= MAX_ROUNDS - 1 - (inst_soft4[i] ? 3 : 2) - (inst_may_nbr[i] ? 1 : 0)) begin
          pick = pick_entry(kind, tried, last_ones, last_key);
        end
        if (pick >= 0) begin
          retry++;
          tried[pick] = 1'b1;
          entry = pick;
          offsets = retry_entries[kind][pick];
        end else begin
          leave_hard = 1'b1;
        end
      end else if (step == 2 && rounds < MAX_ROUNDS) begin
        step = 3;
      end else if (step == 3 && inst_soft4[i] && rounds < MAX_ROUNDS) begin
        step = 4;
      end else if (step == deepest && !in_nbr && inst_may_nbr[i] && rounds < MAX_ROUNDS) begin
        // Step 3 keeps the copy and the sense count of the deepest soft read
        in_nbr = 1'b1;
      end else begin
        exp_end[i] = END_ESCALATE;
        exp_reason[i] = ESC_LADDER_DONE;
      end
      if (leave_hard) begin
        if (cfg.soft_en && rounds < MAX_ROUNDS) begin
          step    = 2;
          entry   = best_entry;
          offsets = best_offsets;
        end else begin
          exp_end[i] = END_ESCALATE;
          exp_reason[i] = ESC_LADDER_DONE;
        end
      end
    end
    exp_rounds[i] = rounds;

    // Step 3 takes the place of the escalation when the job and CTRL allow it
    exp_rb[i] = (exp_end[i] == END_ESCALATE) && (exp_reason[i] == ESC_LADDER_DONE)
        && inst_desc[i].rebuild_en && cfg.rebuild_en;
    if (exp_rb[i]) begin
      exp_reason[i] = ESC_REBUILD_FAILED;
      if (rebuild_members(i) != 0 && all_members_pass(i) && inst_rb_check[i] == CHK_PASS) begin
        if (inst_out[i] == OUT_OK) exp_end[i] = END_COMPLETE;
        else exp_reason[i] = (inst_out[i] == OUT_BUS_ERR) ? ESC_HOST_WRITE_ERR : ESC_OUT_DP_ERR;
      end
    end
  endfunction

  // The job's last round was a neighbor read of an erased neighbor row, which is not refitted
  function automatic bit erased_neighbor(int i);
    int k;
    k = inst_reqs[i] - 1;
    return (k >= 0) && exp_nbr[i][k] && inst_scen[i][k].nbr_erased;
  endfunction

  // Members of the job's stripe: the dies of its mask other than its own
  function automatic int rebuild_members(int i);
    int m;
    m = 0;
    for (int d = 0; d < NumDies; d++) begin
      if (inst_desc[i].stripe_mask[d] && d != int'(inst_desc[i].die)) m |= (1 << d);
    end
    return m;
  endfunction

  // A data member passes its checks, a parity member its syndrome
  function automatic bit member_pass(int i, int d, int a);
    scen_t s;
    s = member_scen[i][d][a];
    if (s.xfer != X_OK || s.map_dp || s.dec_dp || !s.converge) return 1'b0;
    if (d == int'(inst_desc[i].parity_die)) return 1'b1;
    return s.check == CHK_PASS;
  endfunction

  function automatic bit all_members_pass(int i);
    int m;
    m = rebuild_members(i);
    for (int d = 0; d < NumDies; d++) begin
      if (m[d] && !member_pass(i, d, 0) && !member_pass(i, d, 1)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic xfer_status_e expected_xfer(scen_t s);
    case (s.xfer)
      X_OK:     return (s.map_dp || s.dec_dp) ? XFER_DP_ERR : XFER_OK;
      X_ERASED: return XFER_OK;
      X_CRC:    return XFER_CRC_ERR;
      X_NAND:   return XFER_NAND_ERR;
      default:  return XFER_TIMEOUT;
    endcase
  endfunction

  // Expected history record of round k
  function automatic round_rec_t expected_record(int i, int k);
    round_rec_t r;
    scen_t s;
    s = inst_scen[i][k];
    r = '0;
    r.valid = 1'b1;
    r.offsets = exp_offsets[i][k];
    r.entry = RETRY_INDEX_W'(exp_entry[i][k]);
    r.sense = sense_count_e'(exp_sense[i][k]);
    r.xfer = expected_xfer(s);
    if (hard_kept(s)) r.ones = ONES_W'(s.ones);
    r.erased = (s.xfer == X_ERASED);
    r.nbr_round = exp_nbr[i][k];
    if (exp_nbr[i][k] && nbr_kept(s)) begin
      r.nbr_zeros  = ONES_W'(s.nbr_zeros);
      r.nbr_erased = s.nbr_erased;
    end
    if (s.xfer == X_OK && !s.map_dp) begin
      r.iterations  = ITER_W'(s.iters);
      r.synd_weight = SYND_W'(s.synd);
      r.converged   = s.converge && !s.dec_dp;
      if (s.converge && !s.dec_dp) r.check = s.check;
    end
    return r;
  endfunction

  // Build a job with its scripted rounds
  function automatic int new_job(bit mixed);
    int i;
    i = num_inst++;
    inst_desc[i] = '0;
    inst_desc[i].host_tag = HOST_TAG_W'($urandom());
    inst_desc[i].die = DIE_W'($urandom_range(NumDies - 1));
    inst_desc[i].row = ROW_W'(RowBase + i);
    inst_desc[i].cw_index = CW_INDEX_W'($urandom_range(3));
    inst_desc[i].page_type = page_type_e'($urandom_range(PAGE_TYPES - 1));
    inst_desc[i].lba = {$urandom(), $urandom()};
    inst_desc[i].app_tag = APP_TAG_W'($urandom());
    inst_desc[i].app_mask = APP_TAG_W'($urandom());
    inst_desc[i].data_addr = {$urandom(), $urandom()} & ~64'hF;
    inst_desc[i].meta_addr = {$urandom(), $urandom()} & ~64'hF;
    inst_desc[i].stripe_mask = STRIPE_W'($urandom());
    inst_desc[i].parity_die = DIE_W'($urandom());
    inst_out[i] = OUT_OK;
    inst_slot[i] = -1;
    inst_reqs[i] = 0;
    inst_records[i] = 0;
    inst_end[i] = END_NONE;
    inst_dead[i] = 1'b0;
    inst_accepted[i] = 1'b0;
    inst_desc_err[i] = 1'b0;
    inst_forced_sense[i] = 0;
    inst_soft4[i] = 1'b0;
    inst_nbr_en[i] = 1'b0;
    inst_forced_nbr[i] = 1'b0;
    inst_may_nbr[i] = 1'b0;
    inst_cell[i] = CELL_TLC;
    inst_refits[i] = 0;
    inst_refit_done[i] = 1'b0;
    for (int l = 0; l < MAX_PLANES; l++) inst_pbuf[i][l] = -1;
    map_hold[i] = 1'b0;
    inst_is_member[i] = 1'b0;
    inst_parent[i] = -1;
    inst_rb_check[i] = CHK_PASS;
    exp_rb[i] = 1'b0;
    rb_done_seen[i] = 1'b0;
    rb_ok_sent[i] = 1'b0;
    rb_sum_sent[i] = '0;
    inst_accept_cycle[i] = -1;
    inst_end_cycle[i] = -1;
    for (int d = 0; d < NumDies; d++) begin
      for (int a = 0; a < 2; a++) begin
        member_scen[i][d][a].xfer = X_OK;
        member_scen[i][d][a].map_dp = 1'b0;
        member_scen[i][d][a].dec_dp = 1'b0;
        member_scen[i][d][a].converge = 1'b1;
        member_scen[i][d][a].check = CHK_PASS;
        member_scen[i][d][a].iters = $urandom_range(1, 32);
        member_scen[i][d][a].synd = $urandom_range(0, 3000);
        member_scen[i][d][a].ones = $urandom_range(0, 65535);
      end
    end
    for (int k = 0; k < MAX_ROUNDS; k++) begin
      scen_t s;
      int pick;
      s.xfer = X_OK;
      s.map_dp = 1'b0;
      s.dec_dp = 1'b0;
      s.converge = 1'b1;
      s.check = CHK_PASS;
      s.iters = $urandom_range(1, 32);
      s.synd = $urandom_range(0, 3000);
      s.ones = $urandom_range(0, 65535);
      s.nbr_erased = 1'b0;
      s.nbr_zeros = $urandom_range(1000, 37120);
      if (mixed) begin
        pick = $urandom_range(99);
        if (pick < 8) s.xfer = X_CRC;
        else if (pick < 12) s.xfer = X_NAND;
        else if (pick < 15) s.xfer = X_LOST_PLANE;
        else if (pick < 18) s.xfer = X_LOST_RSP;
        else if (pick < 20) s.xfer = X_ERASED;
        else if (pick < 23) s.map_dp = 1'b1;
        else if (pick < 26) s.dec_dp = 1'b1;
        pick = $urandom_range(99);
        if (pick < 45) s.converge = 1'b0;
        else if (pick < 55) s.check = check_result_e'($urandom_range(CHK_DP_ERR, CHK_APP_TAG_FAIL));
        if ($urandom_range(99) < 20) begin
          s.nbr_erased = 1'b1;
          s.nbr_zeros  = $urandom_range(0, 64);
        end
      end
      inst_scen[i][k] = s;
    end
    if (mixed && $urandom_range(99) < 5) inst_out[i] = OUT_BUS_ERR;
    else if (mixed && $urandom_range(99) < 5) inst_out[i] = OUT_DP_ERR;
    return i;
  endfunction

  function automatic void finish_job(int i);
    compute_expected(i);
    submit_queue.push_back(i);
  endfunction

  function automatic int inst_of_slot(int slot, string where);
    if (slot < 0 || slot >= int'(NumJobs) || slot_inst[slot] < 0) begin
      harness.fail($sformatf("%s for slot %0d with no live job", where, slot));
      return -1;
    end
    return slot_inst[slot];
  endfunction

  function automatic void end_job(int i, end_kind_e kind);
    if (inst_end[i] != END_NONE) harness.fail($sformatf("job %0d ended twice", i));
    inst_end[i] = kind;
    inst_end_cycle[i] = cycle;
    if (inst_slot[i] >= 0) slot_inst[inst_slot[i]] = -1;
  endfunction

  // Forget everything in flight at reset
  function automatic void model_reset();
    planes.delete();
    rsps.delete();
    maps.delete();
    decs.delete();
    checks.delete();
    outs.delete();
    escs.delete();
    for (int b = 0; b < NumBanks; b++) bank_owner[b] = -1;
    for (int c = 0; c < NumCtx; c++) begin
      rc_open[c]   = 1'b0;
      rc_ended[c]  = 1'b0;
      rc_gen[c]    = 0;
      rc_inst[c]   = -1;
      rc_round[c]  = 0;
      rc_need[c]   = '0;
      rc_intact[c] = '0;
      rc_rsp_ok[c] = 1'b0;
    end
    rsps_taken.delete();
    for (int s = 0; s < NumJobs; s++) slot_inst[s] = -1;
    for (int i = 0; i < num_inst; i++) if (inst_end[i] == END_NONE) inst_dead[i] = 1'b1;
    rb_wait.delete();
    rb_banks.delete();
    rb_owner = -1;
    rb_state = 0;
    rb_ended = 1'b0;
    rb_end = RB_END_NONE;
    rb_pending_rel = 0;
    for (int d = 0; d < NumDies; d++) begin
      rb_flight[d]  = 1'b0;
      rb_need[d]    = 1'b0;
      member_inst[d] = -1;
    end
    for (int b = 0; b < NumBanks; b++) engine_released[b] = 1'b0;
    credit_balance   = 0;
    reads_in_channel = 0;
    refits.delete();
    for (int b = 0; b < NumBufs; b++) refit_hold[b] = 1'b0;
    for (int j = 0; j < JobSlots; j++) begin
      for (int e = 0; e < RETRY_ENTRIES; e++) est_tried[j][e] = 1'b0;
      est_page[j]         = 0;
      est_ones[j]         = int'(HalfCells);
      est_last_key[j]     = 0;
      est_entry[j]        = 0;
      est_best_valid[j]   = 1'b0;
      est_best_entry[j]   = 0;
      est_best_offsets[j] = '0;
      est_best_synd[j]    = 0;
      est_settle_due[j]   = -1;
      ans_next_valid[j]   = 1'b0;
      ans_next_retry[j]   = 0;
      ans_next_offsets[j] = '0;
    end
  endfunction

  // Schedule the planes and response of a request
  function automatic void channel_request(int i, int k, int tag, int sense, bit nbr);
    scen_t  s;
    plane_t p;
    rsp_t   r;
    int     base;
    int     planes_sent[$];
    s = inst_scen[i][k];
    p.inst = i;
    p.ctx = tag % (1 << CTX_ID_W);
    p.gen = tag >> CTX_ID_W;
    p.exact = 1'b0;
    r.tag = tag;
    r.exact = 1'b0;

    // A placed round: each plane event in cycle R + port + 4, the response taken in R + port
    if (s.timed) begin
      for (int l = 0; l < MAX_PLANES; l++) begin
        if (s.plane_port[l] == 16'hFFFF || !((l < sense) || (nbr && l >= PLANE_NEIGHBOR))) continue;
        p.due = cycle + int'(s.plane_port[l]) + 3;
        p.level = l;
        p.status = xfer_status_e'(s.plane_status[l]);
        p.ones = (l == 0) ? s.ones : $urandom_range(65535);
        p.zeros = (l == PLANE_NEIGHBOR) ? s.nbr_zeros : $urandom_range(65535);
        p.erased = 1'b0;
        p.filter = 1'b0;
        p.exact = 1'b1;
        planes.push_back(p);
      end
      if (s.rsp_port != 16'hFFFF) begin
        r.due = cycle + int'(s.rsp_port) - 1;
        r.status = s.rsp_status;
        r.exact = 1'b1;
        rsps.push_back(r);
      end
      return;
    end

    base = rand_delay() + 2;
    for (int l = 0; l < sense; l++) planes_sent.push_back(l);
    if (nbr) begin
      planes_sent.push_back(PLANE_NEIGHBOR);
      planes_sent.push_back(PLANE_PARITY);
    end
    // Planes after the hard one come in any order
    if (planes_sent.size() > 2) begin
      int rest[$];
      rest = planes_sent[1:$];
      rest.shuffle();
      planes_sent = {planes_sent[0], rest};
    end
    foreach (planes_sent[n]) begin
      int l;
      l = planes_sent[n];
      p.due = cycle + base + n * (rand_delay() + 1);
      p.level = l;
      p.status = XFER_OK;
      p.ones = (l == 0) ? s.ones : $urandom_range(65535);
      p.zeros = (l == PLANE_NEIGHBOR) ? s.nbr_zeros : $urandom_range(65535);
      p.erased = ((s.xfer == X_ERASED) && (l == 0)) || (s.nbr_erased && (l == PLANE_NEIGHBOR));
      p.filter = !unfiltered;
      if (s.xfer == X_CRC && l == 0) p.status = XFER_CRC_ERR;
      if (s.xfer == X_CRC && l > 0) p.due = cycle + base + 80 + rand_delay();
      if (s.xfer != X_LOST_PLANE && s.xfer != X_NAND) planes.push_back(p);

      // A failed round's plane comes again late, with other contents
      if (s.xfer == X_CRC && l == 0) begin
        p.due = cycle + base + 90 + rand_delay();
        p.status = XFER_OK;
        p.ones = $urandom_range(65535);
        planes.push_back(p);
      end
    end
    r.due = cycle + base + planes_sent.size() + rand_delay();
    r.status = (s.xfer == X_NAND || s.xfer == X_CRC) ? RSP_NAND_ERR : RSP_OK;
    if (s.xfer == X_CRC) r.due = cycle + base + 100 + $urandom_range(200);
    if (s.xfer != X_LOST_RSP) rsps.push_back(r);
  endfunction

  // Say whether tag (k, gen) is live in cycle x, from the items judged up to cycle x - 1: its
  // round is open and not ended, and port cycle x - 4 is not past the time-out
  function automatic bit rc_live(int k, int gen, longint x);
    return (k < int'(NumCtx)) && rc_open[k] && !rc_ended[k] && (rc_gen[k] == gen)
        && (x - 4 <= rc_request[k] + rc_timeout[k]);
  endfunction

  // Open context k for round r of instance i, sent in this cycle
  function automatic void rc_start(int k, int gen, int i, int r, int sense, bit nbr);
    if (k >= int'(NumCtx)) begin
      harness.fail($sformatf("request names context %0d of %0d", k, NumCtx));
      return;
    end
    if (rc_open[k] && !rc_ended[k])
      harness.fail($sformatf("context %0d opened again while its round is live", k));
    rc_open[k]    = 1'b1;
    rc_ended[k]   = 1'b0;
    rc_gen[k]     = gen;
    rc_inst[k]    = i;
    rc_round[k]   = r;
    rc_request[k] = cycle;
    rc_timeout[k] = longint'(cfg_dut.round_timeout);
    rc_need[k]    = '0;
    for (int l = 0; l < MAX_PLANES; l++)
      rc_need[k][l] = (l < MAX_LEVELS) ? (l < sense) : nbr;
    rc_intact[k]  = '0;
    rc_rsp_ok[k]  = 1'b0;
    reads_in_channel++;
  endfunction

  // End a round and check the outcome against the script of the round
  function automatic void rc_end(int k, xfer_status_e status);
    int i;
    int r;
    rc_ended[k] = 1'b1;
    reads_in_channel--;
    if (status == XFER_TIMEOUT) begin
      timeouts_expected++;
      timeout_at.push_back(cycle + EventDelay);
    end
    if (status == XFER_NAND_ERR) begin
      nand_expected++;
      nand_at.push_back(cycle + EventDelay);
    end
    i = rc_inst[k];
    r = rc_round[k];
    if (i >= 0 && r < int'(MAX_ROUNDS)) begin
      scen_t s;
      s = inst_scen[i][r];
      if (status != round_status(s) || rc_intact[k][0] != hard_kept(s)
          || (rc_need[k][PLANE_NEIGHBOR] && rc_intact[k][PLANE_NEIGHBOR] != nbr_kept(s))) begin
        harness.fail($sformatf(
                     "job %0d round %0d judged %s with planes %b intact, script %s kept %0b/%0b",
                     i,
                     r,
                     status.name(),
                     rc_intact[k],
                     round_status(s).name(),
                     hard_kept(s),
                     nbr_kept(s)
                     ));
      end
    end
  endfunction

  // Judge the items of port cycle x - 4 in cycle x: the time-out first, then a plane error, then
  // a non-OK response, then completion
  function automatic void judge_cycle();
    longint x;
    bit     rsp_in_time;
    int     rsp_ctx;
    int     rsp_gen;
    rsp_status_e rsp_status;
    x = cycle;
    rsp_in_time = 1'b0;
    rsp_ctx = 0;
    rsp_gen = 0;
    rsp_status = RSP_OK;
    for (int k = 0; k < NumCtx; k++) begin
      if (rc_open[k] && !rc_ended[k] && x == rc_request[k] + rc_timeout[k] + 5)
        rc_end(k, XFER_TIMEOUT);
    end

    // A response that is late or whose round has ended is stale
    while (rsps_taken.size() > 0 && rsps_taken[0].due < x - 4) begin
      harness.fail("bench lost a response before judging it");
      void'(rsps_taken.pop_front());
    end
    if (rsps_taken.size() > 0 && rsps_taken[0].due == x - 4) begin
      rsp_t r;
      r = rsps_taken.pop_front();
      rsp_ctx = r.tag % (1 << CTX_ID_W);
      rsp_gen = r.tag >> CTX_ID_W;
      rsp_status = r.status;
      rsp_in_time = (rsp_ctx < int'(NumCtx)) && rc_open[rsp_ctx] && !rc_ended[rsp_ctx]
          && (rc_gen[rsp_ctx] == rsp_gen);
      if (!rsp_in_time) begin
        stale_expected++;
        stale_rsp_at.push_back(x + EventDelay);
        if (rsp_ctx < int'(NumCtx) && rc_open[rsp_ctx] && rc_gen[rsp_ctx] != rsp_gen)
          stale_reused++;
      end
    end

    // Plane event presented in this cycle
    if (ctx_if.evt_valid) begin
      int k;
      k = int'(ctx_if.evt_ctx);
      if (k < int'(NumCtx) && rc_open[k] && !rc_ended[k] && rc_gen[k] == int'(ctx_if.evt_gen)) begin
        if (ctx_if.evt_status == XFER_OK) rc_intact[k][ctx_if.evt_level] = 1'b1;
        else rc_end(k, ctx_if.evt_status);
      end
    end

    // The response, behind a plane error of the same port cycle
    if (rsp_in_time && !rc_ended[rsp_ctx]) begin
      if (rsp_status != RSP_OK) rc_end(rsp_ctx, XFER_NAND_ERR);
      else rc_rsp_ok[rsp_ctx] = 1'b1;
    end
    for (int k = 0; k < NumCtx; k++) begin
      if (rc_open[k] && !rc_ended[k] && rc_rsp_ok[k] && rc_intact[k] == rc_need[k])
        rc_end(k, XFER_OK);
    end
  endfunction

  // The live output in this cycle against the table model
  function automatic void check_live();
    for (int k = 0; k < MAX_READ_CTX; k++) begin
      bit want;
      want = (k < int'(NumCtx)) && rc_live(k, (k < int'(NumCtx)) ? rc_gen[k] : 0, cycle);
      if (ctx_if.live[k] !== want) begin
        live_errors++;
        harness.fail($sformatf("context %0d live %b, expected %b", k, ctx_if.live[k], want));
      end else if (want && ctx_if.live_gen[k] !== GEN_W'(rc_gen[k])) begin
        live_errors++;
        harness.fail($sformatf(
                     "context %0d live generation %0d, expected %0d", k, ctx_if.live_gen[k], rc_gen[k]
                     ));
      end
    end
  endfunction

  function automatic int due_index_plane();
    for (int n = 0; n < planes.size(); n++) if (planes[n].due <= cycle) return n;
    return -1;
  endfunction

  function automatic int due_index_rsp();
    for (int n = 0; n < rsps.size(); n++) if (rsps[n].due <= cycle) return n;
    return -1;
  endfunction

  int reset_edges = 0;

  // Sample the DUT at each edge and answer as the outside units
  always @(posedge clk) begin
    // Count the edges of each reset from its start
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n) begin
      // Registers hold their power-up values until the first reset edge
      if (reset_edges > 0 && (job_ready || rd_req_valid || rd_rsp_ready || ctx_if.open_valid
          || dec_if.req_valid || chk_if.cmd_valid || out_if.cmd_valid || esc_if.req_valid
          || est_if.upd_valid || est_if.refit_valid || rb_if.start_valid || rb_if.mrd_ready
          || rb_if.mres_valid || rb_if.rel_ready || rb_if.done_ready || rb_if.free_valid)) begin
        harness.fail("port active during reset");
      end
      job_valid <= 1'b0;
      rd_credit <= 1'b0;
      rd_rsp_valid <= 1'b0;
      ctx_if.evt_valid <= 1'b0;
      dec_if.map_valid <= 1'b0;
      dec_if.dec_valid <= 1'b0;
      chk_if.res_valid <= 1'b0;
      out_if.done_valid <= 1'b0;
      esc_if.done_valid <= 1'b0;
      dec_if.req_ready <= 1'b0;
      chk_if.cmd_ready <= 1'b0;
      out_if.cmd_ready <= 1'b0;
      esc_if.req_ready <= 1'b0;
      est_if.refit_ready <= 1'b0;
      est_if.done_valid <= 1'b0;
      rb_if.start_ready <= 1'b0;
      rb_if.mrd_valid <= 1'b0;
      rb_if.rel_valid <= 1'b0;
      rb_if.done_valid <= 1'b0;
    end else begin
      model_cycle();
    end
  end

  task automatic model_cycle();
    int n;

    // Job port
    if (live_jobs() >= int'(NumJobs) && job_ready)
      harness.fail("job_ready high with every slot taken");
    if (!job_ready && job_valid && live_jobs() >= int'(NumJobs)) ready_low_full++;
    if (job_valid && job_ready) begin
      int i;
      i = submit_queue.pop_front();
      inst_accept_cycle[i] = cycle;
      inst_accepted[i] = 1'b1;
      job_valid <= 1'b0;
      if (depth_toggle) begin
        soft4_drive <= 1'($urandom());
        nbr_drive   <= 1'($urandom());
      end
      // A CELL_TYPE write that completes in the acceptance cycle shows from the next cycle on
      if (cell_toggle && $urandom_range(1)) begin
        cell_drive <= cell_drive ^ (MAX_DIES'(1) << inst_desc[i].die);
        cell_writes_at_accept++;
      end
      // A job that is never read names its slot only here
      if (exp_rounds[i] == 0) bind_slot(i, int'(dut.alloc_job));
    end else if (!job_valid && submit_queue.size() > 0 && $urandom_range(99) < 50) begin
      job_valid   <= 1'b1;
      job_desc    <= inst_desc[submit_queue[0]];
      soft4_drive <= inst_soft4[submit_queue[0]];
      nbr_drive   <= inst_nbr_en[submit_queue[0]];
      cell_drive[inst_desc[submit_queue[0]].die] <= inst_cell[submit_queue[0]];
    end else if (!job_valid) begin
      // Only the values at acceptance count, so the bits may change at any other time
      if (depth_toggle) begin
        soft4_drive <= 1'($urandom());
        nbr_drive   <= 1'($urandom());
      end
      if (cell_toggle) cell_drive <= MAX_DIES'($urandom());
    end

    // Live contexts, then credits and requests
    check_live();
    if (rd_credit) credit_balance++;
    rd_credit <= 1'b0;
    if (credits_on && (credit_balance + reads_in_channel + 1 <= int'(credit_limit))
        && $urandom_range(
            99
        ) < 40) begin
      rd_credit <= 1'b1;
    end
    if (ctx_if.open_valid != rd_req_valid) harness.fail("context open and request disagree");
    if (rd_req_valid) begin
      int i;
      int slot;
      int k;
      credit_balance--;
      if (credit_balance < 0) harness.fail("request sent without a credit");
      i = int'(rd_req_row) - int'(RowBase);
      slot = int'(ctx_if.open_job);
      if (i >= 0 && i < num_inst && !inst_is_member[i] && rd_req_die != inst_desc[i].die) begin
        int p;
        p = member_request(i, slot);
        if (p >= 0) begin
          if (rd_req_neighbor) harness.fail($sformatf("job %0d member read with the neighbor flag", i));
          for (int l = 0; l < MAX_PLANES; l++) begin
            inst_pbuf[p][l] = (l < int'(rd_req_sense_count)) ? int'(ctx_if.open_pbuf[l]) : -1;
          end
          if (int'(rd_req_tag) != {ctx_if.open_gen, ctx_if.open_ctx})
            harness.fail("request tag and context differ");
          rc_start(int'(ctx_if.open_ctx), int'(ctx_if.open_gen), p, 0, int'(rd_req_sense_count),
                   1'b0);
          channel_request(p, 0, int'(rd_req_tag), int'(rd_req_sense_count), 1'b0);
        end else begin
          rc_start(int'(ctx_if.open_ctx), int'(ctx_if.open_gen), -1, 0, int'(rd_req_sense_count),
                   rd_req_neighbor);
        end
      end else if (i < 0 || i >= num_inst || inst_end[i] != END_NONE || inst_dead[i]) begin
        harness.fail($sformatf("request for unknown row %h", rd_req_row));
      end else begin
        if (inst_slot[i] < 0) begin
          bind_slot(i, slot);
        end else if (inst_slot[i] != slot) begin
          harness.fail($sformatf("job %0d moved from slot %0d to %0d", i, inst_slot[i], slot));
        end
        k = inst_reqs[i]++;
        issue_order.push_back(i);
        if (k >= int'(MAX_ROUNDS)) harness.fail($sformatf("job %0d sends a 13th round", i));
        else if (!inst_desc_err[i] && k >= exp_rounds[i])
          harness.fail($sformatf("job %0d sends round %0d of %0d", i, k + 1, exp_rounds[i]));
        else if (rd_req_offsets != exp_offsets[i][k]) begin
          harness.fail(
              $sformatf(
              "job %0d round %0d offsets %h, expected %h", i, k, rd_req_offsets, exp_offsets[i][k]
              ));
        end
        if (rd_req_qlc != inst_cell[i])
          harness.fail($sformatf("job %0d round %0d cell type %0d", i, k, rd_req_qlc));
        if (rd_req_qlc) qlc_reads_by_page[rd_req_page_type]++;
        if (rd_req_die != inst_desc[i].die || rd_req_cw_index != inst_desc[i].cw_index
            || rd_req_page_type != inst_desc[i].page_type) begin
          harness.fail($sformatf("job %0d request address fields", i));
        end
        if (k < int'(MAX_ROUNDS) && int'(rd_req_sense_count)
            != ((inst_forced_sense[i] != 0) ? inst_forced_sense[i] : exp_sense[i][k])) begin
          harness.fail($sformatf("job %0d round %0d sense %0d", i, k, rd_req_sense_count));
        end
        if (k < int'(MAX_ROUNDS) && !inst_desc_err[i] && !inst_forced_nbr[i]
            && rd_req_neighbor != exp_nbr[i][k])
          harness.fail($sformatf("job %0d round %0d neighbor flag %0b", i, k, rd_req_neighbor));
        if (ctx_if.open_nbr != rd_req_neighbor)
          harness.fail($sformatf("job %0d context neighbor flag differs from the request", i));
        if (rd_req_neighbor) nbr_rounds_sent++;
        for (int l = 0; l < MAX_PLANES; l++) begin
          inst_pbuf[i][l] = ((l < MAX_LEVELS) ? (l < int'(rd_req_sense_count)) : rd_req_neighbor) ?
              int'(ctx_if.open_pbuf[l]) : -1;
          for (int m = 0; m < l; m++) begin
            if (inst_pbuf[i][l] >= 0 && inst_pbuf[i][m] == inst_pbuf[i][l])
              harness.fail($sformatf("job %0d round %0d planes share buffer %0d", i, k,
                                     inst_pbuf[i][l]));
          end
          if (inst_pbuf[i][l] >= 0 && refit_hold[inst_pbuf[i][l]])
            harness.fail($sformatf(
                         "job %0d read granted plane buffer %0d of a refit", i, inst_pbuf[i][l]));
        end
        if (refits.size() > 0) reads_during_hold++;
        if (k < int'(MAX_ROUNDS)) begin
          sent_offsets[i][k] = rd_req_offsets;
          sent_sense[i][k]   = int'(rd_req_sense_count);
          sent_nbr[i][k]     = rd_req_neighbor;
        end
        if (rd_req_sense_count == SENSE_SOFT4) soft4_rounds_sent++;
        if (int'(rd_req_tag) != {ctx_if.open_gen, ctx_if.open_ctx})
          harness.fail("request tag and context differ");
        rc_start(int'(ctx_if.open_ctx), int'(ctx_if.open_gen), i, k, int'(rd_req_sense_count),
                 rd_req_neighbor);
        if (k < int'(MAX_ROUNDS))
          channel_request(i, k, int'(rd_req_tag), int'(rd_req_sense_count), rd_req_neighbor);
      end
    end
    // The read-context table in this cycle
    judge_cycle();

    // Keep entry 0 as the ladder saw it in this cycle, for the member reads sent in the next
    for (int k = 0; k < PAGE_KINDS; k++) member_first[k] = retry_entries[k][0];

    // Plane events, as the ingress reports them in its commit stage, four cycles after the port
    // cycle of the beat. The ingress may present the event of a tag that is not live then, and
    // the table must ignore it.
    ctx_if.evt_valid <= 1'b0;
    n = due_index_plane();
    if (n >= 0) begin
      plane_t p;
      p = planes[n];
      planes.delete(n);
      if (p.exact && p.due != cycle) harness.fail("bench sent a placed plane event late");
      if (!p.filter || rc_live(p.ctx, p.gen, cycle + 1) || $urandom_range(99) < stale_show_pct) begin
        ctx_if.evt_valid  <= 1'b1;
        ctx_if.evt_ctx    <= CTX_ID_W'(p.ctx);
        ctx_if.evt_gen    <= GEN_W'(p.gen);
        ctx_if.evt_level  <= LEVEL_W'(p.level);
        ctx_if.evt_status <= p.status;
        ctx_if.evt_ones   <= ONES_W'(p.ones);
        ctx_if.evt_zeros  <= ONES_W'(p.zeros);
        ctx_if.evt_erased <= p.erased;
      end
    end

    // Responses, each judged four cycles after it is taken
    if (rd_rsp_valid && !rd_rsp_ready) harness.fail("response not taken");
    if (rd_rsp_valid && rd_rsp_ready)
      rsps_taken.push_back('{cycle, int'(rd_rsp_tag), rsp_status_e'(rd_rsp_status), 1'b0});
    rd_rsp_valid <= 1'b0;
    n = due_index_rsp();
    if (n >= 0) begin
      rsp_t r;
      r = rsps[n];
      rsps.delete(n);
      if (r.exact && r.due != cycle) harness.fail("bench sent a placed response late");
      rd_rsp_valid  <= 1'b1;
      rd_rsp_tag    <= TAG_W'(r.tag);
      rd_rsp_status <= r.status;
    end
    if (events.stale_response) begin
      stale_seen++;
      seen_stale_rsp_at.push_back(cycle);
    end
    if (events.timeout) begin
      timeouts_seen++;
      seen_timeout_at.push_back(cycle);
    end
    if (events.nand_error) begin
      nand_seen++;
      seen_nand_at.push_back(cycle);
    end
    if (events.dp_error[DP_SRC_SEQUENCER]) dp_seen++;

    scheduler_model();
    rebuild_model();
    port_models();
    history_model();
    estimator_model();
    refit_model();
  endtask

  function automatic void bind_slot(int i, int slot);
    if (slot_inst[slot] >= 0) harness.fail($sformatf("slot %0d given to two live jobs", slot));
    inst_slot[i] = slot;
    slot_inst[slot] = i;
  endfunction

  // Jobs accepted and not yet ended hold a slot each
  function automatic int live_jobs();
    int count;
    count = 0;
    for (int i = 0; i < num_inst; i++) begin
      if (inst_accepted[i] && inst_end[i] == END_NONE && !inst_dead[i]) count++;
    end
    return count;
  endfunction

  // Decode scheduler: map pass, decode, bank ownership
  task automatic scheduler_model();
    item_t it;
    dec_if.req_ready <= 1'b1;
    if (dec_if.req_valid && dec_if.req_ready) begin
      int i;
      int mdie1;
      mdie1 = dec_if.req_member.valid ? int'(dec_if.req_member.die) + 1 : 0;
      if (mdie1 != 0) i = member_of(mdie1 - 1, int'(dec_if.req_job), "member decode request");
      else i = inst_of_slot(int'(dec_if.req_job), "decode request");
      if (i >= 0) begin
        if (mdie1 == 0 && int'(dec_if.req_round) != inst_reqs[i] - 1)
          harness.fail($sformatf("job %0d decode round %0d", i, dec_if.req_round));
        if (dec_if.req_die != inst_desc[i].die || dec_if.req_page_type != inst_desc[i].page_type
            || dec_if.req_cell != inst_cell[i]) begin
          harness.fail("decode request address");
        end
        if (inst_forced_sense[i] == 0 && int'(dec_if.req_sense) != exp_sense[i][inst_reqs[i]-1])
          harness.fail($sformatf("job %0d decode sense %0d", i, dec_if.req_sense));
        for (int l = 0; l < MAX_PLANES; l++) begin
          if (inst_pbuf[i][l] >= 0 && int'(dec_if.req_pbuf[l]) != inst_pbuf[i][l])
            harness.fail($sformatf("job %0d decode planes", i));
        end
        // The neighbor table maps only a neighbor round whose neighbor row is programmed
        if (mdie1 == 0 && !inst_forced_nbr[i] && dec_if.req_nbr != (exp_nbr[i][inst_reqs[i]-1]
            && !inst_scen[i][inst_reqs[i]-1].nbr_erased))
          harness.fail($sformatf("job %0d decode neighbor flag %0b", i, dec_if.req_nbr));
        if (mdie1 != 0 && dec_if.req_nbr) harness.fail("member decode with the neighbor flag");
        if (dec_if.req_nbr) nbr_maps++;
        it.due   = cycle + MapPassCycles + rand_delay();
        it.slot  = int'(dec_if.req_job);
        it.inst  = i;
        it.extra = 0;
        it.mdie1 = mdie1;
        maps.push_back(it);
      end
    end
    if (dec_if.map_valid && dec_if.map_ready) begin
      it = maps.pop_front();
      dec_if.map_valid <= 1'b0;
      if (!inst_scen[it.inst][inst_reqs[it.inst]-1].map_dp) begin
        it.due = cycle + rand_delay();
        decs.push_back(it);
      end
    end else if (!dec_if.map_valid && maps.size() > 0 && maps[0].due <= cycle && !map_hold[maps[0].inst]) begin
      dec_if.map_valid    <= 1'b1;
      dec_if.map_job      <= JOB_ID_W'(maps[0].slot);
      dec_if.map_dp_error <= inst_scen[maps[0].inst][inst_reqs[maps[0].inst]-1].map_dp;
      dec_if.map_member   <= member_word(maps[0].mdie1);
    end
    if (dec_if.dec_valid && dec_if.dec_ready) begin
      it = decs.pop_front();
      dec_if.dec_valid <= 1'b0;
      bank_owner[{dec_if.dec_core, dec_if.dec_bank}] = (it.mdie1 != 0) ? 99 + it.mdie1 : it.slot;
    end else if (!dec_if.dec_valid && decs.size() > 0 && decs[0].due <= cycle) begin
      int free_bank;
      free_bank = -1;
      for (int b = NumBanks - 1; b >= 0; b--) if (bank_owner[b] < 0) free_bank = b;
      if (free_bank >= 0) begin
        scen_t s;
        s = inst_scen[decs[0].inst][inst_reqs[decs[0].inst]-1];
        bank_owner[free_bank] = -2;
        dec_if.dec_valid <= 1'b1;
        dec_if.dec_job <= JOB_ID_W'(decs[0].slot);
        dec_if.dec_member <= member_word(decs[0].mdie1);
        {dec_if.dec_core, dec_if.dec_bank} <= free_bank[1:0];
        dec_if.dec_result <= '0;
        dec_if.dec_result.converged <= s.converge && !s.dec_dp;
        dec_if.dec_result.dp_error <= s.dec_dp;
        dec_if.dec_result.iterations <= ITER_W'(s.iters);
        dec_if.dec_result.synd_weight <= SYND_W'(s.synd);
      end
    end
    if (dec_if.rel_valid) begin
      int b;
      b = {dec_if.rel_core, dec_if.rel_bank};
      if (bank_owner[b] < 0) harness.fail($sformatf("release of bank %0d that no job owns", b));
      if (bank_owner[b] >= 200) begin
        if (!engine_released[b])
          harness.fail($sformatf("bank %0d released while the rebuild engine holds it", b));
        engine_released[b] = 1'b0;
        rb_pending_rel--;
      end
      bank_owner[b] = -1;
    end
  endtask

  // Checker, output writer and escalation queue
  task automatic port_models();
    item_t it;
    chk_if.cmd_ready <= rand_ready();
    if (chk_if.cmd_valid && chk_if.cmd_ready && chk_if.cmd_member.valid) begin
      int p;
      int d;
      d = int'(chk_if.cmd_member.die);
      p = member_of(d, int'(chk_if.cmd_job), "member check");
      if (p >= 0) begin
        scen_t s;
        s = inst_scen[p][0];
        if (chk_if.cmd_kind != CHECK_DATA || chk_if.cmd_source != SRC_HD_BANK)
          harness.fail($sformatf(
                       "member %0d check kind %0d source %0d", d, chk_if.cmd_kind, chk_if.cmd_source
                       ));
        if (bank_owner[{chk_if.cmd_core, chk_if.cmd_bank}] != 100 + d)
          harness.fail($sformatf("member %0d check of a bank it does not own", d));
        if (!s.converge || s.dec_dp || s.map_dp)
          harness.fail($sformatf("member %0d checked after a failed decode", d));
        if (d == int'(inst_desc[inst_parent[p]].parity_die))
          harness.fail("parity member sent to the checker");
        it.due   = cycle + rand_delay();
        it.slot  = int'(chk_if.cmd_job);
        it.inst  = p;
        it.extra = int'(s.check);
        it.mdie1 = d + 1;
        checks.push_back(it);
      end
    end else if (chk_if.cmd_valid && chk_if.cmd_ready && chk_if.cmd_source == SRC_REBUILD) begin
      int i;
      i = inst_of_slot(int'(chk_if.cmd_job), "rebuilt codeword check");
      if (i >= 0) begin
        if (!exp_rb[i] || rb_state != 2 || rb_owner != i)
          harness.fail($sformatf("job %0d checks a rebuild buffer that it does not hold", i));
        if (chk_if.cmd_ref_tag != inst_desc[i].lba[31:0] || chk_if.cmd_app_tag != inst_desc[i].app_tag
            || chk_if.cmd_app_mask != inst_desc[i].app_mask || chk_if.cmd_kind != CHECK_FULL) begin
          harness.fail($sformatf("job %0d rebuilt check command fields", i));
        end
        it.due   = cycle + rand_delay();
        it.slot  = int'(chk_if.cmd_job);
        it.inst  = i;
        it.extra = int'(inst_rb_check[i]);
        it.mdie1 = 0;
        checks.push_back(it);
      end
    end else if (chk_if.cmd_valid && chk_if.cmd_ready) begin
      int i;
      i = inst_of_slot(int'(chk_if.cmd_job), "check command");
      if (i >= 0) begin
        scen_t s;
        s = inst_scen[i][inst_reqs[i]-1];
        if (chk_if.cmd_ref_tag != inst_desc[i].lba[31:0] || chk_if.cmd_app_tag != inst_desc[i].app_tag
            || chk_if.cmd_app_mask != inst_desc[i].app_mask || chk_if.cmd_kind != CHECK_FULL) begin
          harness.fail($sformatf("job %0d check command fields", i));
        end
        if (bank_owner[{chk_if.cmd_core, chk_if.cmd_bank}] != int'(chk_if.cmd_job))
          harness.fail("check of a bank the job does not own");
        if (!s.converge || s.dec_dp)
          harness.fail($sformatf("job %0d checked after a failed decode", i));
        it.due   = cycle + rand_delay();
        it.slot  = int'(chk_if.cmd_job);
        it.inst  = i;
        it.extra = int'(s.check);
        it.mdie1 = 0;
        checks.push_back(it);
        if (chk_if.cmd_source != SRC_HD_BANK) harness.fail($sformatf("job %0d check source", i));
      end
    end
    if (chk_if.res_valid && chk_if.res_ready) begin
      void'(checks.pop_front());
      chk_if.res_valid <= 1'b0;
    end else if (!chk_if.res_valid && checks.size() > 0 && checks[0].due <= cycle) begin
      chk_if.res_valid  <= 1'b1;
      chk_if.res_job    <= JOB_ID_W'(checks[0].slot);
      chk_if.res_result <= check_result_e'(checks[0].extra);
      chk_if.res_member <= member_word(checks[0].mdie1);
    end

    out_if.cmd_ready <= rand_ready();
    if (out_if.cmd_valid && out_if.cmd_ready) begin
      int i;
      i = inst_of_slot(int'(out_if.cmd_job), "output command");
      if (i >= 0) begin
        bit erased;
        erased = (inst_scen[i][inst_reqs[i]-1].xfer == X_ERASED);
        if (inst_desc_err[i])
          harness.fail($sformatf("job %0d with a bad descriptor reached the host", i));
        if (exp_end[i] == END_ESCALATE && exp_reason[i] == ESC_LADDER_DONE)
          harness.fail($sformatf("job %0d written out, expected escalation", i));
        if (out_if.cmd_host_tag != inst_desc[i].host_tag || out_if.cmd_data_addr != inst_desc[i].data_addr
            || out_if.cmd_meta_addr != inst_desc[i].meta_addr || out_if.cmd_lba != inst_desc[i].lba) begin
          harness.fail($sformatf("job %0d output command fields", i));
        end
        if (out_if.cmd_erased != erased)
          harness.fail($sformatf("job %0d erased flag %0b", i, out_if.cmd_erased));
        if (inst_forced_sense[i] == 0 && out_if.cmd_soft != exp_soft[i])
          harness.fail($sformatf("job %0d soft flag %0b", i, out_if.cmd_soft));
        if (out_if.cmd_rebuilt != exp_rb[i]) harness.fail($sformatf("job %0d rebuilt flag", i));
        if (inst_forced_sense[i] == 0 && int'(out_if.cmd_sense)
            != ((erased || exp_rb[i]) ? 0 : exp_sense[i][inst_reqs[i]-1]))
          harness.fail($sformatf("job %0d output sense count %0d", i, out_if.cmd_sense));
        if (exp_rb[i]) begin
          if (out_if.cmd_source != SRC_REBUILD || out_if.cmd_iterations != 0 || out_if.cmd_soft)
            harness.fail($sformatf("job %0d rebuilt output fields", i));
          if (rb_state != 2 || rb_owner != i)
            harness.fail($sformatf("job %0d writes a rebuild buffer that it does not hold", i));
          if (exp_end[i] == END_ESCALATE && exp_reason[i] == ESC_REBUILD_FAILED)
            harness.fail($sformatf("job %0d written out, expected a failed rebuild", i));
        end else if (out_if.cmd_source != SRC_HD_BANK) begin
          harness.fail($sformatf("job %0d output source", i));
        end
        if (exp_soft[i] && !erased_neighbor(i) && !inst_refit_done[i])
          harness.fail($sformatf("job %0d written out before its refit ended", i));
        if (int'(out_if.cmd_rounds) != inst_reqs[i])
          harness.fail($sformatf("job %0d rounds %0d, sent %0d", i, out_if.cmd_rounds, inst_reqs[i]
                       ));
        if (!erased && !exp_rb[i] && bank_owner[{out_if.cmd_core, out_if.cmd_bank}] != int'(out_if.cmd_job))
          harness.fail("output of a bank the job does not own");
        it.due   = cycle + rand_delay();
        it.slot  = int'(out_if.cmd_job);
        it.inst  = i;
        it.extra = int'(inst_out[i]);
        outs.push_back(it);
      end
    end
    if (out_if.done_valid && out_if.done_ready) begin
      it = outs.pop_front();
      out_if.done_valid <= 1'b0;
      if (it.extra == int'(OUT_OK)) begin
        end_job(it.inst,
                (inst_scen[it.inst][inst_reqs[it.inst] - 1].xfer == X_ERASED) ? END_ERASED : END_COMPLETE);
      end
    end else if (!out_if.done_valid && outs.size() > 0 && outs[0].due <= cycle) begin
      out_if.done_valid  <= 1'b1;
      out_if.done_job    <= JOB_ID_W'(outs[0].slot);
      out_if.done_status <= out_status_e'(outs[0].extra);
    end

    esc_if.req_ready <= rand_ready();
    if (esc_if.req_valid && esc_if.req_ready) begin
      int i;
      i = inst_of_slot(int'(esc_if.req_job), "escalation");
      if (i >= 0) begin
        if (inst_desc_err[i]) begin
          if (esc_if.req_reason != ESC_DESC_ERR)
            harness.fail($sformatf(
                         "job %0d reason %0d, expected descriptor error", i, esc_if.req_reason));
        end else begin
          if (exp_end[i] != END_ESCALATE)
            harness.fail($sformatf("job %0d escalated, expected end %0d", i, exp_end[i]));
          if (esc_if.req_reason != exp_reason[i])
            harness.fail($sformatf(
                         "job %0d reason %0d, expected %0d", i, esc_if.req_reason, exp_reason[i]));
          if (esc_if.req_desc != inst_desc[i])
            harness.fail($sformatf("job %0d escalation descriptor", i));
          if (esc_if.req_cell != inst_cell[i])
            harness.fail($sformatf("job %0d escalation cell type %0d", i, esc_if.req_cell));
          if (esc_if.req_reason == ESC_PAGE_TYPE) page_type_escalations++;
          if (exp_rb[i] && !rb_done_seen[i])
            harness.fail($sformatf("job %0d escalated before its rebuild ended", i));
        end
        if (int'(esc_if.req_rounds) != inst_reqs[i])
          harness.fail($sformatf(
                       "job %0d escalation rounds %0d, sent %0d", i, esc_if.req_rounds, inst_reqs[i]
                       ));
        for (int b = 0; b < NumBanks; b++)
        if (bank_owner[b] == int'(esc_if.req_job)) harness.fail("escalated job still owns a bank");
        it.due  = cycle + rand_delay();
        it.slot = int'(esc_if.req_job);
        it.inst = i;
        escs.push_back(it);
      end
    end
    esc_if.done_valid <= 1'b0;
    if (escs.size() > 0 && escs[0].due <= cycle) begin
      it = escs.pop_front();
      esc_if.done_valid <= 1'b1;
      esc_if.done_job   <= JOB_ID_W'(it.slot);
      end_job(it.inst, END_ESCALATE);
    end
  endtask

  // Answers are a function of the asked job, the next entry only once settled
  assign est_if.qry_next_valid   = ans_next_valid[est_if.qry_job];
  assign est_if.qry_next_retry   = RETRY_INDEX_W'(ans_next_retry[est_if.qry_job]);
  assign est_if.qry_next_offsets = ans_next_offsets[est_if.qry_job];
  assign est_if.qry_best_valid   = est_best_valid[est_if.qry_job];
  assign est_if.qry_best_entry   = RETRY_INDEX_W'(est_best_entry[est_if.qry_job]);
  assign est_if.qry_best_offsets = est_best_offsets[est_if.qry_job];
  assign est_if.qry_best_synd    = SYND_W'(est_best_synd[est_if.qry_job]);

  // Copy the chosen entry from the table, as the estimator does once its choice has settled
  function automatic void settle_next(int j);
    int pick;
    pick = pick_entry(est_page[j], est_tried[j], est_ones[j], est_last_key[j]);
    ans_next_valid[j] = (pick >= 0);
    ans_next_retry[j] = (pick >= 0) ? pick : 0;
    ans_next_offsets[j] = (pick >= 0) ? retry_entries[est_page[j]][pick] : '0;
  endfunction

  // Estimator statistics and choices
  task automatic estimator_model();
    for (int j = 0; j < JobSlots; j++) begin
      if (est_settle_due[j] >= 0 && cycle >= est_settle_due[j]) begin
        settle_next(j);
        est_settle_due[j] = -1;
      end
    end
    if (est_if.upd_valid) begin
      int j;
      int i;
      j = int'(est_if.upd_job);
      // A job's slot is known from its first read on
      i = (est_if.upd_event == EST_UPD_START) ? -1 : inst_of_slot(j, "estimator update");
      case (est_if.upd_event)
        EST_UPD_START: begin
          if (slot_inst[j] >= 0 && exp_rounds[slot_inst[j]] == 0)
            harness.fail($sformatf("job %0d that is never read starts the estimator", slot_inst[j]
                         ));
          if (int'(est_if.upd_kind) >= PAGE_KINDS)
            harness.fail($sformatf("slot %0d start of page kind %0d", j, est_if.upd_kind));
          est_page[j] = (int'(est_if.upd_kind) < PAGE_KINDS) ? int'(est_if.upd_kind) : 0;
          for (int e = 0; e < RETRY_ENTRIES; e++) est_tried[j][e] = (e == 0);
          est_ones[j]         = int'(HalfCells);
          est_last_key[j]     = key_of(est_if.upd_offsets);
          est_entry[j]        = 0;
          est_best_valid[j]   = 1'b0;
          est_best_entry[j]   = 0;
          est_best_offsets[j] = est_if.upd_offsets;
          est_best_synd[j]    = 0;
          if (est_if.upd_retry != 0) harness.fail("start update with a retry entry");
          if (est_if.upd_offsets != retry_entries[est_page[j]][0])
            harness.fail($sformatf("slot %0d start offsets %h", j, est_if.upd_offsets));
        end
        EST_UPD_ONES: begin
          est_ones[j]     = int'(est_if.upd_ones);
          est_last_key[j] = key_of(est_if.upd_offsets);
        end
        EST_UPD_SYND: begin
          if (!est_best_valid[j] || int'(est_if.upd_synd) < est_best_synd[j]) begin
            est_best_valid[j]   = 1'b1;
            est_best_entry[j]   = est_entry[j];
            est_best_offsets[j] = est_if.upd_offsets;
            est_best_synd[j]    = int'(est_if.upd_synd);
          end
        end
        default: begin
          int e;
          e = int'(est_if.upd_retry);
          if (e == 0 || est_tried[j][e])
            harness.fail($sformatf("slot %0d entry %0d tried twice", j, e));
          if (est_if.upd_offsets != retry_entries[est_page[j]][e])
            harness.fail($sformatf(
                         "slot %0d tried entry %0d with offsets %h", j, e, est_if.upd_offsets));
          est_tried[j][e] = 1'b1;
          est_entry[j] = e;
        end
      endcase
      if (i >= 0 && inst_desc_err[i] == 0 && est_if.upd_event != EST_UPD_START) begin
        int k;
        k = inst_reqs[i] - 1;
        if (int'(est_if.upd_kind) != kind_of(i))
          harness.fail($sformatf("job %0d update of page kind %0d", i, est_if.upd_kind));
        if (k < 0 || est_if.upd_offsets != exp_offsets[i][k])
          harness.fail(
              $sformatf(
              "job %0d %s update with offsets %h", i, est_if.upd_event.name(), est_if.upd_offsets));
        if (est_if.upd_event == EST_UPD_ONES && int'(est_if.upd_ones) != int'(inst_scen[i][k].ones))
          harness.fail($sformatf("job %0d ones update %0d", i, est_if.upd_ones));
      end
      // Show garbage until the next entry has settled
      if (est_if.upd_event != EST_UPD_SYND) begin
        ans_next_valid[j]   = 1'($urandom());
        ans_next_retry[j]   = $urandom_range(RETRY_ENTRIES - 1);
        ans_next_offsets[j] = read_offsets_t'($urandom());
        est_settle_due[j]   = cycle + NextSettle - 1;
      end
    end
  endtask

  // Refit commands, held for a while before done
  task automatic refit_model();
    item_t it;
    est_if.refit_ready <= rand_ready();
    if (est_if.refit_valid && est_if.refit_ready) begin
      int i;
      i = inst_of_slot(int'(est_if.refit_job), "refit command");
      if (i >= 0) begin
        scen_t s;
        int    k;
        k = inst_reqs[i] - 1;
        s = inst_scen[i][k];
        if (exp_sense[i][k] < 2 || s.xfer != X_OK || s.map_dp || s.dec_dp || !s.converge
            || s.check != CHK_PASS) begin
          harness.fail($sformatf("job %0d refit of round %0d", i, k));
        end
        if (est_if.refit_die != inst_desc[i].die || est_if.refit_page_type != inst_desc[i].page_type
            || est_if.refit_cell != inst_cell[i]
            || int'(est_if.refit_sense) != exp_sense[i][k]) begin
          harness.fail($sformatf("job %0d refit fields", i));
        end
        if (est_if.refit_nbr != exp_nbr[i][k] || (exp_nbr[i][k] && s.nbr_erased))
          harness.fail($sformatf("job %0d refit neighbor flag %0b", i, est_if.refit_nbr));
        if (est_if.refit_nbr) nbr_refits++;
        for (int l = 0; l < MAX_PLANES; l++) begin
          if (inst_pbuf[i][l] < 0) continue;
          if (int'(est_if.refit_pbuf[l]) != inst_pbuf[i][l])
            harness.fail($sformatf("job %0d refit plane %0d buffer %0d", i, l, est_if.refit_pbuf[l]
                         ));
          else refit_hold[inst_pbuf[i][l]] = 1'b1;
        end
        if (bank_owner[{est_if.refit_core, est_if.refit_bank}] != int'(est_if.refit_job))
          harness.fail($sformatf("job %0d refit of a bank it does not own", i));
        inst_refits[i]++;
        if (est_if.refit_cell == CELL_QLC) qlc_refits++;
        it.due   = cycle + refit_delay + rand_delay();
        it.slot  = int'(est_if.refit_job);
        it.inst  = i;
        it.extra = $urandom_range(2);
        refits.push_back(it);
      end
    end
    if (est_if.done_valid && est_if.done_ready) begin
      it = refits.pop_front();
      est_if.done_valid <= 1'b0;
      for (int l = 0; l < MAX_PLANES; l++)
      if (inst_pbuf[it.inst][l] >= 0) refit_hold[inst_pbuf[it.inst][l]] = 1'b0;
      inst_refit_done[it.inst] = 1'b1;
      refits_done++;
      refit_status_seen[it.extra]++;
    end else if (!est_if.done_valid && refits.size() > 0 && refits[0].due <= cycle) begin
      est_if.done_valid  <= 1'b1;
      est_if.done_job    <= JOB_ID_W'(refits[0].slot);
      est_if.done_status <= refit_status_e'(refits[0].extra);
    end
  endtask

  // Round records against the reference
  task automatic history_model();
    if (hist_if.wr_valid) begin
      int i;
      i = inst_of_slot(int'(hist_if.wr_job), "history record");
      if (i >= 0 && !inst_desc_err[i]) begin
        round_rec_t want;
        if (int'(hist_if.wr_round) != inst_records[i])
          harness.fail($sformatf("job %0d record %0d out of order", i, hist_if.wr_round));
        want = expected_record(i, int'(hist_if.wr_round));
        if (inst_forced_sense[i] != 0) want.sense = hist_if.wr_rec.sense;
        // A forced neighbor round is a hard round to the ladder, which keeps the plane counts
        if (inst_forced_nbr[i]) begin
          want.nbr_zeros  = hist_if.wr_rec.nbr_zeros;
          want.nbr_erased = hist_if.wr_rec.nbr_erased;
        end
        if (hist_if.wr_rec != want) begin
          harness.fail(
              $sformatf(
              "job %0d record %0d: got %h expected %h", i, hist_if.wr_round, hist_if.wr_rec, want));
        end
      end
      if (i >= 0) inst_records[i]++;
    end
    if (hist_if.sum_valid) begin
      int i;
      i = inst_of_slot(int'(hist_if.sum_job), "rebuild summary");
      if (i >= 0 && !inst_desc_err[i] && exp_end[i] != END_ESCALATE)
        harness.fail($sformatf("job %0d summary without escalation", i));
      if (i >= 0) begin
        rebuild_sum_t want;
        want = '0;
        if (rb_done_seen[i]) begin
          want = rb_sum_sent[i];
          if (rb_ok_sent[i] && inst_rb_check[i] == CHK_DP_ERR)
            want.end_reason = RB_END_BUFFER_ERROR;
          else if (rb_ok_sent[i] && inst_rb_check[i] != CHK_PASS)
            want.end_reason = RB_END_CHECK_FAILED;
        end
        if (hist_if.sum_data != want)
          harness.fail($sformatf(
                       "job %0d rebuild summary %h, expected %h", i, hist_if.sum_data, want));
      end
    end
  endtask

  function automatic member_t member_word(int mdie1);
    member_t m;
    m = '0;
    if (mdie1 != 0) begin
      m.valid = 1'b1;
      m.die   = DIE_W'(mdie1 - 1);
    end
    return m;
  endfunction

  // Member read of die d, only while the slot's job runs its rebuild
  function automatic int member_of(int d, int slot, string where);
    int p;
    p = member_inst[d];
    if (p < 0 || rb_state != 1 || rb_owner < 0 || inst_parent[p] != rb_owner || !rb_flight[d]
        || inst_slot[rb_owner] != slot) begin
      harness.fail($sformatf("%s for member %0d of slot %0d with no member read", where, d, slot));
      return -1;
    end
    return p;
  endfunction

  // A member read on the channel becomes its own one-round instance
  function automatic int member_request(int i, int slot);
    int d;
    int a;
    int p;
    int kind;
    d = int'(rd_req_die);
    if (rb_state != 1 || rb_owner != i || !rb_flight[d] || inst_slot[i] != slot) begin
      harness.fail($sformatf("job %0d read of die %0d with no member read asked", i, d));
      return -1;
    end
    a = rb_tries[d] - 1;
    kind = kind_of(i);
    // The second read is at the job's deepest sense count
    if (int'(rd_req_sense_count) != ((a == 0) ? 1 : (inst_soft4[i] ? 4 : 3)))
      harness.fail($sformatf("member %0d read %0d sense %0d", d, a, rd_req_sense_count));
    if (rd_req_sense_count <= MAX_LEVELS) member_reads_by_sense[rd_req_sense_count]++;
    // Entry 0 of the job's kind as the table held it when the read was started
    if (rd_req_offsets != member_first[kind])
      harness.fail($sformatf(
                   "member %0d offsets %h, entry 0 is %h", d, rd_req_offsets, member_first[kind]));
    if (rd_req_qlc != inst_cell[i])
      harness.fail($sformatf("member %0d cell type %0d", d, rd_req_qlc));
    if (rd_req_qlc) qlc_member_reads++;
    member_offsets_checked++;
    if (rd_req_cw_index != inst_desc[i].cw_index || rd_req_page_type != inst_desc[i].page_type)
      harness.fail($sformatf("member %0d request address fields", d));
    p = num_inst++;
    inst_desc[p] = inst_desc[i];
    inst_desc[p].die = DIE_W'(d);
    inst_cell[p] = inst_cell[i];
    inst_is_member[p] = 1'b1;
    inst_parent[p] = i;
    inst_scen[p][0] = member_scen[i][d][a];
    exp_sense[p][0] = int'(rd_req_sense_count);
    inst_reqs[p] = 1;
    inst_records[p] = 0;
    inst_end[p] = END_NONE;
    inst_dead[p] = 1'b0;
    inst_accepted[p] = 1'b0;
    inst_desc_err[p] = 1'b0;
    inst_forced_sense[p] = 0;
    inst_slot[p] = slot;
    map_hold[p] = 1'b0;
    member_inst[d] = p;
    return p;
  endfunction

  // Rebuild engine: buffer grant in request order, member reads, bank returns and the end
  task automatic rebuild_model();
    item_t it;
    rb_if.start_ready <= rand_ready();
    if (rb_if.start_valid && rb_if.start_ready) begin
      int i;
      i = inst_of_slot(int'(rb_if.start_job), "rebuild start");
      if (i >= 0) begin
        if (!exp_rb[i]) harness.fail($sformatf("job %0d asks for a rebuild, expected none", i));
        if (inst_reqs[i] != exp_rounds[i])
          harness.fail($sformatf("job %0d asks for a rebuild after %0d rounds", i, inst_reqs[i]));
        if (rb_if.start_die != inst_desc[i].die || rb_if.start_stripe_mask != inst_desc[i].stripe_mask
            || rb_if.start_parity_die != inst_desc[i].parity_die) begin
          harness.fail($sformatf("job %0d rebuild start fields", i));
        end
        for (int b = 0; b < NumBanks; b++) begin
          if (bank_owner[b] == int'(rb_if.start_job))
            harness.fail("rebuild asked while owning a bank");
        end
        rb_wait.push_back(i);
      end
    end

    // Grant the buffer to the oldest waiting job
    if (rb_state == 0 && rb_wait.size() > 0) begin
      int m;
      rb_owner = rb_wait.pop_front();
      rb_state = 1;
      rb_ended = 1'b0;
      rb_end = RB_END_NONE;
      m = rebuild_members(rb_owner);
      for (int d = 0; d < NumDies; d++) begin
        rb_is_member[d]   = m[d];
        rb_need[d]        = m[d];
        rb_tries[d]       = 0;
        rb_flight[d]      = 1'b0;
        rb_passed[d]      = 1'b0;
        rb_last_failed[d] = 1'b0;
        rb_retried[d]     = 1'b0;
        rb_late[d]        = 1'b0;
      end
      if (m == 0) begin
        rb_ended = 1'b1;
        rb_end   = RB_END_NO_MEMBERS;
      end
    end

    // Member reads, one offered at a time, dies in random order
    if (rb_if.mrd_valid && rb_if.mrd_ready) begin
      int d;
      d = int'(rb_if.mrd_die);
      if (rb_flight[d]) harness.fail($sformatf("member %0d read twice at once", d));
      rb_flight[d] = 1'b1;
      rb_flight_since[d] = cycle;
      rb_issue_seq[d] = rb_issue_count++;
      rb_tries[d]++;
      rb_mrd_count++;
      if (rb_if.mrd_sense == SENSE_SOFT3) begin
        rb_retried[d] = 1'b1;
        rb_retries_seen++;
      end
      if (rb_ended) rb_late[d] = 1'b1;
      rb_if.mrd_valid <= 1'b0;
    end else if (!rb_if.mrd_valid && rb_state == 1 && !rb_ended && $urandom_range(99) < 50) begin
      int pick[$];
      for (int d = 0; d < NumDies; d++) if (rb_need[d]) pick.push_back(d);
      if (pick.size() > 0) begin
        int d;
        d = pick[$urandom_range(pick.size()-1)];
        rb_need[d] = 1'b0;
        rb_if.mrd_valid <= 1'b1;
        rb_if.mrd_job   <= JOB_ID_W'(inst_slot[rb_owner]);
        rb_if.mrd_die   <= DIE_W'(d);
        rb_if.mrd_sense <= (rb_tries[d] == 0) ? SENSE_HARD : SENSE_SOFT3;
      end
    end

    // Member results against the scripts
    if (rb_if.mres_valid) begin
      int d;
      d = int'(rb_if.mres_die);
      rb_mres_count++;
      if (rb_state != 1 || rb_owner < 0 || int'(rb_if.mres_job) != inst_slot[rb_owner] || !rb_flight[d]) begin
        harness.fail($sformatf(
                     "member %0d result of slot %0d with no read in flight", d, rb_if.mres_job));
      end else begin
        bit want;
        want = member_pass(rb_owner, d, rb_tries[d] - 1);
        rb_flight[d] = 1'b0;
        if (member_inst[d] >= 0) inst_end[member_inst[d]] = END_COMPLETE;
        for (int e = 0; e < NumDies; e++) begin
          if (rb_flight[e] && rb_issue_seq[e] < rb_issue_seq[d]) begin
            rb_out_of_order++;
            break;
          end
        end
        if (cycle - rb_flight_since[d] > rb_max_member_wait)
          rb_max_member_wait = int'(cycle - rb_flight_since[d]);
        if (rb_if.mres_pass != want)
          harness.fail(
              $sformatf(
              "member %0d read %0d pass %0b, expected %0b", d, rb_tries[d], rb_if.mres_pass, want));
        if (rb_if.mres_pass) begin
          int b;
          b = {rb_if.mres_core, rb_if.mres_bank};
          if (bank_owner[b] != 100 + d)
            harness.fail($sformatf("member %0d hands over bank %0d that it does not own", d, b));
          bank_owner[b] = 200 + d;
          it.due = cycle + 4 * rand_delay();
          it.extra = b;
          rb_banks.push_back(it);
        end
        if (rb_ended) begin
          rb_late_results++;
        end else if (rb_if.mres_pass) begin
          rb_passed[d] = 1'b1;
          rb_last_failed[d] = 1'b0;
        end else begin
          rb_last_failed[d] = 1'b1;
          if (rb_tries[d] < 2) begin
            rb_need[d] = 1'b1;
          end else begin
            rb_ended = 1'b1;
            rb_end   = RB_END_MEMBER_FAILED;
            for (int e = 0; e < NumDies; e++) begin
              rb_need[e] = 1'b0;
              if (rb_flight[e]) rb_late[e] = 1'b1;
            end
          end
        end
        if (!rb_ended) begin
          bit every;
          every = 1'b1;
          for (int e = 0; e < NumDies; e++) if (rb_is_member[e] && !rb_passed[e]) every = 1'b0;
          if (every) begin
            rb_ended = 1'b1;
            rb_end   = RB_END_REBUILT;
          end
        end
      end
    end

    // Hand the member banks back after a while
    if (rb_if.rel_valid && rb_if.rel_ready) begin
      engine_released[{rb_if.rel_core, rb_if.rel_bank}] = 1'b1;
      rb_pending_rel++;
      rb_rel_count++;
      rb_if.rel_valid <= 1'b0;
    end else if (!rb_if.rel_valid && rb_banks.size() > 0 && rb_banks[0].due <= cycle) begin
      it = rb_banks.pop_front();
      rb_if.rel_valid <= 1'b1;
      {rb_if.rel_core, rb_if.rel_bank} <= it.extra[1:0];
    end

    // End once every read has settled and every bank is back
    if (rb_if.done_valid && rb_if.done_ready) begin
      rb_if.done_valid <= 1'b0;
      rb_dones++;
      rb_done_seen[rb_owner] = 1'b1;
      rb_ok_sent[rb_owner]   = rb_if.done_ok;
      rb_sum_sent[rb_owner]  = rb_if.done_sum;
      if (rb_if.done_ok) begin
        rb_state = 2;
      end else begin
        rb_state = 0;
        rb_owner = -1;
      end
    end else if (!rb_if.done_valid && rb_state == 1 && rb_ended && !rb_if.mrd_valid
                 && rb_banks.size() == 0 && !rb_if.rel_valid) begin
      bit busy;
      busy = 1'b0;
      for (int d = 0; d < NumDies; d++) if (rb_flight[d]) busy = 1'b1;
      if (!busy) begin
        rebuild_sum_t sum;
        sum = '0;
        sum.end_reason = rb_end;
        for (int d = 0; d < NumDies; d++) begin
          sum.members_retried[d] = rb_retried[d];
          sum.members_passed[d]  = rb_passed[d];
          sum.members_failed[d]  = (rb_last_failed[d] || rb_late[d]) && !rb_passed[d];
        end
        rb_if.done_valid <= 1'b1;
        rb_if.done_job   <= JOB_ID_W'(inst_slot[rb_owner]);
        rb_if.done_ok    <= (rb_end == RB_END_REBUILT);
        rb_if.done_sum   <= sum;
      end
    end

    // The buffer comes back after the rebuilt codeword's check or output
    if (rb_if.free_valid) begin
      if (rb_state != 2 || rb_owner < 0 || int'(rb_if.free_job) != inst_slot[rb_owner]) begin
        harness.fail($sformatf(
                     "free of the rebuild buffer by slot %0d that does not hold it", rb_if.free_job
                     ));
      end else begin
        rb_state = 0;
        rb_owner = -1;
      end
    end
  endtask

  // Count back-to-back events of one job that took the forwarded word
  always @(posedge clk) begin
    if (rst_n && dut.u_table.p3_valid_q) begin
      bit hit;
      hit = dut.u_table.p4_valid && (dut.u_table.p4_job == dut.u_table.p3_event_q.job);
      for (int h = 0; h < 3; h++) begin
        if (dut.u_table.hist_valid[h] && (dut.u_table.hist_job[h] == dut.u_table.p3_event_q.job))
          hit = 1'b1;
      end
      if (hit) forward_hits++;
    end
  end

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  task automatic wait_all_done(int limit);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit busy;
      busy = (submit_queue.size() > 0);
      for (int i = 0; i < num_inst; i++) begin
        if (inst_end[i] == END_NONE && !inst_dead[i] && !inst_is_member[i]) busy = 1'b1;
      end
      if (!busy) break;
      @(negedge clk);
      waited++;
    end
    repeat (50) @(negedge clk);
  endtask

  // Wait until the channel has sent and the table has judged every item
  task automatic drain_channel();
    int waited;
    waited = 0;
    while ((planes.size() > 0 || rsps.size() > 0 || rsps_taken.size() > 0) && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    repeat (30) @(negedge clk);
  endtask

  // Counter events of the sequencer against the table model
  task automatic check_round_counts();
    drain_channel();
    $display("tb_seq: %0d stale responses (%0d judged stale), %0d time-outs (%0d), %0d NAND errors (%0d)",
             stale_seen, stale_expected, timeouts_seen, timeouts_expected, nand_seen, nand_expected);
    if (stale_seen != stale_expected) harness.fail("stale response count");
    if (timeouts_seen != timeouts_expected) harness.fail("time-out count");
    if (nand_seen != nand_expected) harness.fail("NAND error count");
    compare_event_cycles("stale response", stale_rsp_at, seen_stale_rsp_at);
    compare_event_cycles("time-out", timeout_at, seen_timeout_at);
    compare_event_cycles("NAND error", nand_at, seen_nand_at);
  endtask

  // Compare the cycles of one counter's events, where the counts agree
  function automatic void compare_event_cycles(string what, longint want[$], longint got[$]);
    int shown;
    shown = 0;
    if (want.size() != got.size()) return;
    foreach (want[n]) begin
      if (want[n] != got[n] && shown < 3) begin
        harness.fail($sformatf("%s event %0d in cycle %0d, expected %0d", what, n, got[n], want[n]));
        shown++;
      end
    end
  endfunction

  // Compare every job's end with the reference
  task automatic check_ends(int first);
    if (rb_state != 0 || rb_wait.size() != 0) harness.fail("rebuild buffer still held at the end");
    if (rb_pending_rel != 0)
      harness.fail($sformatf("%0d banks handed back by the engine never released", rb_pending_rel));
    for (int i = first; i < num_inst; i++) begin
      if (inst_dead[i] || inst_is_member[i]) continue;
      if (inst_desc_err[i]) begin
        if (inst_end[i] != END_ESCALATE)
          harness.fail($sformatf("job %0d with a bad descriptor ended %0d", i, inst_end[i]));
        continue;
      end
      if (inst_end[i] != exp_end[i])
        harness.fail($sformatf("job %0d ended %0d, expected %0d", i, inst_end[i], exp_end[i]));
      if (inst_reqs[i] != exp_rounds[i])
        harness.fail($sformatf(
                     "job %0d sent %0d rounds, expected %0d", i, inst_reqs[i], exp_rounds[i]));
      if (inst_records[i] != exp_rounds[i])
        harness.fail($sformatf(
                     "job %0d wrote %0d records, expected %0d", i, inst_records[i], exp_rounds[i]));
      if (inst_refits[i] != ((exp_soft[i] && !erased_neighbor(i) && inst_forced_sense[i] == 0) ?
          1 : 0))
        harness.fail($sformatf("job %0d refitted %0d times", i, inst_refits[i]));
    end
  endtask

  task automatic report_summary();
    int ends [4];
    int jobs;
    jobs = 0;
    for (int e = 0; e < 4; e++) ends[e] = 0;
    for (int i = 0; i < num_inst; i++) begin
      if (!inst_is_member[i]) begin
        ends[inst_end[i]]++;
        jobs++;
      end
    end
    $display("tb_seq: %0d jobs (%0d completed, %0d erased, %0d escalated), %0d reads, %0d cycles",
             jobs, ends[END_COMPLETE], ends[END_ERASED], ends[END_ESCALATE], issue_order.size(),
             cycle);
    $display("tb_seq: %0d refits (%0d applied, %0d skipped, %0d data-path errors)", refits_done,
             refit_status_seen[REFIT_APPLIED], refit_status_seen[REFIT_SKIPPED],
             refit_status_seen[REFIT_DP_ERROR]);
    $display("tb_seq: %0d rebuilds ended, %0d member reads (%0d second reads), %0d results",
             rb_dones, rb_mrd_count, rb_retries_seen, rb_mres_count);
    $display(
        "tb_seq: %0d results out of issue order, %0d after an early end, longest member read %0d cycles",
        rb_out_of_order, rb_late_results, rb_max_member_wait);
    $display("tb_seq: %0d four-level rounds, member reads by sense count %0d/%0d/%0d/%0d",
             soft4_rounds_sent, member_reads_by_sense[1], member_reads_by_sense[2],
             member_reads_by_sense[3], member_reads_by_sense[4]);
    $display("tb_seq: %0d cycles with both depths in flight, %0d with a four-plane request waiting",
             both_depths_cycles, four_plane_waits);
    $display("tb_seq: %0d member reads checked against entry 0, %0d entry 0 writes during the run",
             member_offsets_checked, first_writes);
    $display("tb_seq: QLC reads by page type %0d/%0d/%0d/%0d, %0d QLC member reads, %0d QLC refits",
             qlc_reads_by_page[0], qlc_reads_by_page[1], qlc_reads_by_page[2],
             qlc_reads_by_page[3], qlc_member_reads, qlc_refits);
    $display("tb_seq: %0d reason 6 escalations, %0d cell type writes at acceptance",
             page_type_escalations, cell_writes_at_accept);
    $display("tb_seq: %0d neighbor rounds, %0d neighbor mapping passes, %0d neighbor refits, %0d cycles with a neighbor request waiting",
             nbr_rounds_sent, nbr_maps, nbr_refits, six_plane_waits);
  endtask

  // Jobs of both depths in flight, and a four-plane request that holds back a younger one
  always @(posedge clk) begin
    if (rst_n) begin
      bit shallow;
      bit deep;
      shallow = 1'b0;
      deep = 1'b0;
      for (int i = 0; i < num_inst; i++) begin
        if (inst_accepted[i] && inst_end[i] == END_NONE && !inst_dead[i] && !inst_is_member[i]) begin
          if (inst_soft4[i]) deep = 1'b1;
          else shallow = 1'b1;
        end
      end
      if (shallow && deep) both_depths_cycles++;
      if (!dut.u_grant.fifo_empty && dut.u_grant.head_sense == SENSE_SOFT4 && !dut.u_grant.enough
          && dut.u_grant.u_queue.count > 1)
        four_plane_waits++;
      if (!dut.u_grant.fifo_empty && dut.u_grant.head_nbr && !dut.u_grant.enough
          && dut.u_grant.u_queue.count > 1)
        six_plane_waits++;
    end
  end

  `include "tb_seq_tests.svh"

endmodule
