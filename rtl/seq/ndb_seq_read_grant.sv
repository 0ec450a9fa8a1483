// Read request queue and resource grant
module ndb_seq_read_grant
  import ndb_pkg::*;
  import ndb_seq_pkg::*;
#(
    parameter int unsigned NUM_JOBS       = 64,
    parameter int unsigned NUM_DIES       = 16,
    parameter int unsigned NUM_READ_CTX   = 16,
    parameter int unsigned NUM_PLANE_BUFS = 16
) (
    input logic clk,
    input logic rst_n,

    // Requests waiting, in age order
    input logic         push_valid,
    input job_id_t      push_job,
    input member_t      push_member,
    input sense_count_e push_sense,
    input logic         push_nbr,

    // Context reservation
    input  logic    [NUM_READ_CTX-1:0] ctx_free,
    input  gen_t    [NUM_READ_CTX-1:0] ctx_gen,
    output logic                       reserve_valid,
    output ctx_id_t                    reserve_ctx,

    // Oldest request with every resource, offered as a send event
    output logic       offer_valid,
    output seq_event_t offer_event,
    input  logic       offer_ready,

    // Credits and buffer returns
    input logic                              rd_credit,
    input logic                              cancel_valid,
    input sense_count_e                      cancel_sense,
    input logic                              cancel_nbr,
    input pbuf_id_t     [    MAX_PLANES-1:0] cancel_pbuf,
    input logic                              release_valid,
    input owner_t                            release_owner,
    input logic         [NUM_PLANE_BUFS-1:0] release_mask
);

  localparam int unsigned EntryW = JOB_ID_W + $bits(member_t) + SENSE_W + 1;
  // Buffers searched from the low end, the rest from the high end
  localparam int unsigned LowPicks = MAX_PLANES / 2;
  localparam int unsigned HighPicks = MAX_PLANES - LowPicks;
  localparam int unsigned FreeCountW = $clog2(NUM_PLANE_BUFS + 1);

  logic                              push_q;
  logic         [        EntryW-1:0] push_entry_q;
  logic                              fifo_empty;
  logic         [        EntryW-1:0] head;
  job_id_t                           head_job;
  member_t                           head_member;
  owner_t                            head_owner;
  sense_count_e                      head_sense;
  logic                              head_nbr;
  logic         [    MAX_LEVELS-1:0] head_planes;
  logic         [       SENSE_W-1:0] head_need;
  logic                              take;

  logic         [NUM_PLANE_BUFS-1:0] busy_q;
  owner_t                            owner_q         [NUM_PLANE_BUFS];
  logic         [NUM_PLANE_BUFS-1:0] free_bufs;
  logic         [NUM_PLANE_BUFS-1:0] pick_buf        [    MAX_PLANES];
  pbuf_id_t     [    MAX_PLANES-1:0] pick_id;
  logic         [    FreeCountW-1:0] free_count;
  logic         [NUM_PLANE_BUFS-1:0] pick_buf_q      [    MAX_PLANES];
  pbuf_id_t     [    MAX_PLANES-1:0] pick_id_q;
  logic         [    FreeCountW-1:0] free_count_q;
  logic                              took_q;
  logic         [  NUM_READ_CTX-1:0] pick_ctx_onehot;
  ctx_id_t                           pick_ctx;
  logic                              enough;
  logic         [NUM_PLANE_BUFS-1:0] take_mask;
  logic         [NUM_PLANE_BUFS-1:0] free_mask;
  logic         [      CREDIT_W-1:0] credits_q;

  // Refuse a build whose buffers cannot hold one four-level neighbor round,
  // which would wait for ever
  if (NUM_PLANE_BUFS < MAX_PLANES) begin : g_too_few_buffers
    $error(
        "NUM_PLANE_BUFS (%0d) is below the %0d planes of a four-level neighbor round",
        NUM_PLANE_BUFS,
        MAX_PLANES
    );
  end

  // Register the push, because the ladder's decision arrives late and the queue's
  // write enable fans out to every entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= push_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) push_entry_q <= {push_job, push_member, push_sense, push_nbr};
  end

  // Hold waiting requests, oldest first. A job or member has at most one waiting.
  /* verilator lint_off PINCONNECTEMPTY */
  // Unused flags and side outputs are left open
  ndb_fifo #(
      .WIDTH(EntryW),
      .DEPTH(NUM_JOBS + NUM_DIES)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push_q),
      .push_data  (push_entry_q),
      .full       (),
      .almost_full(),
      .pop        (take),
      .pop_data   (head),
      .empty      (fifo_empty),
      .count      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {head_job, head_member, head_sense, head_nbr} = head;
  assign head_owner = owner_of(head_job, head_member);

  // Levels of the head round and the buffers that it needs
  always_comb begin
    for (int l = 0; l < MAX_LEVELS; l++) head_planes[l] = (l < int'(head_sense));
  end

  assign head_need = head_sense + (head_nbr ? SENSE_W'(MAX_PLANES - MAX_LEVELS) : '0);

  // Find the lowest free context and up to six free buffers
  assign pick_ctx_onehot = ctx_free & (~ctx_free + 1'b1);

  always_comb begin
    pick_ctx = '0;
    for (int c = 0; c < NUM_READ_CTX; c++) begin
      if (pick_ctx_onehot[c]) pick_ctx = CTX_ID_W'(c);
    end
  end

  assign free_bufs = ~busy_q;

  // Search three buffers up from the bottom and three down from the top, so
  // the chains stay three deep. Pick p is distinct from the others whenever
  // more than p buffers are free, which the grant requires.
  function automatic logic [NUM_PLANE_BUFS-1:0] reversed(logic [NUM_PLANE_BUFS-1:0] bits);
    for (int b = 0; b < NUM_PLANE_BUFS; b++) reversed[b] = bits[NUM_PLANE_BUFS-1-b];
  endfunction

  always_comb begin
    logic [NUM_PLANE_BUFS-1:0] low_left;
    logic [NUM_PLANE_BUFS-1:0] high_left;
    logic [NUM_PLANE_BUFS-1:0] high_pick;
    low_left  = free_bufs;
    high_left = reversed(free_bufs);
    for (int p = 0; p < LowPicks; p++) begin
      pick_buf[p] = low_left & (~low_left + 1'b1);
      low_left    = low_left & ~pick_buf[p];
    end
    for (int p = 0; p < HighPicks; p++) begin
      high_pick            = high_left & (~high_left + 1'b1);
      high_left            = high_left & ~high_pick;
      pick_buf[LowPicks+p] = reversed(high_pick);
    end
    for (int p = 0; p < MAX_PLANES; p++) begin
      pick_id[p] = '0;
      for (int b = 0; b < NUM_PLANE_BUFS; b++) begin
        if (pick_buf[p][b]) pick_id[p] = PBUF_ID_W'(b);
      end
    end
  end

  assign free_count = FreeCountW'($countones(free_bufs));

  // Register the picks
  // The chained searches are too deep to sit between the busy vector and the
  // grant, so the grant uses the picks of the cycle before. A release only
  // frees buffers, so those picks stay free, and the cycle after a grant
  // offers nothing, because its picks can name the buffers just taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count_q <= '0;
      took_q       <= 1'b0;
    end else begin
      free_count_q <= free_count;
      took_q       <= take;
    end
  end

  always_ff @(posedge clk) begin
    pick_buf_q <= pick_buf;
    pick_id_q  <= pick_id;
  end

  // Grant only the oldest request, once all it needs is free
  assign enough = (free_count_q >= FreeCountW'(head_need));

  assign offer_valid = !fifo_empty && !took_q && (ctx_free != '0) && enough && (credits_q != '0);
  assign take = offer_valid && offer_ready;
  assign reserve_valid = take;
  assign reserve_ctx = pick_ctx;

  always_comb begin
    offer_event        = '0;
    offer_event.kind   = EV_REQ_SEND;
    offer_event.job    = head_job;
    offer_event.member = head_member;
    offer_event.sense  = head_sense;
    offer_event.ctx    = pick_ctx;
    for (int c = 0; c < NUM_READ_CTX; c++) begin
      if (pick_ctx_onehot[c]) offer_event.gen = ctx_gen[c];
    end
    offer_event.nbr = head_nbr;
    for (int l = 0; l < MAX_LEVELS; l++) begin
      if (head_planes[l]) offer_event.pbuf[l] = pick_id_q[l];
    end
    // The neighbor and parity planes take the picks after the levels
    if (head_nbr && (head_sense == SENSE_SOFT4)) begin
      offer_event.pbuf[PLANE_NEIGHBOR] = pick_id_q[MAX_LEVELS];
      offer_event.pbuf[PLANE_PARITY]   = pick_id_q[MAX_LEVELS+1];
    end else if (head_nbr) begin
      offer_event.pbuf[PLANE_NEIGHBOR] = pick_id_q[MAX_LEVELS-1];
      offer_event.pbuf[PLANE_PARITY]   = pick_id_q[MAX_LEVELS];
    end
  end

  // Reserve and return plane buffers
  always_comb begin
    take_mask = '0;
    free_mask = release_mask;
    for (int p = 0; p < MAX_PLANES; p++) begin
      if (take && (p < int'(head_need))) take_mask = take_mask | pick_buf_q[p];
    end
    for (int l = 0; l < MAX_PLANES; l++) begin
      for (int b = 0; b < NUM_PLANE_BUFS; b++) begin
        if (cancel_valid && ((l < MAX_LEVELS) ? (l < int'(cancel_sense)) : cancel_nbr)
            && (cancel_pbuf[l] == PBUF_ID_W'(b))) begin
          free_mask[b] = 1'b1;
        end
      end
    end
    for (int b = 0; b < NUM_PLANE_BUFS; b++) begin
      if (release_valid && busy_q[b] && (owner_q[b] == release_owner)) free_mask[b] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~free_mask) | take_mask;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_PLANE_BUFS; b++) begin
      if (take_mask[b]) owner_q[b] <= head_owner;
    end
  end

  // Count credits, a cancelled send gives its credit back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_q <= '0;
    end else begin
      credits_q <= credits_q + CREDIT_W'(rd_credit) + CREDIT_W'(cancel_valid) - CREDIT_W'(take);
    end
  end

endmodule
