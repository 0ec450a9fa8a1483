// Layered decoder core

module ndb_dec_core
  import ndb_pkg::*;
  import ndb_dec_core_pkg::*;
#(
    parameter int unsigned CORE_INDEX = 0,
    /* verilator lint_off UNUSEDPARAM */
    // Sizes the interfaces at the top, the core drives its own element only
    parameter int unsigned NUM_CORES  = MAX_CORES
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic              clk,
    input logic              rst_n,
          ndb_dec_if.core    dec,
          ndb_llr_rd_if.core llr_rd,
          ndb_hd_wr_if.core  hd_wr
);

  import ndb_code_pkg::*;

  localparam int SHIFT_STAGES = 3;
  localparam int LLR_CRC_STAGES = 3;
  localparam int DRAIN_CYCLES = 16;

  // Control
  logic                                          start;
  logic                                          start_ready;
  dec_cfg_t                                      cfg;
  bank_id_t                                      llr_bank;
  bank_id_t                                      hd_bank;
  logic                                          done_valid;
  job_id_t                                       done_job;
  dec_result_t                                   done_result;
  logic                                          llr_done;
  logic                                          halt;
  logic        [WR_GO_COPIES-1:0]                wr_halt;
  logic                                          stop_valid;
  logic        [       SEQ_W-1:0]                stop_seq;
  logic                                          abort;

  // Read side
  logic                                          rd_issue;
  rd_ctl_t                                       rd_ctl;
  logic                                          rd_iter_start;
  logic        [      ITER_W-1:0]                rd_iter;
  logic                                          rd_layer_end;
  logic                                          fifo_room;
  logic                                          held_room;
  logic        [    FIFO_PTR_W:0]                fifo_committed;
  logic        [             1:0]                fin_inflight;
  logic                                          p1_valid;
  rd_ctl_t                                       p1_ctl;
  logic                                          p2_valid;
  rd_ctl_t                                       p2_ctl;
  logic                                          p3_valid;
  rd_ctl_t                                       p3_ctl;
  logic                                          llr_req_valid;
  word_addr_t                                    llr_req_addr;
  logic        [ POST_WORD_W-1:0]                post_rdata;
  logic        [       LANES-1:0]                sign_rdata;
  cn_stored_t  [       LANES-1:0]                state_rdata;
  logic                                          llr_expected;
  logic                                          llr_error;
  logic                                          check_valid;
  logic                                          check_first;
  logic                                          check_last;
  logic        [       LANES-1:0]                check_hd;
  logic                                          v2c_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The check-node side uses only the edge fields
  rd_ctl_t                                       v2c_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ FIFO_WORD_W-1:0]                v2c_word;
  logic        [       LANES-1:0][RUNNING_W-1:0] v2c_mag;
  logic        [       LANES-1:0]                v2c_sign;
  logic        [ FIFO_GROUPS-1:0]                v2c_push;
  logic        [STATE_GROUPS-1:0]                v2c_group_valid;
  logic        [STATE_GROUPS-1:0]                v2c_group_first;
  edge_t       [STATE_GROUPS-1:0]                v2c_group_edge;
  logic        [DRAIN_CYCLES-1:0]                rd_history;

  // Check-node state
  logic                                          fin_valid;
  logic        [STATE_GROUPS-1:0]                group_fin_valid;
  logic        [STATE_GROUPS-1:0]                group_fin_set;
  cn_stored_t  [       LANES-1:0]                fin_stored;
  cn_state_t   [       LANES-1:0]                held_state;
  logic        [STATE_GROUPS-1:0]                group_held_set;
  edge_t       [STATE_GROUPS-1:0]                group_write_edge;

  // Write side
  logic                                          wr_count_issue;
  logic        [ FIFO_GROUPS-1:0]                wr_fifo_issue;
  wr_ctl_t                                       wr_ctl;
  logic                                          wr_phase_active;
  logic        [             1:0]                layers_ready;
  logic        [ FIFO_WORD_W-1:0]                fifo_rdata;
  logic                                          w0_valid;
  wr_ctl_t                                       w0_ctl;
  logic                                          w1_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The memories and syndrome take only part of the control
  wr_ctl_t                                       w1_ctl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ POST_WORD_W-1:0]                w1_post;
  logic        [       LANES-1:0]                w1_c2v_sign;
  logic        [       LANES-1:0]                w1_hd;
  logic        [       LANES-1:0]                w1_flip;
  msg_t        [       LANES-1:0]                w0_c2v;
  logic        [DRAIN_CYCLES-1:0]                wr_history;
  logic                                          hd_busy;
  logic                                          hd_valid;
  word_addr_t                                    hd_addr;
  logic        [   HD_WORD_W-1:0]                hd_data;
  crc_t                                          hd_crc;

  // Syndromes
  logic                                          layer_valid;
  logic                                          layer_zero;
  logic                                          layer_flip;
  layer_tag_t                                    layer_tag;
  logic                                          check_synd_valid;
  logic        [       LANES-1:0]                check_synd;
  logic                                          check_weight_valid;
  logic        [    WEIGHT_W-1:0]                check_weight;

  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker
  logic                                          fifo_pop;
  logic                                          fifo_push;
  logic                                          wr_issue;
  logic                                          post_overrange;
  logic                                          fifo_empty;
  logic                                          fifo_full;
  logic        [    FIFO_PTR_W:0]                fifo_count;
  logic                                          wr_phase_start;
  logic                                          v2c_overrange;
  logic                                          hazard_stall;
  logic                                          pending_hit;

  // Syndrome outputs that one side does not need
  logic                                          layer_synd_valid;
  logic        [       LANES-1:0]                layer_synd;
  layer_tag_t                                    layer_synd_tag;
  logic                                          check_synd_tag;
  logic                                          check_zero_valid;
  logic                                          check_zero;
  logic                                          check_flip;
  logic                                          check_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Start, stop rule and result
  ndb_dec_ctrl u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (dec.start_valid[CORE_INDEX]),
      .start_llr_bank(dec.start_llr_bank[CORE_INDEX]),
      .start_hd_bank (dec.start_hd_bank[CORE_INDEX]),
      .start_cfg     (dec.start_cfg[CORE_INDEX]),
      .start_job     (dec.start_job[CORE_INDEX]),
      .start_ready   (start_ready),
      .start         (start),
      .cfg           (cfg),
      .llr_bank      (llr_bank),
      .hd_bank       (hd_bank),
      .done_valid    (done_valid),
      .done_job      (done_job),
      .done_result   (done_result),
      .llr_done      (llr_done),
      .iter_start    (rd_iter_start),
      .read_iter     (rd_iter),
      .llr_consumed  (llr_expected),
      .llr_error     (llr_error),
      .layer_written (w1_valid && w1_ctl.layer_last),
      .layer_valid   (layer_valid),
      .layer_zero    (layer_zero),
      .layer_flip    (layer_flip),
      .layer_tag     (layer_tag),
      .check_valid   (check_weight_valid),
      .check_weight  (check_weight),
      .read_busy     (|rd_history),
      .write_busy    ((|wr_history) || hd_busy),
      .halt          (halt),
      .wr_halt       (wr_halt),
      .stop_valid    (stop_valid),
      .stop_seq      (stop_seq),
      .abort         (abort)
  );

  // Read sequencer
  assign fifo_room = (fifo_committed < (FIFO_PTR_W + 1)'(FIFO_DEPTH));
  assign held_room = (3'(fin_inflight) + 3'(layers_ready) + 3'(wr_phase_active)) < 3'd2;

  ndb_dec_rd_seq u_rd_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .iter_cap        (cfg.iter_cap),
      .halt            (halt),
      .clear_valid     (w1_valid),
      .clear_column    (w1_ctl.column),
      .fifo_room       (fifo_room),
      .held_room       (held_room),
      .issue_valid     (rd_issue),
      .issue_ctl       (rd_ctl),
      .issue_iter_start(rd_iter_start),
      .issue_iter      (rd_iter),
      .issue_layer_end (rd_layer_end),
      .pending_hit     (pending_hit),
      .hazard_stall    (hazard_stall)
  );

  // Count FIFO entries and finalizes that the reads in flight will need
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      fifo_committed <= '0;
      fin_inflight   <= '0;
    end else begin
      case ({
        rd_issue && !rd_ctl.check, wr_count_issue
      })
        2'b10:   fifo_committed <= fifo_committed + 1'b1;
        2'b01:   fifo_committed <= fifo_committed - 1'b1;
        default: fifo_committed <= fifo_committed;
      endcase
      case ({
        rd_layer_end, fin_valid
      })
        2'b10:   fin_inflight <= fin_inflight + 1'b1;
        2'b01:   fin_inflight <= fin_inflight - 1'b1;
        default: fin_inflight <= fin_inflight;
      endcase
    end
  end

  // Issue pipeline and the LLR request
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      p1_valid      <= 1'b0;
      p2_valid      <= 1'b0;
      p3_valid      <= 1'b0;
      llr_req_valid <= 1'b0;
      rd_history    <= '0;
    end else begin
      p1_valid      <= rd_issue;
      p2_valid      <= p1_valid;
      p3_valid      <= p2_valid;
      llr_req_valid <= rd_issue && rd_ctl.from_llr;
      rd_history    <= {rd_history[DRAIN_CYCLES-2:0], rd_issue};
    end
  end

  always_ff @(posedge clk) begin
    p1_ctl       <= rd_ctl;
    p2_ctl       <= p1_ctl;
    p3_ctl       <= p2_ctl;
    llr_req_addr <= rd_ctl.column;
  end

  // Keep every valid and ready low while in reset, before the first reset edge too
  assign llr_rd.req_valid[CORE_INDEX] = llr_req_valid && rst_n;
  assign llr_rd.req_bank[CORE_INDEX]  = llr_bank;
  assign llr_rd.req_addr[CORE_INDEX]  = llr_req_addr;

  // Posteriors, read two cycles after issue to meet the LLR response, and
  // message signs, one word a circulant
  // Each lane group registers its own copy of the read and write controls,
  // because one register cannot drive the pins of every tile in time. The copies
  // carry keep so that synthesis does not merge them back.
  for (genvar g = 0; g < POST_GROUPS; g++) begin : g_post
    localparam int First = g * POST_GROUP_LANES * POST_W;
    localparam int Width = POST_GROUP_LANES * POST_W;
    localparam int FirstLane = g * POST_GROUP_LANES;

    (* keep *)logic               read_copy;
    (* keep *)logic [  COL_W-1:0] read_column_copy;
    (* keep *)logic               write_copy;
    (* keep *)logic [  COL_W-1:0] write_column_copy;
    (* keep *)logic               sign_read_copy;
    (* keep *)logic [SCHED_W-1:0] sign_read_copy_index;
    (* keep *)logic               sign_write_copy;
    (* keep *)logic [SCHED_W-1:0] sign_write_copy_index;

    // Copy p2 and w1 controls
    always_ff @(posedge clk) begin
      if (!rst_n || start) begin
        read_copy       <= 1'b0;
        write_copy      <= 1'b0;
        sign_read_copy  <= 1'b0;
        sign_write_copy <= 1'b0;
      end else begin
        read_copy       <= p1_valid && !p1_ctl.from_llr;
        write_copy      <= w0_valid;
        sign_read_copy  <= p1_valid && !p1_ctl.check && !p1_ctl.iter0;
        sign_write_copy <= w0_valid;
      end
    end

    always_ff @(posedge clk) begin
      read_column_copy      <= p1_ctl.column;
      write_column_copy     <= w0_ctl.column;
      sign_read_copy_index  <= p1_ctl.sched;
      sign_write_copy_index <= w0_ctl.sched;
    end

    // Tile both RAMs from the 64 x 64 register file
    // The 128 x 64 one takes less area, but its M4 power stripes start 48 nm
    // from its pin edge, and the router left thousands of violations there
    // when the whole core was laid out.
    ndb_ram_1r1w #(
        .WIDTH     (POST_GROUP_LANES),
        .DEPTH     (CODE_CIRCULANTS),
        .MACRO_KIND(ndb_ram_macro_pkg::R1W_64X64)
    ) u_sign_ram (
        .clk  (clk),
        .re   (sign_read_copy),
        .raddr(sign_read_copy_index),
        .rdata(sign_rdata[FirstLane+:POST_GROUP_LANES]),
        .we   (sign_write_copy),
        .waddr(sign_write_copy_index),
        .wdata(w1_c2v_sign[FirstLane+:POST_GROUP_LANES])
    );

    ndb_ram_1r1w #(
        .WIDTH     (Width),
        .DEPTH     (CODE_COLUMNS),
        .MACRO_KIND(ndb_ram_macro_pkg::R1W_64X64)
    ) u_post_ram (
        .clk  (clk),
        .re   (read_copy),
        .raddr(read_column_copy),
        .rdata(post_rdata[First+:Width]),
        .we   (write_copy),
        .waddr(write_column_copy),
        .wdata(w1_post[First+:Width])
    );
  end

  // Compressed check-node state, one word a layer
  // As for the posteriors, each lane group registers its own read and write
  // controls. The finalize strobe and the held set are copied too, as they also
  // enable the held state of every lane.
  for (genvar g = 0; g < STATE_GROUPS; g++) begin : g_state
    localparam int First = g * STATE_GROUP_LANES;
    localparam int Count = (LANES - First < STATE_GROUP_LANES) ? LANES - First : STATE_GROUP_LANES;

    (* keep *)logic                read_copy;
    (* keep *)logic  [LAYER_W-1:0] read_layer_copy;
    (* keep *)logic                fin_valid_copy;
    (* keep *)logic                fin_set_copy;
    (* keep *)logic  [LAYER_W-1:0] fin_layer_copy;
    (* keep *)logic                held_set_copy;
    (* keep *)edge_t               write_edge_copy;

    // Copy the p2 read and the finalize
    always_ff @(posedge clk) begin
      if (!rst_n || start) begin
        read_copy      <= 1'b0;
        fin_valid_copy <= 1'b0;
        fin_set_copy   <= 1'b0;
      end else begin
        read_copy      <= p1_valid && p1_ctl.layer_first && !p1_ctl.check && !p1_ctl.iter0;
        fin_valid_copy <= v2c_valid && v2c_ctl.layer_last;
        if (fin_valid_copy) fin_set_copy <= !fin_set_copy;
      end
    end

    always_ff @(posedge clk) begin
      read_layer_copy <= p1_ctl.layer;
      if (v2c_valid && v2c_ctl.layer_last) fin_layer_copy <= v2c_ctl.layer;
    end

    // Copy the held set and the edge of the write phase
    always_ff @(posedge clk) begin
      held_set_copy   <= wr_ctl.set;
      write_edge_copy <= wr_ctl.edge_index;
    end

    assign group_fin_valid[g]  = fin_valid_copy;
    assign group_fin_set[g]    = fin_set_copy;
    assign group_held_set[g]   = held_set_copy;
    assign group_write_edge[g] = write_edge_copy;

    ndb_ram_1r1w #(
        .WIDTH(Count * STATE_LANE_W),
        .DEPTH(CODE_LAYERS)
    ) u_state_ram (
        .clk  (clk),
        .re   (read_copy),
        .raddr(read_layer_copy),
        .rdata(state_rdata[First+:Count]),
        .we   (fin_valid_copy),
        .waddr(fin_layer_copy),
        .wdata(fin_stored[First+:Count])
    );
  end

  // Check the LLR words
  assign llr_expected = p3_valid && p3_ctl.from_llr;

  ndb_dec_llr_check #(
      .STAGES(LLR_CRC_STAGES)
  ) u_llr_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (start),
      .in_expected(llr_expected),
      .rsp_valid  (llr_rd.rsp_valid[CORE_INDEX]),
      .rsp_data   (llr_rd.rsp_data[CORE_INDEX]),
      .rsp_crc    (llr_rd.rsp_crc[CORE_INDEX]),
      .error      (llr_error)
  );

  // Shifter, old messages and v2c messages
  ndb_dec_read_path #(
      .SHIFT_STAGES(SHIFT_STAGES)
  ) u_read_path (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (start),
      .in_valid       (p3_valid),
      .in_ctl         (p3_ctl),
      .llr_data       (llr_rd.rsp_data[CORE_INDEX]),
      .post_data      (post_rdata),
      .sign_data      (sign_rdata),
      .state_data     (state_rdata),
      .check_valid    (check_valid),
      .check_first    (check_first),
      .check_last     (check_last),
      .check_hd       (check_hd),
      .out_valid      (v2c_valid),
      .out_ctl        (v2c_ctl),
      .out_fifo_word  (v2c_word),
      .out_mag        (v2c_mag),
      .out_sign       (v2c_sign),
      .out_push       (v2c_push),
      .out_group_valid(v2c_group_valid),
      .out_group_first(v2c_group_first),
      .out_group_edge (v2c_group_edge),
      .v2c_overrange  (v2c_overrange)
  );

  // Finalize a layer the cycle after its last v2c message
  always_ff @(posedge clk) begin
    if (!rst_n || start) fin_valid <= 1'b0;
    else fin_valid <= v2c_valid && v2c_ctl.layer_last;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker
  logic fine_overrange;
  /* verilator lint_on UNUSEDSIGNAL */

  ndb_dec_cnu u_cnu (
      .clk           (clk),
      .in_valid      (v2c_group_valid),
      .in_first      (v2c_group_first),
      .in_edge       (v2c_group_edge),
      .in_mag        (v2c_mag),
      .in_sign       (v2c_sign),
      .fin_valid     (group_fin_valid),
      .fin_set       (group_fin_set),
      .cfg_mode      (cfg.cn_mode),
      .cfg_beta      (cfg.beta),
      .cfg_beta_c    (cfg.beta_c),
      .fin_stored    (fin_stored),
      .held_set      (group_held_set),
      .held_state    (held_state),
      .fine_overrange(fine_overrange)
  );

  // v2c FIFO between the phases
  assign fifo_push = v2c_push[0];
  assign fifo_pop  = wr_fifo_issue[0];

  ndb_dec_v2c_fifo u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (start),
      .push     (v2c_push),
      .push_data(v2c_word),
      .pop      (wr_fifo_issue),
      .pop_data (fifo_rdata),
      .count    (fifo_count),
      .full     (fifo_full),
      .empty    (fifo_empty)
  );

  // Write sequencer
  ndb_dec_wr_seq u_wr_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .halt        (wr_halt),
      .finalized   (fin_valid),
      .issue_valid (wr_issue),
      .issue_ctl   (wr_ctl),
      .issue_count (wr_count_issue),
      .issue_fifo  (wr_fifo_issue),
      .phase_start (wr_phase_start),
      .phase_active(wr_phase_active),
      .layers_ready(layers_ready)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      w0_valid   <= 1'b0;
      wr_history <= '0;
    end else begin
      w0_valid   <= wr_count_issue;
      wr_history <= {wr_history[DRAIN_CYCLES-2:0], wr_count_issue};
    end
  end

  always_ff @(posedge clk) begin
    w0_ctl <= wr_ctl;
  end

  // New messages and posteriors
  ndb_dec_write_path u_write_path (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (start),
      .in_valid      (w0_valid),
      .in_ctl        (w0_ctl),
      .in_group_edge (group_write_edge),
      .fifo_word     (fifo_rdata),
      .held_state    (held_state),
      .out_valid     (w1_valid),
      .out_ctl       (w1_ctl),
      .out_post      (w1_post),
      .out_c2v_sign  (w1_c2v_sign),
      .out_hd        (w1_hd),
      .out_flip      (w1_flip),
      .c2v_message   (w0_c2v),
      .post_overrange(post_overrange)
  );

  // Layer syndrome and flips of the write phase
  ndb_dec_syndrome #(
      .LANES(LANES),
      .TAG_W($bits(layer_tag_t))
  ) u_layer_synd (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (start),
      .in_valid   (w1_valid),
      .in_first   (w1_ctl.layer_first),
      .in_last    (w1_ctl.layer_last),
      .in_hd      (w1_hd),
      .in_flip    (w1_flip),
      .in_tag     ({w1_ctl.seq, w1_ctl.iter, w1_ctl.iter_end}),
      .synd_valid (layer_synd_valid),
      .synd_vector(layer_synd),
      .synd_tag   (layer_synd_tag),
      .out_valid  (layer_valid),
      .out_zero   (layer_zero),
      .out_flip   (layer_flip),
      .out_tag    (layer_tag)
  );

  // Check pass syndrome weights
  ndb_dec_syndrome #(
      .LANES(LANES),
      .TAG_W(1),
      .FLIPS(1'b0),
      .TAGS (1'b0)
  ) u_check_synd (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (start),
      .in_valid   (check_valid),
      .in_first   (check_first),
      .in_last    (check_last),
      .in_hd      (check_hd),
      .in_flip    ('0),
      .in_tag     (1'b0),
      .synd_valid (check_synd_valid),
      .synd_vector(check_synd),
      .synd_tag   (check_synd_tag),
      .out_valid  (check_zero_valid),
      .out_zero   (check_zero),
      .out_flip   (check_flip),
      .out_tag    (check_tag)
  );

  ndb_dec_popcount #(
      .LANES(LANES),
      .GROUP(16)
  ) u_check_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (start),
      .in_valid (check_synd_valid),
      .in_bits  (check_synd),
      .out_valid(check_weight_valid),
      .out_count(check_weight)
  );

  // Hard decisions of the information columns to the bank
  ndb_dec_hd_out u_hd_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (start),
      .in_valid  (w1_valid && (w1_ctl.column < COL_W'(CODE_INFO_COLUMNS))),
      .in_column (w1_ctl.column),
      .in_shift  (w1_ctl.shift),
      .in_seq    (w1_ctl.seq),
      .in_hd     (w1_hd),
      .stop_valid(stop_valid),
      .stop_seq  (stop_seq),
      .abort     (abort),
      .busy      (hd_busy),
      .wr_valid  (hd_valid),
      .wr_addr   (hd_addr),
      .wr_data   (hd_data),
      .wr_crc    (hd_crc)
  );

  assign hd_wr.valid[CORE_INDEX] = hd_valid && rst_n;
  assign hd_wr.bank[CORE_INDEX]  = hd_bank;
  assign hd_wr.addr[CORE_INDEX]  = hd_addr;
  assign hd_wr.data[CORE_INDEX]  = hd_data;
  assign hd_wr.crc[CORE_INDEX]   = hd_crc;

`ifndef SYNTHESIS
  // Messages, posteriors and syndromes for the bit-exact testbench
  ndb_dec_core_trace u_trace (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .iter_cap        (cfg.iter_cap),
      .msg_in_valid    (w0_valid),
      .msg_in_ctl      (w0_ctl),
      .msg_in_value    (w0_c2v),
      .post_in_valid   (w1_valid),
      .post_in_ctl     (w1_ctl),
      .post_in_word    (w1_post),
      .layer_synd_valid(layer_synd_valid),
      .layer_synd      (layer_synd),
      .layer_valid     (layer_valid),
      .layer_flip      (layer_flip),
      .layer_tag       (layer_tag),
      .check_valid     (check_weight_valid),
      .check_weight    (check_weight)
  );
`endif

  // Start and result
  assign dec.start_ready[CORE_INDEX] = start_ready && rst_n;
  assign dec.llr_done[CORE_INDEX]    = llr_done && rst_n;
  assign dec.done_valid[CORE_INDEX]  = done_valid && rst_n;
  assign dec.done_job[CORE_INDEX]    = done_job;
  assign dec.done_result[CORE_INDEX] = done_result;

endmodule
