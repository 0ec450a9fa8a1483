// Ingress and soft-read assembler

module ndb_ingress
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_READ_CTX   = MAX_READ_CTX,
    parameter int unsigned NUM_PLANE_BUFS = MAX_PLANE_BUFS
) (
    input logic clk,
    input logic rst_n,

    // Sense data stream
    input  logic                   sense_tvalid,
    output logic                   sense_tready,
    input  logic [AXIS_DATA_W-1:0] sense_tdata,
    input  logic                   sense_tlast,
    input  logic [      TAG_W-1:0] sense_tid,
    input  logic [AXIS_USER_W-1:0] sense_tuser,

    ndb_rd_ctx_if.ingress ctx,
    ndb_pbuf_rd_if.store  map_rd,
    ndb_pbuf_rd_if.store  est_rd,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the erased threshold is used here
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output events_t events
);

  localparam int unsigned BeatW = $clog2(XFER_BEATS);
  localparam int unsigned CrcBeat = XFER_DATA_BEATS;
  localparam int unsigned ChunkW = 32;
  localparam int unsigned Chunks = AXIS_DATA_W / ChunkW;
  localparam int unsigned ChunkCountW = $clog2(ChunkW + 1);
  localparam int unsigned BeatCountW = $clog2(AXIS_DATA_W + 1);
  localparam logic [ONES_W-1:0] PlaneBits = ONES_W'(CW_BITS);
  localparam int unsigned BeatBytesW = $clog2(AXIS_DATA_W / 8 + 1);
  localparam logic [LEVEL_W-1:0] HardPlane = '0;
  localparam logic [LEVEL_W-1:0] NeighborPlane = LEVEL_W'(PLANE_NEIGHBOR);

  // Hold statuses in 3 bits, because the ingress raises none above
  // XFER_DUP_PLANE and a fourth bit would be a constant flop
  localparam int unsigned StatusW = 3;

  typedef logic [StatusW-1:0] status_code_t;

  typedef enum logic [1:0] {
    MODE_IDLE,
    MODE_ACCEPT,
    MODE_STALE,
    MODE_QUIET
  } mode_e;

  // One beat as it moves down the pipeline
  typedef struct packed {
    logic                   data;
    logic                   first;
    logic [BeatW-1:0]       beat;
    ctx_id_t                ctx;
    gen_t                   gen;
    logic [LEVEL_W-1:0]     level;
    pbuf_id_t               pbuf;
    logic                   event_valid;
    status_code_t           event_status;
    logic                   check_crc;
    logic                   last;
    logic                   stale;
    logic                   quiet;
    logic [AXIS_DATA_W-1:0] payload;
  } beat_rec_t;

  // Input register
  logic                            in_take;
  logic                            in_valid_q;
  logic         [ AXIS_DATA_W-1:0] in_data_q;
  logic                            in_last_q;
  read_tag_t                       in_tag_q;
  logic         [     LEVEL_W-1:0] in_level_q;

  // Planes of each round
  plane_mask_t                     ctx_planes_q   [NUM_READ_CTX];
  pbuf_id_t     [  MAX_PLANES-1:0] ctx_pbuf_q     [NUM_READ_CTX];
  plane_mask_t                     ctx_seen_q     [NUM_READ_CTX];
  plane_mask_t                     open_planes;

  // Transfer state
  mode_e                           mode_q;
  mode_e                           mode_next;
  logic         [       BeatW-1:0] beat_q;
  logic         [       BeatW-1:0] beat_next;
  ctx_id_t                         cur_ctx_q;
  gen_t                            cur_gen_q;
  logic         [     LEVEL_W-1:0] cur_level_q;
  pbuf_id_t                        cur_pbuf_q;

  // Classification results
  beat_rec_t                       rec1;
  logic                            accept_first;
  logic                            stale_beat;
  logic                            first_known;
  logic                            first_stale;
  logic                            level_bad;
  logic                            plane_dup;
  pbuf_id_t                        first_pbuf;
  logic                            cur_live;

  // Pipeline records
  beat_rec_t                       rec2_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The beat position is not needed past the assembly stage
  beat_rec_t                       rec3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            rec4_last_q;
  pbuf_id_t                        rec4_pbuf_q;
  logic                            rec2_valid_q;
  logic                            rec3_valid_q;
  logic                            rec4_valid_q;
  logic                            rec1_valid;
  logic                            beat2_valid_q;
  logic                            beat3_valid_q;

  // Ones count and transfer CRC
  logic         [ ChunkCountW-1:0] chunk_count_q  [      Chunks];
  logic         [  BeatCountW-1:0] beat_ones;
  logic         [      ONES_W-1:0] ones_acc_q;
  crc_t                            xfer_crc;
  /* verilator lint_off UNUSEDSIGNAL */
  // The event record marks the end of the data, so these flags are not needed
  logic                            xfer_crc_valid;
  logic                            xfer_crc_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // Word assembly
  logic         [ AXIS_DATA_W-1:0] low_half_q;
  logic                            word_valid;
  logic         [PLANE_WORD_W-1:0] word_data;
  logic         [PLANE_WORD_W-1:0] word_data_q    [           2];
  word_addr_t                      word_addr_q    [           2];
  pbuf_id_t                        word_pbuf_q    [           2];
  logic                            word_crc_valid;
  crc_t                            word_crc;
  logic                            wr_valid;

  // Event stage
  logic                            evt_is_error;
  logic                            evt_counted;
  logic                            evt_few_zeros;
  logic                            evt_report;
  xfer_status_e                    evt_status;
  logic         [      ONES_W-1:0] evt_zeros;
  logic                            evt_valid_q;
  status_code_t                    evt_status_q;

  // Commit stage
  logic                            commit_valid_q;
  logic                            commit_stale_q;
  logic                            commit_quiet_q;
  logic                            commit_live;
  logic                            commit_error;
  logic                            commit_stale;
  logic                            fail_live_q;
  logic                            stale_q;
  logic                            xfer_error_q;
  logic                            erased_q;

  // Look up a tag in the sequencer's live contexts
  function automatic logic tag_live(input ctx_id_t id, input gen_t gen);
    logic live;
    live = 1'b0;
    for (int c = 0; c < NUM_READ_CTX; c++) begin
      if (id == ctx_id_t'(c)) live = ctx.live[c] && (ctx.live_gen[c] == gen);
    end
    return live;
  endfunction

  // Keep the planes a round has as a mask, so the first beat needs no compare
  assign open_planes = round_planes(ctx.open_sense, ctx.open_nbr);

  // Register the stream inputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_take;
    end
  end

  assign in_take = sense_tvalid && sense_tready;

  always_ff @(posedge clk) begin
    if (in_take) begin
      in_data_q  <= sense_tdata;
      in_last_q  <= sense_tlast;
      in_tag_q   <= read_tag_t'(sense_tid);
      in_level_q <= sense_tuser;
    end
  end
  // Ready is the reset itself, so a beat in the first cycle after reset is taken
  assign sense_tready = rst_n;

  // Check the tag of a first beat
  always_comb begin
    first_known = 1'b0;
    first_stale = 1'b0;
    level_bad   = 1'b0;
    plane_dup   = 1'b0;
    first_pbuf  = '0;
    for (int c = 0; c < NUM_READ_CTX; c++) begin
      if (in_tag_q.ctx == ctx_id_t'(c)) begin
        first_known = ctx.live[c];
        first_stale = (ctx.live_gen[c] != in_tag_q.gen);
        // Planes 6 and 7 match no bit and stay level errors
        level_bad   = 1'b1;
        for (int l = 0; l < MAX_PLANES; l++) begin
          if (in_level_q == LEVEL_W'(l)) begin
            level_bad  = !ctx_planes_q[c][l];
            plane_dup  = ctx_seen_q[c][l];
            first_pbuf = ctx_pbuf_q[c][l];
          end
        end
      end
    end
  end

  always_comb cur_live = tag_live(cur_ctx_q, cur_gen_q);

  // Classify the beat
  always_comb begin
    mode_next    = mode_q;
    beat_next    = beat_q;
    accept_first = 1'b0;
    stale_beat   = 1'b0;
    rec1_valid   = 1'b0;
    rec1         = '0;
    rec1.ctx     = cur_ctx_q;
    rec1.gen     = cur_gen_q;
    rec1.level   = cur_level_q;
    rec1.pbuf    = (mode_q == MODE_IDLE) ? first_pbuf : cur_pbuf_q;
    rec1.beat    = beat_q;
    rec1.payload = in_data_q;

    if (in_valid_q) begin
      case (mode_q)
        MODE_IDLE: begin
          rec1.ctx   = in_tag_q.ctx;
          rec1.gen   = in_tag_q.gen;
          rec1.level = in_level_q;
          rec1.beat  = '0;
          // Count from every first beat, because only an accepted transfer reads the count and
          // the tag checks would otherwise sit in front of the counter
          beat_next  = BeatW'(1);
          if (!first_known || first_stale) begin
            stale_beat = 1'b1;
            mode_next  = in_last_q ? MODE_IDLE : MODE_STALE;
          end else if (level_bad || plane_dup) begin
            rec1_valid        = 1'b1;
            rec1.event_valid  = 1'b1;
            rec1.event_status = status_code_t'(level_bad ? XFER_LEVEL_ERR : XFER_DUP_PLANE);
            mode_next         = in_last_q ? MODE_IDLE : MODE_QUIET;
          end else begin
            accept_first = 1'b1;
            rec1_valid   = 1'b1;
            if (in_last_q) begin
              rec1.event_valid  = 1'b1;
              rec1.event_status = status_code_t'(XFER_FRAME_ERR);
              rec1.last         = 1'b1;
              mode_next         = MODE_IDLE;
            end else begin
              rec1.data  = 1'b1;
              rec1.first = 1'b1;
              mode_next  = MODE_ACCEPT;
            end
          end
        end
        MODE_ACCEPT: begin
          rec1_valid = 1'b1;
          if (!cur_live) begin
            // A round ended under a transfer makes its later beats stale
            stale_beat = 1'b1;
            rec1.last  = 1'b1;
            mode_next  = in_last_q ? MODE_IDLE : MODE_STALE;
          end else if (beat_q != BeatW'(CrcBeat)) begin
            if (in_last_q) begin
              rec1.event_valid  = 1'b1;
              rec1.event_status = status_code_t'(XFER_FRAME_ERR);
              rec1.last         = 1'b1;
              mode_next         = MODE_IDLE;
            end else begin
              rec1.data = 1'b1;
              beat_next = beat_q + 1'b1;
            end
          end else begin
            rec1.event_valid = 1'b1;
            rec1.last        = 1'b1;
            if (in_last_q) begin
              rec1.check_crc    = 1'b1;
              rec1.event_status = status_code_t'(XFER_OK);
              mode_next         = MODE_IDLE;
            end else begin
              rec1.event_status = status_code_t'(XFER_FRAME_ERR);
              mode_next         = MODE_QUIET;
            end
          end
        end
        MODE_STALE: begin
          stale_beat = 1'b1;
          if (in_last_q) mode_next = MODE_IDLE;
        end
        default: begin
          rec1.quiet = 1'b1;
          if (in_last_q) mode_next = MODE_IDLE;
        end
      endcase
      rec1.stale = stale_beat;
    end
  end

  // Hold the transfer state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q <= MODE_IDLE;
      beat_q <= '0;
    end else begin
      mode_q <= mode_next;
      beat_q <= beat_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_ctx_q   <= '0;
      cur_gen_q   <= '0;
      cur_level_q <= '0;
      cur_pbuf_q  <= '0;
    end else if (in_valid_q && (mode_q == MODE_IDLE)) begin
      cur_ctx_q   <= in_tag_q.ctx;
      cur_gen_q   <= in_tag_q.gen;
      cur_level_q <= in_level_q;
      cur_pbuf_q  <= first_pbuf;
    end
  end

  // Note the planes of each round and those it has seen
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_READ_CTX; c++) begin
        ctx_planes_q[c] <= '0;
        ctx_pbuf_q[c]   <= '0;
        ctx_seen_q[c]   <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_READ_CTX; c++) begin
        for (int l = 0; l < MAX_PLANES; l++) begin
          if (accept_first && (in_tag_q.ctx == ctx_id_t'(c)) && (in_level_q == LEVEL_W'(l))) begin
            ctx_seen_q[c][l] <= 1'b1;
          end
        end
        if (ctx.open_valid && (ctx.open_ctx == ctx_id_t'(c))) begin
          ctx_planes_q[c] <= open_planes;
          ctx_pbuf_q[c]   <= ctx.open_pbuf;
          ctx_seen_q[c]   <= '0;
        end
      end
    end
  end

  // Count ones in chunks
  always_ff @(posedge clk) begin
    for (int k = 0; k < Chunks; k++) begin
      chunk_count_q[k] <= ChunkCountW'($countones(in_data_q[k*ChunkW+:ChunkW]));
    end
  end

  // Run the transfer CRC over the data beats, every one of them whole
  ndb_crc32c_step #(
      .DATA_W(AXIS_DATA_W),
      .STAGES(1),
      .FULL  (1'b1)
  ) u_xfer_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec1_valid && rec1.data),
      .in_start (rec1_valid && rec1.first),
      .in_last  (1'b0),
      .in_data  (in_data_q),
      .in_bytes (BeatBytesW'(AXIS_DATA_W / 8)),
      .out_valid(xfer_crc_valid),
      .out_last (xfer_crc_last),
      .out_crc  (xfer_crc)
  );

  // Move the records down
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec2_valid_q  <= 1'b0;
      rec3_valid_q  <= 1'b0;
      rec4_valid_q  <= 1'b0;
      beat2_valid_q <= 1'b0;
      beat3_valid_q <= 1'b0;
    end else begin
      rec2_valid_q  <= rec1_valid;
      rec3_valid_q  <= rec2_valid_q;
      rec4_valid_q  <= rec3_valid_q;
      beat2_valid_q <= in_valid_q;
      beat3_valid_q <= beat2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    rec2_q <= rec1;
    rec3_q <= rec2_q;
    rec4_last_q <= rec3_q.last;
    rec4_pbuf_q <= rec3_q.pbuf;
  end

  // Accumulate ones and CRC over the data beats
  always_comb begin
    beat_ones = '0;
    for (int k = 0; k < Chunks; k++) beat_ones = beat_ones + BeatCountW'(chunk_count_q[k]);
  end

  always_ff @(posedge clk) begin
    if (rec2_valid_q && rec2_q.data) begin
      ones_acc_q <= (rec2_q.first ? '0 : ones_acc_q) + ONES_W'(beat_ones);
    end
  end

  // Pair beats into plane words
  always_ff @(posedge clk) begin
    if (rec2_valid_q && rec2_q.data && !rec2_q.beat[0]) low_half_q <= rec2_q.payload;
  end

  assign word_valid = rec2_valid_q && rec2_q.data && rec2_q.beat[0];
  assign word_data  = {rec2_q.payload, low_half_q};

  ndb_crc32c_word #(
      .DATA_W(PLANE_WORD_W),
      .STAGES(2)
  ) u_word_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_valid),
      .in_data  (word_data),
      .out_valid(word_crc_valid),
      .out_crc  (word_crc)
  );

  always_ff @(posedge clk) begin
    word_data_q[0] <= word_data;
    word_data_q[1] <= word_data_q[0];
    word_addr_q[0] <= word_addr_t'(rec2_q.beat[BeatW-1:1]);
    word_pbuf_q[0] <= rec2_q.pbuf;
    word_addr_q[1] <= word_addr_q[0];
    word_pbuf_q[1] <= word_pbuf_q[0];
  end

  // Write a word only when its last beat commits live
  assign wr_valid = word_crc_valid && commit_live;

  ndb_ingress_pbuf #(
      .NUM_PLANE_BUFS(NUM_PLANE_BUFS)
  ) u_pbuf (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_pbuf (word_pbuf_q[1]),
      .wr_addr (word_addr_q[1]),
      .wr_data (word_data_q[1]),
      .wr_crc  (word_crc),
      .map_rd  (map_rd),
      .est_rd  (est_rd)
  );

  // Settle the event of a transfer
  always_comb begin
    evt_status = xfer_status_e'(rec3_q.event_status);
    if (rec3_q.check_crc && (xfer_crc != rec3_q.payload[CRC_W-1:0])) evt_status = XFER_CRC_ERR;
  end

  assign evt_is_error = (evt_status != XFER_OK);
  assign evt_zeros = PlaneBits - ones_acc_q;

  // Count zeros of the hard and neighbor planes only
  assign evt_counted = (rec3_q.level == HardPlane) || (rec3_q.level == NeighborPlane);
  assign evt_few_zeros = !evt_is_error && (evt_zeros <= cfg.erased_threshold);

  assign evt_report = rec3_valid_q && rec3_q.event_valid;

  // Send the plane event after its last word is written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_q <= 1'b0;
    end else begin
      evt_valid_q <= evt_report;
    end
  end

  always_ff @(posedge clk) begin
    ctx.evt_ctx    <= rec3_q.ctx;
    ctx.evt_gen    <= rec3_q.gen;
    ctx.evt_level  <= rec3_q.level;
    evt_status_q   <= status_code_t'(evt_status);
    ctx.evt_ones   <= evt_is_error ? '0 : ones_acc_q;
    ctx.evt_zeros  <= (evt_is_error || !evt_counted) ? '0 : evt_zeros;
    ctx.evt_erased <= evt_few_zeros && evt_counted;
  end

  assign ctx.evt_valid  = evt_valid_q && rst_n;
  assign ctx.evt_status = xfer_status_e'(evt_status_q);

  // Commit each beat by its tag four cycles after the port. The rest of a
  // transfer that failed its own round is dropped without a count, and the
  // rest of one whose error came after its round ended is stale.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid_q <= 1'b0;
    end else begin
      commit_valid_q <= beat3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    commit_stale_q <= rec3_q.stale;
    commit_quiet_q <= rec3_q.quiet;
  end

  always_comb commit_live = tag_live(ctx.evt_ctx, ctx.evt_gen);
  assign commit_error = evt_valid_q && (evt_status_q != status_code_t'(XFER_OK));
  assign commit_stale = commit_valid_q && (commit_stale_q || (commit_quiet_q ? !fail_live_q :
      !commit_live));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_live_q <= 1'b0;
    end else if (commit_error) begin
      fail_live_q <= commit_live;
    end
  end

  // Count only the plane events of live tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q      <= 1'b0;
      xfer_error_q <= 1'b0;
      erased_q     <= 1'b0;
    end else begin
      stale_q      <= commit_stale;
      xfer_error_q <= commit_error && commit_live;
      erased_q     <= evt_valid_q && ctx.evt_erased && (ctx.evt_level == HardPlane) && commit_live;
    end
  end

  // Report counter events
  always_comb begin
    events             = '0;
    events.stale_beat  = stale_q;
    events.xfer_error  = xfer_error_q;
    events.erased_page = erased_q;
  end

endmodule
