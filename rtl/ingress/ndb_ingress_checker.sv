// Ingress checker

module ndb_ingress_checker
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_READ_CTX   = MAX_READ_CTX,
    parameter int unsigned NUM_PLANE_BUFS = MAX_PLANE_BUFS
) (
    input logic clk,
    input logic rst_n,

    input logic             sense_tvalid,
    input logic             sense_tready,
    input logic             sense_tlast,
    input logic [TAG_W-1:0] sense_tid,

    input logic [MAX_READ_CTX-1:0] live,
    input gen_t [MAX_READ_CTX-1:0] live_gen,

    input logic                          open_valid,
    input ctx_id_t                       open_ctx,
    input gen_t                          open_gen,
    input sense_count_e                  open_sense,
    input logic                          open_nbr,
    input pbuf_id_t     [MAX_PLANES-1:0] open_pbuf,
    input logic                          evt_valid,
    input ctx_id_t                       evt_ctx,
    input gen_t                          evt_gen,
    input logic         [   LEVEL_W-1:0] evt_level,
    input xfer_status_e                  evt_status,
    input logic         [    ONES_W-1:0] evt_ones,
    input logic         [    ONES_W-1:0] evt_zeros,
    input logic                          evt_erased,
    input logic         [    ONES_W-1:0] erased_threshold,
    input logic                          erased_page,
    input logic                          stale_beat,
    input logic                          xfer_error,

    input logic                      map_req_valid,
    input logic     [MAX_PLANES-1:0] map_req_level_en,
    input pbuf_id_t [MAX_PLANES-1:0] map_req_pbuf,
    input logic                      map_rsp_valid,
    input logic                      est_req_valid,
    input logic     [MAX_PLANES-1:0] est_req_level_en,
    input pbuf_id_t [MAX_PLANES-1:0] est_req_pbuf,
    input logic                      est_rsp_valid,

    input logic       wr_valid,
    input pbuf_id_t   wr_pbuf,
    input word_addr_t wr_addr,
    input logic       first_valid,
    input pbuf_id_t   first_pbuf,
    input logic       end_valid,
    input pbuf_id_t   end_pbuf
);

  localparam logic [LEVEL_W-1:0] HardPlane = '0;
  localparam logic [LEVEL_W-1:0] NeighborPlane = LEVEL_W'(PLANE_NEIGHBOR);
  localparam int unsigned CommitDelay = 4;

  // Say whether a tag is live in this cycle
  function automatic logic tag_live(input logic [MAX_READ_CTX-1:0] live_bits,
                                    input gen_t [MAX_READ_CTX-1:0] gens, input ctx_id_t id,
                                    input gen_t gen);
    return (int'(id) < NUM_READ_CTX) && live_bits[id] && (gens[id] == gen);
  endfunction

  // Follow the tag of every beat from the port to its commit cycle
  logic                        in_xfer_q;
  read_tag_t                   xfer_tag_q;
  read_tag_t                   beat_tag;
  logic      [CommitDelay-1:0] beat_valid_q;
  logic      [CommitDelay-1:0] beat_last_q;
  read_tag_t [CommitDelay-1:0] beat_tag_q;
  logic                        commit_valid;
  logic                        commit_last;
  read_tag_t                   commit_tag;
  logic                        commit_live;
  logic                        evt_live;
  logic                        evt_error;
  logic                        failed_live_q;

  assign beat_tag = in_xfer_q ? xfer_tag_q : read_tag_t'(sense_tid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_xfer_q    <= 1'b0;
      beat_valid_q <= '0;
    end else begin
      if (sense_tvalid && sense_tready) in_xfer_q <= !sense_tlast;
      beat_valid_q <= {beat_valid_q[CommitDelay-2:0], sense_tvalid && sense_tready};
    end
  end

  always_ff @(posedge clk) begin
    if (sense_tvalid && sense_tready && !in_xfer_q) xfer_tag_q <= read_tag_t'(sense_tid);
    beat_last_q <= {beat_last_q[CommitDelay-2:0], sense_tlast};
    beat_tag_q  <= {beat_tag_q[CommitDelay-2:0], beat_tag};
  end

  assign commit_valid = beat_valid_q[CommitDelay-1];
  assign commit_last = beat_last_q[CommitDelay-1];
  assign commit_tag = beat_tag_q[CommitDelay-1];
  assign commit_live = tag_live(live, live_gen, commit_tag.ctx, commit_tag.gen);
  assign evt_live = tag_live(live, live_gen, evt_ctx, evt_gen);
  assign evt_error = evt_valid && (evt_status != XFER_OK);

  // Mark the rest of a transfer whose error failed its round while live
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed_live_q <= 1'b0;
    end else if (commit_valid) begin
      failed_live_q <= (failed_live_q || (evt_error && evt_live)) && !commit_last;
    end
  end

  // Threshold of the event's settling cycle
  logic [ONES_W-1:0] threshold_q;

  always_ff @(posedge clk) threshold_q <= erased_threshold;

  // Mark buffers from the first accepted beat to the end of the transfer
  logic [NUM_PLANE_BUFS-1:0] pbuf_writing_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pbuf_writing_q <= '0;
    end else begin
      for (int b = 0; b < NUM_PLANE_BUFS; b++) begin
        if (first_valid && (first_pbuf == pbuf_id_t'(b))) pbuf_writing_q[b] <= 1'b1;
        else if (end_valid && (end_pbuf == pbuf_id_t'(b))) pbuf_writing_q[b] <= 1'b0;
      end
    end
  end

  // Shadow of the events each open round has produced
  // Sized for every tag value so a context number indexes them exactly
  logic                          error_sent  [2**CTX_ID_W];
  logic         [MAX_PLANES-1:0] ok_sent     [2**CTX_ID_W];
  gen_t                          open_gen_q  [2**CTX_ID_W];
  sense_count_e                  open_sense_q[2**CTX_ID_W];
  logic                          open_nbr_q  [2**CTX_ID_W];

  // Say whether the round opened last on a context has a plane
  function automatic logic has_plane(input sense_count_e sense, input logic nbr,
                                     input logic [LEVEL_W-1:0] level);
    if (int'(level) < MAX_LEVELS) return SENSE_W'(level) < sense;
    return nbr && ((int'(level) == PLANE_NEIGHBOR) || (int'(level) == PLANE_PARITY));
  endfunction

  function automatic logic touches(input logic valid, input logic [MAX_PLANES-1:0] level_en,
                                   input pbuf_id_t [MAX_PLANES-1:0] pbufs, input pbuf_id_t pbuf);
    logic hit;
    hit = 1'b0;
    for (int l = 0; l < MAX_PLANES; l++) hit = hit | (valid && level_en[l] && (pbufs[l] == pbuf));
    return hit;
  endfunction

  function automatic logic reads_busy(input logic valid, input logic [MAX_PLANES-1:0] level_en,
                                      input pbuf_id_t [MAX_PLANES-1:0] pbufs,
                                      input logic [NUM_PLANE_BUFS-1:0] busy);
    logic hit;
    hit = 1'b0;
    for (int b = 0; b < NUM_PLANE_BUFS; b++) begin
      hit = hit | (busy[b] && touches(valid, level_en, pbufs, pbuf_id_t'(b)));
    end
    return hit;
  endfunction

  function automatic logic two_readers(input logic map_valid, input logic [MAX_PLANES-1:0] map_en,
                                       input pbuf_id_t [MAX_PLANES-1:0] map_pbufs,
                                       input logic est_valid, input logic [MAX_PLANES-1:0] est_en,
                                       input pbuf_id_t [MAX_PLANES-1:0] est_pbufs);
    logic hit;
    hit = 1'b0;
    for (int l = 0; l < MAX_PLANES; l++) begin
      hit = hit | (map_valid && map_en[l] && touches(est_valid, est_en, est_pbufs, map_pbufs[l]));
    end
    return hit;
  endfunction

  // Keep every ready and valid output low in reset
  assert property (@(posedge clk) !rst_n |-> !sense_tready && !evt_valid && !map_rsp_valid && !est_rsp_valid)
  else $error("ndb_ingress: ready or valid output high in reset");

  // Never apply backpressure once out of reset
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> sense_tready)
  else $error("ndb_ingress: TREADY low outside reset");

  assert property (@(posedge clk) disable iff (!rst_n) sense_tvalid |-> !$isunknown(sense_tready))
  else $error("ndb_ingress: TREADY unknown");

  // Answer every read after the fixed latency
  assert property (@(posedge clk) disable iff (!rst_n) map_req_valid |-> ##(PBUF_RD_LATENCY) map_rsp_valid)
  else $error("ndb_ingress: mapper read not answered in time");

  assert property (@(posedge clk) disable iff (!rst_n) est_req_valid |-> ##(PBUF_RD_LATENCY) est_rsp_valid)
  else $error("ndb_ingress: estimator read not answered in time");

  assert property (@(posedge clk) disable iff (!rst_n) map_rsp_valid |-> $past(
      map_req_valid, PBUF_RD_LATENCY
  ))
  else $error("ndb_ingress: mapper response without request");

  // Never read a buffer that is being written
  assert property (@(posedge clk) disable iff (!rst_n) !reads_busy(
      map_req_valid, map_req_level_en, map_req_pbuf, pbuf_writing_q
  ) && !(wr_valid && touches(
      map_req_valid, map_req_level_en, map_req_pbuf, wr_pbuf
  )))
  else $error("ndb_ingress: mapper reads a plane buffer under write");

  assert property (@(posedge clk) disable iff (!rst_n) !reads_busy(
      est_req_valid, est_req_level_en, est_req_pbuf, pbuf_writing_q
  ) && !(wr_valid && touches(
      est_req_valid, est_req_level_en, est_req_pbuf, wr_pbuf
  )))
  else $error("ndb_ingress: estimator reads a plane buffer under write");

  // Share no buffer between the two readers in one cycle
  assert property (@(posedge clk) disable iff (!rst_n) !two_readers(
      map_req_valid, map_req_level_en, map_req_pbuf, est_req_valid, est_req_level_en, est_req_pbuf
  ))
  else $error("ndb_ingress: both readers on one plane buffer");

  // Write inside the buffer and its array
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> (int'(wr_addr) < PLANE_WORDS) && (int'(wr_pbuf) < NUM_PLANE_BUFS))
  else $error("ndb_ingress: plane write out of range");

  // Open only known contexts with known buffers
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid |-> (int'(open_ctx) < NUM_READ_CTX) && (open_sense != SENSE_NONE))
  else $error("ndb_ingress: open of an unknown context");

  for (genvar l = 0; l < MAX_PLANES; l++) begin : g_open_level
    assert property (@(posedge clk) disable iff (!rst_n) open_valid && has_plane(
        open_sense, open_nbr, LEVEL_W'(l)
    ) |-> int'(open_pbuf[l]) < NUM_PLANE_BUFS)
    else $error("ndb_ingress: open names an unknown plane buffer");
  end

  // Plane events carry a transfer outcome
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> evt_status inside {XFER_OK, XFER_CRC_ERR, XFER_FRAME_ERR, XFER_LEVEL_ERR, XFER_DUP_PLANE})
  else $error("ndb_ingress: plane event with status %0d", evt_status);

  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt_erased |-> (evt_status == XFER_OK) && (evt_level inside {HardPlane, NeighborPlane}))
  else $error("ndb_ingress: erased flag on a failed, soft or parity plane");

  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_zeros != '0) |-> (evt_status == XFER_OK) && (evt_level inside {HardPlane, NeighborPlane}))
  else $error("ndb_ingress: zeros counted on a failed, soft or parity plane");

  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_status == XFER_OK) && (evt_level inside {HardPlane, NeighborPlane})
      |-> (evt_erased == (evt_zeros <= threshold_q)))
  else
    $error("ndb_ingress: erased flag of plane %0d disagrees with %0d zeros", evt_level, evt_zeros);

  // Mark a page erased by its hard plane alone, and only while its tag is live
  assert property (@(posedge clk) disable iff (!rst_n) erased_page |-> $past(
      evt_valid && evt_erased && (evt_level == HardPlane) && evt_live
  ))
  else $error("ndb_ingress: erased page counted without an erased hard plane of a live tag");

  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt_erased && (evt_level == HardPlane) && evt_live |=> erased_page)
  else $error("ndb_ingress: erased hard plane not counted");

  // Count a transfer error only for a live tag
  assert property (@(posedge clk) disable iff (!rst_n) xfer_error |-> $past(evt_error && evt_live))
  else $error("ndb_ingress: transfer error counted for a stale or missing event");

  assert property (@(posedge clk) disable iff (!rst_n) evt_error && evt_live |=> xfer_error)
  else $error("ndb_ingress: transfer error of a live tag not counted");

  // Write a plane buffer only for a beat whose tag is live at its commit
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> commit_valid && commit_live)
  else
    $error(
        "ndb_ingress: plane buffer %0d written for tag %0d.%0d, which is not live",
        wr_pbuf,
        commit_tag.gen,
        commit_tag.ctx
    );

  // Count a beat stale when its tag is not live at its commit, unless it is the rest of a
  // transfer whose error failed its round, and never count that rest
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !commit_live && !failed_live_q |=> stale_beat)
  else $error("ndb_ingress: beat of tag %0d.%0d not counted stale", commit_tag.gen, commit_tag.ctx);

  assert property (@(posedge clk) disable iff (!rst_n) commit_valid && failed_live_q |=> !stale_beat)
  else $error("ndb_ingress: rest of a failed transfer counted stale");

  assert property (@(posedge clk) disable iff (!rst_n) stale_beat |-> $past(commit_valid))
  else $error("ndb_ingress: stale beat counted without a beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_status == XFER_OK) |-> (int'(evt_ones) <= CW_BITS))
  else $error("ndb_ingress: ones count past the plane size");

  // One error event and one OK event a plane for each opened round, among the live events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 2 ** CTX_ID_W; c++) begin
        error_sent[c] <= 1'b0;
        ok_sent[c]    <= '0;
      end
    end else begin
      if (evt_valid && evt_live) begin
        if (evt_status != XFER_OK) error_sent[evt_ctx] <= 1'b1;
        else if (int'(evt_level) < MAX_PLANES) ok_sent[evt_ctx][evt_level] <= 1'b1;
      end
      if (open_valid && (int'(open_ctx) < NUM_READ_CTX)) begin
        error_sent[open_ctx] <= 1'b0;
        ok_sent[open_ctx]    <= '0;
      end
    end
  end

  // Keep the generation and sense count of each open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 2 ** CTX_ID_W; c++) begin
        open_gen_q[c]   <= '0;
        open_sense_q[c] <= SENSE_NONE;
        open_nbr_q[c]   <= 1'b0;
      end
    end else if (open_valid) begin
      open_gen_q[open_ctx]   <= open_gen;
      open_sense_q[open_ctx] <= open_sense;
      open_nbr_q[open_ctx]   <= open_nbr;
    end
  end

  // Store only the planes the round has, and fail the others
  // An event of the previous generation can leave in the cycle after a reopen, so only events of
  // the current generation are compared.
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_gen == open_gen_q[evt_ctx]) && (evt_status == XFER_OK)
      |-> has_plane(
      open_sense_q[evt_ctx], open_nbr_q[evt_ctx], evt_level
  ))
  else
    $error(
        "ndb_ingress: plane %0d stored for context %0d of sense count %0d, neighbor %0d",
        evt_level,
        evt_ctx,
        open_sense_q[evt_ctx],
        open_nbr_q[evt_ctx]
    );

  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_gen == open_gen_q[evt_ctx]) && (evt_status == XFER_LEVEL_ERR)
      |-> !has_plane(
      open_sense_q[evt_ctx], open_nbr_q[evt_ctx], evt_level
  ))
  else
    $error(
        "ndb_ingress: level error for plane %0d of context %0d of sense count %0d, neighbor %0d",
        evt_level,
        evt_ctx,
        open_sense_q[evt_ctx],
        open_nbr_q[evt_ctx]
    );

  // Report a neighbor plane only for a neighbor round
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_gen == open_gen_q[evt_ctx]) && (evt_status == XFER_OK)
      && (evt_level == NeighborPlane) |-> open_nbr_q[evt_ctx])
  else $error("ndb_ingress: neighbor plane event for context %0d of a plain round", evt_ctx);

  assert property (@(posedge clk) disable iff (!rst_n) evt_error && evt_live |-> !error_sent[evt_ctx])
  else $error("ndb_ingress: second live error event for context %0d", evt_ctx);

  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_status == XFER_OK) |-> (int'(evt_level) < MAX_PLANES))
  else $error("ndb_ingress: OK event of plane %0d", evt_level);

  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && evt_live && (evt_status == XFER_OK) |-> !ok_sent[evt_ctx][evt_level])
  else $error("ndb_ingress: second OK event for context %0d level %0d", evt_ctx, evt_level);

endmodule
