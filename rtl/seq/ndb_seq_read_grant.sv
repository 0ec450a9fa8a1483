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
    input pbuf_id_t     [    MAX_LEVELS-1:0] cancel_pbuf,
    input logic                              release_valid,
    input owner_t                            release_owner,
    input logic         [NUM_PLANE_BUFS-1:0] release_mask
);

  localparam int unsigned EntryW = JOB_ID_W + $bits(member_t) + SENSE_W;

  logic                              push_q;
  logic         [        EntryW-1:0] push_entry_q;
  logic                              fifo_empty;
  logic         [        EntryW-1:0] head;
  job_id_t                           head_job;
  member_t                           head_member;
  owner_t                            head_owner;
  sense_count_e                      head_sense;
  logic                              take;

  logic         [NUM_PLANE_BUFS-1:0] busy_q;
  owner_t                            owner_q         [NUM_PLANE_BUFS];
  logic         [NUM_PLANE_BUFS-1:0] free_bufs;
  logic         [NUM_PLANE_BUFS-1:0] pick_buf        [    MAX_LEVELS];
  pbuf_id_t     [    MAX_LEVELS-1:0] pick_id;
  logic         [    MAX_LEVELS-1:0] pick_found;
  logic         [NUM_PLANE_BUFS-1:0] pick_buf_q      [    MAX_LEVELS];
  pbuf_id_t     [    MAX_LEVELS-1:0] pick_id_q;
  logic         [    MAX_LEVELS-1:0] pick_found_q;
  logic                              took_q;
  logic         [  NUM_READ_CTX-1:0] pick_ctx_onehot;
  ctx_id_t                           pick_ctx;
  logic                              enough;
  logic         [NUM_PLANE_BUFS-1:0] take_mask;
  logic         [NUM_PLANE_BUFS-1:0] free_mask;
  logic         [      CREDIT_W-1:0] credits_q;

  // Refuse a build whose buffers cannot hold one four-level round, which would
  // wait for ever
  if (NUM_PLANE_BUFS < MAX_LEVELS) begin : g_too_few_buffers
    $error(
        "NUM_PLANE_BUFS (%0d) is below the %0d planes of a four-level round",
        NUM_PLANE_BUFS,
        MAX_LEVELS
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
    if (push_valid) push_entry_q <= {push_job, push_member, push_sense};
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

  assign {head_job, head_member, head_sense} = head;
  assign head_owner = owner_of(head_job, head_member);

  // Find the lowest free context and up to four free buffers
  assign pick_ctx_onehot = ctx_free & (~ctx_free + 1'b1);

  always_comb begin
    pick_ctx = '0;
    for (int c = 0; c < NUM_READ_CTX; c++) begin
      if (pick_ctx_onehot[c]) pick_ctx = CTX_ID_W'(c);
    end
  end

  assign free_bufs = ~busy_q;

  always_comb begin
    logic [NUM_PLANE_BUFS-1:0] remaining;
    remaining = free_bufs;
    for (int l = 0; l < MAX_LEVELS; l++) begin
      pick_buf[l]   = remaining & (~remaining + 1'b1);
      pick_found[l] = (remaining != '0);
      remaining     = remaining & ~pick_buf[l];
      pick_id[l]    = '0;
      for (int b = 0; b < NUM_PLANE_BUFS; b++) begin
        if (pick_buf[l][b]) pick_id[l] = PBUF_ID_W'(b);
      end
    end
  end

  // Register the picks
  // Four chained searches are too deep to sit between the busy vector and the
  // grant, so the grant uses the picks of the cycle before. A release only
  // frees buffers, so those picks stay free, and the cycle after a grant
  // offers nothing, because its picks can name the buffers just taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_found_q <= '0;
      took_q       <= 1'b0;
    end else begin
      pick_found_q <= pick_found;
      took_q       <= take;
    end
  end

  always_ff @(posedge clk) begin
    pick_buf_q <= pick_buf;
    pick_id_q  <= pick_id;
  end

  // Grant only the oldest request, once all it needs is free
  always_comb begin
    case (head_sense)
      SENSE_SOFT2: enough = pick_found_q[1];
      SENSE_SOFT3: enough = pick_found_q[2];
      SENSE_SOFT4: enough = pick_found_q[3];
      default:     enough = pick_found_q[0];
    endcase
  end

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
    for (int l = 0; l < MAX_LEVELS; l++) begin
      if (l < int'(head_sense)) offer_event.pbuf[l] = pick_id_q[l];
    end
  end

  // Reserve and return plane buffers
  always_comb begin
    take_mask = '0;
    free_mask = release_mask;
    for (int l = 0; l < MAX_LEVELS; l++) begin
      if (take && (l < int'(head_sense))) take_mask = take_mask | pick_buf_q[l];
      for (int b = 0; b < NUM_PLANE_BUFS; b++) begin
        if (cancel_valid && (l < int'(cancel_sense)) && (cancel_pbuf[l] == PBUF_ID_W'(b))) begin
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
