// Ingress unit test

module tb_ingress;
  import ndb_pkg::*;
  import ndb_tb_crc_pkg::*;

  localparam int unsigned NumCtx = 12;
  localparam int unsigned NumBufs = 16;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned DataBeats = XFER_DATA_BEATS;
  localparam int unsigned EntryW = PLANE_WORD_W + CRC_W;
  localparam int unsigned ErasedThreshold = 37;

  typedef logic [AXIS_DATA_W-1:0] beat_t;
  typedef beat_t plane_t[DataBeats];
  typedef pbuf_id_t [MAX_PLANES-1:0] round_pbufs_t;
  typedef int unsigned plane_list_t[$];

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

  // Model state
  int unsigned seed;
  int unsigned cycle;
  int unsigned gap_percent;
  logic m_open[16];
  gen_t m_gen[16];
  sense_count_e m_sense[16];
  logic m_nbr[16];
  round_pbufs_t m_pbuf[16];
  logic [MAX_PLANES-1:0] m_seen[16];
  logic m_failed[16];
  plane_evt_t expected[$];
  plane_evt_t observed[$];
  int unsigned exp_stale;
  int unsigned exp_xfer_errors;
  int unsigned exp_erased;
  int unsigned seen_stale;
  int unsigned seen_xfer_errors;
  int unsigned seen_erased;
  int unsigned seen_top_ok;
  int unsigned seen_top_level_err;
  int unsigned seen_nbr_ok;
  int unsigned seen_nbr_erased;
  int unsigned seen_nbr_errors;
  int unsigned nbr_words_checked;

  // Buffer contents the model trusts
  logic buf_known[NumBufs];
  plane_t buf_data[NumBufs];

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

  // Collect events at the falling edge, where every output is settled
  always @(negedge clk) begin
    if (rst_n) begin
      if (ctx_if.evt_valid) begin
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
      end
      seen_stale += events.stale_beat;
      seen_xfer_errors += events.xfer_error;
      seen_erased += events.erased_page;
      if (sense_tvalid && !sense_tready) harness.fail("TREADY low with TVALID high");
    end
  end

  // Drive the context port
  task automatic open_round(input int unsigned c, input gen_t gen, input sense_count_e sense,
                            input logic nbr, input round_pbufs_t pbufs);
    step();
    ctx_if.open_valid = 1'b1;
    ctx_if.open_ctx   = ctx_id_t'(c);
    ctx_if.open_gen   = gen;
    ctx_if.open_sense = sense;
    ctx_if.open_nbr   = nbr;
    ctx_if.open_pbuf  = pbufs;
    ctx_if.open_job   = job_id_t'($urandom());
    step();
    ctx_if.open_valid = 1'b0;
    m_open[c]   = 1'b1;
    m_gen[c]    = gen;
    m_sense[c]  = sense;
    m_nbr[c]    = nbr;
    m_pbuf[c]   = pbufs;
    m_seen[c]   = '0;
    m_failed[c] = 1'b0;
  endtask

  task automatic open_ctx(input int unsigned c, input gen_t gen, input sense_count_e sense,
                          input pbuf_id_t [MAX_LEVELS-1:0] pbufs);
    open_round(c, gen, sense, 1'b0, round_pbufs_t'(pbufs));
  endtask

  // Close a context if open and open it again with the next generation
  task automatic reopen(input int unsigned c, input sense_count_e sense, input logic nbr,
                        input round_pbufs_t pbufs);
    if (m_open[c]) close_ctx(c);
    open_round(c, m_gen[c] + 1'b1, sense, nbr, pbufs);
  endtask

  // Say whether a round has a plane
  function automatic logic has_plane(input int unsigned c, input int unsigned level);
    if (level < MAX_LEVELS) return level < int'(m_sense[c]);
    return m_nbr[c] && ((level == PLANE_NEIGHBOR) || (level == PLANE_PARITY));
  endfunction

  // Advance one cycle and drive just after the edge
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic settle();
    repeat (12) step();
  endtask

  task automatic close_ctx(input int unsigned c);
    settle();
    ctx_if.close_valid = 1'b1;
    ctx_if.close_ctx   = ctx_id_t'(c);
    step();
    ctx_if.close_valid = 1'b0;
    m_open[c] = 1'b0;
  endtask

  // Present one beat, with a random gap ahead of it
  task automatic drive_beat(input beat_t data, input logic last, input read_tag_t tag,
                            input logic [LEVEL_W-1:0] level);
    while ($urandom_range(
        99
    ) < gap_percent) begin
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

  // Send one transfer and predict its outcome. early_last ends it at that
  // data beat, missing_extra sends that many beats past the CRC beat before
  // TLAST, close_at closes its context in a gap before that data beat.
  task automatic send_plane(input int unsigned c, input gen_t gen, input int unsigned level,
                            input plane_t plane, input logic bad_crc, input int early_last,
                            input int missing_extra, input int close_at);
    read_tag_t tag;
    crc_t crc;
    logic known;
    logic accepted;
    int sent;
    tag.ctx = ctx_id_t'(c);
    tag.gen = gen;
    crc = plane_crc(plane);
    if (bad_crc) crc = crc ^ (32'h1 << $urandom_range(31));

    // Predict the first beat
    known = (c < NumCtx) && m_open[c];
    accepted = 1'b0;
    if (!known || (m_gen[c] != gen)) begin
      sent = 0;
    end else if (!has_plane(c, level)) begin
      report_error(c, gen, level, XFER_LEVEL_ERR);
    end else if (m_seen[c][level]) begin
      report_error(c, gen, level, XFER_DUP_PLANE);
    end else begin
      accepted = 1'b1;
      m_seen[c][level] = 1'b1;
      buf_known[m_pbuf[c][level]] = 1'b0;
    end

    for (int i = 0; i < DataBeats; i++) begin
      logic last;
      if (close_at == i) begin
        sense_tvalid = 1'b0;
        repeat (3) step();
        ctx_if.close_valid = 1'b1;
        ctx_if.close_ctx   = ctx_id_t'(c);
        step();
        ctx_if.close_valid = 1'b0;
        repeat (2) step();
        m_open[c] = 1'b0;
        if (accepted) accepted = 1'b0;
        known = 1'b0;
      end
      last = (early_last == i);
      drive_beat(plane[i], last, tag, LEVEL_W'(level));
      if (!known || (m_gen[c] != gen)) exp_stale++;
      if (last) begin
        idle_stream();
        if (accepted) report_error(c, gen, level, XFER_FRAME_ERR);
        return;
      end
    end

    // CRC beat, then any beats that a missing TLAST lets through
    drive_beat({random_beat() & ~beat_t'(32'hFFFF_FFFF), crc}, missing_extra == 0, tag,
               LEVEL_W'(level));
    if (!known || (m_gen[c] != gen)) exp_stale++;
    for (int i = 0; i < missing_extra; i++) begin
      drive_beat(random_beat(), i == missing_extra - 1, tag, LEVEL_W'(level));
      if (!known || (m_gen[c] != gen)) exp_stale++;
    end
    idle_stream();
    if (!accepted) return;
    if (missing_extra != 0) begin
      report_error(c, gen, level, XFER_FRAME_ERR);
    end else if (bad_crc) begin
      report_error(c, gen, level, XFER_CRC_ERR);
    end else begin
      int unsigned ones;
      int unsigned zeros;
      logic counted;
      logic erased;
      // Zeros of the hard and neighbor planes only, erased pages from the hard plane only
      ones    = plane_ones(plane);
      zeros   = CW_BITS - ones;
      counted = (level == 0) || (level == PLANE_NEIGHBOR);
      erased  = counted && (zeros <= ErasedThreshold);
      expected.push_back('{tag.ctx, gen, LEVEL_W'(level), XFER_OK, ONES_W'(ones),
                         counted ? ONES_W'(zeros) : '0, erased});
      if (erased && (level == 0)) exp_erased++;
      buf_known[m_pbuf[c][level]] = 1'b1;
      buf_data[m_pbuf[c][level]]  = plane;
    end
  endtask

  function automatic void report_error(input int unsigned c, input gen_t gen,
                                       input int unsigned level, input xfer_status_e status);
    // Count a failed round once, at its first failing transfer
    if (!m_failed[c]) begin
      exp_xfer_errors++;
      expected.push_back('{ctx_id_t'(c), gen, LEVEL_W'(level), status, '0, '0, 1'b0});
    end
    m_failed[c] = 1'b1;
  endfunction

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
    send_plane(c, m_gen[c], level, plane, 1'b0, -1, 0, -1);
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

  // Compare the enabled slots of a word with the planes the model holds
  function automatic int unsigned check_word(
      input int unsigned port, input logic [MAX_PLANES-1:0] enables, input round_pbufs_t pbufs,
      input int unsigned w, input logic [MAX_PLANES-1:0][PLANE_WORD_W-1:0] data,
      input crc_t [MAX_PLANES-1:0] crcs);
    int unsigned checked;
    checked = 0;
    for (int l = 0; l < MAX_PLANES; l++) begin
      if (enables[l]) begin
        logic [PLANE_WORD_W-1:0] want;
        want = {buf_data[pbufs[l]][2*w+1], buf_data[pbufs[l]][2*w]};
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
          enables[l] = buf_known[pbufs[l]] && ($urandom_range(3) != 0);
        end
        read_word(port, enables, pbufs, w, data, crcs);
        checked += check_word(port, enables, pbufs, w, data, crcs);
      end
    end
    $display("[%0d] read-back %0d: %0d words checked", cycle, pass, checked);
  endtask

  // Read every word of a round through both ports, each plane in its own slot as the mapper and
  // the estimator ask for it, and fail unless every plane of the round was stored and read
  task automatic read_round(input int unsigned c);
    logic [MAX_PLANES-1:0] enables;
    int unsigned checked;
    checked = 0;
    for (int l = 0; l < MAX_PLANES; l++) begin
      enables[l] = has_plane(c, l) && buf_known[m_pbuf[c][l]];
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
                 0, -1);
    end
  endtask

  // Send one faulty plane ahead of or behind a round's own planes
  task automatic send_faulty(input int unsigned c, input logic nbr_first, input int unsigned level,
                             input logic bad_crc, input int early_last);
    plane_t plane;
    make_plane(plane, -1);
    if (nbr_first) send_plane(c, m_gen[c], level, plane, bad_crc, early_last, 0, -1);
    send_round(c, nbr_first, MAX_PLANES, -1);
    if (!nbr_first) send_plane(c, m_gen[c], level, plane, bad_crc, early_last, 0, -1);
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
    // still stored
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
    close_ctx(0);
    open_ctx(0, m_gen[0] + 1'b1, SENSE_SOFT3, spread_pbufs(0));
    make_plane(plane, -1);
    send_plane(0, m_gen[0] - 1'b1, PLANE_NEIGHBOR, plane, 1'b0, -1, 0, -1);
    send_random(0, PLANE_PARITY);
    send_round(0, nbr_first, MAX_PLANES, -1);
    settle();
  endtask

  // Flip one stored bit and check that the word's CRC no longer matches
  task automatic flip_and_check();
    int unsigned b;
    int unsigned w;
    logic [PLANE_WORD_W-1:0] data;
    crc_t crc;
    b = 0;
    while (!buf_known[b]) b++;
    w = $urandom_range(PLANE_WORDS - 1);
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
    buf_known[b] = 1'b0;
  endtask

  initial begin
    plane_t plane;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ingress: seed %0d", seed);
    gap_percent = 0;
    poke_valid = 1'b0;
    exp_stale = 0;
    exp_xfer_errors = 0;
    exp_erased = 0;
    seen_stale = 0;
    seen_xfer_errors = 0;
    seen_erased = 0;
    seen_top_ok = 0;
    seen_top_level_err = 0;
    seen_nbr_ok = 0;
    seen_nbr_erased = 0;
    seen_nbr_errors = 0;
    nbr_words_checked = 0;
    for (int c = 0; c < 16; c++) begin
      m_open[c] = 1'b0;
      m_nbr[c] = 1'b0;
      m_failed[c] = 1'b0;
      m_seen[c] = '0;
      m_gen[c] = '0;
      m_sense[c] = SENSE_NONE;
    end
    for (int b = 0; b < NumBufs; b++) buf_known[b] = 1'b0;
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

    // Transfer errors
    $display("[%0d] transfer errors", cycle);
    gap_percent = 5;
    open_ctx(4, 4'd2, SENSE_SOFT3, {4'd0, 4'd9, 4'd8, 4'd7});
    make_plane(plane, -1);
    send_plane(4, 4'd2, 0, plane, 1'b1, -1, 0, -1);
    send_random(4, 1);
    open_ctx(5, 4'd5, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd10});
    make_plane(plane, -1);
    send_plane(5, 4'd5, 0, plane, 1'b0, $urandom_range(DataBeats - 1), 0, -1);
    open_ctx(6, 4'd6, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd11});
    make_plane(plane, -1);
    send_plane(6, 4'd6, 0, plane, 1'b0, -1, $urandom_range(1, 4), -1);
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
    send_plane(10, 4'd0, 0, plane, 1'b0, 0, 0, -1);

    // Four-level rounds, planes in a random order, two rounds interleaved
    $display("[%0d] four-level rounds", cycle);
    gap_percent = 10;
    close_ctx(2);
    close_ctx(3);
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
    close_ctx(2);
    close_ctx(3);
    close_ctx(4);
    open_ctx(2, 4'd3, SENSE_SOFT3, {4'd0, 4'd1, 4'd6, 4'd3});
    open_ctx(3, 4'd11, SENSE_SOFT2, {4'd0, 4'd0, 4'd5, 4'd4});
    open_ctx(4, 4'd3, SENSE_SOFT4, {4'd8, 4'd7, 4'd9, 4'd2});
    send_random(2, 3);
    send_random(2, 0);
    send_random(2, 3);
    send_random(3, 0);
    send_random(3, 3);
    send_random(4, 3);
    send_random(4, 3);
    send_random(4, 0);

    // Unknown tags: closed context, context past the table
    $display("[%0d] unknown and stale tags", cycle);
    send_random(11, 0);
    make_plane(plane, -1);
    send_plane(13, 4'd0, 0, plane, 1'b0, -1, 0, -1);
    close_ctx(0);
    make_plane(plane, -1);
    send_plane(0, 4'd3, 0, plane, 1'b0, -1, 0, -1);

    // A round closed early while its late planes still arrive
    $display("[%0d] round closed early, context reopened", cycle);
    open_ctx(5, 4'd1, SENSE_SOFT3, {4'd0, 4'd12, 4'd11, 4'd10});
    make_plane(plane, -1);
    send_plane(5, 4'd1, 0, plane, 1'b1, -1, 0, -1);
    close_ctx(5);
    open_ctx(5, 4'd2, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd13});
    make_plane(plane, -1);
    send_plane(5, 4'd1, 1, plane, 1'b0, -1, 0, -1);
    send_random(5, 0);
    make_plane(plane, -1);
    send_plane(5, 4'd1, 2, plane, 1'b0, -1, 0, -1);

    // Context closed under a transfer
    $display("[%0d] context closed mid-transfer", cycle);
    open_ctx(6, 4'd11, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd14});
    make_plane(plane, -1);
    send_plane(6, 4'd11, 0, plane, 1'b0, -1, 0, $urandom_range(1, DataBeats - 1));

    // Erased pages at 0, threshold and threshold + 1 zeros
    $display("[%0d] erased pages", cycle);
    gap_percent = 0;
    open_ctx(7, 4'd3, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd7});
    make_plane(plane, 0);
    send_plane(7, 4'd3, 0, plane, 1'b0, -1, 0, -1);
    close_ctx(7);
    open_ctx(7, 4'd4, SENSE_HARD, {4'd0, 4'd0, 4'd0, 4'd8});
    open_ctx(8, 4'd9, SENSE_SOFT2, {4'd0, 4'd0, 4'd3, 4'd9});
    make_plane(plane, ErasedThreshold);
    send_plane(7, 4'd4, 0, plane, 1'b0, -1, 0, -1);
    make_plane(plane, ErasedThreshold + 1);
    send_plane(8, 4'd9, 0, plane, 1'b0, -1, 0, -1);
    make_plane(plane, 0);
    send_plane(8, 4'd9, 1, plane, 1'b0, -1, 0, -1);

    // Open and close of different contexts in one cycle
    $display("[%0d] open and close in one cycle", cycle);
    settle();
    ctx_if.open_valid  = 1'b1;
    ctx_if.open_ctx    = ctx_id_t'(9);
    ctx_if.open_gen    = 4'd5;
    ctx_if.open_sense  = SENSE_HARD;
    ctx_if.open_nbr    = 1'b0;
    ctx_if.open_pbuf   = {4'd0, 4'd0, 4'd0, 4'd6};
    ctx_if.close_valid = 1'b1;
    ctx_if.close_ctx   = ctx_id_t'(8);
    step();
    ctx_if.open_valid  = 1'b0;
    ctx_if.close_valid = 1'b0;
    m_open[8]   = 1'b0;
    m_open[9]   = 1'b1;
    m_gen[9]    = 4'd5;
    m_sense[9]  = SENSE_HARD;
    m_nbr[9]    = 1'b0;
    m_pbuf[9]   = {4'd0, 4'd0, 4'd0, 4'd6};
    m_seen[9]   = '0;
    m_failed[9] = 1'b0;
    send_random(9, 0);
    send_random(8, 0);

    // Neighbor rounds in both plane orders
    neighbor_cases(1'b0);
    neighbor_cases(1'b1);

    // Random traffic
    $display("[%0d] random traffic", cycle);
    gap_percent = 20;
    for (int n = 0; n < 24; n++) begin
      int unsigned c;
      int unsigned kind;
      c = $urandom_range(NumCtx - 1);
      kind = $urandom_range(9);
      if (!m_open[c] || (kind == 0)) begin
        sense_count_e sense;
        round_pbufs_t pbufs;
        logic nbr;
        sense = sense_count_e'($urandom_range(1, MAX_LEVELS));
        nbr   = (sense >= SENSE_SOFT3) && ($urandom_range(1) == 1);
        for (int l = 0; l < MAX_PLANES; l++) pbufs[l] = pbuf_id_t'($urandom_range(NumBufs - 1));
        reopen(c, sense, nbr, pbufs);
      end
      // Levels 0 to 3 mostly, and every so often a plane of 4 to 7
      make_plane(plane, ($urandom_range(9) == 0) ? int'($urandom_range(ErasedThreshold + 1)) : -1);
      send_plane(c, ($urandom_range(7) == 0) ? m_gen[c] - 1'b1 : m_gen[c], ($urandom_range(3
                 ) == 0) ? $urandom_range(MAX_LEVELS, 2 ** LEVEL_W - 1) : $urandom_range(
                 MAX_LEVELS - 1), plane, $urandom_range(9) == 0, ($urandom_range(9
                 ) == 0) ? int'($urandom_range(DataBeats - 1)) : -1, 0, -1);
    end
    settle();
    read_back(1);
    flip_and_check();

    // Compare
    settle();
    if (observed.size() != expected.size()) begin
      harness.fail($sformatf("%0d plane events, expected %0d", observed.size(), expected.size()));
    end
    for (int i = 0; i < expected.size() && i < observed.size(); i++) begin
      if (observed[i] !== expected[i]) begin
        harness.fail($sformatf(
                     "event %0d: got ctx %0d gen %0d level %0d status %0d ones %0d zeros %0d erased %0d, expected ctx %0d gen %0d level %0d status %0d ones %0d zeros %0d erased %0d",
                     i,
                     observed[i].ctx,
                     observed[i].gen,
                     observed[i].level,
                     observed[i].status,
                     observed[i].ones,
                     observed[i].zeros,
                     observed[i].erased,
                     expected[i].ctx,
                     expected[i].gen,
                     expected[i].level,
                     expected[i].status,
                     expected[i].ones,
                     expected[i].zeros,
                     expected[i].erased
                     ));
      end
    end
    if (seen_stale != exp_stale)
      harness.fail($sformatf("%0d stale beats counted, expected %0d", seen_stale, exp_stale));
    if (seen_xfer_errors != exp_xfer_errors) begin
      harness.fail($sformatf(
                   "%0d transfer errors counted, expected %0d", seen_xfer_errors, exp_xfer_errors));
    end
    if (seen_erased != exp_erased)
      harness.fail($sformatf("%0d erased pages, expected %0d", seen_erased, exp_erased));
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
             observed.size(), seen_stale, seen_xfer_errors, seen_erased);
    harness.finish("mismatches");
  end

endmodule
