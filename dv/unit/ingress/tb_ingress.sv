// Ingress unit test

module tb_ingress;
  import ndb_pkg::*;
  import ndb_tb_crc_pkg::*;

  localparam int unsigned NumCtx = 12;
  localparam int unsigned NumBufs = 16;
  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned DataBeats = XFER_DATA_BEATS;
  localparam int unsigned EntryW = PLANE_WORD_W + CRC_W;
  localparam int unsigned ErasedThreshold = 37;
  // A beat is committed four cycles after its port cycle, and its counter pulse follows
  localparam int CommitDelay = 4;
  localparam int Never = 32'h7FFF_FFFF;

  typedef logic [AXIS_DATA_W-1:0] beat_t;
  typedef beat_t plane_t[DataBeats];
  typedef pbuf_id_t [MAX_PLANES-1:0] round_pbufs_t;
  typedef int unsigned plane_list_t[$];
  typedef int cycle_list_t[$];

  // One expected or observed plane event
  typedef struct packed {
    ctx_id_t            ctx;
    gen_t               gen;
    logic [LEVEL_W-1:0] level;
    xfer_status_e       status;
    logic [ONES_W-1:0]  ones;
    logic [ONES_W-1:0]  zeros;
    logic               erased;
  } plane_evt_t;

  // What the commit stage does with the beats of one transfer
  typedef enum {
    BEAT_TAKEN,
    BEAT_STALE,
    BEAT_DROPPED
  } beat_fate_e;

  logic clk;
  logic rst_n;
  logic sense_tvalid;
  logic sense_tready;
  beat_t sense_tdata;
  logic sense_tlast;
  logic [TAG_W-1:0] sense_tid;
  logic [AXIS_USER_W-1:0] sense_tuser;
  cfg_t cfg;
  events_t events;

  ndb_rd_ctx_if ctx_if ();
  ndb_pbuf_rd_if map_rd ();
  ndb_pbuf_rd_if est_rd ();

  ndb_ingress #(
      .NUM_READ_CTX  (NumCtx),
      .NUM_PLANE_BUFS(NumBufs)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .sense_tvalid(sense_tvalid),
      .sense_tready(sense_tready),
      .sense_tdata (sense_tdata),
      .sense_tlast (sense_tlast),
      .sense_tid   (sense_tid),
      .sense_tuser (sense_tuser),
      .ctx         (ctx_if.ingress),
      .map_rd      (map_rd.store),
      .est_rd      (est_rd.store),
      .cfg         (cfg),
      .events      (events)
  );

  // Read contexts as the sequencer holds them. A round is live from the cycle after its open up
  // to, not including, m_live_end.
  int unsigned seed;
  int unsigned cycle;
  int unsigned gap_percent;
  gen_t m_gen[16];
  sense_count_e m_sense[16];
  logic m_nbr[16];
  round_pbufs_t m_pbuf[16];
  logic [MAX_PLANES-1:0] m_seen[16];
  logic [MAX_PLANES-1:0] m_intact[16];
  int m_open_from[16];
  int m_live_end[16];
  int m_rsp_port[16];
  int m_commit_max[16];
  logic open_pulse;
  int last_port;

  // Expected and observed outputs, each with its cycle
  plane_evt_t expected[$];
  plane_evt_t observed[$];
  cycle_list_t expected_at;
  cycle_list_t observed_at;
  cycle_list_t exp_stale_at;
  cycle_list_t exp_xfer_at;
  cycle_list_t exp_erased_at;
  cycle_list_t seen_stale_at;
  cycle_list_t seen_xfer_at;
  cycle_list_t seen_erased_at;
  int unsigned stale_events_shown;
  int unsigned seen_top_ok;
  int unsigned seen_top_level_err;
  int unsigned seen_nbr_ok;
  int unsigned seen_nbr_erased;
  int unsigned seen_nbr_errors;
  int unsigned nbr_words_checked;
  int unsigned part_planes;

  // Buffer words the model trusts
  logic buf_known[NumBufs][PLANE_WORDS];
  logic [PLANE_WORD_W-1:0] buf_word[NumBufs][PLANE_WORDS];

  // Poke port into the RAM models
  logic poke_valid;
  int unsigned poke_buf;
  int unsigned poke_addr;
  int unsigned poke_bit;

  function automatic crc_t plane_crc(input plane_t plane);
    byte unsigned bytes[];
    bytes = new[XFER_BYTES];
    for (int k = 0; k < XFER_BYTES; k++) bytes[k] = plane[k/16][8*(k%16)+:8];
    return crc32c_bytes(bytes);
  endfunction

  function automatic crc_t word_crc(input logic [PLANE_WORD_W-1:0] word);
    return crc32c_word(crc_word_t'(word), PLANE_WORD_W / 8);
  endfunction

  function automatic int unsigned plane_ones(input plane_t plane);
    int unsigned ones;
    ones = 0;
    foreach (plane[i]) ones += $countones(plane[i]);
    return ones;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int k = 0; k < AXIS_DATA_W / 32; k++) value[32*k+:32] = $urandom();
    return value;
  endfunction

  // Random plane, or an erased one with the given count of zeros
  function automatic void make_plane(output plane_t plane, input int zeros);
    if (zeros < 0) begin
      foreach (plane[i]) plane[i] = random_beat();
    end else begin
      foreach (plane[i]) plane[i] = '1;
      for (int z = 0; z < zeros; z++) begin
        int unsigned position;
        do
        position = $urandom_range(CW_BITS - 1);
        while (plane[position/128][position%128] == 1'b0);
        plane[position/128][position%128] = 1'b0;
      end
    end
  endfunction

  // Clock, watchdog and random RAM contents
  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WatchdogCycles)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  for (genvar b = 0; b < NumBufs; b++) begin : g_ram_access
    initial begin
      for (int w = 0; w < PLANE_WORDS; w++) begin
        logic [EntryW-1:0] value;
        for (int k = 0; k < EntryW; k += 32) value[k+:32] = $urandom();
        dut.u_pbuf.g_buf[b].u_ram.g_flop.mem[w] = value;
      end
    end

    always @(posedge clk) begin
      if (poke_valid && (poke_buf == b)) begin
        dut.u_pbuf.g_buf[b].u_ram.g_flop.mem[poke_addr][poke_bit] <=
            !dut.u_pbuf.g_buf[b].u_ram.g_flop.mem[poke_addr][poke_bit];
      end
    end
  end

  // Say whether tag (c, gen) is live in cycle x
  function automatic logic tag_live(input int unsigned c, input gen_t gen, input int x);
    return (c < NumCtx) && (m_gen[c] == gen) && (x >= m_open_from[c]) && (x < m_live_end[c]);
  endfunction

  // Say whether a context has no live cycle left
  function automatic logic round_over(input int unsigned c);
    return (m_open_from[c] == Never) || (int'(cycle) >= m_live_end[c]);
  endfunction

  // Drive live and live_gen after the bench has updated its model for the cycle. A context that
  // is not live shows the generation that follows its last one.
  initial begin
    forever begin
      for (int k = 0; k < MAX_READ_CTX; k++) begin
        logic on;
        on = tag_live(k, m_gen[k], int'(cycle));
        ctx_if.live[k] = on;
        ctx_if.live_gen[k] = on ? m_gen[k] : m_gen[k] + 1'b1;
      end
      @(posedge clk);
      #2;
    end
  end

  // Collect events at the falling edge, where every output is settled. An event whose tag is not
  // live is one that the sequencer ignores, so the ingress may present it or not.
  always @(negedge clk) begin
    if (rst_n) begin
      if (ctx_if.evt_valid && !tag_live(ctx_if.evt_ctx, ctx_if.evt_gen, int'(cycle))) begin
        stale_events_shown++;
      end else if (ctx_if.evt_valid) begin
        if (ctx_if.evt_level == LEVEL_W'(MAX_LEVELS - 1)) begin
          if (ctx_if.evt_status == XFER_OK) seen_top_ok++;
          if (ctx_if.evt_status == XFER_LEVEL_ERR) seen_top_level_err++;
        end
        if (ctx_if.evt_level >= LEVEL_W'(PLANE_NEIGHBOR)) begin
          if (ctx_if.evt_status == XFER_OK) seen_nbr_ok++;
          else seen_nbr_errors++;
          if (ctx_if.evt_erased) seen_nbr_erased++;
        end
        observed.push_back('{ctx_if.evt_ctx, ctx_if.evt_gen, ctx_if.evt_level, ctx_if.evt_status,
                           ctx_if.evt_ones, ctx_if.evt_zeros, ctx_if.evt_erased});
        observed_at.push_back(int'(cycle));
      end
      if (events.stale_beat) seen_stale_at.push_back(int'(cycle));
      if (events.xfer_error) seen_xfer_at.push_back(int'(cycle));
      if (events.erased_page) seen_erased_at.push_back(int'(cycle));
      if (sense_tvalid && !sense_tready) harness.fail("TREADY low with TVALID high");
    end
  end

  // Advance one cycle and drive just after the edge, ending an open pulse
  task automatic step();
    @(posedge clk);
    #1;
    if (open_pulse) begin
      ctx_if.open_valid = 1'b0;
      open_pulse = 1'b0;
    end
  endtask

  task automatic settle();
    repeat (12) step();
  endtask

  // Planes that a round has
  function automatic logic has_plane(input int unsigned c, input int unsigned level);
    if (level < MAX_LEVELS) return level < int'(m_sense[c]);
    return m_nbr[c] && ((level == PLANE_NEIGHBOR) || (level == PLANE_PARITY));
  endfunction

  function automatic logic [MAX_PLANES-1:0] round_planes(input int unsigned c);
    logic [MAX_PLANES-1:0] planes;
    for (int l = 0; l < MAX_PLANES; l++) planes[l] = has_plane(c, l);
    return planes;
  endfunction

  // End the live cycles of a round at cycle x. A bench bug that would change a commit decision
  // already predicted is reported.
  function automatic void stop_live(input int unsigned c, input int x);
    if (x >= m_live_end[c]) return;
    if (x <= int'(cycle) || x <= m_commit_max[c])
      harness.fail($sformatf("bench ends context %0d at cycle %0d behind its predictions", c, x));
    m_live_end[c] = x;
  endfunction

  // Open a context in this cycle. Its round is live from the next cycle, and a time-out of T
  // cycles ends it in cycle R + T + 5.
  function automatic void open_now(input int unsigned c, input gen_t gen, input sense_count_e sense,
                                   input logic nbr, input round_pbufs_t pbufs,
                                   input int timeout = -1);
    if (!round_over(c)) harness.fail($sformatf("bench opens context %0d while it is live", c));
    ctx_if.open_valid = 1'b1;
    ctx_if.open_ctx   = ctx_id_t'(c);
    ctx_if.open_gen   = gen;
    ctx_if.open_sense = sense;
    ctx_if.open_nbr   = nbr;
    ctx_if.open_pbuf  = pbufs;
    ctx_if.open_job   = job_id_t'($urandom());
    open_pulse        = 1'b1;
    m_gen[c]          = gen;
    m_sense[c]        = sense;
    m_nbr[c]          = nbr;
    m_pbuf[c]         = pbufs;
    m_seen[c]         = '0;
    m_intact[c]       = '0;
    m_rsp_port[c]     = -1;
    m_open_from[c]    = int'(cycle) + 1;
    m_commit_max[c]   = 0;
    m_live_end[c]     = (timeout < 0) ? Never : int'(cycle) + timeout + CommitDelay + 1;
  endfunction

  task automatic open_round(input int unsigned c, input gen_t gen, input sense_count_e sense,
                            input logic nbr, input round_pbufs_t pbufs, input int timeout = -1);
    step();
    open_now(c, gen, sense, nbr, pbufs, timeout);
    step();
  endtask

  task automatic open_ctx(input int unsigned c, input gen_t gen, input sense_count_e sense,
                          input pbuf_id_t [MAX_LEVELS-1:0] pbufs);
    open_round(c, gen, sense, 1'b0, round_pbufs_t'(pbufs));
  endtask

  // End a round through an item other than a beat, taken in this cycle (a non-OK response)
  function automatic void end_round(input int unsigned c);
    if (!round_over(c)) stop_live(c, int'(cycle) + CommitDelay + 1);
  endfunction

  // Wait until a context may be opened again
  task automatic wait_over(input int unsigned c);
    while (int'(cycle) + 1 < m_live_end[c] && m_open_from[c] != Never) step();
  endtask

  // End a context's round if it is live and open it again with the next generation
  task automatic reopen(input int unsigned c, input sense_count_e sense, input logic nbr,
                        input round_pbufs_t pbufs, input int timeout = -1);
    end_round(c);
    wait_over(c);
    open_round(c, m_gen[c] + 1'b1, sense, nbr, pbufs, timeout);
  endtask

  // Take a read response in this cycle. The sequencer judges it four cycles later: a non-OK one
  // ends the round, an OK one completes it once every plane is in.
  function automatic void take_response(input int unsigned c, input logic ok);
    int q;
    q = int'(cycle);
    if (!tag_live(c, m_gen[c], q + CommitDelay)) return;
    if (ok) m_rsp_port[c] = q;
    if (!ok || (m_intact[c] == round_planes(c))) stop_live(c, q + CommitDelay + 1);
  endfunction

  // Present one beat, with a random gap ahead of it unless asked for none
  task automatic drive_beat(input beat_t data, input logic last, input read_tag_t tag,
                            input logic [LEVEL_W-1:0] level, input logic no_gap = 1'b0);
    while (!no_gap && ($urandom_range(
        99
    ) < gap_percent)) begin
      sense_tvalid = 1'b0;
      sense_tdata  = random_beat();
      sense_tlast  = 1'($urandom());
      step();
    end
    sense_tvalid = 1'b1;
    sense_tdata  = data;
    sense_tlast  = last;
    sense_tid    = tag;
    sense_tuser  = level;
    last_port    = int'(cycle);
    step();
  endtask

  // Drop TVALID after a transfer
  task automatic idle_stream();
    sense_tvalid = 1'b0;
    sense_tdata  = random_beat();
    sense_tlast  = 1'($urandom());
    sense_tid    = TAG_W'($urandom());
    sense_tuser  = AXIS_USER_W'($urandom());
  endtask

  task automatic wait_until(input int x);
    if (int'(cycle) > x) harness.fail($sformatf("bench is past cycle %0d", x));
    while (int'(cycle) < x) step();
  endtask

  // Expected plane event and counter pulses of a beat taken in port cycle p
  function automatic void expect_event(input int p, input plane_evt_t event_word);
    expected.push_back(event_word);
    expected_at.push_back(p + CommitDelay);
  endfunction

  // A transfer that fails its own round: one event, one XFER_ERRORS pulse, and the round ends
  function automatic void fail_transfer(input int unsigned c, input gen_t gen,
                                        input int unsigned level, input xfer_status_e status,
                                        input int p);
    expect_event(p, '{ctx_id_t'(c), gen, LEVEL_W'(level), status, '0, '0, 1'b0});
    exp_xfer_at.push_back(p + CommitDelay + 1);
    stop_live(c, p + CommitDelay + 1);
  endfunction

  // Send one transfer and predict every beat at its commit stage. early_last ends it at that data
  // beat, and missing_extra sends that many beats past the CRC beat before TLAST. live_stop, when
  // given, ends the round in the cycle that many cycles after the first beat, which is then sent
  // at start_at or ten cycles from now.
  task automatic send_plane(input int unsigned c, input gen_t gen, input int unsigned level,
                            input plane_t plane, input logic bad_crc, input int early_last,
                            input int missing_extra, input int live_stop = Never,
                            input int start_at = -1);
    read_tag_t tag;
    crc_t crc;
    beat_fate_e fate;
    int unsigned b;
    int unsigned written;
    int unsigned sent;
    int unsigned stale;
    int first_port;
    int events_before;
    tag.ctx = ctx_id_t'(c);
    tag.gen = gen;
    crc = plane_crc(plane);
    if (bad_crc) crc = crc ^ (32'h1 << $urandom_range(31));
    b = (level < MAX_PLANES) ? m_pbuf[c][level] : 0;
    fate = BEAT_TAKEN;
    written = 0;
    sent = 0;
    stale = 0;
    first_port = 0;
    events_before = expected.size();

    // Place the first beat against the stop
    if (live_stop != Never && start_at < 0) start_at = int'(cycle) + 10;
    if (live_stop != Never) stop_live(c, start_at + live_stop);
    if (start_at >= 0) begin
      idle_stream();
      wait_until(start_at);
    end

    for (int i = 0; i <= int'(DataBeats) + missing_extra; i++) begin
      beat_t data;
      logic last;
      int p;
      if (i < int'(DataBeats)) begin
        data = plane[i];
        last = (early_last == i);
      end else if (i == int'(DataBeats)) begin
        data = {random_beat() & ~beat_t'(32'hFFFF_FFFF), crc};
        last = (missing_extra == 0);
      end else begin
        data = random_beat();
        last = (i == int'(DataBeats) + missing_extra);
      end
      drive_beat(data, last, tag, LEVEL_W'(level), (i == 0) && (start_at >= 0));
      p = last_port;
      sent++;
      if (i == 0) first_port = p;
      if (gen == m_gen[c] && p + CommitDelay > m_commit_max[c]) m_commit_max[c] = p + CommitDelay;

      // Classify the first beat, then commit every beat
      if (i == 0) begin
        if (!tag_live(c, gen, p + 1) || !tag_live(c, gen, p + CommitDelay)) begin
          fate = BEAT_STALE;
        end else if (!has_plane(c, level)) begin
          fail_transfer(c, gen, level, XFER_LEVEL_ERR, p);
          fate = BEAT_DROPPED;
        end else if (m_seen[c][level]) begin
          fail_transfer(c, gen, level, XFER_DUP_PLANE, p);
          fate = BEAT_DROPPED;
        end else begin
          m_seen[c][level] = 1'b1;
        end
      end else if (fate == BEAT_TAKEN && !tag_live(c, gen, p + CommitDelay)) begin
        fate = BEAT_STALE;
      end
      if (fate == BEAT_STALE) begin
        exp_stale_at.push_back(p + CommitDelay + 1);
        stale++;
      end

      if (fate == BEAT_TAKEN && i < int'(DataBeats) && last) begin
        // The word under a framing error may be written or not
        buf_known[b][i/2] = 1'b0;
        fail_transfer(c, gen, level, XFER_FRAME_ERR, p);
        fate = BEAT_DROPPED;
      end else if (fate == BEAT_TAKEN && i < int'(DataBeats) && (i % 2 == 1)) begin
        buf_known[b][i/2] = 1'b1;
        buf_word[b][i/2]  = {plane[i], plane[i-1]};
        written++;
      end else if (fate == BEAT_TAKEN && i == int'(DataBeats)) begin
        if (!last) begin
          fail_transfer(c, gen, level, XFER_FRAME_ERR, p);
          fate = BEAT_DROPPED;
        end else if (bad_crc) begin
          fail_transfer(c, gen, level, XFER_CRC_ERR, p);
        end else begin
          int unsigned ones;
          int unsigned zeros;
          logic counted;
          logic erased;
          plane_evt_t intact;
          // Zeros of the hard and neighbor planes only, erased pages from the hard plane only
          ones    = plane_ones(plane);
          zeros   = CW_BITS - ones;
          counted = (level == 0) || (level == PLANE_NEIGHBOR);
          erased  = counted && (zeros <= ErasedThreshold);
          intact.ctx    = tag.ctx;
          intact.gen    = gen;
          intact.level  = LEVEL_W'(level);
          intact.status = XFER_OK;
          intact.ones   = ONES_W'(ones);
          intact.zeros  = counted ? ONES_W'(zeros) : '0;
          intact.erased = erased;
          expect_event(p, intact);
          if (erased && (level == 0)) exp_erased_at.push_back(p + CommitDelay + 1);
          m_intact[c][level] = 1'b1;
          if (m_rsp_port[c] >= 0 && m_intact[c] == round_planes(c))
            stop_live(c, p + CommitDelay + 1);
        end
      end
      if (last) break;
    end
    idle_stream();
    if (written != 0 && written != PLANE_WORDS) part_planes++;

    // Say what the model expects of a placed transfer
    if (start_at >= 0) begin
      string outcome;
      xfer_status_e last_status;
      outcome = "no event";
      if (expected.size() != events_before) begin
        last_status = expected[$].status;
        outcome = last_status.name();
      end
      $display(
          "[%0d] context %0d level %0d from cycle %0d, live up to cycle %0d: %0d of %0d beats stale, %0d words written, %s",
          cycle, c, level, first_port, m_live_end[c] - 1, stale, sent, written, outcome);
    end
  endtask

  // Put the levels in a random order
  function automatic void shuffle_levels(output int unsigned order[MAX_LEVELS]);
    foreach (order[l]) order[l] = l;
    for (int l = MAX_LEVELS - 1; l > 0; l--) begin
      int unsigned other;
      int unsigned held;
      other = $urandom_range(l);
      held = order[l];
      order[l] = order[other];
      order[other] = held;
    end
  endfunction

  task automatic send_random(input int unsigned c, input int unsigned level);
    plane_t plane;
    make_plane(plane, -1);
    send_plane(c, m_gen[c], level, plane, 1'b0, -1, 0);
  endtask

  // Read one word through the mapper port (0) or the estimator port (1)
  task automatic read_word(input int unsigned port, input logic [MAX_PLANES-1:0] enables,
                           input round_pbufs_t pbufs, input int unsigned w,
                           output logic [MAX_PLANES-1:0][PLANE_WORD_W-1:0] data,
                           output crc_t [MAX_PLANES-1:0] crcs);
    if (port == 0) begin
      map_rd.req_valid    = 1'b1;
      map_rd.req_level_en = enables;
      map_rd.req_pbuf     = pbufs;
      map_rd.req_addr     = word_addr_t'(w);
      step();
      map_rd.req_valid = 1'b0;
      step();
      @(negedge clk);
      if (!map_rd.rsp_valid) harness.fail("mapper response missing");
      data = map_rd.rsp_data;
      crcs = map_rd.rsp_crc;
    end else begin
      est_rd.req_valid    = 1'b1;
      est_rd.req_level_en = enables;
      est_rd.req_pbuf     = pbufs;
      est_rd.req_addr     = word_addr_t'(w);
      step();
      est_rd.req_valid = 1'b0;
      step();
      @(negedge clk);
      if (!est_rd.rsp_valid) harness.fail("estimator response missing");
      data = est_rd.rsp_data;
      crcs = est_rd.rsp_crc;
    end
  endtask

  // Compare the enabled slots of a word with the words the model holds
  function automatic int unsigned check_word(
      input int unsigned port, input logic [MAX_PLANES-1:0] enables, input round_pbufs_t pbufs,
      input int unsigned w, input logic [MAX_PLANES-1:0][PLANE_WORD_W-1:0] data,
      input crc_t [MAX_PLANES-1:0] crcs);
    int unsigned checked;
    checked = 0;
    for (int l = 0; l < MAX_PLANES; l++) begin
      if (enables[l]) begin
        logic [PLANE_WORD_W-1:0] want;
        want = buf_word[pbufs[l]][w];
        if (data[l] !== want)
          harness.fail($sformatf(
                       "port %0d slot %0d buffer %0d word %0d data differs got %h want %h",
                       port,
                       l,
                       pbufs[l],
                       w,
                       data[l],
                       want
                       ));
        if (crcs[l] !== word_crc(want))
          harness.fail($sformatf(
                       "port %0d slot %0d buffer %0d word %0d CRC differs", port, l, pbufs[l], w));
        checked++;
      end
    end
    return checked;
  endfunction

  // Read words back through both ports and check data and CRC
  task automatic read_back(input int unsigned pass);
    int unsigned checked;
    checked = 0;
    for (int w = 0; w < PLANE_WORDS; w++) begin
      for (int port = 0; port < 2; port++) begin
        logic [MAX_PLANES-1:0] enables;
        round_pbufs_t pbufs;
        logic [MAX_PLANES-1:0][PLANE_WORD_W-1:0] data;
        crc_t [MAX_PLANES-1:0] crcs;
        for (int l = 0; l < MAX_PLANES; l++) begin
          pbufs[l]   = pbuf_id_t'($urandom_range(NumBufs - 1));
          enables[l] = buf_known[pbufs[l]][w] && ($urandom_range(3) != 0);
        end
        read_word(port, enables, pbufs, w, data, crcs);
        checked += check_word(port, enables, pbufs, w, data, crcs);
      end
    end
    $display("[%0d] read-back %0d: %0d words checked", cycle, pass, checked);
  endtask

  // Read every known word of the given buffers through the mapper port
  task automatic read_buffers(input round_pbufs_t pbufs, input logic [MAX_PLANES-1:0] slots);
    int unsigned checked;
    checked = 0;
    for (int w = 0; w < PLANE_WORDS; w++) begin
      logic [MAX_PLANES-1:0] enables;
      logic [MAX_PLANES-1:0][PLANE_WORD_W-1:0] data;
      crc_t [MAX_PLANES-1:0] crcs;
      for (int l = 0; l < MAX_PLANES; l++) enables[l] = slots[l] && buf_known[pbufs[l]][w];
      if (enables == '0) continue;
      read_word(0, enables, pbufs, w, data, crcs);
      checked += check_word(0, enables, pbufs, w, data, crcs);
    end
    $display("[%0d] read-back of buffers %p: %0d words checked", cycle, pbufs, checked);
  endtask

  // Say whether every word of a buffer is known
  function automatic logic buffer_known(input int unsigned b);
    for (int w = 0; w < PLANE_WORDS; w++) if (!buf_known[b][w]) return 1'b0;
    return 1'b1;
  endfunction

  // Read every word of a round through both ports, each plane in its own slot as the mapper and
  // the estimator ask for it, and fail unless every plane of the round was stored and read
  task automatic read_round(input int unsigned c);
    logic [MAX_PLANES-1:0] enables;
    int unsigned checked;
    checked = 0;
    for (int l = 0; l < MAX_PLANES; l++) begin
      enables[l] = has_plane(c, l) && buffer_known(m_pbuf[c][l]);
      if (has_plane(c, l) && !enables[l])
        harness.fail($sformatf("context %0d plane %0d not stored before its read-back", c, l));
    end
    for (int w = 0; w < PLANE_WORDS; w++) begin
      for (int port = 0; port < 2; port++) begin
        logic [MAX_PLANES-1:0][PLANE_WORD_W-1:0] data;
        crc_t [MAX_PLANES-1:0] crcs;
        read_word(port, enables, m_pbuf[c], w, data, crcs);
        checked += check_word(port, enables, m_pbuf[c], w, data, crcs);
        nbr_words_checked += enables[PLANE_NEIGHBOR] + enables[PLANE_PARITY];
      end
    end
    $display("[%0d] read-back of context %0d, planes %b: %0d words checked", cycle, c, enables,
             checked);
  endtask

  // Read two rounds at once, one through each port, every plane in its own slot
  task automatic read_both(input int unsigned map_ctx, input int unsigned est_ctx);
    logic [MAX_PLANES-1:0] map_en;
    logic [MAX_PLANES-1:0] est_en;
    int unsigned checked;
    checked = 0;
    for (int l = 0; l < MAX_PLANES; l++) begin
      map_en[l] = has_plane(map_ctx, l);
      est_en[l] = has_plane(est_ctx, l);
    end
    for (int w = 0; w < PLANE_WORDS; w++) begin
      map_rd.req_valid    = 1'b1;
      map_rd.req_level_en = map_en;
      map_rd.req_pbuf     = m_pbuf[map_ctx];
      map_rd.req_addr     = word_addr_t'(w);
      est_rd.req_valid    = 1'b1;
      est_rd.req_level_en = est_en;
      est_rd.req_pbuf     = m_pbuf[est_ctx];
      est_rd.req_addr     = word_addr_t'(PLANE_WORDS - 1 - w);
      step();
      map_rd.req_valid = 1'b0;
      est_rd.req_valid = 1'b0;
      step();
      @(negedge clk);
      if (!map_rd.rsp_valid || !est_rd.rsp_valid) harness.fail("response missing on a shared read");
      checked += check_word(0, map_en, m_pbuf[map_ctx], w, map_rd.rsp_data, map_rd.rsp_crc);
      checked += check_word(
          1, est_en, m_pbuf[est_ctx], PLANE_WORDS - 1 - w, est_rd.rsp_data, est_rd.rsp_crc
      );
      nbr_words_checked += map_en[PLANE_NEIGHBOR] + map_en[PLANE_PARITY];
      nbr_words_checked += est_en[PLANE_NEIGHBOR] + est_en[PLANE_PARITY];
    end
    $display("[%0d] read-back of context %0d and %0d at once: %0d words checked", cycle, map_ctx,
             est_ctx, checked);
  endtask

  // Planes of a round in sending order: the page's levels upward and then the neighbor and
  // parity planes, or the parity and neighbor planes first and the levels downward
  function automatic plane_list_t round_order(input int unsigned c, input logic nbr_first);
    plane_list_t order;
    for (int l = 0; l < int'(m_sense[c]); l++) order.push_back(l);
    if (m_nbr[c]) begin
      order.push_back(PLANE_NEIGHBOR);
      order.push_back(PLANE_PARITY);
    end
    if (nbr_first) order.reverse();
    return order;
  endfunction

  // Send a round's planes in order. The plane at special_level has the given zeros, and a bad
  // CRC or an early TLAST when asked.
  task automatic send_round(input int unsigned c, input logic nbr_first,
                            input int unsigned special_level, input int special_zeros,
                            input logic special_crc = 1'b0, input int special_last = -1);
    plane_list_t order;
    plane_t plane;
    order = round_order(c, nbr_first);
    foreach (order[i]) begin
      logic special;
      special = (order[i] == special_level);
      make_plane(plane, special ? special_zeros : -1);
      send_plane(c, m_gen[c], order[i], plane, special && special_crc, special ? special_last : -1,
                 0);
    end
  endtask

  // Send one faulty plane ahead of or behind a round's own planes
  task automatic send_faulty(input int unsigned c, input logic nbr_first, input int unsigned level,
                             input logic bad_crc, input int early_last);
    plane_t plane;
    make_plane(plane, -1);
    if (nbr_first) send_plane(c, m_gen[c], level, plane, bad_crc, early_last, 0);
    send_round(c, nbr_first, MAX_PLANES, -1);
    if (!nbr_first) send_plane(c, m_gen[c], level, plane, bad_crc, early_last, 0);
  endtask

  // Distinct buffers for the six planes of a round
  function automatic round_pbufs_t spread_pbufs(input int unsigned first);
    round_pbufs_t pbufs;
    for (int l = 0; l < MAX_PLANES; l++) pbufs[l] = pbuf_id_t'((MAX_PLANES * first + l) % NumBufs);
    return pbufs;
  endfunction

  // Neighbor rounds, their errors and their erased rows, in one plane order
  task automatic neighbor_cases(input logic nbr_first);
    plane_list_t order1;
    plane_list_t order2;
    plane_t plane;
    if (nbr_first) $display("[%0d] neighbor rounds, parity and neighbor planes first", cycle);
    else $display("[%0d] neighbor rounds, page planes first", cycle);

    // Three-level and four-level neighbor rounds, interleaved, read back through both ports
    reopen(0, SENSE_SOFT3, 1'b1, spread_pbufs(0));
    reopen(1, SENSE_SOFT4, 1'b1, spread_pbufs(1));
    order1 = round_order(0, nbr_first);
    order2 = round_order(1, nbr_first);
    $display("[%0d] plane order %p and %p", cycle, order1, order2);
    for (int i = 0; i < order2.size(); i++) begin
      if (i < order1.size()) send_random(0, order1[i]);
      send_random(1, order2[i]);
    end
    settle();
    read_round(0);
    read_round(1);
    read_both(1, 0);

    // Neighbor rows at 0, threshold and threshold + 1 zeros beside an intact hard plane, then an
    // erased hard plane beside an intact neighbor plane
    $display("[%0d] erased neighbor rows", cycle);
    reopen(2, SENSE_SOFT3, 1'b1, spread_pbufs(2));
    send_round(2, nbr_first, PLANE_NEIGHBOR, 0);
    reopen(2, SENSE_SOFT4, 1'b1, spread_pbufs(2));
    send_round(2, nbr_first, PLANE_NEIGHBOR, ErasedThreshold);
    reopen(2, SENSE_SOFT3, 1'b1, spread_pbufs(2));
    send_round(2, nbr_first, PLANE_NEIGHBOR, ErasedThreshold + 1);
    reopen(3, SENSE_SOFT4, 1'b1, spread_pbufs(3));
    send_round(3, nbr_first, 0, 0);

    // Planes the round does not have
    $display("[%0d] planes outside the round", cycle);
    reopen(4, SENSE_SOFT4, 1'b0, spread_pbufs(4));
    send_faulty(4, nbr_first, PLANE_NEIGHBOR, 1'b0, -1);
    reopen(5, SENSE_SOFT3, 1'b0, spread_pbufs(5));
    send_faulty(5, nbr_first, PLANE_PARITY, 1'b0, -1);
    reopen(6, SENSE_SOFT3, 1'b1, spread_pbufs(6));
    send_faulty(6, nbr_first, MAX_PLANES, 1'b0, -1);
    reopen(7, SENSE_SOFT4, 1'b1, spread_pbufs(7));
    send_faulty(7, nbr_first, MAX_PLANES + 1, 1'b0, -1);
    reopen(8, SENSE_SOFT3, 1'b1, spread_pbufs(8));
    send_faulty(8, nbr_first, MAX_LEVELS - 1, 1'b0, -1);

    // Neighbor and parity planes twice
    $display("[%0d] duplicate neighbor and parity planes", cycle);
    reopen(9, SENSE_SOFT4, 1'b1, spread_pbufs(9));
    send_faulty(9, nbr_first, PLANE_NEIGHBOR, 1'b0, -1);
    reopen(10, SENSE_SOFT3, 1'b1, spread_pbufs(10));
    send_faulty(10, nbr_first, PLANE_PARITY, 1'b0, -1);

    // Neighbor and parity planes that fail their CRC or end early, the round's other planes
    // then stale
    $display("[%0d] neighbor and parity transfer errors", cycle);
    reopen(11, SENSE_SOFT3, 1'b1, spread_pbufs(11));
    send_round(11, nbr_first, PLANE_NEIGHBOR, 0, 1'b1);
    reopen(9, SENSE_SOFT4, 1'b1, spread_pbufs(9));
    send_round(9, nbr_first, PLANE_PARITY, -1, 1'b1);
    reopen(10, SENSE_SOFT4, 1'b1, spread_pbufs(10));
    send_round(10, nbr_first, PLANE_NEIGHBOR, ErasedThreshold, 1'b0, $urandom_range(DataBeats - 1));

    // Late neighbor planes of a round whose context now holds a plain round
    $display("[%0d] stale neighbor planes", cycle);
    reopen(0, SENSE_SOFT3, 1'b1, spread_pbufs(0));
    send_random(0, nbr_first ? PLANE_PARITY : 0);
    reopen(0, SENSE_SOFT3, 1'b0, spread_pbufs(0));
    make_plane(plane, -1);
    send_plane(0, m_gen[0] - 1'b1, PLANE_NEIGHBOR, plane, 1'b0, -1, 0);
    send_random(0, PLANE_PARITY);
    send_round(0, nbr_first, MAX_PLANES, -1);
    settle();
  endtask

  // A tag that stops being live from five cycles before to five cycles after a transfer's first
  // beat: at the first beat's classification (p + 1) and commit (p + 4) stages and just after
  task automatic edge_first_beat();
    plane_t plane;
    $display("[%0d] tag ends around the first beat", cycle);
    gap_percent = 0;
    for (int d = -5; d <= 5; d++) begin
      int unsigned c;
      c = (d + 5) % NumCtx;
      reopen(c, SENSE_HARD, 1'b0, spread_pbufs(c));
      make_plane(plane, -1);
      send_plane(c, m_gen[c], 0, plane, 1'b0, -1, 0, d);
    end

    // A transfer that fails its own round against one whose round ended through another item
    $display("[%0d] level error against an end by another item", cycle);
    for (int d = 3; d <= 6; d++) begin
      reopen(d, SENSE_SOFT2, 1'b0, spread_pbufs(d));
      make_plane(plane, -1);
      send_plane(d, m_gen[d], 2, plane, 1'b0, -1, 0, d);
      send_random(d, 0);
    end
    $display("[%0d] duplicate plane against an end by another item", cycle);
    for (int d = 4; d <= 5; d++) begin
      reopen(d, SENSE_SOFT2, 1'b0, spread_pbufs(d));
      send_random(d, 1);
      make_plane(plane, -1);
      send_plane(d, m_gen[d], 1, plane, 1'b0, -1, 0, d);
    end
    settle();
  endtask

  // A tag that stops being live in mid-transfer, around the last data word and the CRC beat
  task automatic edge_mid_transfer();
    plane_t plane;
    int stops[7] = '{6, 7, 150, 292, 293, 294, 295};
    $display("[%0d] tag ends in mid-transfer", cycle);
    gap_percent = 0;
    foreach (stops[n]) begin
      reopen(n, SENSE_HARD, 1'b0, spread_pbufs(n));
      make_plane(plane, -1);
      send_plane(n, m_gen[n], 0, plane, 1'b0, -1, 0, stops[n]);
    end
    settle();
    foreach (stops[n]) read_buffers(spread_pbufs(n), 6'b000001);

    // Failing beats at the edge: a CRC error and a missing TLAST, each committed just before and
    // just after its round ends through another item
    $display("[%0d] CRC and framing errors at the end of the round", cycle);
    for (int n = 0; n < 2; n++) begin
      reopen(8 + n, SENSE_HARD, 1'b0, spread_pbufs(8 + n));
      make_plane(plane, -1);
      send_plane(8 + n, m_gen[8+n], 0, plane, 1'b1, -1, 0, 294 + n);
      reopen(10 + n, SENSE_HARD, 1'b0, spread_pbufs(10 + n));
      make_plane(plane, -1);
      send_plane(10 + n, m_gen[10+n], 0, plane, 1'b0, -1, 3, 294 + n);
    end
    settle();
  endtask

  // A plane sent again 1 to 8 cycles after the TLAST that completed its round, once as the last
  // plane and once as the first
  task automatic edge_replay();
    plane_t plane;
    $display("[%0d] planes replayed after their round completed", cycle);
    gap_percent = 0;
    for (int k = 1; k <= 8; k++) begin
      int unsigned c;
      int done;
      c = k % NumCtx;
      reopen(c, SENSE_SOFT2, 1'b0, spread_pbufs(c));
      take_response(c, 1'b1);
      send_random(c, 0);
      send_random(c, 1);
      done = last_port;
      if (m_live_end[c] != done + CommitDelay + 1)
        harness.fail($sformatf("bench model did not complete context %0d", c));
      make_plane(plane, -1);
      send_plane(c, m_gen[c], (k % 2 == 1) ? 1 : 0, plane, 1'b0, -1, 0, Never, done + k);
      settle();
      read_round(c);
    end

    // A round completed by its response after the planes, then a replay
    reopen(9, SENSE_HARD, 1'b0, spread_pbufs(9));
    send_random(9, 0);
    step();
    take_response(9, 1'b1);
    make_plane(plane, -1);
    send_plane(9, m_gen[9], 0, plane, 1'b0, -1, 0, Never, int'(cycle) + 2);
    settle();
    read_round(9);
  endtask

  // An erased hard plane and a neighbor plane whose round ends 1 to 7 cycles after their TLAST
  task automatic edge_erased_end();
    plane_t plane;
    $display("[%0d] erased hard planes and neighbor planes, round ending after TLAST", cycle);
    gap_percent = 0;
    for (int d = 1; d <= 7; d++) begin
      int unsigned c;
      c = d % NumCtx;
      reopen(c, SENSE_HARD, 1'b0, spread_pbufs(c));
      make_plane(plane, (d % 2 == 1) ? 0 : int'(ErasedThreshold));
      send_plane(c, m_gen[c], 0, plane, 1'b0, -1, 0, int'(DataBeats) + d);
      reopen(c, SENSE_SOFT3, 1'b1, spread_pbufs(c));
      send_random(c, 0);
      send_random(c, PLANE_PARITY);
      make_plane(plane, (d % 2 == 1) ? int'(ErasedThreshold) : -1);
      send_plane(c, m_gen[c], PLANE_NEIGHBOR, plane, 1'b0, -1, 0, int'(DataBeats) + d);
      settle();
      read_buffers(m_pbuf[c], 6'b010001);
    end
  endtask

  // A round that ends in mid-transfer and a context opened again at once, the old beats still
  // arriving, then the new round's plane of the same level on the same buffers
  task automatic edge_reopen();
    plane_t plane;
    read_tag_t tag;
    $display("[%0d] context opened again under a late transfer", cycle);
    gap_percent = 0;
    reopen(3, SENSE_SOFT2, 1'b0, spread_pbufs(3));
    send_random(3, 0);
    tag.ctx = 4'd3;
    tag.gen = m_gen[3];
    make_plane(plane, -1);
    stop_live(3, int'(cycle) + 20);
    for (int i = 0; i < 200; i++) begin
      logic taken;
      int   p;
      if (int'(cycle) == m_live_end[3]) begin
        open_now(3, m_gen[3] + 1'b1, SENSE_SOFT2, 1'b0, spread_pbufs(3));
        $display("[%0d] context 3 opened again at beat %0d of the old transfer", cycle, i);
      end
      drive_beat(plane[i], 1'b0, tag, 1, 1'b1);
      p = last_port;
      taken = tag_live(3, tag.gen, p + 1) && tag_live(3, tag.gen, p + CommitDelay);
      if (i == 0 && !taken) harness.fail("bench did not take the first beat of the old transfer");
      if (!taken) exp_stale_at.push_back(p + CommitDelay + 1);
      if (taken && i == 0) m_seen[3][1] = 1'b1;
      if (taken && (i % 2 == 1)) begin
        buf_known[m_pbuf[3][1]][i/2] = 1'b1;
        buf_word[m_pbuf[3][1]][i/2]  = {plane[i], plane[i-1]};
      end
    end
    drive_beat(random_beat(), 1'b1, tag, 1, 1'b1);
    exp_stale_at.push_back(last_port + CommitDelay + 1);
    idle_stream();
    settle();
    read_buffers(m_pbuf[3], 6'b000011);
    send_random(3, 1);
    send_random(3, 0);
    settle();
    read_round(3);

    // A first beat in the cycle after the open, on a context whose old round just ended
    end_round(4);
    wait_over(4);
    step();
    open_now(4, m_gen[4] + 1'b1, SENSE_HARD, 1'b0, spread_pbufs(4));
    step();
    make_plane(plane, -1);
    send_plane(4, m_gen[4], 0, plane, 1'b0, -1, 0, Never, int'(cycle));
    settle();
    read_round(4);
  endtask

  // Random rounds that end through responses, time-outs, their own errors and other items
  task automatic random_traffic(input int unsigned count);
    plane_t plane;
    $display("[%0d] random traffic", cycle);
    gap_percent = 20;
    for (int n = 0; n < count; n++) begin
      int unsigned c;
      int unsigned kind;
      gen_t gen;
      int unsigned level;
      logic bad_crc;
      int early_last;
      int missing_extra;
      int live_stop;
      c = $urandom_range(NumCtx - 1);
      kind = $urandom_range(9);
      if (round_over(c) || (kind == 0)) begin
        sense_count_e sense;
        round_pbufs_t pbufs;
        logic nbr;
        int timeout;
        sense = sense_count_e'($urandom_range(1, MAX_LEVELS));
        nbr   = (sense >= SENSE_SOFT3) && ($urandom_range(1) == 1);
        for (int l = 0; l < MAX_PLANES; l++) pbufs[l] = pbuf_id_t'($urandom_range(NumBufs - 1));
        timeout = ($urandom_range(1) == 0) ? -1 : int'($urandom_range(100, 1500));
        reopen(c, sense, nbr, pbufs, timeout);
      end
      if (kind == 1) begin
        step();
        take_response(c, $urandom_range(3) != 0);
      end
      // Levels 0 to 3 mostly, and every so often a plane of 4 to 7
      gen = m_gen[c];
      if ($urandom_range(7) == 0) gen = gen - 1'b1;
      level = $urandom_range(MAX_LEVELS - 1);
      if ($urandom_range(3) == 0) level = $urandom_range(MAX_LEVELS, 2 ** LEVEL_W - 1);
      bad_crc = ($urandom_range(9) == 0);
      early_last = ($urandom_range(9) == 0) ? int'($urandom_range(DataBeats - 1)) : -1;
      missing_extra = ($urandom_range(19) == 0) ? int'($urandom_range(1, 3)) : 0;
      live_stop = ($urandom_range(5) == 0) ? int'($urandom_range(DataBeats + 8)) - 5 : Never;
      make_plane(plane, ($urandom_range(9) == 0) ? int'($urandom_range(ErasedThreshold + 1)) : -1);
      send_plane(c, gen, level, plane, bad_crc, early_last, missing_extra, live_stop);
    end
    settle();
  endtask

  // Flip one stored bit and check that the word's CRC no longer matches
  task automatic flip_and_check();
    int unsigned b;
    int unsigned w;
    logic [PLANE_WORD_W-1:0] data;
    crc_t crc;
    b = 0;
    w = 0;
    while (!buf_known[b][w]) begin
      w = (w + 1) % PLANE_WORDS;
      if (w == 0) b++;
    end
    step();
    poke_valid = 1'b1;
    poke_buf   = b;
    poke_addr  = w;
    poke_bit   = $urandom_range(EntryW - 1);
    step();
    poke_valid = 1'b0;
    step();
    map_rd.req_valid    = 1'b1;
    map_rd.req_level_en = MAX_LEVELS'(1);
    map_rd.req_pbuf     = {pbuf_id_t'(0), pbuf_id_t'(0), pbuf_id_t'(0), pbuf_id_t'(b)};
    map_rd.req_addr     = word_addr_t'(w);
    step();
    map_rd.req_valid = 1'b0;
    step();
    @(negedge clk);
    data = map_rd.rsp_data[0];
    crc  = map_rd.rsp_crc[0];
    if (word_crc(data) === crc) harness.fail("flipped plane bit not caught by the word CRC");
    else $display("[%0d] flipped bit in buffer %0d word %0d caught by the word CRC", cycle, b, w);
    buf_known[b][w] = 1'b0;
  endtask

  // Compare two lists of pulse cycles
  function automatic void compare_pulses(input string what, input cycle_list_t want,
                                         input cycle_list_t got);
    int unsigned shown;
    shown = 0;
    if (got.size() != want.size())
      harness.fail($sformatf("%0d %s, expected %0d", got.size(), what, want.size()));
    for (int i = 0; i < want.size() && i < got.size(); i++) begin
      if (got[i] != want[i]) begin
        if (shown < 3)
          harness.fail($sformatf("%s %0d in cycle %0d, expected %0d", what, i, got[i], want[i]));
        shown++;
      end
    end
    if (shown > 3) harness.fail($sformatf("%0d more %s in other cycles", shown - 3, what));
  endfunction

  initial begin
    plane_t plane;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ingress: seed %0d", seed);
    gap_percent = 0;
    poke_valid = 1'b0;
    open_pulse = 1'b0;
    last_port = 0;
    stale_events_shown = 0;
    seen_top_ok = 0;
    seen_top_level_err = 0;
    seen_nbr_ok = 0;
    seen_nbr_erased = 0;
    seen_nbr_errors = 0;
    nbr_words_checked = 0;
    part_planes = 0;
    for (int c = 0; c < 16; c++) begin
      m_nbr[c] = 1'b0;
      m_seen[c] = '0;
      m_intact[c] = '0;
      m_gen[c] = '0;
      m_sense[c] = SENSE_NONE;
      m_pbuf[c] = '0;
      m_open_from[c] = Never;
      m_live_end[c] = 0;
      m_rsp_port[c] = -1;
      m_commit_max[c] = 0;
    end
    for (int b = 0; b < NumBufs; b++) for (int w = 0; w < PLANE_WORDS; w++) buf_known[b][w] = 1'b0;
    cfg = '0;
    cfg.erased_threshold = ErasedThreshold;
    rst_n = 1'b0;
    sense_tvalid = 1'b0;
    sense_tdata = '0;
    sense_tlast = 1'b0;
    sense_tid = '0;
    sense_tuser = '0;
    ctx_if.open_valid = 1'b0;
    ctx_if.open_ctx = '0;
    ctx_if.open_gen = '0;
    ctx_if.open_sense = SENSE_NONE;
    ctx_if.open_nbr = 1'b0;
    ctx_if.open_pbuf = '0;
    ctx_if.open_job = '0;
    ctx_if.close_valid = 1'b0;
    ctx_if.close_ctx = '0;
    map_rd.req_valid = 1'b0;
    map_rd.req_level_en = '0;
    map_rd.req_pbuf = '0;
    map_rd.req_addr = '0;
    est_rd.req_valid = 1'b0;
    est_rd.req_level_en = '0;
    est_rd.req_pbuf = '0;
    est_rd.req_addr = '0;
    repeat (5) step();
    rst_n = 1'b1;
    step();

    // Hard read, back to back with no gaps
    $display("[%0d] hard planes back to back", cycle);
    open_ctx(0, 4'd3, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd0});
    open_ctx(1, 4'd7, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd1});
    send_random(0, 0);
    send_random(1, 0);

    // Soft reads of two rounds interleaved by transfer, with gaps
    $display("[%0d] soft rounds interleaved", cycle);
    gap_percent = 10;
    open_ctx(2, 4'd1, SENSE_SOFT3, {4'd0, 4'd4, 4'd3, 4'd2});
    open_ctx(3, 4'd9, SENSE_SOFT2, {4'd0, 4'd0, 4'd6, 4'd5});
    send_random(2, 1);
    send_random(3, 0);
    send_random(2, 0);
    send_random(3, 1);
    send_random(2, 2);
    settle();
    read_back(0);

    // Transfer errors, each ending its round, so the planes after them are stale
    $display("[%0d] transfer errors", cycle);
    gap_percent = 5;
    open_ctx(4, 4'd2, SENSE_SOFT3, {4'd0, 4'd9, 4'd8, 4'd7});
    make_plane(plane, -1);
    send_plane(4, 4'd2, 0, plane, 1'b1, -1, 0);
    send_random(4, 1);
    open_ctx(5, 4'd5, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd10});
    make_plane(plane, -1);
    send_plane(5, 4'd5, 0, plane, 1'b0, $urandom_range(DataBeats - 1), 0);
    open_ctx(6, 4'd6, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd11});
    make_plane(plane, -1);
    send_plane(6, 4'd6, 0, plane, 1'b0, -1, $urandom_range(1, 4));
    open_ctx(7, 4'd7, SENSE_SOFT2, {4'd0, 4'd0, 4'd13, 4'd12});
    send_random(7, 2);
    open_ctx(8, 4'd8, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd14});
    send_random(8, 3);
    open_ctx(9, 4'd4, SENSE_SOFT2, {4'd0, 4'd0, 4'd1, 4'd15});
    send_random(9, 1);
    send_random(9, 1);
    send_random(9, 0);
    open_ctx(10, 4'd0, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd0});
    make_plane(plane, -1);
    send_plane(10, 4'd0, 0, plane, 1'b0, 0, 0);

    // Four-level rounds, planes in a random order, two rounds interleaved
    $display("[%0d] four-level rounds", cycle);
    gap_percent = 10;
    end_round(2);
    end_round(3);
    wait_over(2);
    wait_over(3);
    open_ctx(2, 4'd2, SENSE_SOFT4, {4'd1, 4'd6, 4'd3, 4'd2});
    open_ctx(3, 4'd10, SENSE_SOFT4, {4'd0, 4'd5, 4'd4, 4'd9});
    begin
      int unsigned order2[MAX_LEVELS];
      int unsigned order3[MAX_LEVELS];
      shuffle_levels(order2);
      shuffle_levels(order3);
      $display("[%0d] plane order %p and %p", cycle, order2, order3);
      for (int l = 0; l < MAX_LEVELS; l++) begin
        send_random(2, order2[l]);
        send_random(3, order3[l]);
      end
    end
    settle();
    read_back(2);

    // Level 3 in rounds of sense counts 1 to 3, twice in one of them, and a second level 3 in a
    // four-level round
    $display("[%0d] level 3 outside four-level rounds", cycle);
    end_round(2);
    end_round(3);
    end_round(4);
    wait_over(2);
    wait_over(3);
    wait_over(4);
    open_ctx(2, 4'd3, SENSE_SOFT3, {4'd0, 4'd1, 4'd6, 4'd3});
    open_ctx(3, 4'd11, SENSE_SOFT2, {4'd0, 4'd0, 4'd5, 4'd4});
    open_ctx(4, 4'd3, SENSE_SOFT4, {4'd8, 4'd7, 4'd9, 4'd2});
    send_random(2, 3);
    send_random(2, 0);
    send_random(2, 3);
    send_random(3, 0);
    send_random(3, 3);
    send_random(4, 0);
    send_random(4, 3);
    send_random(4, 3);

    // Unknown tags: context never opened, context past the table, context ended
    $display("[%0d] unknown and stale tags", cycle);
    send_random(11, 0);
    make_plane(plane, -1);
    send_plane(13, 4'd0, 0, plane, 1'b0, -1, 0);
    end_round(0);
    wait_over(0);
    make_plane(plane, -1);
    send_plane(0, 4'd3, 0, plane, 1'b0, -1, 0);

    // A round ended early while its late planes still arrive
    $display("[%0d] round ended early, context opened again", cycle);
    wait_over(5);
    open_ctx(5, 4'd1, SENSE_SOFT3, {4'd0, 4'd12, 4'd11, 4'd10});
    make_plane(plane, -1);
    send_plane(5, 4'd1, 0, plane, 1'b1, -1, 0);
    wait_over(5);
    open_ctx(5, 4'd2, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd13});
    make_plane(plane, -1);
    send_plane(5, 4'd1, 1, plane, 1'b0, -1, 0);
    send_random(5, 0);
    make_plane(plane, -1);
    send_plane(5, 4'd1, 2, plane, 1'b0, -1, 0);

    // Round ended under a transfer by another item
    $display("[%0d] round ended mid-transfer", cycle);
    wait_over(6);
    open_ctx(6, 4'd11, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd14});
    make_plane(plane, -1);
    send_plane(6, 4'd11, 0, plane, 1'b0, -1, 0, $urandom_range(6, DataBeats + 3));

    // Erased pages at 0, threshold and threshold + 1 zeros
    $display("[%0d] erased pages", cycle);
    gap_percent = 0;
    wait_over(7);
    open_ctx(7, 4'd3, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd7});
    make_plane(plane, 0);
    send_plane(7, 4'd3, 0, plane, 1'b0, -1, 0);
    end_round(7);
    wait_over(7);
    wait_over(8);
    open_ctx(7, 4'd4, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd8});
    open_ctx(8, 4'd9, SENSE_SOFT2, {4'd0, 4'd0, 4'd3, 4'd9});
    make_plane(plane, ErasedThreshold);
    send_plane(7, 4'd4, 0, plane, 1'b0, -1, 0);
    make_plane(plane, ErasedThreshold + 1);
    send_plane(8, 4'd9, 0, plane, 1'b0, -1, 0);
    make_plane(plane, 0);
    send_plane(8, 4'd9, 1, plane, 1'b0, -1, 0);

    // Open of one context in the cycle in which another stops being live
    $display("[%0d] open and end in one cycle", cycle);
    settle();
    wait_over(9);
    stop_live(8, int'(cycle) + 2);
    step();
    open_now(9, 4'd5, SENSE_HARD, 1'b0, {4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd6});
    if (m_live_end[8] != int'(cycle) + 1) harness.fail("bench did not end context 8 with the open");
    step();
    send_random(9, 0);
    send_random(8, 0);

    // Neighbor rounds in both plane orders
    neighbor_cases(1'b0);
    neighbor_cases(1'b1);

    // Edges of the commit point
    edge_first_beat();
    edge_mid_transfer();
    edge_replay();
    edge_erased_end();
    edge_reopen();

    random_traffic(24);
    read_back(1);
    flip_and_check();

    // Compare
    settle();
    if (observed.size() != expected.size()) begin
      harness.fail($sformatf("%0d plane events, expected %0d", observed.size(), expected.size()));
    end
    for (int i = 0; i < expected.size() && i < observed.size(); i++) begin
      if (observed[i] !== expected[i] || observed_at[i] != expected_at[i]) begin
        harness.fail($sformatf(
                     "event %0d: got ctx %0d gen %0d level %0d status %0d ones %0d zeros %0d erased %0d in cycle %0d, expected ctx %0d gen %0d level %0d status %0d ones %0d zeros %0d erased %0d in cycle %0d",
                     i,
                     observed[i].ctx,
                     observed[i].gen,
                     observed[i].level,
                     observed[i].status,
                     observed[i].ones,
                     observed[i].zeros,
                     observed[i].erased,
                     observed_at[i],
                     expected[i].ctx,
                     expected[i].gen,
                     expected[i].level,
                     expected[i].status,
                     expected[i].ones,
                     expected[i].zeros,
                     expected[i].erased,
                     expected_at[i]
                     ));
      end
    end
    compare_pulses("stale-beat pulses", exp_stale_at, seen_stale_at);
    compare_pulses("transfer-error pulses", exp_xfer_at, seen_xfer_at);
    compare_pulses("erased-page pulses", exp_erased_at, seen_erased_at);
    $display("[%0d] level 3: %0d planes stored, %0d level errors", cycle, seen_top_ok,
             seen_top_level_err);
    if (seen_top_ok == 0 || seen_top_level_err == 0)
      harness.fail("a level-3 plane or a level-3 level error was never seen");
    $display(
        "[%0d] neighbor and parity: %0d planes stored, %0d erased rows, %0d errors, %0d slots read back",
        cycle, seen_nbr_ok, seen_nbr_erased, seen_nbr_errors, nbr_words_checked);
    if (seen_nbr_ok == 0 || seen_nbr_erased == 0 || seen_nbr_errors == 0 || nbr_words_checked == 0)
      harness.fail(
          "a neighbor or parity plane, an erased row, an error or a read-back was never seen");
    $display("[%0d] %0d events, %0d stale beats, %0d transfer errors, %0d erased", cycle,
             observed.size(), seen_stale_at.size(), seen_xfer_at.size(), seen_erased_at.size());
    $display("[%0d] %0d events of stale tags presented, %0d planes written in part", cycle,
             stale_events_shown, part_planes);
    if (part_planes == 0) harness.fail("no plane was cut off in mid-transfer");
    harness.finish("mismatches");
  end

endmodule
