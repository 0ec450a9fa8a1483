// Output writer internal types
package ndb_out_pkg;
  import ndb_pkg::*;

  // Jobs between acceptance and done
  localparam int unsigned OUT_JOBS = 4;
  localparam int unsigned OUT_SEQ_W = 2;

  // Payload beats on the host bus
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEATS_PER_WORD = HD_WORD_W / AXI_DATA_W;
  localparam int unsigned DATA_BEATS = USER_BYTES / BEAT_BYTES;
  localparam int unsigned META_BEATS = (HOST_META_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int unsigned JOB_BEATS = DATA_BEATS + META_BEATS;
  localparam int unsigned JOB_WORDS = JOB_BEATS / BEATS_PER_WORD;
  localparam int unsigned META_LAST_BYTES = HOST_META_BYTES - (META_BEATS - 1) * BEAT_BYTES;
  localparam logic [AXI_STRB_W-1:0] META_LAST_STRB = AXI_STRB_W'((1 << META_LAST_BYTES) - 1);

  // Counter widths
  localparam int unsigned BEAT_COUNT_W = 9;
  localparam int unsigned WORD_COUNT_W = 8;
  localparam int unsigned BURST_LEN_W = 5;
  localparam int unsigned AW_COUNT_W = 5;

  // Bytes of the completion record
  localparam int unsigned CPL_BYTES = 16;

  typedef logic [OUT_SEQ_W-1:0] out_seq_t;

  // Add one through a log-depth carry tree. Synthesis left a plain increment
  // of the burst address as a ripple chain that used the whole clock period.
  function automatic logic [AXI_ADDR_W-1:0] add_one(input logic [AXI_ADDR_W-1:0] value);
    logic [AXI_ADDR_W-1:0] ones_below;
    ones_below = value;
    for (int span = 1; span < AXI_ADDR_W; span = span * 2) begin
      for (int i = AXI_ADDR_W - 1; i >= span; i--) begin
        ones_below[i] = ones_below[i] & ones_below[i-span];
      end
    end
    return value ^ {ones_below[AXI_ADDR_W-2:0], 1'b1};
  endfunction

  // Job as it travels from acceptance to its completion record
  typedef struct packed {
    job_id_t                job;
    logic [HOST_TAG_W-1:0]  host_tag;
    logic [HOST_ADDR_W-1:0] data_addr;
    logic [HOST_ADDR_W-1:0] meta_addr;
    logic [LBA_W-1:0]       lba;
    logic                   erased;
    logic                   soft_read;
    sense_count_e           sense;
    logic                   rebuilt;
    round_t                 rounds;
    logic [ITER_W-1:0]      iterations;
    out_seq_t               seq;
  } out_job_t;

  // Outcome of the word check of one job
  typedef struct packed {
    logic                    dp_error;
    logic [WORD_COUNT_W-1:0] good_words;
  } out_verify_t;

  // Job whose bursts are all issued, waiting for its responses
  typedef struct packed {
    out_job_t              info;
    logic                  dp_error;
    logic [AW_COUNT_W-1:0] bursts;
  } out_end_t;

  typedef enum logic [1:0] {
    WCMD_BURST   = 2'd0,
    WCMD_RECORD  = 2'd1,
    WCMD_DISCARD = 2'd2
  } out_wcmd_kind_e;

  // W channel work in address order. A discard drops checked beats that
  // never got an address, after a word of the job failed its CRC.
  typedef struct packed {
    out_wcmd_kind_e          kind;
    logic [BEAT_COUNT_W-1:0] beats;
    logic                    short_last;
  } out_wcmd_t;

  // Write response owner
  typedef struct packed {
    logic     record;
    out_seq_t seq;
  } out_btag_t;

endpackage
