// Recovery sequencer definitions
package ndb_seq_pkg;
  import ndb_pkg::*;

  // Job phase, one activity in flight at a time
  typedef enum logic [3:0] {
    PH_NONE       = 4'd0,
    PH_REQ_WAIT   = 4'd1,
    PH_READ       = 4'd2,
    PH_MAP        = 4'd3,
    PH_DEC        = 4'd4,
    PH_CHK_WAIT   = 4'd5,
    PH_CHK        = 4'd6,
    PH_OUT_WAIT   = 4'd7,
    PH_OUT        = 4'd8,
    PH_ESC_WAIT   = 4'd9,
    PH_ESC        = 4'd10,
    PH_REFIT_WAIT = 4'd11,
    PH_REFIT      = 4'd12,
    PH_REBUILD    = 4'd13
  } phase_e;

  // Ladder step of the job
  typedef enum logic [2:0] {
    STEP_HARD    = 3'd0,
    STEP_SOFT2   = 3'd1,
    STEP_SOFT3   = 3'd2,
    STEP_REBUILD = 3'd3,
    STEP_SOFT4   = 3'd4,
    STEP_NBR     = 3'd5
  } step_e;

  // Descriptor as stored, with the deepest soft read, the neighbor read and the die's cell type
  // sampled at acceptance
  typedef struct packed {
    logic       nbr;
    cell_type_e cell_type;
    logic       soft4;
    job_desc_t  desc;
  } job_entry_t;

  // Control word kept per job slot in the job table
  typedef struct packed {
    phase_e                    phase;
    step_e                     step;
    logic                      table_err;
    logic                      erased;
    round_t                    rounds;
    logic [RETRY_INDEX_W-1:0]  retry;
    logic [RETRY_INDEX_W-1:0]  entry;
    logic                      tried_pending;
    logic                      pbuf_held;
    pbuf_id_t [MAX_PLANES-1:0] pbuf;
    read_offsets_t             offsets;
    sense_count_e              sense;
    logic                      nbr_erased;
    logic [ONES_W-1:0]         nbr_zeros;
    esc_reason_e               reason;
    xfer_status_e              xfer;
    logic [ONES_W-1:0]         ones;
    logic [ITER_W-1:0]         iterations;
    logic [SYND_W-1:0]         synd_weight;
    logic                      converged;
    check_result_e             check;
  } job_ctrl_t;

  localparam int unsigned CTRL_W = $bits(job_ctrl_t);

  localparam int unsigned DESC_W = $bits(job_entry_t);
  localparam int unsigned DESC_WORD_W = 64;
  localparam int unsigned DESC_WORDS = (DESC_W + DESC_WORD_W - 1) / DESC_WORD_W;
  localparam int unsigned DESC_PAD_W = DESC_WORDS * DESC_WORD_W;

  // Event kinds, in event source order
  typedef enum logic [3:0] {
    EV_ACCEPT     = 4'd0,
    EV_ROUND      = 4'd1,
    EV_MAP        = 4'd2,
    EV_DEC        = 4'd3,
    EV_CHECK      = 4'd4,
    EV_OUT        = 4'd5,
    EV_ESC_DONE   = 4'd6,
    EV_REQ_SEND   = 4'd7,
    EV_CHK_SEND   = 4'd8,
    EV_OUT_SEND   = 4'd9,
    EV_ESC_SEND   = 4'd10,
    EV_REFIT      = 4'd11,
    EV_REFIT_SEND = 4'd12,
    EV_MRD        = 4'd13,
    EV_RB_DONE    = 4'd14
  } event_kind_e;

  localparam int unsigned EVENT_SOURCES = 15;

  // Owner of plane buffers and banks: a job, or a stripe member on its die
  localparam int unsigned OWNER_W = 1 + JOB_ID_W;

  typedef logic [OWNER_W-1:0] owner_t;

  function automatic owner_t owner_of(job_id_t job, member_t member);
    return member.valid ? {1'b1, JOB_ID_W'(member.die)} : {1'b0, job};
  endfunction

  // One event with the fields that any kind carries
  typedef struct packed {
    event_kind_e               kind;
    job_id_t                   job;
    xfer_status_e              xfer;
    logic [ONES_W-1:0]         ones;
    logic                      hard_ok;
    logic                      erased;
    sense_count_e              sense;
    logic                      nbr;
    logic                      nbr_erased;
    logic [ONES_W-1:0]         nbr_zeros;
    pbuf_id_t [MAX_PLANES-1:0] pbuf;
    ctx_id_t                   ctx;
    gen_t                      gen;
    logic                      dp_error;
    core_id_t                  core;
    bank_id_t                  bank;
    dec_result_t               result;
    check_result_e             check;
    out_status_e               out_status;
    refit_status_e             refit_status;
    member_t                   member;
    logic                      rb_ok;
    rebuild_sum_t              rb_sum;
  } seq_event_t;

  // Effects of one event, registered at the end of the ladder stage
  typedef struct packed {
    logic                     ctrl_we;
    logic                     req_push;
    logic                     req_send;
    logic                     req_cancel;
    logic                     dec_push;
    logic                     chk_push;
    logic                     chk_load;
    logic                     chk_cancel;
    logic                     out_push;
    logic                     out_load;
    logic                     out_cancel;
    logic                     esc_push;
    logic                     esc_load;
    logic                     refit_push;
    logic                     refit_load;
    logic                     refit_cancel;
    logic                     est_upd;
    est_upd_e                 est_kind;
    logic [RETRY_INDEX_W-1:0] est_retry;
    read_offsets_t            est_offsets;
    logic [ONES_W-1:0]        est_ones;
    logic [SYND_W-1:0]        est_synd;
    logic                     next_used;
    logic                     hist_wr;
    round_t                   hist_round;
    round_rec_t               hist_rec;
    logic                     sum_wr;
    logic                     pbuf_release;
    logic                     bank_take;
    logic                     bank_release;
    logic                     slot_release;
    logic                     completed;
    logic                     miscorrection;
    read_offsets_t            req_offsets;
    rebuild_sum_t             sum_data;
    logic                     rb_push;
    logic                     rb_sum_load;
    logic                     rb_free;
    logic                     mres;
    logic                     mres_pass;
    logic                     bank_give;
    sense_count_e             req_sense;
    logic                     req_nbr;
  } seq_action_t;

  // Fields of a round record that the sequencer sets, apart from the entry and its offsets
  typedef struct packed {
    logic              valid;
    logic              erased;
    check_result_e     check;
    logic              converged;
    logic [SYND_W-1:0] synd_weight;
    logic [ITER_W-1:0] iterations;
    logic [ONES_W-1:0] ones;
    xfer_status_e      xfer;
    sense_count_e      sense;
  } round_body_t;

  // Estimator answers for the job in the ladder stage
  typedef struct packed {
    logic                     next_valid;
    logic [RETRY_INDEX_W-1:0] next_retry;
    read_offsets_t            next_offsets;
    logic                     best_valid;
    logic [RETRY_INDEX_W-1:0] best_entry;
    read_offsets_t            best_offsets;
    logic [SYND_W-1:0]        best_synd;
  } est_answer_t;

  // Commands held for the ports with ready
  typedef struct packed {
    job_id_t              job;
    check_kind_e          kind;
    data_source_e         source;
    core_id_t             core;
    bank_id_t             bank;
    logic [REF_TAG_W-1:0] ref_tag;
    logic [APP_TAG_W-1:0] app_tag;
    logic [APP_TAG_W-1:0] app_mask;
    member_t              member;
  } chk_cmd_t;

  typedef struct packed {
    job_id_t                job;
    logic [HOST_TAG_W-1:0]  host_tag;
    logic [HOST_ADDR_W-1:0] data_addr;
    logic [HOST_ADDR_W-1:0] meta_addr;
    logic [LBA_W-1:0]       lba;
    data_source_e           source;
    core_id_t               core;
    bank_id_t               bank;
    logic                   erased;
    logic                   soft_decode;
    sense_count_e           sense;
    logic                   rebuilt;
    round_t                 rounds;
    logic [ITER_W-1:0]      iterations;
  } out_cmd_t;

  typedef struct packed {
    job_id_t     job;
    esc_reason_e reason;
    round_t      rounds;
    cell_type_e  cell_type;
    job_desc_t   desc;
  } esc_cmd_t;

  typedef struct packed {
    job_id_t                   job;
    logic [DIE_W-1:0]          die;
    page_type_e                page_type;
    cell_type_e                cell_type;
    sense_count_e              sense;
    logic                      nbr;
    pbuf_id_t [MAX_PLANES-1:0] pbuf;
    core_id_t                  core;
    bank_id_t                  bank;
  } refit_cmd_t;

  // Decode request as queued for the scheduler
  typedef struct packed {
    job_id_t                   job;
    round_t                    round;
    sense_count_e              sense;
    logic                      nbr;
    pbuf_id_t [MAX_PLANES-1:0] pbuf;
    logic [DIE_W-1:0]          die;
    page_type_e                page_type;
    cell_type_e                cell_type;
    member_t                   member;
  } dec_cmd_t;

  // Rebuild wanted, queued in the order the jobs asked
  typedef struct packed {
    job_id_t             job;
    logic [DIE_W-1:0]    die;
    logic [STRIPE_W-1:0] stripe_mask;
    logic [DIE_W-1:0]    parity_die;
  } rb_start_t;

endpackage
