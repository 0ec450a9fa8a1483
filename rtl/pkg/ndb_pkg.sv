// Nouadhibou-LDPC shared definitions
package ndb_pkg;

  // Build limits, large build
  localparam int unsigned MAX_CORES = 2;
  localparam int unsigned MAX_JOBS = 64;
  localparam int unsigned MAX_DIES = 16;
  localparam int unsigned MAX_READ_CTX = 16;
  localparam int unsigned MAX_PLANE_BUFS = 16;
  localparam int unsigned MAX_ESC_ENTRIES = 16;
  localparam int unsigned BANKS_PER_CORE = 2;

  // Identifier widths, sized for the large build
  localparam int unsigned CORE_ID_W = 1;
  localparam int unsigned BANK_ID_W = 1;
  localparam int unsigned JOB_ID_W = 6;
  localparam int unsigned DIE_W = 4;
  localparam int unsigned CTX_ID_W = 4;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned TAG_W = GEN_W + CTX_ID_W;
  localparam int unsigned PBUF_ID_W = 4;
  localparam int unsigned ESC_ID_W = 4;

  // Code geometry
  localparam int unsigned LANES = 256;
  localparam int unsigned CW_COLUMNS = 145;
  localparam int unsigned INFO_COLUMNS = 132;
  localparam int unsigned CW_BITS = CW_COLUMNS * LANES;
  localparam int unsigned INFO_BITS = INFO_COLUMNS * LANES;
  localparam int unsigned COL_W = 8;

  // Payload layout in bytes
  localparam int unsigned PAYLOAD_BYTES = INFO_BITS / 8;
  localparam int unsigned USER_BYTES = 4096;
  localparam int unsigned PI_BYTES = 8;
  localparam int unsigned META_BYTES = 116;
  localparam int unsigned PI_OFFSET = USER_BYTES;
  localparam int unsigned META_OFFSET = PI_OFFSET + PI_BYTES;
  localparam int unsigned CRC_OFFSET = META_OFFSET + META_BYTES;
  localparam int unsigned HOST_META_BYTES = PI_BYTES + META_BYTES;

  // Quantization
  localparam int unsigned LLR_W = 5;
  localparam int unsigned MSG_W = 5;
  localparam int unsigned POST_W = 8;
  localparam int unsigned V2C_W = 7;
  localparam int unsigned BIN_W = 4;
  localparam int unsigned LLR_MAX = 15;
  localparam int unsigned MSG_MAX = 15;
  localparam int unsigned POST_MAX = 127;
  localparam int unsigned BETA_W = 4;
  localparam int unsigned MAX_LEVELS = 4;

  // Planes of a round: levels 0 to 3, then the neighbor read's two
  localparam int unsigned MAX_PLANES = 6;
  localparam int unsigned PLANE_NEIGHBOR = 4;
  localparam int unsigned PLANE_PARITY = 5;

  // LLR tables: 8 entries for sense counts 1 to 3, 16 for sense count 4
  localparam int unsigned SHORT_TABLE_SENSES = 3;
  localparam int unsigned SHORT_TABLE_ENTRIES = 8;
  localparam int unsigned LLR_TABLE_ENTRIES = 16;

  // Neighbor tables: 16 entries for sense count 3, 32 for sense count 4,
  // indexed by class XOR parity above the bin
  localparam int unsigned NBR_SHORT_ENTRIES = 16;
  localparam int unsigned NBR_TABLE_ENTRIES = 32;
  localparam int unsigned NBR_MIN_CELLS = 64;

  // Stored word formats, each word followed by its CRC-32C
  localparam int unsigned CRC_W = 32;
  localparam int unsigned PLANE_WORD_W = LANES;
  localparam int unsigned LLR_WORD_W = LANES * LLR_W;
  localparam int unsigned HD_WORD_W = LANES;
  localparam int unsigned PLANE_WORDS = CW_COLUMNS;
  localparam int unsigned LLR_WORDS = CW_COLUMNS;
  localparam int unsigned HD_WORDS = INFO_COLUMNS;
  localparam int unsigned WORD_ADDR_W = 8;

  // Memory read latencies, request to data, in cycles
  localparam int unsigned PBUF_RD_LATENCY = 2;
  localparam int unsigned LLR_RD_LATENCY = 2;
  localparam int unsigned HD_RD_LATENCY = 2;
  localparam int unsigned HIST_RD_LATENCY = 2;

  // Sense stream
  localparam int unsigned AXIS_DATA_W = 128;
  localparam int unsigned AXIS_USER_W = 3;
  localparam int unsigned XFER_DATA_BEATS = CW_BITS / AXIS_DATA_W;
  localparam int unsigned XFER_BEATS = XFER_DATA_BEATS + 1;
  localparam int unsigned XFER_BYTES = CW_BITS / 8;

  // Host bus and register bus
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_MAX_BURST = 16;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // Job descriptor field widths
  localparam int unsigned HOST_TAG_W = 16;
  localparam int unsigned ROW_W = 24;
  localparam int unsigned CW_INDEX_W = 2;
  localparam int unsigned PAGE_TYPE_W = 2;
  localparam int unsigned PAGE_TYPES = 3;
  localparam int unsigned QLC_PAGE_TYPES = 4;
  localparam int unsigned LBA_W = 64;
  localparam int unsigned REF_TAG_W = 32;
  localparam int unsigned APP_TAG_W = 16;
  localparam int unsigned HOST_ADDR_W = 64;
  localparam int unsigned STRIPE_W = MAX_DIES;

  // Read round fields
  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned SENSE_W = 3;
  localparam int unsigned LEVEL_W = 3;
  localparam int unsigned MAX_ROUNDS = 12;

  // Escalation report pairs: header and summary, a record per round, then
  // the offset and the neighbor words of each two rounds
  localparam int unsigned ESC_HEADER_PAIRS = 6;
  localparam int unsigned ESC_PAIRS = ESC_HEADER_PAIRS + 2 * MAX_ROUNDS;
  localparam int unsigned ROUND_W = 4;
  localparam int unsigned RETRY_ENTRIES = 16;
  localparam int unsigned RETRY_INDEX_W = 4;
  localparam int unsigned THRESHOLDS = 4;
  localparam int unsigned OFFSETS_W = THRESHOLDS * OFFSET_W;
  localparam int unsigned KEY_W = 10;
  localparam int unsigned PAGE_KINDS = PAGE_TYPES + QLC_PAGE_TYPES;
  localparam int unsigned KIND_W = 3;
  localparam int unsigned MAX_HARD_RETRIES = MAX_ROUNDS - 3;
  localparam int unsigned ONES_W = 16;
  localparam int unsigned CREDIT_W = 6;
  localparam int unsigned TIMEOUT_W = 32;

  // Block size as a power of two of rows
  localparam int unsigned BLOCK_LOG2_W = 5;
  localparam int unsigned BLOCK_LOG2_MAX = 24;
  localparam int unsigned BLOCK_LOG2_RESET = 8;

  // Decode result fields
  localparam int unsigned MAX_ITER = 32;
  localparam int unsigned ITER_W = 6;
  localparam int unsigned SYND_W = 12;
  localparam int unsigned CYCLE_W = 12;

  // Refit arithmetic
  localparam int unsigned REFIT_MIN_COUNT = 1024;
  localparam int unsigned LOG2_FRAC_W = 8;
  localparam int unsigned LOG2_TABLE_BITS = 6;
  localparam int unsigned REFIT_K = 284;
  localparam int unsigned REFIT_K_FRAC_W = 8;

  // Completion ring
  localparam int unsigned RING_INDEX_W = 16;

  // Data-path error sources counted by the registers
  localparam int unsigned DP_SRC_SEQUENCER = 0;
  localparam int unsigned DP_SRC_MAPPER = 1;
  localparam int unsigned DP_SRC_CORE0 = 2;
  localparam int unsigned DP_SRC_CORE1 = 3;
  localparam int unsigned DP_SRC_CHECKER = 4;
  localparam int unsigned DP_SRC_WRITER = 5;
  localparam int unsigned DP_SRC_REBUILD = 6;
  localparam int unsigned DP_SRC_TABLES = 7;
  localparam int unsigned DP_SRC_HISTORY = 8;
  localparam int unsigned DP_SRC_ESTIMATOR = 9;
  localparam int unsigned DP_SRCS = 10;

  typedef logic [JOB_ID_W-1:0] job_id_t;
  typedef logic [CTX_ID_W-1:0] ctx_id_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [PBUF_ID_W-1:0] pbuf_id_t;
  typedef logic [CORE_ID_W-1:0] core_id_t;
  typedef logic [BANK_ID_W-1:0] bank_id_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [CRC_W-1:0] crc_t;
  typedef logic signed [OFFSET_W-1:0] read_offset_t;
  typedef read_offset_t [THRESHOLDS-1:0] read_offsets_t;
  typedef logic signed [KEY_W-1:0] retry_key_t;
  typedef logic [KIND_W-1:0] page_kind_t;
  typedef logic [THRESHOLDS-1:0] threshold_mask_t;
  typedef logic [MAX_PLANES-1:0] plane_mask_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [ROUND_W-1:0] round_t;

  // Read tag on the request, response and TID
  typedef struct packed {
    gen_t    gen;
    ctx_id_t ctx;
  } read_tag_t;

  typedef enum logic [PAGE_TYPE_W-1:0] {
    PAGE_LOWER  = 2'd0,
    PAGE_MIDDLE = 2'd1,
    PAGE_UPPER  = 2'd2,
    PAGE_TOP    = 2'd3
  } page_type_e;

  // Cell type of a die, sampled by a job at acceptance
  typedef enum logic {
    CELL_TLC = 1'b0,
    CELL_QLC = 1'b1
  } cell_type_e;

  typedef enum logic [SENSE_W-1:0] {
    SENSE_NONE  = 3'd0,
    SENSE_HARD  = 3'd1,
    SENSE_SOFT2 = 3'd2,
    SENSE_SOFT3 = 3'd3,
    SENSE_SOFT4 = 3'd4
  } sense_count_e;

  typedef enum logic [1:0] {
    RSP_OK       = 2'd0,
    RSP_NAND_ERR = 2'd1,
    RSP_ABORTED  = 2'd2,
    RSP_RESERVED = 2'd3
  } rsp_status_e;

  // Outcome of a read round's transfer
  typedef enum logic [3:0] {
    XFER_NONE      = 4'd0,
    XFER_OK        = 4'd1,
    XFER_CRC_ERR   = 4'd2,
    XFER_FRAME_ERR = 4'd3,
    XFER_LEVEL_ERR = 4'd4,
    XFER_DUP_PLANE = 4'd5,
    XFER_NAND_ERR  = 4'd6,
    XFER_TIMEOUT   = 4'd7,
    XFER_DP_ERR    = 4'd8,
    XFER_ERASED    = 4'd9
  } xfer_status_e;

  // Checker verdict, in priority order when several fail
  typedef enum logic [2:0] {
    CHK_NONE          = 3'd0,
    CHK_PASS          = 3'd1,
    CHK_DP_ERR        = 3'd2,
    CHK_CRC_FAIL      = 3'd3,
    CHK_GUARD_FAIL    = 3'd4,
    CHK_REF_TAG_FAIL  = 3'd5,
    CHK_APP_TAG_FAIL  = 3'd6,
    CHK_SYNDROME_FAIL = 3'd7
  } check_result_e;

  typedef enum logic [1:0] {
    CHECK_FULL   = 2'd0,
    CHECK_DATA   = 2'd1,
    CHECK_PARITY = 2'd2
  } check_kind_e;

  typedef enum logic [1:0] {
    SRC_HD_BANK = 2'd0,
    SRC_REBUILD = 2'd1
  } data_source_e;

  typedef enum logic [1:0] {
    OUT_OK      = 2'd0,
    OUT_BUS_ERR = 2'd1,
    OUT_DP_ERR  = 2'd2
  } out_status_e;

  typedef enum logic [7:0] {
    CPL_OK     = 8'd0,
    CPL_ERASED = 8'd1
  } cpl_status_e;

  typedef enum logic [3:0] {
    ESC_LADDER_DONE    = 4'd1,
    ESC_HOST_WRITE_ERR = 4'd2,
    ESC_OUT_DP_ERR     = 4'd3,
    ESC_REBUILD_FAILED = 4'd4,
    ESC_DESC_ERR       = 4'd5,
    ESC_PAGE_TYPE      = 4'd6
  } esc_reason_e;

  typedef enum logic {
    CN_OFFSET_MIN_SUM = 1'b0,
    CN_CORRECTED      = 1'b1
  } cn_mode_e;

  // Job descriptor as accepted on the job port
  typedef struct packed {
    logic [HOST_TAG_W-1:0]  host_tag;
    logic [DIE_W-1:0]       die;
    logic [ROW_W-1:0]       row;
    logic [CW_INDEX_W-1:0]  cw_index;
    page_type_e             page_type;
    logic [LBA_W-1:0]       lba;
    logic [APP_TAG_W-1:0]   app_tag;
    logic [APP_TAG_W-1:0]   app_mask;
    logic [HOST_ADDR_W-1:0] data_addr;
    logic [HOST_ADDR_W-1:0] meta_addr;
    logic [STRIPE_W-1:0]    stripe_mask;
    logic [DIE_W-1:0]       parity_die;
    logic                   rebuild_en;
  } job_desc_t;

  // Decoder settings sampled when a decode starts
  typedef struct packed {
    logic [ITER_W-1:0] iter_cap;
    cn_mode_e          cn_mode;
    logic [BETA_W-1:0] beta;
    logic [BETA_W-1:0] beta_c;
  } dec_cfg_t;

  typedef struct packed {
    logic               converged;
    logic               dp_error;
    logic [ITER_W-1:0]  iterations;
    logic [SYND_W-1:0]  synd_weight;
    logic [CYCLE_W-1:0] max_iter_cycles;
  } dec_result_t;

  // One history record a read round: the neighbor word in bits 113:96, the
  // offsets that the round sent in bits 95:64, the report's 64-bit round
  // record below them. The pad keeps the record whole bytes for its CRC.
  typedef struct packed {
    logic [5:0]               nbr_pad;
    logic                     nbr_erased;
    logic                     nbr_round;
    logic [ONES_W-1:0]        nbr_zeros;
    read_offsets_t            offsets;
    logic [8:0]               reserved;
    logic                     valid;
    logic                     erased;
    check_result_e            check;
    logic                     converged;
    logic [SYND_W-1:0]        synd_weight;
    logic [ITER_W-1:0]        iterations;
    logic [ONES_W-1:0]        ones;
    xfer_status_e             xfer;
    sense_count_e             sense;
    logic [3:0]               entry_pad;
    logic [RETRY_INDEX_W-1:0] entry;
  } round_rec_t;

  localparam int unsigned ROUND_REC_W = $bits(round_rec_t);

  // How a stripe rebuild ended
  typedef enum logic [2:0] {
    RB_END_NONE          = 3'd0,
    RB_END_REBUILT       = 3'd1,
    RB_END_MEMBER_FAILED = 3'd2,
    RB_END_BUFFER_ERROR  = 3'd3,
    RB_END_CHECK_FAILED  = 3'd4,
    RB_END_NO_MEMBERS    = 3'd5
  } rebuild_end_e;

  // Rebuild account kept beside the round records
  typedef struct packed {
    rebuild_end_e        end_reason;
    logic [STRIPE_W-1:0] members_retried;
    logic [STRIPE_W-1:0] members_passed;
    logic [STRIPE_W-1:0] members_failed;
  } rebuild_sum_t;

  // Stripe member that a read, decode or check belongs to
  typedef struct packed {
    logic             valid;
    logic [DIE_W-1:0] die;
  } member_t;

  // Statistics that the sequencer reports to the estimator
  typedef enum logic [1:0] {
    EST_UPD_START = 2'd0,
    EST_UPD_ONES  = 2'd1,
    EST_UPD_SYND  = 2'd2,
    EST_UPD_TRIED = 2'd3
  } est_upd_e;

  // Outcome of a refit
  typedef enum logic [1:0] {
    REFIT_APPLIED  = 2'd0,
    REFIT_SKIPPED  = 2'd1,
    REFIT_DP_ERROR = 2'd2
  } refit_status_e;

  // Register fields that the units use
  typedef struct packed {
    dec_cfg_t                 dec;
    logic                     soft_en;
    logic                     soft4_en;
    logic                     rebuild_en;
    logic                     nbr_en;
    logic [BLOCK_LOG2_W-1:0]  block_log2;
    logic [MAX_DIES-1:0]      cell_type;
    logic [ONES_W-1:0]        erased_threshold;
    logic [TIMEOUT_W-1:0]     round_timeout;
    logic [RETRY_INDEX_W-1:0] retry_count;
    logic [ONES_W-1:0]        ones_margin;
    logic [HOST_ADDR_W-1:0]   cpl_base;
    logic [RING_INDEX_W-1:0]  cpl_size;
    logic [RING_INDEX_W-1:0]  cpl_head;
    logic [ESC_ID_W:0]        esc_head;
  } cfg_t;

  // Page kind of a job: TLC lower, middle, upper 0 to 2, QLC lower to top 3 to 6
  function automatic page_kind_t page_kind(input cell_type_e cell_type, input page_type_e page_type);
    return (cell_type == CELL_QLC) ? page_kind_t'(PAGE_TYPES) + page_kind_t'(page_type) :
        page_kind_t'(page_type);
  endfunction

  // Page type 3 exists on QLC dies only
  function automatic logic page_legal(input cell_type_e cell_type, input page_type_e page_type);
    return (cell_type == CELL_QLC) || (page_type != PAGE_TOP);
  endfunction

  // Read thresholds that a page kind has
  function automatic threshold_mask_t threshold_mask(input page_kind_t kind);
    case (kind)
      3'd0:    return 4'b0001;
      3'd1:    return 4'b0011;
      3'd6:    return 4'b0111;
      default: return 4'b1111;
    endcase
  endfunction

  // State boundary of read threshold k of a QLC page kind
  function automatic int unsigned qlc_boundary(input page_kind_t kind, input int unsigned k);
    case (kind)
      3'd3:    return (k == 0) ? 1 : (k == 1) ? 4 : (k == 2) ? 6 : 11;
      3'd4:    return (k == 0) ? 3 : (k == 1) ? 7 : (k == 2) ? 9 : 13;
      3'd5:    return (k == 0) ? 5 : (k == 1) ? 10 : (k == 2) ? 12 : 15;
      3'd6:    return (k == 0) ? 2 : (k == 1) ? 8 : (k == 2) ? 14 : 0;
      default: return 0;
    endcase
  endfunction

  // Planes of a round: its sense levels, and the neighbor and parity planes
  // of a neighbor round
  function automatic plane_mask_t round_planes(input sense_count_e sense, input logic nbr);
    plane_mask_t planes;
    planes = '0;
    for (int l = 0; l < MAX_LEVELS; l++) planes[l] = SENSE_W'(l) < sense;
    planes[PLANE_NEIGHBOR] = nbr;
    planes[PLANE_PARITY]   = nbr;
    return planes;
  endfunction

  // Last row of a block, whose neighbor lies in the next block
  function automatic logic last_block_row(input logic [ROW_W-1:0] row,
                                          input logic [BLOCK_LOG2_W-1:0] block_log2);
    logic [ROW_W-1:0] mask;
    mask = ~({ROW_W{1'b1}} << block_log2);
    return (row & mask) == mask;
  endfunction

  // Key of a retry entry: thresholds 0 and 2 added, 1 and 3 subtracted
  function automatic retry_key_t retry_key(input read_offsets_t offsets);
    return retry_key_t'(offsets[0]) - retry_key_t'(offsets[1]) + retry_key_t'(offsets[2]) -
        retry_key_t'(offsets[3]);
  endfunction

  // Reset value of a retry entry. Entry e has r = 0, -4, 4, -8, 8 and so on.
  // A TLC entry holds r on every threshold of its page, a QLC entry holds
  // 2 r b / 15 rounded to nearest on the threshold at state boundary b.
  function automatic read_offsets_t retry_reset(input page_kind_t kind, input int unsigned entry);
    read_offsets_t   offsets;
    threshold_mask_t mask;
    int              r;
    int              mag;
    mask = threshold_mask(kind);
    r    = 4 * int'((entry + 1) / 2);
    for (int k = 0; k < THRESHOLDS; k++) begin
      mag = (int'(kind) < PAGE_TYPES) ? r : (4 * r * int'(qlc_boundary(kind, k)) + 15) / 30;
      if (entry % 2 == 1) mag = -mag;
      offsets[k] = mask[k] ? read_offset_t'(mag) : '0;
    end
    return offsets;
  endfunction

  // Counter and interrupt events. Every field has exactly one source unit,
  // so the top merges the units' event words with a plain OR.
  typedef struct packed {
    logic                             job_accepted;
    logic                             job_completed;
    logic                             job_escalated;
    logic                             miscorrection;
    logic                             xfer_error;
    logic                             nand_error;
    logic                             stale_beat;
    logic                             stale_response;
    logic                             timeout;
    logic                             erased_page;
    logic                             round_issued;
    logic [DP_SRCS-1:0]               dp_error;
    logic [MAX_CORES-1:0]             decode_done;
    logic [MAX_CORES-1:0][ITER_W-1:0] decode_iterations;
    logic                             rebuild_done;
    logic                             rebuild_failed;
    logic                             refit_applied;
    logic                             refit_skipped;
  } events_t;

endpackage
