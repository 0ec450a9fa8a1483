// Flash channel controller model

package ndb_channel_model_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;

  typedef enum int {
    F_NONE,
    F_CORRUPT_BEAT,
    F_CORRUPT_CRC,
    F_TRUNCATE,
    F_NO_TLAST,
    F_WRONG_LEVEL,
    F_DUP_PLANE,
    F_NAND_ERR,
    F_ABORT,
    F_DROP_PLANE,
    F_DROP_RSP,
    F_LATE_PLANE,
    F_LATE_RSP,
    F_DELAY_RSP,
    F_SLOW_RSP,
    F_EXTRA_PLANE,
    F_KINDS
  } fault_e;

  // Order in which the planes of a round are offered: each from its own
  // ready time in the listed order (levels, neighbor, parity), or strictly
  // in ascending, shuffled or descending plane order
  typedef enum int {
    ORDER_READY,
    ORDER_ASCENDING,
    ORDER_SHUFFLED,
    ORDER_DESCENDING
  } plane_order_e;

  // Planes of a neighbor round and the width of TUSER
  localparam int PLANES_ALL = ndb_pkg::MAX_PLANES;
  localparam int TUSER_W = ndb_pkg::AXIS_USER_W;

  // A fault that the test asks for on the next matching request
  class ndb_fault_cmd;
    fault_e        kind;
    bit            any_page;
    bit     [ 3:0] die;
    bit     [23:0] row;
    bit     [ 1:0] cw_index;
    bit     [ 1:0] page_type;
    int            count;
    longint        late_delay;  // extra cycles before a late response of a failed round, or
                                // from the request to a slow response
    int            sense_count;  // only requests of this sense count, 0 for any
    int            level;  // plane that a transfer fault hits, 4 and 5 in a neighbor round
    int            wrong_tuser;  // plane sent by a wrong-level or extra-plane fault, -1 for a
                                 // random one that the round lacks
    int            neighbor = -1;  // only neighbor rounds (1), only other rounds (0), or any (-1)
  endclass

  // Anchor of a placed item that counts from the cycle of the request
  localparam int FROM_REQUEST = -1;

  // One item of a timed round, placed by the cycle in which the block takes
  // it: the TLAST beat or the first beat of a transfer, or the response.
  // Cycles are the edges that sample the port, the request's included.
  class ndb_place;
    bit     is_response;
    int     plane;
    bit     replay;  // the plane sent once more, after the round has taken it
    int     anchor;  // earlier place that the offset counts from, or FROM_REQUEST
    longint offset;
    bit     first_beat;  // the offset places the first beat, not the TLAST beat
    int     status;  // status of the response
    fault_e fault;  // F_CORRUPT_CRC or F_CORRUPT_BEAT on a transfer, F_NONE otherwise
    longint at;  // cycle planned for the TLAST beat or the response
    longint first_at;  // cycle planned for the first beat of a transfer
    longint taken;  // cycle in which the TLAST beat or the response was taken, -1 before
  endclass

  // The items of the next round that matches, each placed at an exact cycle.
  // A timed round draws no fault and its items never stall.
  class ndb_timed_round;
    bit       [ 3:0] die;
    bit       [23:0] row;
    bit       [ 1:0] cw_index;
    bit       [ 1:0] page_type;
    int              sense_count;  // only requests of this sense count, 0 for any
    int              neighbor;  // only neighbor rounds (1), only other rounds (0), or any (-1)
    bit              ones         [PLANES_ALL];  // planes sent as all ones, whatever the cells hold
    ndb_place        places       [$];
    ndb_round_log    log;  // the round that took the command, null until a request does
    longint          request_at;  // cycle of that request

    function new();
      foreach (ones[k]) ones[k] = 0;
      log = null;
      request_at = -1;
    endfunction

    function int add(bit is_response, int plane, int anchor, longint offset, bit first_beat,
                     int status, fault_e fault, bit replay);
      ndb_place p = new();
      p.is_response = is_response;
      p.plane = plane;
      p.replay = replay;
      p.anchor = anchor;
      p.offset = offset;
      p.first_beat = first_beat;
      p.status = status;
      p.fault = fault;
      p.at = -1;
      p.first_at = -1;
      p.taken = -1;
      places.push_back(p);
      return places.size() - 1;
    endfunction

    // A plane whose TLAST beat is taken offset cycles after the anchor
    function int plane_at(int plane, int anchor, longint offset, fault_e fault = F_NONE);
      return add(0, plane, anchor, offset, 0, 0, fault, 0);
    endfunction

    // The response, taken offset cycles after the anchor
    function int response_at(int anchor, longint offset, int status = 0);
      return add(1, 0, anchor, offset, 0, status, F_NONE, 0);
    endfunction

    // A plane sent again, its first beat taken offset cycles after the anchor
    function int replay_at(int plane, int anchor, longint offset);
      return add(0, plane, anchor, offset, 1, 0, F_NONE, 1);
    endfunction

    // Cycles from the request to the cycle in which a place was taken
    function longint taken_after(int index);
      return places[index].taken - request_at;
    endfunction
  endclass

  // One transfer or the response of a round
  // Ready time of an item that waits for its round to fail
  localparam longint AFTER_FAILURE = 64'sh3FFF_FFFF_FFFF_FFFF;

  class ndb_chan_item;
    bit       is_response;
    int       level;
    int       tuser;
    fault_e   fault;
    int       status;
    longint   ready_time;
    bit       failing;  // the block must fail the round on this item
    bit       sent;
    bit       dropped;
    ndb_place place;  // where a timed round places it, null otherwise
    bit       started;  // a placed item offered at its cycle
    longint   first_taken;  // cycle of the first beat of a transfer
  endclass

  class ndb_chan_round;
    int unsigned  id;
    bit           gathered;  // items held until the gather releases them
    ndb_read_req  req;
    ndb_round_log log;
    fault_e       fault;
    ndb_chan_item items                                                 [$];
    bit           complete;  // every plane and an OK response delivered
    bit           failed;
    longint       fail_time;
    longint       timeout_time;
    bit           settled;
    int unsigned  planes_in;
    bit           response_ok_in;
    longint       late_delay;
    ndb_chan_item fail_item;
    bit           exact;  // a timed round, whose items keep their cycles
  endclass

  class ndb_channel_model;
    virtual ndb_tb_chan_if vif;
    ndb_nand_model flash;
    ndb_rng rng;

    // Knobs
    int unsigned budget;  // unused credits plus rounds in service, 32 at most
    int unsigned credit_per_mille;
    int unsigned stall_per_mille;
    int unsigned rsp_stall_per_mille;
    int unsigned fault_per_mille[F_KINDS];
    bit random_fault_level;  // random transfer faults hit any plane, not only the hard one
    int unsigned level_stall_per_mille[PLANES_ALL];  // extra stalls of the planes of a level
    plane_order_e plane_order;
    int unsigned latency_min;
    int unsigned latency_max;
    longint round_timeout;  // time-out of the next request, until a timed write changes it
    longint settle_gap;
    longint timeout_margin;
    int unsigned hold_credits;  // cycles without credits
    int unsigned gather_sense;  // sense count of the rounds that a gather holds
    int unsigned gather_count;  // rounds held until all are let go together, 0 for none
    longint gather_limit;  // cycles from a held request to its release at the latest
    bit first_cycle_credit;
    ndb_fault_cmd commands[$];
    ndb_timed_round timed[$];

    // ROUND_TIMEOUT writes not yet taken by a request, with the edges that sampled their PREADY
    longint timeout_values[$];
    longint timeout_edges[$];

    // State
    int unsigned unused_credits;
    ndb_chan_round rounds[$];
    ndb_chan_round streaming;
    ndb_chan_item stream_item;
    int stream_beat;
    int stream_length;
    int corrupt_beat;
    int corrupt_bit;
    bit [127:0] crc_beat;
    bit [127:0] junk_beat;
    ndb_chan_round responding;
    ndb_chan_item rsp_item;
    int unsigned next_id;

    // First-cycle accesses after reset
    bit first_cycle_response;
    bit first_cycle_beat;
    int first_stale_beats;
    longint first_offer_time;

    // Results for the scoreboard
    ndb_read_req requests[$];
    ndb_round_log settled[$];
    string errors[$];
    int unsigned stale_beats_sent;
    int unsigned stale_responses_sent;
    int unsigned requests_seen;
    int unsigned faults_applied[F_KINDS];
    int unsigned gathers_released;
    int unsigned gathers_expired;

    function new(virtual ndb_tb_chan_if chan_vif, ndb_nand_model nand_model, int unsigned seed);
      vif = chan_vif;
      flash = nand_model;
      rng = new(seed ^ 32'h4348_414E);
      budget = 32;
      credit_per_mille = 700;
      stall_per_mille = 0;
      rsp_stall_per_mille = 0;
      foreach (fault_per_mille[k]) fault_per_mille[k] = 0;
      random_fault_level = 0;
      foreach (level_stall_per_mille[k]) level_stall_per_mille[k] = 0;
      plane_order = ORDER_READY;
      foreach (faults_applied[k]) faults_applied[k] = 0;
      gathers_released = 0;
      gathers_expired = 0;
      latency_min = 20;
      latency_max = 200;
      round_timeout = 32'h0004_0000;
      settle_gap = 128;
      timeout_margin = 400;
      hold_credits = 0;
      gather_sense = 0;
      gather_count = 0;
      gather_limit = 32'h0002_0000;
      first_cycle_credit = 0;
      first_cycle_response = 0;
      first_cycle_beat = 0;
      next_id = 0;
      reset_state();
    endfunction

    function void reset_state();
      unused_credits = 0;
      rounds.delete();
      streaming = null;
      stream_item = null;
      responding = null;
      rsp_item = null;
      requests.delete();
      settled.delete();
      stale_beats_sent = 0;
      stale_responses_sent = 0;
      requests_seen = 0;
      timeout_values.delete();
      timeout_edges.delete();
      first_stale_beats = 0;
      first_offer_time = -1;
    endfunction

    function void error(string text);
      errors.push_back(text);
    endfunction

    function void add_fault(fault_e kind, bit [3:0] die, bit [23:0] row, bit [1:0] cw_index,
                            bit [1:0] page_type, int count = 1, longint late_delay = 0,
                            int sense_count = 0, int level = 0, int wrong_tuser = -1,
                            int neighbor = -1);
      ndb_fault_cmd cmd = new();
      cmd.kind = kind;
      cmd.any_page = 0;
      cmd.die = die;
      cmd.row = row;
      cmd.cw_index = cw_index;
      cmd.page_type = page_type;
      cmd.count = count;
      cmd.late_delay = late_delay;
      cmd.sense_count = sense_count;
      cmd.level = level;
      cmd.wrong_tuser = wrong_tuser;
      cmd.neighbor = neighbor;
      commands.push_back(cmd);
    endfunction

    // Place the items of the next matching round at exact cycles; the test
    // adds the places to the command returned
    function ndb_timed_round add_timed(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index,
                                       bit [1:0] page_type, int sense_count = 0,
                                       int neighbor = -1);
      ndb_timed_round t = new();
      t.die = die;
      t.row = row;
      t.cw_index = cw_index;
      t.page_type = page_type;
      t.sense_count = sense_count;
      t.neighbor = neighbor;
      timed.push_back(t);
      return t;
    endfunction

    // Timed command that a new request takes, or null
    function ndb_timed_round take_timed(ndb_read_req req);
      foreach (timed[i]) begin
        ndb_timed_round t = timed[i];
        if (t.sense_count != 0 && t.sense_count != req.sense_count) continue;
        if (t.neighbor >= 0 && t.neighbor != int'(req.neighbor)) continue;
        if (t.die != req.die || t.row != req.row || t.cw_index != req.cw_index ||
            t.page_type != req.page_type)
          continue;
        timed.delete(i);
        return t;
      end
      return null;
    endfunction

    // Overwrite a plane of a round with ones
    function void set_ones(ndb_round_log log, int plane);
      for (int w = 0; w < COLUMNS; w++) begin
        case (plane)
          ndb_pkg::PLANE_NEIGHBOR: log.neighbor_plane[w] = '1;
          ndb_pkg::PLANE_PARITY: log.parity_plane[w] = '1;
          default: log.planes[plane][w] = '1;
        endcase
      end
    endfunction

    // Items of a timed round at the cycles that its command gives, counted
    // from the request taken now
    function void place_round(ndb_chan_round round, ndb_timed_round t, longint now);
      int responses = 0;
      round.exact = 1;
      round.fault = F_NONE;
      round.late_delay = 0;
      round.log.fault = "TIMED";
      t.log = round.log;
      t.request_at = now;
      for (int plane = 0; plane < PLANES_ALL; plane++) if (t.ones[plane]) set_ones(round.log, plane);
      foreach (t.places[i]) begin
        ndb_place p = t.places[i];
        longint base = now;
        ndb_chan_item item;
        if (p.anchor >= int'(i)) error($sformatf("timed place %0d counts from a later place", i));
        else if (p.anchor != FROM_REQUEST) base = t.places[p.anchor].at;
        p.taken = -1;
        if (p.is_response) begin
          p.at = base + p.offset;
          p.first_at = p.at;
          item = new_item(1, 0, p.at - 1);
          item.status = p.status;
          item.failing = (p.status != 0);
          responses++;
        end else begin
          p.first_at = p.first_beat ? base + p.offset : base + p.offset - (XFER_BEATS - 1);
          p.at = p.first_at + XFER_BEATS - 1;
          item = new_item(0, p.plane, p.first_at - 1);
          item.fault = p.fault;
          // A plane sent again while its round is still open is a duplicate
          item.failing = (p.fault != F_NONE) || p.replay;
          if (!has_plane(round.req, p.plane))
            error($sformatf("timed round tag %02h places plane %0d, which it lacks", round.req.tag,
                            p.plane));
        end
        if (item.ready_time < now)
          error($sformatf(
                "timed round tag %02h: place %0d at cycle %0d comes too early for its request at %0d",
                round.req.tag,
                i,
                p.at,
                now
                ));
        item.place = p;
        round.items.push_back(item);
      end
      if (responses != 1)
        error($sformatf("timed round tag %02h places %0d responses", round.req.tag, responses));
      for (int plane = 0; plane < PLANES_ALL; plane++) begin
        bit placed = 0;
        foreach (t.places[i]) placed |= !t.places[i].is_response && !t.places[i].replay &&
            t.places[i].plane == plane;
        if (has_plane(round.req, plane) && !placed)
          error($sformatf("timed round tag %02h leaves plane %0d unplaced", round.req.tag, plane));
      end
    endfunction

    // A ROUND_TIMEOUT write whose PREADY was sampled at ready_edge applies to
    // every request sent in a later cycle, that is sampled after that edge
    function void timeout_written(longint value, longint ready_edge);
      foreach (rounds[r]) begin
        if (rounds[r].req.time_sent >= ready_edge)
          error($sformatf(
                "time-out %0d written at edge %0d after a request of edge %0d that takes it",
                value,
                ready_edge,
                rounds[r].req.time_sent + 1
                ));
      end
      timeout_values.push_back(value);
      timeout_edges.push_back(ready_edge);
    endfunction

    // Time-out of a request sent in the cycle given
    function longint timeout_of(longint time_sent);
      while (timeout_edges.size() != 0 && time_sent >= timeout_edges[0]) begin
        round_timeout = timeout_values.pop_front();
        void'(timeout_edges.pop_front());
      end
      return round_timeout;
    endfunction

    function bit idle();
      return rounds.size() == 0 && streaming == null && responding == null;
    endfunction

    // A request names the cell type of the line it reads and a page type of
    // that cell type, and sends 0 in the bytes of thresholds that the page lacks
    function void check_cell_fields(ndb_read_req req);
      ndb_wordline wl = flash.line(req.die, req.row, req.cw_index);
      string cell_type = flash.cell_name(req.qlc);
      int present = flash.thresholds_of_cell(req.qlc, int'(req.page_type));
      if (wl != null && wl.qlc != req.qlc) begin
        string line_cell = flash.cell_name(wl.qlc);
        error($sformatf(
              "request tag %02h for die %0d row %06h cw %0d reads a %s line as %s",
              req.tag,
              req.die,
              req.row,
              req.cw_index,
              line_cell,
              cell_type
              ));
      end
      if (!req.qlc && req.page_type == 3)
        error($sformatf(
              "request tag %02h for die %0d asks for page type 3 of a TLC read", req.tag, req.die));
      for (int k = present; k < THRESHOLDS; k++) begin
        if (req.offsets[k] != 0)
          error($sformatf(
                "request tag %02h on %s page type %0d sends offset %0d at absent threshold %0d",
                req.tag,
                cell_type,
                req.page_type,
                req.offsets[k],
                k
                ));
      end
    endfunction

    // Pick the fault of a new request, the plane it hits and the level a wrong level sends
    function fault_e choose_fault(ndb_read_req req, output longint late_delay, output int level,
                                  output int wrong_tuser);
      late_delay = 0;
      level = 0;
      wrong_tuser = -1;
      foreach (commands[i]) begin
        ndb_fault_cmd cmd = commands[i];
        if (cmd.sense_count != 0 && cmd.sense_count != req.sense_count) continue;
        if (cmd.neighbor >= 0 && cmd.neighbor != int'(req.neighbor)) continue;
        if (cmd.any_page || (cmd.die == req.die && cmd.row == req.row && cmd.cw_index == req.cw_index &&
                             cmd.page_type == req.page_type)) begin
          fault_e kind = cmd.kind;
          late_delay = cmd.late_delay;
          level = cmd.level;
          wrong_tuser = cmd.wrong_tuser;
          cmd.count--;
          if (cmd.count <= 0) commands.delete(i);
          if (!has_plane(req, level)) begin
            error($sformatf(
                  "fault %s asked for plane %0d of a round of sense count %0d%s",
                  kind.name(),
                  level,
                  req.sense_count,
                  req.neighbor ? " with neighbor planes" : ""
                  ));
            level = 0;
          end
          if (req.neighbor && kind == F_WRONG_LEVEL && wrong_tuser < 0)
            wrong_tuser = unasked_plane(req);
          if (kind == F_WRONG_LEVEL && req.sense_count == MAX_PLANES && wrong_tuser < 0) begin
            error("a wrong level asked for in a four-level round, where every level is legal");
            kind = F_NONE;
          end
          if ((kind == F_WRONG_LEVEL || kind == F_EXTRA_PLANE) && wrong_tuser >= 0 &&
              has_plane(req, wrong_tuser))
            error($sformatf(
                  "fault %s sends plane %0d, which the round has", kind.name(), wrong_tuser));
          return kind;
        end
      end
      for (int k = 1; k < F_KINDS; k++) begin
        // Every level is legal in a four-level round, so it gets no wrong level
        if (k == F_WRONG_LEVEL && req.sense_count == MAX_PLANES) continue;
        if (fault_per_mille[k] != 0 && rng.chance(fault_per_mille[k])) begin
          if (random_fault_level && k <= F_WRONG_LEVEL) level = rng.range(0, req.sense_count - 1);
          return fault_e'(k);
        end
      end
      return F_NONE;
    endfunction

    // Planes that a round returns: its levels, and the neighbor and parity
    // planes of a neighbor round
    function bit has_plane(ndb_read_req req, int plane);
      if (plane >= 0 && plane < req.sense_count) return 1;
      return req.neighbor && (plane == ndb_pkg::PLANE_NEIGHBOR || plane == ndb_pkg::PLANE_PARITY);
    endfunction

    function int planes_of(ndb_read_req req);
      return req.sense_count + (req.neighbor ? 2 : 0);
    endfunction

    // A random TUSER value of a plane that the round lacks
    function int unasked_plane(ndb_read_req req);
      int choices[$];
      for (int plane = 0; plane < 2 ** TUSER_W; plane++)
      if (!has_plane(req, plane)) choices.push_back(plane);
      return choices[rng.range(0, choices.size() - 1)];
    endfunction

    function ndb_chan_item item_of(ndb_chan_round round, int level);
      foreach (round.items[i])
      if (!round.items[i].is_response && round.items[i].level == level) return round.items[i];
      return null;
    endfunction

    // Offer the planes of a round strictly in the order that the knob asks,
    // at the ready times that they drew
    function void order_planes(ndb_chan_round round);
      ndb_chan_item planes[$];
      longint times[$];
      foreach (round.items[i]) begin
        if (round.items[i].is_response) continue;
        planes.push_back(round.items[i]);
        times.push_back(round.items[i].ready_time);
      end
      times.sort();
      case (plane_order)
        ORDER_SHUFFLED:
        for (int i = planes.size() - 1; i > 0; i--) begin
          int j = rng.range(0, i);
          ndb_chan_item swap = planes[i];
          planes[i] = planes[j];
          planes[j] = swap;
        end
        ORDER_DESCENDING: planes.reverse();
        default: ;
      endcase
      foreach (planes[i]) planes[i].ready_time = times[i];
      round.items = {planes, round.items[$]};
    endfunction

    function ndb_chan_item new_item(bit is_response, int level, longint ready_time);
      ndb_chan_item item = new();
      item.is_response = is_response;
      item.level = level;
      item.tuser = level;
      item.fault = F_NONE;
      item.status = 0;
      item.ready_time = ready_time;
      item.failing = 0;
      item.sent = 0;
      item.dropped = 0;
      item.place = null;
      item.started = 0;
      item.first_taken = -1;
      return item;
    endfunction

    // Build the items of a new round from a NAND read
    function void start_round(ndb_read_req req, longint now);
      ndb_chan_round round = new();
      longint ready = now + rng.range(latency_min, latency_max);
      longint late_delay;
      ndb_chan_item response;
      ndb_chan_item target;
      int level;
      int wrong_tuser;
      offsets_t offsets;
      round.id = next_id++;
      round.req = req;
      round.log = new();
      round.log.req = req;
      round.log.planes_ok = 0;
      round.log.stale_beats = 0;
      round.log.stale_responses = 0;
      round.complete = 0;
      round.failed = 0;
      round.settled = 0;
      round.planes_in = 0;
      round.response_ok_in = 0;
      round.exact = 0;
      round.timeout_time = req.time_sent + timeout_of(req.time_sent);
      foreach (offsets[k]) offsets[k] = int'(req.offsets[k]);

      // Sense the neighbor and parity planes first, so they see the drift of the same read
      if (req.neighbor)
        void'(flash.read_neighbor(
            req.die, req.row, req.cw_index, req.page_type, round.log.neighbor_plane,
            round.log.parity_plane
        ));
      if (!flash.read(
              req.die,
              req.row,
              req.cw_index,
              req.page_type,
              offsets,
              req.sense_count,
              round.log.planes
          )) begin
        if (flash.has_line(req.die, req.row, req.cw_index))
          error($sformatf(
                "request for die %0d row %06h cw %0d page type %0d, which the line lacks",
                req.die,
                req.row,
                req.cw_index,
                req.page_type
                ));
        else
          error($sformatf(
                "request for die %0d row %06h cw %0d, which holds nothing",
                req.die,
                req.row,
                req.cw_index
                ));
      end

      // A timed round takes its items from its command, and no fault
      begin
        ndb_timed_round t = take_timed(req);
        if (t != null) begin
          place_round(round, t, now);
          rounds.push_back(round);
          return;
        end
      end
      round.fault = choose_fault(req, late_delay, level, wrong_tuser);
      round.late_delay = late_delay;
      faults_applied[round.fault]++;
      round.log.fault = round.fault.name();
      for (int level = 0; level < req.sense_count; level++) begin
        round.items.push_back(new_item(0, level, ready + rng.range(0, 300)));
      end
      if (req.neighbor) begin
        round.items.push_back(new_item(0, ndb_pkg::PLANE_NEIGHBOR, ready + rng.range(0, 300)));
        round.items.push_back(new_item(0, ndb_pkg::PLANE_PARITY, ready + rng.range(0, 300)));
      end
      response = new_item(1, 0, ready + rng.range(0, 600));
      round.items.push_back(response);
      if (plane_order != ORDER_READY) order_planes(round);
      target = item_of(round, level);

      // Apply the fault to the chosen plane or to the response
      case (round.fault)
        F_CORRUPT_BEAT, F_CORRUPT_CRC, F_TRUNCATE, F_NO_TLAST, F_WRONG_LEVEL: begin
          target.fault   = round.fault;
          target.failing = 1;
          if (round.fault == F_WRONG_LEVEL)
            target.tuser = (wrong_tuser >= 0) ? wrong_tuser : rng.range(req.sense_count, 3);
          // Hold the other planes too, so that all of them arrive late
          if (late_delay > 0) begin
            response.ready_time = AFTER_FAILURE;
            foreach (round.items[other])
            if (round.items[other] != target) round.items[other].ready_time = AFTER_FAILURE;
          end
        end
        F_DUP_PLANE: begin
          ndb_chan_item copy = new_item(0, level, target.ready_time + 1);
          copy.failing = 1;
          foreach (round.items[i])
          if (round.items[i] == target) begin
            round.items.insert(i + 1, copy);
            break;
          end
          response.ready_time = AFTER_FAILURE;
        end
        F_EXTRA_PLANE: begin
          ndb_chan_item extra = new_item(0, level, ready + rng.range(0, 300));
          extra.tuser = (wrong_tuser >= 0) ? wrong_tuser : unasked_plane(req);
          extra.fault = F_EXTRA_PLANE;
          extra.failing = 1;
          round.items.insert(round.items.size() - 1, extra);
          response.ready_time = AFTER_FAILURE;
        end
        F_NAND_ERR, F_ABORT: begin
          response.status  = (round.fault == F_NAND_ERR) ? 1 : 2;
          response.failing = 1;
          if (rng.chance(300)) target.dropped = 1;
          if (late_delay > 0) begin
            target.dropped = 0;
            target.ready_time = AFTER_FAILURE;
          end
        end
        F_DROP_PLANE: begin
          target.dropped = 1;
          response.ready_time = ready;
        end
        F_DROP_RSP: response.dropped = 1;
        F_LATE_PLANE: target.ready_time = round.timeout_time + settle_gap + late_delay;
        F_LATE_RSP: response.ready_time = round.timeout_time + settle_gap + late_delay;
        F_DELAY_RSP: response.ready_time = ready + rng.range(1000, 4000);
        F_SLOW_RSP: response.ready_time = req.time_sent + late_delay;
        default: ;
      endcase

      // Hold a fault-free round of the gathered sense count until the gather lets it go
      round.gathered = gather_count != 0 && req.sense_count == gather_sense && round.fault == F_NONE;
      if (round.gathered) foreach (round.items[i]) round.items[i].ready_time = AFTER_FAILURE;
      rounds.push_back(round);
    endfunction

    // Let every held round go once enough are held or the oldest has waited its limit
    function void release_gather(longint now);
      int unsigned held = 0;
      bit expired = 0;
      foreach (rounds[r]) begin
        if (rounds[r].gathered) begin
          held++;
          if (now >= rounds[r].req.time_sent + gather_limit) expired = 1;
        end
      end
      if (held == 0 || (held < gather_count && !expired)) return;
      foreach (rounds[r]) begin
        ndb_chan_round round = rounds[r];
        longint ready;
        if (!round.gathered) continue;
        ready = now + rng.range(latency_min, latency_max);
        round.gathered = 0;
        foreach (round.items[i])
        round.items[i].ready_time = ready + rng.range(0, round.items[i].is_response ? 600 : 300);
      end
      gathers_released++;
      if (expired) gathers_expired++;
    endfunction

    // Mark a round failed and hold back its remaining items
    function void fail_round(ndb_chan_round round, int unsigned status, longint when);
      if (round.failed || round.complete) return;
      round.failed = 1;
      round.fail_time = when;
      round.log.status = status;
      round.log.time_settled = when;
      if (round.exact) return;
      foreach (round.items[i]) begin
        ndb_chan_item item = round.items[i];
        if (item.sent || item.dropped) continue;
        if (item.ready_time == AFTER_FAILURE)
          item.ready_time = when + settle_gap + round.late_delay;
        else if (item.ready_time < when + settle_gap) item.ready_time = when + settle_gap;
      end
    endfunction

    // Round status that a failing item causes
    function int unsigned failure_status(ndb_chan_item item);
      case (item.fault)
        F_CORRUPT_BEAT, F_CORRUPT_CRC: return ST_CRC;
        F_TRUNCATE, F_NO_TLAST: return ST_FRAME;
        F_WRONG_LEVEL, F_EXTRA_PLANE: return ST_LEVEL;
        default: return item.is_response ? ST_NAND : ST_DUP;
      endcase
    endfunction

    // Whether a round ended before an item taken now: in an earlier cycle, or
    // by the time-out of this cycle, which comes before every item taken in it
    function bit ended_before(ndb_chan_round round, longint now);
      if (round.complete) return round.log.time_settled < now;
      if (round.failed) return round.fail_time < now || round.log.status == ST_TIMEOUT;
      return 0;
    endfunction

    // Whether a beat fails its round: a wrong or repeated plane on its first
    // beat, a missing TLAST on the 291st, a bad CRC or length on its last
    function bit fails_on(ndb_chan_item item, int beat, bit last);
      if (!item.failing || item.is_response) return 0;
      case (item.fault)
        F_WRONG_LEVEL, F_EXTRA_PLANE, F_NONE: return beat == 1;
        F_NO_TLAST: return beat == XFER_BEATS;
        default: return last;
      endcase
    endfunction

    // A placed item must be taken in the cycle that its command gives
    function void check_place(ndb_chan_round round, ndb_chan_item item, longint planned,
                              longint now, string what);
      if (now != planned)
        error($sformatf(
              "timed round tag %02h: %s taken in cycle %0d, placed at %0d",
              round.req.tag,
              what,
              now,
              planned
              ));
    endfunction

    // Time-out of a round, which expires in the cycle after the last one it allows
    function void expire(ndb_chan_round round, longint now);
      if (!round.complete && !round.failed && now > round.timeout_time + 1)
        fail_round(round, ST_TIMEOUT, now);
    endfunction

    // One beat of the transfer on the stream, taken now. Every beat taken
    // after its round ended is stale, except the rest of the transfer that
    // failed the round.
    function void take_beat(ndb_chan_round round, ndb_chan_item item, longint now);
      bit last = (stream_beat == stream_length);
      if (stream_beat == 1) item.first_taken = now;
      if (item.place != null && stream_beat == 1)
        check_place(round, item, item.place.first_at, now, $sformatf("plane %0d first beat",
                                                                     item.level));
      if (item.place != null && last) begin
        item.place.taken = now;
        check_place(round, item, item.place.at, now, $sformatf("plane %0d TLAST", item.level));
      end
      if (last) item.sent = 1;
      if (ended_before(round, now)) begin
        if (round.fail_item == item) return;
        round.log.stale_beats++;
        if (last && !round.exact && round.failed && item.first_taken > round.fail_time &&
            now < round.fail_time + settle_gap)
          error($sformatf("round %0d item delivered inside the settle gap", round.id));
        return;
      end
      if (fails_on(item, stream_beat, last)) begin
        fail_round(round, failure_status(item), now);
        round.fail_item = item;
        return;
      end
      if (!last) return;
      round.planes_in++;
      round.log.planes_ok++;
      round.log.planes_done = now;
      if (item.level == 0) round.log.hard_done = now;
      if (item.level == ndb_pkg::PLANE_NEIGHBOR) round.log.neighbor_done = now;
    endfunction

    // The response of a round, taken now after the beat of the same cycle
    function void take_response(ndb_chan_round round, ndb_chan_item item, longint now);
      item.sent = 1;
      if (item.place != null) begin
        item.place.taken = now;
        check_place(round, item, item.place.at, now, "response");
      end
      if (ended_before(round, now)) begin
        if (!round.exact && round.failed && now < round.fail_time + settle_gap)
          error($sformatf("round %0d item delivered inside the settle gap", round.id));
        round.log.stale_responses++;
        return;
      end

      // A transfer error in this cycle outranks the response, which is judged with it
      if (round.failed) return;
      if (item.failing) begin
        fail_round(round, failure_status(item), now);
        return;
      end
      round.response_ok_in = 1;
    endfunction

    // A round is complete in the cycle that brings its last plane or its OK response
    function void check_complete(ndb_chan_round round, longint now);
      if (round.complete || round.failed || !round.response_ok_in ||
          round.planes_in != planes_of(round.req))
        return;
      round.complete = 1;
      round.log.status = ST_OK;
      round.log.time_settled = now;
      if (!round.exact && now > round.timeout_time - timeout_margin)
        error($sformatf(
              "round %0d finished %0d cycles after its request, too close to the time-out",
              round.id,
              now - round.req.time_sent
              ));
    endfunction

    // Items ready to go, oldest round first most of the time
    function ndb_chan_item pick(bit want_response, longint now, output ndb_chan_round owner);
      ndb_chan_item found[$];
      ndb_chan_round found_round[$];
      int choice;
      owner = null;

      // A placed item goes in its cycle, ahead of every other
      foreach (rounds[r]) begin
        foreach (rounds[r].items[i]) begin
          ndb_chan_item item = rounds[r].items[i];
          if (item.place == null || item.is_response != want_response || item.started ||
              item.dropped || item.ready_time != now)
            continue;
          item.started = 1;
          owner = rounds[r];
          return item;
        end
      end
      foreach (rounds[r]) begin
        ndb_chan_round round = rounds[r];
        foreach (round.items[i]) begin
          ndb_chan_item item = round.items[i];
          if (item.place != null) continue;
          if (item.is_response != want_response || item.sent || item.dropped || item.ready_time > now)
            continue;
          // A failing response never lands while a plane of its round is on the stream
          if (want_response && item.failing && streaming == round) continue;
          // Nothing of a round lands while its failing transfer is on the stream
          if (want_response && streaming == round && stream_item.failing) continue;
          // A transfer never starts while its round's failing response is offered
          if (!want_response && responding == round && rsp_item != null && rsp_item.failing)
            continue;
          found.push_back(item);
          found_round.push_back(round);
          break;
        end
      end
      if (found.size() == 0) return null;
      choice = rng.chance(700) ? 0 : rng.range(0, found.size() - 1);
      owner  = found_round[choice];
      return found[choice];
    endfunction

    // Settle rounds whose time-out has passed and retire finished rounds
    function void housekeeping(longint now);
      release_gather(now);
      for (int r = 0; r < rounds.size(); r++) begin
        ndb_chan_round round = rounds[r];
        bit pending = 0;
        if ((round.complete || round.failed) && !round.settled) begin
          round.settled = 1;
          settled.push_back(round.log);
        end
        foreach (round.items[i]) if (!round.items[i].sent && !round.items[i].dropped) pending = 1;
        if (streaming == round || responding == round) pending = 1;
        if (round.settled && !pending) begin
          stale_beats_sent += round.log.stale_beats;
          stale_responses_sent += round.log.stale_responses;
          rounds.delete(r);
          r--;
        end
      end
    endfunction

    // Beat k of the transfer on the stream
    function void beat_of(output bit [127:0] data, output bit last);
      int k = stream_beat;
      if (k < XFER_DATA_BEATS) begin
        case (stream_item.level)
          ndb_pkg::PLANE_NEIGHBOR: data = streaming.log.neighbor_plane[k/2][128*(k%2)+:128];
          ndb_pkg::PLANE_PARITY: data = streaming.log.parity_plane[k/2][128*(k%2)+:128];
          default: data = streaming.log.planes[stream_item.level][k/2][128*(k%2)+:128];
        endcase
        if (stream_item.fault == F_CORRUPT_BEAT && k == corrupt_beat)
          data[corrupt_bit] = !data[corrupt_bit];
      end else if (k == XFER_DATA_BEATS) begin
        data = crc_beat;
      end else begin
        data = junk_beat;
      end
      last = (k == stream_length - 1);
      if (stream_item.fault == F_NO_TLAST && k == XFER_DATA_BEATS) last = 0;
    endfunction

    // One clock edge: sample the port, then drive the next cycle, whose reset
    // level next_rst_n gives
    task step(longint now, bit next_rst_n);
      while (flash.errors.size() != 0) error({"NAND model: ", flash.errors.pop_front()});
      if (!vif.rst_n) reset_state();
      else observe(now);
      if (!next_rst_n) begin
        vif.credit <= 0;
        vif.rsp_valid <= 0;
        vif.tvalid <= 0;
        return;
      end
      drive(now);
    endtask

    task observe(longint now);
      // Requests
      if (vif.req_valid) begin
        ndb_read_req req = new();
        req.tag = vif.req_tag;
        req.die = vif.req_die;
        req.row = vif.req_row;
        req.cw_index = vif.req_cw_index;
        req.page_type = vif.req_page_type;
        req.qlc = vif.req_qlc;
        foreach (req.offsets[k]) req.offsets[k] = byte'(vif.req_offsets[8*k+:8]);
        req.sense_count = int'(vif.req_sense_count);
        req.neighbor = vif.req_neighbor;
        req.time_sent = now - 1;
        req.uid = requests_seen;
        requests_seen++;
        if (unused_credits == 0) error("read request sent without a credit");
        else unused_credits--;
        check_cell_fields(req);
        if (req.sense_count < 1 || req.sense_count > MAX_PLANES)
          error($sformatf("sense count %0d", req.sense_count));
        else if (req.neighbor && req.sense_count < 3)
          error($sformatf(
                "neighbor request tag %02h with sense count %0d", req.tag, req.sense_count));
        else start_round(req, now);
        requests.push_back(req);
      end
      if (vif.credit) unused_credits++;

      // Time-outs of this cycle come before every item taken in it
      foreach (rounds[r]) expire(rounds[r], now);

      // Stream handshake, judged ahead of the response because a transfer error outranks it
      if (vif.tvalid && vif.tready) begin
        if (streaming != null) begin
          stream_beat++;
          take_beat(streaming, stream_item, now);
          if (stream_beat == stream_length) begin
            streaming   = null;
            stream_item = null;
          end
        end else begin
          if (first_cycle_beat && first_stale_beats == 0 && now != first_offer_time + 1)
            error($sformatf(
                  "the beat offered in the first cycle after reset was taken %0d cycles late",
                  now - first_offer_time - 1
                  ));
          first_stale_beats++;
          stale_beats_sent++;
          if (vif.tlast) first_cycle_beat = 0;
        end
      end

      // Response handshake
      if (vif.rsp_valid && vif.rsp_ready) begin
        if (responding != null) take_response(responding, rsp_item, now);
        else if (first_cycle_response) begin
          stale_responses_sent++;
          if (now != first_offer_time + 1)
            error($sformatf(
                  "the response offered in the first cycle after reset was taken %0d cycles late",
                  now - first_offer_time - 1
                  ));
        end
        responding = null;
        rsp_item = null;
        first_cycle_response = 0;
      end

      // Completion, once every item of the cycle is in
      foreach (rounds[r]) check_complete(rounds[r], now);

      housekeeping(now);
    endtask

    task drive(longint now);
      if ((first_cycle_response || first_cycle_beat) && first_offer_time < 0)
        first_offer_time = now;

      // Drive the next credit
      begin
        int unsigned in_service = rounds.size();
        bit give = 0;
        if (first_cycle_credit) begin
          give = 1;
          first_cycle_credit = 0;
        end else if (hold_credits > 0) begin
          hold_credits--;
        end else if (unused_credits + in_service < budget && budget <= 32 && rng.chance(
                credit_per_mille
            )) begin
          give = 1;
        end
        vif.credit <= give;
      end

      // Drive the response channel, holding an offered response until taken
      if (vif.rsp_valid && !vif.rsp_ready) begin
      end else if (first_cycle_response) begin
        vif.rsp_valid <= 1;
        vif.rsp_tag <= 8'hA5;
        vif.rsp_status <= 0;
      end else begin
        ndb_chan_round owner;
        ndb_chan_item  item = pick(1, now, owner);
        if (item != null && (item.place != null || !rng.chance(rsp_stall_per_mille))) begin
          responding = owner;
          rsp_item   = item;
          vif.rsp_valid <= 1;
          vif.rsp_tag <= owner.req.tag;
          vif.rsp_status <= 2'(item.status);
        end else begin
          vif.rsp_valid <= 0;
        end
      end

      // Drive the stream, holding an offered beat until taken
      if (vif.tvalid && !vif.tready) begin
      end else if (first_cycle_beat) begin
        vif.tvalid <= 1;
        vif.tdata <= {rng.u32(), rng.u32(), rng.u32(), rng.u32()};
        vif.tid <= 8'h5A;
        vif.tuser <= 0;
        vif.tlast <= (first_stale_beats == XFER_BEATS - 1);
      end else begin
        if (streaming == null) begin
          ndb_chan_round owner;
          ndb_chan_item  item = pick(0, now, owner);
          if (item != null) begin
            bit [31:0] crc;
            streaming = owner;
            stream_item = item;
            stream_beat = 0;
            stream_length = XFER_BEATS;
            corrupt_beat = rng.range(0, XFER_DATA_BEATS - 1);
            corrupt_bit = rng.range(0, 127);
            if (item.fault == F_TRUNCATE) stream_length = rng.range(1, XFER_BEATS - 1);
            if (item.fault == F_NO_TLAST) stream_length = XFER_BEATS + rng.range(1, 4);
            case (item.level)
              ndb_pkg::PLANE_NEIGHBOR: crc = crc32c_plane(owner.log.neighbor_plane);
              ndb_pkg::PLANE_PARITY: crc = crc32c_plane(owner.log.parity_plane);
              default: crc = crc32c_plane(owner.log.planes[item.level]);
            endcase
            if (item.fault == F_CORRUPT_CRC) crc ^= 32'(1) << rng.range(0, 31);
            crc_beat  = {rng.u32(), rng.u32(), rng.u32(), crc};
            junk_beat = {rng.u32(), rng.u32(), rng.u32(), rng.u32()};
          end
        end
        if (streaming != null && (stream_item.place != null || (!rng.chance(
                stall_per_mille
            ) && !(level_stall_per_mille[stream_item.level] != 0 && rng.chance(
                level_stall_per_mille[stream_item.level]
            ))))) begin
          bit [127:0] data;
          bit last;
          beat_of(data, last);
          vif.tvalid <= 1;
          vif.tdata <= data;
          vif.tlast <= last;
          // TID and TUSER count only on the first beat
          vif.tid <= (stream_beat == 0) ? streaming.req.tag : 8'(rng.u32());
          vif.tuser <= (stream_beat == 0) ? TUSER_W'(stream_item.tuser) : TUSER_W'(rng.u32());
        end else begin
          vif.tvalid <= 0;
        end
      end
      missed_places(now);
    endtask

    // A placed item that could not be offered in its cycle is an error, and is dropped
    function void missed_places(longint now);
      foreach (rounds[r]) begin
        foreach (rounds[r].items[i]) begin
          ndb_chan_item item = rounds[r].items[i];
          if (item.place == null || item.started || item.dropped || item.ready_time > now) continue;
          error($sformatf(
                "timed round tag %02h: %s placed at cycle %0d could not be offered",
                rounds[r].req.tag,
                item.is_response ? "response" : $sformatf("plane %0d", item.level),
                item.place.at
                ));
          item.dropped = 1;
        end
      end
    endfunction

  endclass

endpackage
