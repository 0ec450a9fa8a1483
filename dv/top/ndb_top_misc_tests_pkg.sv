// Top-level counter, setting and data-path error tests

package ndb_top_misc_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;
  import tb_counter_fault_pkg::*;
  import tb_dp_fault_pkg::*;

  localparam bit [31:0] COUNTER_TOP = 32'hFFFF_FFFF;

  // Preset of the saturation phase, a few events below the top
  localparam bit [31:0] COUNTER_PRESET = COUNTER_TOP - 32'd3;

  // Round time-out of the counter test, short enough for a lost response
  localparam bit [31:0] COUNTER_TIMEOUT = 32'd20000;

  // Job offers placed around the CNT_CLEAR write, in cycles from it
  localparam int CLEAR_FIRST_DELTA = -2;
  localparam int CLEAR_LAST_DELTA = 2;

  // Settings test: caps, CTRL values, time-outs and erased thresholds
  localparam int unsigned CFG_FIRST_CAP = 24;
  localparam int unsigned CFG_CAP = 12;
  localparam bit [31:0] CFG_CTRL_MODE = 32'h1;
  localparam bit [31:0] CFG_CTRL_SOFT = 32'h3;
  localparam bit [31:0] CFG_LONG_TIMEOUT = 32'h0004_0000;
  localparam bit [31:0] CFG_TIMEOUT_SHORT = 32'd6000;
  localparam bit [31:0] CFG_TIMEOUT_LONG = 32'd12000;
  localparam longint CFG_SLOW_RESPONSE = 9000;
  localparam int unsigned CFG_FIRST_THRESHOLD = 64;
  localparam int unsigned CFG_ERASED_THRESHOLD = 200;
  localparam int unsigned CFG_ERASED_ZEROS = 150;

  // Cycles from a round's completion to its decode start at most, with no
  // other job in the block
  localparam longint CFG_DECODE_START = 200;

  // Cycles from a request to a write placed after it, enough to start the write
  localparam longint CFG_AFTER_REQUEST = 8;

  // Tries of a time-out case, and cycle limits
  localparam int unsigned CFG_ATTEMPTS = 3;
  localparam longint CFG_ROUND_LIMIT = 200000;
  localparam longint CFG_JOB_LIMIT = 400000;
  localparam longint CFG_DRAIN_LIMIT = 400000;

  // Port events of the settings test, each under the edge that samples it
  typedef struct {
    longint    at;
    bit [7:0]  tag;
    bit [3:0]  die;
    bit [23:0] row;
    bit [1:0]  cw_index;
    bit [1:0]  page_type;
    int        sense;
  } port_request_t;

  // A response with its status, or a transfer's first or last beat with its level
  typedef struct {
    longint   at;
    bit [7:0] tag;
    int       value;
  } port_event_t;

  typedef struct {
    longint    at;
    bit [15:0] addr;
    bit        write;
    bit [31:0] data;
  } port_access_t;

  // Hard-decision bank word flipped under the output writer, and the host
  // write stalls that keep the writer behind it
  localparam int unsigned HD_FLIP_WORD = 64;
  localparam int unsigned OUTPUT_W_STALL = 700;

  class ndb_top_misc_tests extends ndb_top_tests;

    // Port events by rising edge, for the CNT_CLEAR alignment
    longint edge_count;
    longint clear_edge;
    longint accept_edges[$];
    longint request_edges[$];

    // Port events of the settings test
    port_request_t port_requests[$];
    port_event_t port_responses[$];
    port_event_t port_firsts[$];
    port_event_t port_lasts[$];
    port_access_t port_accesses[$];
    longint port_accepts[$];
    bit stream_open;
    bit [7:0] stream_tag;
    int stream_level;

    // Settings test state
    bit feeder_paused;
    longint request_latency;
    int unsigned either_accepted;
    int unsigned decisions_checked;
    int unsigned timeouts_expected;

    function new(ndb_top_env environment);
      super.new(environment);
      edge_count = 0;
      clear_edge = -1;
      stream_open = 0;
      feeder_paused = 0;
      request_latency = 0;
      either_accepted = 0;
      decisions_checked = 0;
      timeouts_expected = 0;
    endfunction

    static function bit handles(string name);
      case (name)
        "counters", "counters_clear", "cfg_traffic", "dp_errors", "dp_job_table": return 1;
        default: return 0;
      endcase
    endfunction

    // Record CNT_CLEAR writes, job handshakes and read requests by the edge that samples them
    task monitor_ports();
      forever begin
        @(posedge env.ctrl.clk);
        edge_count++;
        if (env.fw.vif.psel && env.fw.vif.penable && env.fw.vif.pready && env.fw.vif.pwrite &&
            env.fw.vif.paddr == R_CNT_CLEAR && env.fw.vif.pwdata[0])
          clear_edge = edge_count;
        if (env.job_vif.valid && env.job_vif.ready) accept_edges.push_back(edge_count);
        if (env.chan.vif.req_valid) request_edges.push_back(edge_count);
      end
    endtask

    // Forget every counted event in the models, as CNT_CLEAR does in the block
    function void zero_model_counts();
      foreach (env.sb.expected[k]) env.sb.expected[k] = 0;
      env.sb.decodes = 0;
      env.sb.iterations = 0;
      env.chan.stale_beats_sent = 0;
      env.chan.stale_responses_sent = 0;
      env.chan.requests_seen = 0;
    endfunction

    // Clear every counter while nothing is counted, and check that each reads 0
    task clear_counters(string why);
      $display("[%0t] %s: CNT_CLEAR", $time, why);
      env.fw.write(R_CNT_CLEAR, 32'h1);
      zero_model_counts();
      env.wait_cycles(4);
      env.check_counters();
    endtask

    // Wait for the traffic to end, and service the rings by hand
    task drain(string what);
      env.wait_done(2000000, what);
      env.fw.drain_completions();
      env.fw.drain_escalations();
    endtask

    // A page that the model takes to the outcome asked for on the first try
    task page_job(int die, int page_mask, outcome_e want, output ndb_job job);
      for (int attempt = 0; attempt < 20; attempt++) begin
        ndb_job jobs[$];
        string order;
        env.add_page_jobs(die, page_mask, jobs);
        job = jobs[0];
        job.rebuild_en = 0;
        if (dry_run(job, order).kind == want) return;
      end
      env.sb.error($sformatf("no page on die %0d reaches %s in the model", die, want.name()));
      env.finish();
    endtask

    // Jobs that raise every event that a hard ladder can count
    task counter_traffic(int first_die, int unsigned clean_jobs);
      ndb_job job;
      int clean = first_die % env.num_dies;
      int faulty = (first_die + 1) % env.num_dies;
      int dead = (first_die + 2) % env.num_dies;
      int erased = (first_die + 3) % env.num_dies;
      bit [23:0] row;
      set_profile(clean, CLEAN_SIGMA, 0.0);
      set_profile(faulty, CLEAN_SIGMA, 0.0);
      set_profile(dead, DEAD_SIGMA, DEAD_RETENTION);
      set_profile(erased, CLEAN_SIGMA, 0.0);
      for (int n = 0; n < clean_jobs; n++) begin
        page_job(clean, 1 << (n % 3), O_OUTPUT, job);
        env.submit(job);
      end

      // Transfer error with a late response, NAND error with a late plane, lost response
      page_job(faulty, 3'b001, O_OUTPUT, job);
      env.chan.add_fault(F_CORRUPT_CRC, job.die, job.row, job.cw_index, job.page_type, 1, 2500);
      env.submit(job);
      page_job(faulty, 3'b010, O_OUTPUT, job);
      env.chan.add_fault(F_NAND_ERR, job.die, job.row, job.cw_index, job.page_type, 1, 2500);
      env.submit(job);
      page_job(faulty, 3'b100, O_OUTPUT, job);
      env.chan.add_fault(F_DROP_RSP, job.die, job.row, job.cw_index, job.page_type, 1);
      env.submit(job);

      // Ladder used up, then an erased page
      page_job(dead, 3'b100, O_ESCALATE, job);
      env.submit(job);
      row = env.new_row(erased);
      env.flash.erase(4'(erased), row, 0, 1, 3);
      job = env.make_job(erased, row, 0, 1, {env.rng.u32(), env.rng.u32()}, 16'h0, 16'h0);
      job.rebuild_en = 0;
      env.submit(job);
    endtask

    // A page whose reference tag fails after a clean decode
    task miscorrect_job(int die);
      payload_t pages[3];
      bit [31:0] words[PAYLOAD_BYTES/4];
      bit [63:0] lba = {env.rng.u32(), env.rng.u32()};
      bit [63:0] wrong = lba ^ 64'h0000_0000_0001_0000;
      bit [23:0] row = env.new_row(die);
      bit [31:0] crc;
      ndb_job job;
      set_profile(die, CLEAN_SIGMA, 0.0);
      for (int t = 0; t < 3; t++) begin
        env.rng.fill_words(words);
        payload_fill(words, pages[t], lba, 16'h1234);
      end
      for (int k = 0; k < 4; k++) pages[0][REF_TAG_OFFSET+k] = wrong[8*(3-k)+:8];
      crc = crc32c_payload(pages[0], CRC_OFFSET);
      for (int k = 0; k < 4; k++) pages[0][CRC_OFFSET+k] = crc[8*k+:8];
      env.flash.write_page(4'(die), row, 1, pages[0], pages[1], pages[2]);
      job = env.make_job(die, row, 1, 0, lba, 16'h1234, 16'hFFFF);
      job.rebuild_en = 0;
      env.submit(job);
    endtask

    // Offer one job so that the block samples it delta cycles after CNT_CLEAR
    task clear_against_accept(int delta, output longint seen);
      ndb_job job;
      bit [31:0] unused;
      bit slverr;
      longint accepts_kept;
      longint requests_lost;
      clear_counters($sformatf("clear against a job, %0d cycles", delta));
      page_job(0, 3'b001, O_OUTPUT, job);
      accept_edges.delete();
      request_edges.delete();
      clear_edge = -1;
      env.job_per_mille = 1000;

      // The write completes at the third edge after its setup edge, and the job
      // pushed after edge k is driven from edge k + 1 and taken at edge k + 2
      @(posedge env.ctrl.clk);
      fork
        begin
          repeat (3) @(posedge env.ctrl.clk);
          env.fw.access_now(1, R_CNT_CLEAR, 32'h1, unused, slverr);
        end
      join_none
      repeat (4 + delta) @(posedge env.ctrl.clk);
      @(negedge env.ctrl.clk);
      env.submit(job);
      drain("counters");
      if (clear_edge < 0 || accept_edges.size() != 1) begin
        env.sb.error($sformatf(
                     "clear against a job: %0d clear writes seen, %0d jobs taken",
                     clear_edge < 0 ? 0 : 1,
                     accept_edges.size()
                     ));
        seen = 99;
        return;
      end
      seen = accept_edges[0] - clear_edge;

      // An event before the clear or in its cycle is lost, one after it counts
      accepts_kept = (seen > 0) ? 1 : 0;
      requests_lost = 0;
      foreach (request_edges[i]) if (request_edges[i] <= clear_edge) requests_lost++;
      env.sb.expected[CNT_ACCEPTED] = accepts_kept;
      env.chan.requests_seen -= int'(requests_lost);
      $display("[%0t] counters: job taken %0d cycles after CNT_CLEAR, JOBS_ACCEPTED expected %0d",
               $time, seen, accepts_kept);
      env.check_counters();
    endtask

    // Compare every counter with min(preset + events, top). The core counters
    // split their events in a way that the model does not predict.
    task check_saturated(bit expect_top);
      longint seen[CNT_COUNT];
      longint decodes;
      longint iterations;
      longint per_core[2];
      longint want[CNT_COUNT];
      int unsigned saturated = 0;
      bit [31:0] value;
      longint core_decodes[2];
      longint core_iterations[2];
      env.fw.read_counters(seen, decodes, iterations, per_core);
      foreach (want[k]) want[k] = env.sb.expected[k];
      want[CNT_STALE_BEATS] = env.chan.stale_beats_sent;
      want[CNT_STALE_RSP] = env.chan.stale_responses_sent;
      want[CNT_ROUNDS] = env.chan.requests_seen;
      for (int k = 0; k < CNT_COUNT; k++) begin
        longint limit = longint'(COUNTER_PRESET) + want[k];
        if (limit > longint'(COUNTER_TOP)) begin
          limit = COUNTER_TOP;
          saturated++;
        end
        if (seen[k] != limit)
          env.sb.error($sformatf(
                       "counter %s reads %h after %0d events from %h, expected %h",
                       counter_e'(k),
                       seen[k],
                       want[k],
                       COUNTER_PRESET,
                       limit
                       ));
      end
      for (int c = 0; c < env.num_cores; c++) begin
        env.fw.read(R_DECODES0 + 16'(8 * c), value);
        core_decodes[c] = value;
        env.fw.read(R_DECODES0 + 16'(8 * c + 4), value);
        core_iterations[c] = value;
      end
      check_core_split("DECODES", core_decodes, env.sb.decodes);
      check_core_split("ITERATIONS", core_iterations, env.sb.iterations);
      $display("[%0t] counters: %0d event counters saturated, decodes %0d, iterations %0d", $time,
               saturated, env.sb.decodes, env.sb.iterations);
      if (expect_top && saturated == 0) env.sb.error("no event counter reached its top");
      if (expect_top && longint'(COUNTER_PRESET) + env.sb.iterations <= longint'(COUNTER_TOP))
        env.sb.error("too few iterations to carry a core counter past its top");
    endtask

    // Each core counter holds the preset plus its own events, held at the top
    function void check_core_split(string name, longint values[2], longint events);
      longint counted = 0;
      int unsigned at_top = 0;
      for (int c = 0; c < env.num_cores; c++) begin
        if (values[c] < longint'(COUNTER_PRESET) || values[c] > longint'(COUNTER_TOP))
          env.sb.error($sformatf("%s%0d reads %h, outside %h to %h", name, c, values[c],
                                 COUNTER_PRESET, COUNTER_TOP));
        else if (values[c] == longint'(COUNTER_TOP)) at_top++;
        else counted += values[c] - longint'(COUNTER_PRESET);
      end
      if (at_top == 0 && counted != events)
        env.sb.error($sformatf("%s counters hold %0d events, expected %0d", name, counted, events));
      if (at_top != 0 &&
          counted + longint'(at_top) * longint'(COUNTER_TOP - COUNTER_PRESET) > events)
        env.sb.error($sformatf(
                     "%s counters: %0d at the top and %0d counted, more than %0d events",
                     name,
                     at_top,
                     counted,
                     events
                     ));
      if (events > 2 * longint'(COUNTER_TOP - COUNTER_PRESET) && at_top == 0)
        env.sb.error($sformatf("%s: %0d events and no core counter at its top", name, events));
    endfunction

    // Counters after traffic, CNT_CLEAR against a job, and saturation
    task counters();
      longint seen;
      bit [4:0] deltas_seen;
      start(8, 2, COUNTER_TIMEOUT, 16);
      fork
        monitor_ports();
      join_none

      // Every event and core counter after traffic
      $display("[%0t] counters: traffic with every hard-ladder event", $time);
      counter_traffic(0, 3);
      miscorrect_job(4 % env.num_dies);
      env.wait_done(2000000, env.test_name);
      env.fw.stop_service();
      env.fw.drain_completions();
      env.fw.drain_escalations();
      env.check_counters();
      for (int k = 0; k < CNT_COUNT; k++) begin
        counter_e name = counter_e'(k);
        bit counted = name inside {CNT_DP_ERRORS, CNT_REBUILDS, CNT_REBUILD_FAILURES, CNT_REFITS,
                                   CNT_REFIT_SKIPS};
        if (!counted && env.sb.expected[k] == 0 && !(name inside {CNT_STALE_BEATS, CNT_STALE_RSP, CNT_ROUNDS}))
          env.sb.error($sformatf("traffic raised no %s event", name.name()));
      end
      if (env.chan.stale_beats_sent == 0 || env.chan.stale_responses_sent == 0)
        env.sb.error("traffic sent no stale beat or no stale response");
      if (env.sb.iterations == 0) env.sb.error("traffic ran no decode");

      // CNT_CLEAR two cycles and one cycle either side of a counted event
      deltas_seen = 0;
      for (int delta = CLEAR_FIRST_DELTA; delta <= CLEAR_LAST_DELTA; delta++) begin
        if (delta == 0) continue;
        clear_against_accept(delta, seen);
        if (seen >= CLEAR_FIRST_DELTA && seen <= CLEAR_LAST_DELTA)
          deltas_seen[seen-CLEAR_FIRST_DELTA] = 1;
      end
      if (deltas_seen != 5'b11011)
        env.sb.error($sformatf("job offers missed the cycles around CNT_CLEAR (seen %b)",
                               deltas_seen));

      // Saturation from a preset a few events below the top
      clear_counters("before the preset");
      @(posedge env.ctrl.clk);
      counter_fault.value = COUNTER_PRESET;
      counter_fault.armed = 1;
      @(posedge env.ctrl.clk);
      counter_fault.armed = 0;
      env.wait_cycles(4);
      if (counter_fault.presets != 1)
        env.sb.error("the counter preset was not applied");
      check_saturated(0);
      $display("[%0t] counters: traffic from the preset", $time);
      fork
        env.fw.service();
      join_none
      counter_traffic(5, 3);
      env.wait_done(2000000, env.test_name);
      env.fw.stop_service();
      env.fw.drain_completions();
      env.fw.drain_escalations();
      check_saturated(1);
      clear_counters("after saturation");
      fork
        env.fw.service();
      join_none
      finish_test(100000);
    endtask

    // Settings

    // Same outcome, request and round record
    function bit same_outcome(ndb_outcome a, ndb_outcome b);
      return a.kind == b.kind && a.next_word == b.next_word && a.next_sense == b.next_sense &&
          a.rec == b.rec && a.iterations == b.iterations;
    endfunction

    // Record the port events of the settings test at each falling edge, where
    // they are settled, under the edge that samples them
    task watch_ports();
      forever begin
        longint sample_edge;
        @(negedge env.ctrl.clk);
        sample_edge = env.clock.now + 1;
        if (!env.ctrl.rst_n) continue;
        if (env.chan.vif.req_valid)
          port_requests.push_back('{at: sample_edge, tag: env.chan.vif.req_tag,
                                    die: env.chan.vif.req_die, row: env.chan.vif.req_row,
                                    cw_index: env.chan.vif.req_cw_index,
                                    page_type: env.chan.vif.req_page_type,
                                    sense: int'(env.chan.vif.req_sense_count)});
        if (env.chan.vif.rsp_valid && env.chan.vif.rsp_ready)
          port_responses.push_back('{at: sample_edge, tag: env.chan.vif.rsp_tag,
                                     value: int'(env.chan.vif.rsp_status)});
        if (env.chan.vif.tvalid && env.chan.vif.tready) begin
          if (!stream_open) begin
            stream_tag = env.chan.vif.tid;
            stream_level = int'(env.chan.vif.tuser);
            port_firsts.push_back('{at: sample_edge, tag: stream_tag, value: stream_level});
          end
          if (env.chan.vif.tlast)
            port_lasts.push_back('{at: sample_edge, tag: stream_tag, value: stream_level});
          stream_open = !env.chan.vif.tlast;
        end
        if (env.fw.vif.psel && env.fw.vif.penable && env.fw.vif.pready)
          port_accesses.push_back('{at: sample_edge, addr: env.fw.vif.paddr,
                                    write: env.fw.vif.pwrite, data: env.fw.vif.pwdata});
        if (env.job_vif.valid && env.job_vif.ready) port_accepts.push_back(sample_edge);
      end
    endtask

    // Requests of a job's page, in order
    function void requests_of(ndb_job job, ref port_request_t found[$]);
      found.delete();
      foreach (port_requests[i]) begin
        port_request_t req = port_requests[i];
        if (job.same_page(req.die, req.row, req.cw_index, req.page_type)) found.push_back(req);
      end
    endfunction

    // Transfer events of a round after its request, earliest first
    function void round_events(const ref port_event_t events[$], input port_request_t req,
                               ref port_event_t found[$]);
      found.delete();
      for (int i = events.size() - 1; i >= 0 && events[i].at > req.at; i--)
        if (events[i].tag == req.tag) found.push_front(events[i]);
    endfunction

    // Edge of a round's completion, the later of its last TLAST and its OK
    // response, or -1 while it is not complete
    function longint complete_edge(port_request_t req);
      port_event_t lasts[$];
      port_event_t responses[$];
      longint latest = -1;
      round_events(port_lasts, req, lasts);
      round_events(port_responses, req, responses);
      if (lasts.size() < req.sense || responses.size() == 0 || responses[0].value != 0) return -1;
      for (int k = 0; k < req.sense; k++) if (lasts[k].at > latest) latest = lasts[k].at;
      if (responses[0].at > latest) latest = responses[0].at;
      return latest;
    endfunction

    // Edge of the first beat or the TLAST of a round's plane of a level, or -1
    function longint plane_edge(const ref port_event_t events[$], input port_request_t req,
                                input int level);
      port_event_t found[$];
      round_events(events, req, found);
      foreach (found[k]) if (found[k].value == level) return found[k].at;
      return -1;
    endfunction

    // Edge of the first completed write of a value to a register after an edge, or -1
    function longint write_edge(bit [15:0] addr, bit [31:0] value, longint after);
      longint found = -1;
      for (int i = port_accesses.size() - 1; i >= 0 && port_accesses[i].at > after; i--) begin
        port_access_t access = port_accesses[i];
        if (access.write && access.addr == addr && access.data == value) found = access.at;
      end
      return found;
    endfunction

    // Give up on a job that does not get where the test needs it
    task give_up(ndb_job job, string what, longint start_time, longint limit);
      if (env.clock.now - start_time <= limit) return;
      env.sb.error($sformatf("%s: %s not seen in %0d cycles", job.describe(), what, limit));
      env.finish();
    endtask

    // Wait until a job has sent its request of this number
    task wait_request(ndb_job job, int unsigned number, output port_request_t req);
      longint start_time = env.clock.now;
      forever begin
        port_request_t found[$];
        requests_of(job, found);
        if (found.size() >= number) begin
          req = found[number-1];
          return;
        end
        if (pred(job) != null && pred(job).state == J_DONE) begin
          env.sb.error($sformatf("%s ended before its request %0d", job.describe(), number));
          env.finish();
        end
        give_up(job, $sformatf("request %0d", number), start_time, CFG_ROUND_LIMIT);
        @(negedge env.ctrl.clk);
      end
    endtask

    // Wait until a round is complete at the ports
    task wait_complete(ndb_job job, port_request_t req, output longint complete);
      longint start_time = env.clock.now;
      forever begin
        complete = complete_edge(req);
        if (complete >= 0) return;
        give_up(job, $sformatf("completion of the round of tag %h", req.tag), start_time,
                CFG_ROUND_LIMIT);
        @(negedge env.ctrl.clk);
      end
    endtask

    // Wait for the first beat of a round's hard plane
    task wait_hard_plane(ndb_job job, port_request_t req, output longint first);
      longint start_time = env.clock.now;
      forever begin
        first = plane_edge(port_firsts, req, 0);
        if (first >= 0) return;
        give_up(job, "the hard plane", start_time, CFG_ROUND_LIMIT);
        @(negedge env.ctrl.clk);
      end
    endtask

    // Write a setting with its PREADY sampled at the edge given, and fail unless
    // the port shows it there
    task timed_write(string what, bit [15:0] addr, bit [31:0] value, longint ready_edge);
      longint seen;
      longint at_port;
      env.fw.write_at(addr, value, ready_edge, seen);
      at_port = write_edge(addr, value, ready_edge - 16);
      $display("[%0t] cfg_traffic: %s = %h with PREADY at edge %0d, aimed at %0d", $time, what,
               value, at_port, ready_edge);
      if (seen != ready_edge || at_port != ready_edge)
        env.sb.error($sformatf("%s: PREADY at edge %0d (%0d by the firmware model), aimed at %0d",
                               what, at_port, seen, ready_edge));
    endtask

    // Write a setting at no particular cycle, and return the edge of its PREADY
    task plain_write(string what, bit [15:0] addr, bit [31:0] value, output longint ready_edge);
      longint after = env.clock.now;
      env.fw.write(addr, value);
      ready_edge = write_edge(addr, value, after);
      $display("[%0t] cfg_traffic: %s = %h with PREADY at edge %0d", $time, what, value,
               ready_edge);
      if (ready_edge < 0) env.sb.error($sformatf("%s: the write was not seen at the port", what));
    endtask

    // Make the models follow a ladder setting whose PREADY was sampled at
    // ready_edge. Every job whose round is complete but whose decision the
    // block has not shown takes the new value when its decode ran to the cap
    // and the write came less than 555 cycles an iteration after the round
    // was complete, and either value otherwise. Returns 0 when no open
    // decision changed, 1 when the job given took the new value, 2 when it
    // may take either.
    function int ladder_written(string what, longint ready_edge, ndb_job probe = null);
      int result = 0;
      foreach (env.sb.jobs[i]) begin
        ndb_job_pred p = env.sb.jobs[i];
        ndb_outcome o;
        bit known = 0;
        bit bounded = 1;
        longint since_complete;
        if (p.state != J_DECIDE || p.last_log == null || p.last_log.status != ST_OK ||
            p.candidates.size() == 0)
          continue;
        o = env.ref_model.decode_round(p, p.last_log, p.candidates[0].table_used,
                                       {"after ", what});
        foreach (p.candidates[k]) if (same_outcome(p.candidates[k], o)) known = 1;
        if (known && p.candidates.size() == 1) continue;
        since_complete = ready_edge - p.last_log.time_settled;
        foreach (p.candidates[k]) begin
          ndb_outcome c = p.candidates[k];
          if (!c.decoded || c.converged || since_complete >= ITERATION_CYCLES * longint'(c.iterations))
            bounded = 0;
        end
        if (bounded) begin
          p.candidates.delete();
          p.candidates.push_back(o);
          $display("[%0t] cfg_traffic: %s reaches the decision of %s, %0d cycles after its capped round",
                   $time, what, p.job.describe(), since_complete);
        end else begin
          if (!known) p.candidates.push_back(o);
          $display("[%0t] cfg_traffic: %s, %0d cycles after the round of %s: either value can apply, both accepted",
                   $time, what, since_complete, p.job.describe());
          either_accepted++;
        end
        if (probe != null && p.job == probe) result = bounded ? 1 : 2;
      end
      return result;
    endfunction

    // A decode setting leaves the probe's running decode alone. Another job's
    // decode may start after the write, so it may take either value.
    function void decode_written(string what, ndb_job probe);
      foreach (env.sb.jobs[i]) begin
        ndb_job_pred p = env.sb.jobs[i];
        ndb_outcome o;
        bit known = 0;
        if (p.job == probe || p.state != J_DECIDE || p.last_log == null ||
            p.last_log.status != ST_OK || p.candidates.size() == 0)
          continue;
        o = env.ref_model.decode_round(p, p.last_log, p.candidates[0].table_used,
                                       {"after ", what});
        foreach (p.candidates[k]) if (same_outcome(p.candidates[k], o)) known = 1;
        if (known) continue;
        p.candidates.push_back(o);
        either_accepted++;
        $display("[%0t] cfg_traffic: %s: the decode of %s may start either side of it, both accepted",
                 $time, what, p.job.describe());
      end
    endfunction

    // Light hard traffic on clean dies from first_die up until feeding is
    // cleared, held back while feeder_paused is set
    task start_clean_feeder(int first_die);
      feeding = 1;
      fork
        while (feeding) begin
          if (!feeder_paused && env.pending.size() == 0 && env.sb.live_jobs() < 4) begin
            ndb_job jobs[$];
            env.add_page_jobs(env.rng.range(first_die, env.num_dies - 1), 1 << env.rng.range(0, 2),
                              jobs);
            jobs[0].rebuild_en = 0;
            env.submit(jobs[0]);
          end
          env.wait_cycles(env.rng.range(1000, 3000));
        end
      join_none
    endtask

    // Hold the feeder back and wait until the block holds no other job: every
    // job taken has had its completion record's response or written its report
    task quiet(string why);
      longint start_time = env.clock.now;
      feeder_paused = 1;
      while (env.pending.size() != 0 || env.offering != null || env.sb.live_jobs() != 0) begin
        if (env.clock.now - start_time > CFG_DRAIN_LIMIT) begin
          env.sb.error($sformatf("%s: jobs still in the block after %0d cycles", why,
                                 CFG_DRAIN_LIMIT));
          env.finish();
        end
        env.wait_cycles(1);
      end
      $display("[%0t] cfg_traffic: %s: traffic held back, no other job in the block", $time, why);
    endtask

    // Wait until a job's round of this number has settled and its outcome is open
    task wait_settled(ndb_job job, int unsigned round, longint limit);
      longint start_time = env.clock.now;
      forever begin
        ndb_job_pred p = pred(job);
        if (p != null && p.state == J_DECIDE && p.rounds_used == round) return;
        if ((p != null && (p.state == J_DONE || p.rounds_used > round)) ||
            env.clock.now - start_time > limit) begin
          env.sb.error($sformatf("%s: round %0d not seen settling", job.describe(), round));
          env.finish();
        end
        env.wait_cycles(1);
      end
    endtask

    // A probe job on an undecodable die
    function ndb_job probe_job(int die);
      ndb_job jobs[$];
      env.add_page_jobs(die, 3'b100, jobs);
      jobs[0].rebuild_en = 0;
      return jobs[0];
    endfunction

    // Round record fields of a finished job
    function int unsigned record_iterations(ndb_job_pred p, int round);
      return p.rec[round][REC_ITER_LSB+:6];
    endfunction

    function int unsigned record_status(ndb_job_pred p, int round);
      return p.rec[round][REC_STATUS_LSB+:4];
    endfunction

    function int unsigned record_zeros(ndb_job_pred p, int round);
      return CW_BITS - p.rec[round][REC_ONES_LSB+:16];
    endfunction

    // Sense counts of a job's requests, as "1 1 2 3"
    function string senses_of(ndb_job job);
      port_request_t found[$];
      string text = "";
      requests_of(job, found);
      foreach (found[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", found[k].sense)};
      return text;
    endfunction

    // A capped decode is decided no earlier than 555 cycles an iteration after
    // its round was complete, so the job's next request comes no earlier
    function void check_decision_bound(ndb_job job);
      ndb_job_pred p = pred(job);
      port_request_t found[$];
      requests_of(job, found);
      for (int r = 0; r + 1 < found.size() && r < int'(p.rounds_used); r++) begin
        longint complete = complete_edge(found[r]);
        longint least = ITERATION_CYCLES * longint'(record_iterations(p, r));
        if (record_status(p, r) != ST_OK || p.rec[r][REC_CONVERGED] || p.rec[r][REC_ERASED] ||
            record_iterations(p, r) == 0 || complete < 0)
          continue;
        decisions_checked++;
        if (found[r+1].at - complete < least)
          env.sb.error($sformatf(
                       "%s: round %0d decided %0d cycles after it was complete, before %0d iterations of 555",
                       job.describe(), r + 1, found[r+1].at - complete,
                       record_iterations(p, r)));
      end
    endfunction

    // The decode-start bound holds for the probe's round up to the write: no
    // other job taken or live, and no LLR table access or commit since the request
    function void check_alone(string what, ndb_job probe, port_request_t req, longint ready_edge);
      if (env.sb.live_jobs() != 1 || env.pending.size() != 0 || env.offering != null)
        env.sb.error($sformatf("%s: %0d jobs live beside the probe", what, env.sb.live_jobs() - 1));
      foreach (port_accepts[i])
        if (port_accepts[i] > probe.accept_time && port_accepts[i] <= ready_edge)
          env.sb.error($sformatf("%s: a job was taken at edge %0d beside the probe", what,
                                 port_accepts[i]));
      foreach (port_accesses[i]) begin
        port_access_t access = port_accesses[i];
        if (access.at >= req.at && access.at <= ready_edge &&
            (env.regs.in_table_window(access.addr) || access.addr == R_LLR_COMMIT))
          env.sb.error($sformatf("%s: register %h accessed beside the probe", what, access.addr));
      end
    endfunction

    // A decode setting written 200 cycles after the probe's round is complete,
    // with the probe alone in the block, so its decode has started and keeps the old value
    task decode_write(string what, bit [15:0] addr, bit [31:0] value, ndb_job probe,
                      int unsigned round);
      port_request_t req;
      longint complete;
      ndb_job_pred p;
      wait_request(probe, round, req);
      wait_complete(probe, req, complete);
      timed_write(what, addr, value, complete + CFG_DECODE_START);
      check_alone(what, probe, req, complete + CFG_DECODE_START);
      p = pred(probe);
      if (p.state != J_DECIDE || p.last_log == null || p.last_log.time_settled != complete)
        env.sb.error($sformatf("%s: the model does not hold round %0d complete at edge %0d", what,
                               round, complete));
      decode_written(what, probe);
    endtask

    // A ladder setting written at an edge, and the models told of it
    task ladder_write(string what, bit [15:0] addr, bit [31:0] value, longint ready_edge,
                      ndb_job probe, output int reached);
      timed_write(what, addr, value, ready_edge);
      reached = ladder_written(what, ready_edge, probe);
    endtask

    task ladder_plain(string what, bit [15:0] addr, bit [31:0] value);
      longint ready_edge;
      plain_write(what, addr, value, ready_edge);
      void'(ladder_written(what, ready_edge));
    endtask

    // Retry count and soft steps on a probe of capped hard decodes, which starts
    // with no retry and the soft steps off. One setting is written before a
    // round is complete and the other inside the decision bound, and both
    // apply. After the first soft request both are undone, which does not
    // apply, so the ladder is two hard and two soft reads.
    task ladder_probe(string name, bit count_first);
      ndb_job probe = probe_job(0);
      port_request_t req[3];
      longint complete[2];
      longint early_edge;
      int early_round = count_first ? 0 : 1;
      int reached;
      ndb_job_pred p;
      string senses;
      ladder_plain("RETRY_CTRL", R_RETRY_CTRL, 32'h0);
      ladder_plain("CTRL", R_CTRL, CFG_CTRL_MODE);
      $display("[%0t] cfg_traffic: %s, %s", $time, name, probe.describe());
      env.submit(probe);
      for (int r = 0; r < 2; r++) begin
        bit early = (r == early_round);
        wait_request(probe, r + 1, req[r]);
        if (early) begin
          early_edge = req[r].at + CFG_AFTER_REQUEST;
          if (count_first)
            ladder_write({name, " RETRY_CTRL before round end"}, R_RETRY_CTRL, 32'h1, early_edge,
                         probe, reached);
          else
            ladder_write({name, " CTRL soft before round end"}, R_CTRL, CFG_CTRL_SOFT, early_edge,
                         probe, reached);
        end
        wait_complete(probe, req[r], complete[r]);
        if (early && early_edge >= complete[r])
          env.sb.error($sformatf("%s: the early write came at edge %0d, the round was complete at %0d",
                                 name, early_edge, complete[r]));
        if (!early) begin
          longint bound_edge = complete[r] + ITERATION_CYCLES * CFG_CAP - 1;
          if (count_first)
            ladder_write({name, " CTRL soft inside the bound"}, R_CTRL, CFG_CTRL_SOFT, bound_edge,
                         probe, reached);
          else
            ladder_write({name, " RETRY_CTRL inside the bound"}, R_RETRY_CTRL, 32'h1, bound_edge,
                         probe, reached);
          if (reached != 1)
            env.sb.error($sformatf("%s: the write inside the bound found no capped decision open (%0d)",
                                   name, reached));
        end
      end

      // Undone after the job's next request, which leaves the job in the soft step
      wait_request(probe, 3, req[2]);
      ladder_write({name, " CTRL soft off after the soft request"}, R_CTRL, CFG_CTRL_MODE,
                   req[2].at + CFG_AFTER_REQUEST, probe, reached);
      ladder_write({name, " RETRY_CTRL after the soft request"}, R_RETRY_CTRL, 32'h4,
                   req[2].at + 2 * CFG_AFTER_REQUEST, probe, reached);
      wait_job(probe, CFG_JOB_LIMIT);
      senses = senses_of(probe);
      $display("[%0t] cfg_traffic: %s sense counts %s", $time, name, senses);
      if (senses != "1 1 2 3")
        env.sb.error($sformatf("%s: sense counts %s, expected 1 1 2 3", name, senses));
      check_decision_bound(probe);
    endtask

    // A page of CFG_ERASED_ZEROS zeros whose hard plane has its TLAST taken
    // lead cycles before the PREADY of an ERASED_THRESHOLD write. The stream
    // never stalls in this test, so TLAST comes 290 beats after the first beat.
    task erased_case(string name, int lead, output ndb_job job);
      bit [23:0] row = env.new_row(1);
      int cw_index = env.rng.range(0, 3);
      port_request_t req;
      longint first;
      longint tlast_edge;
      longint seen_tlast;
      env.flash.erase(1, row, 2'(cw_index), 0, CFG_ERASED_ZEROS);
      job = env.make_job(1, row, cw_index, 0, {env.rng.u32(), env.rng.u32()}, 16'h0, 16'h0);
      job.rebuild_en = 0;
      $display("[%0t] cfg_traffic: %s, %s", $time, name, job.describe());
      env.submit(job);
      wait_request(job, 1, req);
      wait_hard_plane(job, req, first);
      tlast_edge = first + XFER_BEATS - 1;
      timed_write({name, " ERASED_THRESHOLD"}, R_ERASED_THRESHOLD, CFG_ERASED_THRESHOLD,
                  tlast_edge + lead);
      wait_job(job, CFG_JOB_LIMIT);
      seen_tlast = plane_edge(port_lasts, req, 0);
      if (seen_tlast != tlast_edge)
        env.sb.error($sformatf("%s: hard plane TLAST at edge %0d, expected %0d", name, seen_tlast,
                               tlast_edge));
    endtask

    // Accept a job at the edge given. With every offer taken at once, the
    // driver offers a job pushed after edge k from edge k + 1, and the block
    // takes it at edge k + 2.
    task accept_at(ndb_job job, longint accept_edge);
      @(negedge env.ctrl.clk);
      if (env.clock.now > accept_edge - 2 || env.pending.size() != 0 || env.offering != null) begin
        env.sb.error($sformatf("%s cannot be offered for edge %0d", job.describe(), accept_edge));
        env.finish();
      end
      while (env.clock.now < accept_edge - 2) @(negedge env.ctrl.clk);
      env.submit(job);
    endtask

    // A job whose response comes CFG_SLOW_RESPONSE cycles after its request,
    // between the two time-outs, and a ROUND_TIMEOUT write whose PREADY comes
    // lead cycles before the cycle of that request. A request sent in a cycle
    // after PREADY takes the new value. The request's cycle follows from the
    // latency measured on the last job, and a case that misses it is run again.
    task timeout_case(string name, bit [31:0] old_value, bit [31:0] new_value, int lead);
      for (int attempt = 1; attempt <= CFG_ATTEMPTS; attempt++) begin
        ndb_job job;
        ndb_job_pred p;
        port_request_t req;
        longint accept_edge;
        longint ready_edge;
        longint restored;
        bit [31:0] taken;
        bit timed_out;
        page_job(1, 3'b001, O_OUTPUT, job);
        env.chan.add_fault(F_SLOW_RSP, job.die, job.row, job.cw_index, job.page_type, 1,
                           CFG_SLOW_RESPONSE);
        accept_edge = env.clock.now + 40;
        ready_edge = accept_edge + request_latency - lead;
        $display("[%0t] cfg_traffic: %s, %s taken at edge %0d, ROUND_TIMEOUT %0d to %0d", $time,
                 name, job.describe(), accept_edge, old_value, new_value);
        fork
          accept_at(job, accept_edge);
          timed_write({name, " ROUND_TIMEOUT"}, R_ROUND_TIMEOUT, new_value, ready_edge);
        join
        wait_request(job, 1, req);
        wait_job(job, CFG_JOB_LIMIT);
        if (job.accept_time != accept_edge)
          env.sb.error($sformatf("%s: job taken at edge %0d, offered for %0d", name,
                                 job.accept_time, accept_edge));
        if (record_status(pred(job), 0) == ST_TIMEOUT) timeouts_expected++;
        if (req.at - ready_edge != lead) begin
          $display("[%0t] cfg_traffic: %s, attempt %0d: request %0d cycles after its job, not %0d, so PREADY came %0d cycles before it",
                   $time, name, attempt, req.at - job.accept_time, request_latency,
                   req.at - ready_edge);
          request_latency = req.at - job.accept_time;
          plain_write({name, " ROUND_TIMEOUT back"}, R_ROUND_TIMEOUT, old_value, restored);
          continue;
        end

        // The model's view of the case, which the scoreboard held the block to
        taken = (lead > 0) ? new_value : old_value;
        timed_out = (taken == CFG_TIMEOUT_SHORT);
        p = pred(job);
        $display("[%0t] cfg_traffic: %s: request at edge %0d, PREADY %0d cycles before, time-out %0d, %0d rounds",
                 $time, name, req.at, lead, taken, p.rounds_used);
        if (p.rounds_used != (timed_out ? 2 : 1) ||
            record_status(p, 0) != (timed_out ? ST_TIMEOUT : ST_OK))
          env.sb.error($sformatf("%s: %0d rounds, first with status %0d, expected the time-out %0d",
                                 name, p.rounds_used, record_status(p, 0), taken));
        return;
      end
      env.sb.error($sformatf("%s: PREADY never placed at its request in %0d attempts", name,
                             CFG_ATTEMPTS));
    endtask

    // Decode settings with the probe alone, ladder settings and the erased
    // threshold beside light traffic, and the round time-out with one job at a time
    task cfg_traffic();
      ndb_job probe;
      ndb_job_pred p;
      ndb_job job;
      port_request_t req;
      longint ready_edge;
      int dead = 0;
      int job_rate = env.job_per_mille;
      start(CFG_FIRST_CAP, 2, CFG_LONG_TIMEOUT, 16);
      env.fw.chan = env.chan;
      set_profile(dead, DEAD_SIGMA, DEAD_RETENTION);
      for (int d = 1; d < env.num_dies; d++) set_profile(d, CLEAN_SIGMA, 0.0);
      fork
        watch_ports();
      join_none
      start_clean_feeder(2);

      // Cap, then offsets, written while the probe decodes
      quiet("probe 1");
      probe = probe_job(dead);
      $display("[%0t] cfg_traffic: probe 1, %s", $time, probe.describe());
      env.submit(probe);
      decode_write("ITER_CAP", R_ITER_CAP, CFG_CAP - 1, probe, 1);
      decode_write("OFFSETS", R_OFFSETS, 32'h0000_0102, probe, 2);
      wait_job(probe, CFG_JOB_LIMIT);
      feeder_paused = 0;
      p = pred(probe);
      if (p.rounds_used != 3 || record_iterations(p, 0) != CFG_FIRST_CAP ||
          record_iterations(p, 1) != CFG_CAP || record_iterations(p, 2) != CFG_CAP)
        env.sb.error($sformatf(
                     "probe 1: %0d rounds of %0d, %0d and %0d iterations, expected 3 of %0d, %0d and %0d",
                     p.rounds_used,
                     record_iterations(p, 0),
                     record_iterations(p, 1),
                     record_iterations(p, 2),
                     CFG_FIRST_CAP,
                     CFG_CAP,
                     CFG_CAP
                     ));
      check_decision_bound(probe);

      // Check-node mode written while the probe's first decode runs
      quiet("probe 2");
      probe = probe_job(dead);
      $display("[%0t] cfg_traffic: probe 2, %s", $time, probe.describe());
      env.submit(probe);
      decode_write("CTRL mode", R_CTRL, CFG_CTRL_MODE, probe, 1);
      wait_job(probe, CFG_JOB_LIMIT);
      feeder_paused = 0;
      p = pred(probe);
      if (p.rounds_used != 3) env.sb.error($sformatf("probe 2: %0d rounds, expected 3", p.rounds_used));
      check_decision_bound(probe);

      // Retry count and soft steps beside traffic
      ladder_probe("probe 3", 1);
      ladder_probe("probe 4", 0);

      // Erased threshold as the hard plane's TLAST meets the write: the old
      // value three cycles before PREADY, the new one two cycles before
      plain_write("ERASED_THRESHOLD", R_ERASED_THRESHOLD, CFG_FIRST_THRESHOLD, ready_edge);
      erased_case("erased 1", 3, job);
      p = pred(job);
      $display("[%0t] cfg_traffic: erased 1: %0d rounds, zeros %0d and %0d, erased %0d and %0d",
               $time, p.rounds_used, record_zeros(p, 0), record_zeros(p, 1), p.rec[0][REC_ERASED],
               p.rec[1][REC_ERASED]);
      if (p.rounds_used != 2 || p.rec[0][REC_ERASED] || !p.rec[1][REC_ERASED] ||
          record_zeros(p, 0) <= CFG_FIRST_THRESHOLD || record_zeros(p, 0) > CFG_ERASED_THRESHOLD ||
          record_zeros(p, 1) > CFG_ERASED_THRESHOLD)
        env.sb.error("erased 1: expected the first plane judged by the old threshold, the second erased by the new");
      plain_write("ERASED_THRESHOLD", R_ERASED_THRESHOLD, CFG_FIRST_THRESHOLD, ready_edge);
      erased_case("erased 2", 2, job);
      p = pred(job);
      $display("[%0t] cfg_traffic: erased 2: %0d rounds, zeros %0d, erased %0d", $time,
               p.rounds_used, record_zeros(p, 0), p.rec[0][REC_ERASED]);
      if (p.rounds_used != 1 || !p.rec[0][REC_ERASED] || record_zeros(p, 0) <= CFG_FIRST_THRESHOLD)
        env.sb.error("erased 2: expected the first plane erased by the new threshold");

      // Time-out of a request in the cycle of PREADY and in the cycle after, with one job at a time
      quiet("time-outs");
      env.job_per_mille = 1000;
      plain_write("ROUND_TIMEOUT", R_ROUND_TIMEOUT, CFG_TIMEOUT_LONG, ready_edge);
      page_job(1, 3'b001, O_OUTPUT, job);
      accept_at(job, env.clock.now + 40);
      wait_request(job, 1, req);
      request_latency = req.at - job.accept_time;
      $display("[%0t] cfg_traffic: first request %0d cycles after its job", $time,
               request_latency);
      wait_job(job, CFG_JOB_LIMIT);
      timeout_case("time-out 1", CFG_TIMEOUT_LONG, CFG_TIMEOUT_SHORT, 0);
      timeout_case("time-out 2", CFG_TIMEOUT_SHORT, CFG_TIMEOUT_LONG, 1);
      timeout_case("time-out 3", CFG_TIMEOUT_LONG, CFG_TIMEOUT_SHORT, 1);
      timeout_case("time-out 4", CFG_TIMEOUT_SHORT, CFG_TIMEOUT_LONG, 0);
      env.job_per_mille = job_rate;
      feeder_paused = 0;
      plain_write("ROUND_TIMEOUT", R_ROUND_TIMEOUT, CFG_LONG_TIMEOUT, ready_edge);
      env.wait_cycles(20000);

      feeding = 0;
      env.wait_done(CFG_DRAIN_LIMIT, env.test_name);
      if (env.sb.expected[CNT_TIMEOUTS] != timeouts_expected || timeouts_expected < 2)
        env.sb.error($sformatf("%0d time-outs in the model, %0d in the time-out cases, at least 2",
                               env.sb.expected[CNT_TIMEOUTS], timeouts_expected));
      $display("[%0t] cfg_traffic: %0d jobs, %0d outcomes decided among settings, %0d writes with either value accepted, %0d rounds judged again for ERASED_THRESHOLD, %0d decision bounds checked",
               $time, env.sb.jobs.size(), env.sb.ambiguous_resolved, either_accepted,
               env.fw.rejudged, decisions_checked);
      finish_test(100000);
    endtask

    // Data-path errors

    // Hold armed over exactly one falling edge
    task flip(dp_target_e target, bit every_word, int unsigned word = 0);
      int unsigned flips_before = dp_fault.flips;
      @(posedge env.ctrl.clk);
      dp_fault.target = target;
      dp_fault.every_word = every_word;
      dp_fault.word = word;
      dp_fault.armed = 1;
      @(posedge env.ctrl.clk);
      dp_fault.armed = 0;
      $display("[%0t] dp_errors: %0d stored words flipped", $time, dp_fault.flips - flips_before);
      if (dp_fault.flips == flips_before) env.sb.error("the fault injector flipped no word");
    endtask

    // IRQ_STATUS.DP_ERROR must be set; clear it for the next phase
    task check_dp_irq(string what);
      bit [31:0] status;
      env.fw.read(R_IRQ_STATUS, status);
      if (!status[IRQ_DP]) env.sb.error($sformatf("%s: IRQ_STATUS.DP_ERROR not set (%h)", what, status));
      env.fw.write(R_IRQ_STATUS, status);
    endtask

    task read_dp_errors(output longint value);
      bit [31:0] word;
      env.fw.read(R_COUNTERS + 16'(4 * CNT_DP_ERRORS), word);
      value = word;
    endtask

    // Wait until the block has written an escalation report that firmware has not read
    task wait_report(longint limit, output int unsigned entry);
      bit [31:0] tail;
      longint start_time = env.clock.now;
      forever begin
        env.fw.read(R_ESC_TAIL, tail);
        if (tail[4:0] != env.fw.esc_head) break;
        if (env.clock.now - start_time > limit) begin
          env.sb.error("no escalation report written");
          env.finish();
        end
        env.wait_cycles(100);
      end
      entry = env.fw.esc_head % env.num_esc;
    endtask

    // Read report words 0 to 47 with their PSLVERR
    task read_report(int unsigned entry, output bit [31:0] words[REPORT_WORDS],
                     output int unsigned errors);
      errors = 0;
      for (int w = 0; w < REPORT_WORDS; w++) begin
        bit slverr;
        env.fw.access(0, R_ESC_RING + 16'(256 * entry + 4 * w), 0, words[w], slverr);
        errors += slverr;
      end
    endtask

    task free_report();
      env.fw.esc_head = (env.fw.esc_head + 1) % (2 * env.num_esc);
      env.fw.write(R_ESC_HEAD, env.fw.esc_head);
    endtask

    // The job's last round was decided by the report: count it and end the job
    function void end_job(ndb_job_pred p, int slot);
      if (p.state == J_DECIDE && p.candidates.size() != 0) env.sb.take(p, p.candidates[0]);
      env.sb.expected[CNT_ESCALATED]++;
      env.sb.finish_job(p, env.clock.now, slot);
    endfunction

    // A plane buffer word flipped after the ingress wrote it: the round fails
    // with a data-path error and is sent again at the same offset
    task dp_plane_buffer();
      ndb_job job;
      ndb_job_pred p;
      ndb_round_log failed;
      ndb_outcome o;
      longint start_time = env.clock.now;
      page_job(0, 3'b001, O_OUTPUT, job);
      $display("[%0t] dp_errors: plane buffer word 0 of %s", $time, job.describe());
      env.submit(job);
      forever begin
        ndb_chan_round round = env.chan.streaming;
        if (round != null && round.req.die == job.die && round.req.row == job.row &&
            round.req.page_type == job.page_type && env.chan.stream_beat > 20 &&
            env.chan.stream_beat < 200)
          break;
        if (env.clock.now - start_time > 100000) begin
          env.sb.error("plane buffer: the hard plane was never seen streaming");
          env.finish();
        end
        env.wait_cycles(1);
      end
      flip(DP_PLANE_BUFFER, 0, 0);

      // The model takes the round as failed on the data path
      wait_settled(job, 1, 100000);
      p = pred(job);
      failed = new();
      failed.req = p.last_log.req;
      failed.status = ST_DP;
      failed.planes = p.last_log.planes;
      failed.planes_done = p.last_log.planes_done;
      failed.time_settled = p.last_log.time_settled;
      o = env.ref_model.decode_round(p, failed, p.candidates[0].table_used, "plane buffer error");
      p.candidates.delete();
      p.candidates.push_back(o);
      env.sb.expected[CNT_DP_ERRORS]++;
      wait_job(job, 200000);
      p = pred(job);
      if (p.rounds_used != 2 || p.order.size() != 2 || p.order[0] != p.order[1])
        env.sb.error($sformatf("plane buffer: %0d rounds, expected the first read sent again",
                               p.rounds_used));
      env.wait_cycles(200);
      env.fw.drain_completions();
      check_dp_irq("plane buffer");
    endtask

    // History words flipped after the first round record: report word 11 bit 0
    task dp_history();
      ndb_job job;
      ndb_job_pred p;
      int unsigned entry;
      int unsigned errors;
      bit [31:0] words[REPORT_WORDS];
      job = probe_job(2 % env.num_dies);
      $display("[%0t] dp_errors: history of %s", $time, job.describe());
      env.submit(job);
      wait_settled(job, 2, 200000);
      flip(DP_HISTORY, 1);
      wait_report(400000, entry);
      read_report(entry, words, errors);
      p = pred(job);
      if (errors != 0) env.sb.error($sformatf("history: %0d report reads ended with PSLVERR", errors));
      if (!words[11][0]) env.sb.error("history: report word 11 bit 0 clear after a bad round record");
      $display("[%0t] dp_errors: history report word 11 %h, round 0 record %h_%h", $time,
               words[11], words[13], words[12]);

      // The bad record's content, offsets included, is not specified; every other word is
      // checked as usual
      words[11][0] = 0;
      words[12] = p.rec[0][31:0];
      words[13] = p.rec[0][63:32];
      words[REPORT_OFFSETS] = p.sent_word[0];
      env.sb.expected[CNT_DP_ERRORS]++;
      env.sb.on_escalation(words, env.clock.now);
      free_report();
      check_dp_irq("history");
    endtask

    // Ring words flipped under a written report: each read ends with PSLVERR and counts
    task dp_esc_ring();
      ndb_job job;
      ndb_job_pred p;
      int unsigned entry;
      int unsigned errors;
      bit [31:0] words[REPORT_WORDS];
      longint count_before;
      longint count_after;
      job = probe_job(2 % env.num_dies);
      $display("[%0t] dp_errors: escalation ring under %s", $time, job.describe());
      env.submit(job);
      wait_report(400000, entry);
      read_dp_errors(count_before);
      flip(DP_ESC_RING, 1);
      read_report(entry, words, errors);
      read_dp_errors(count_after);
      $display("[%0t] dp_errors: %0d of %0d report reads ended with PSLVERR, DP_ERRORS %0d to %0d",
               $time, errors, REPORT_WORDS, count_before, count_after);
      if (errors == 0) env.sb.error("escalation ring: no read of a flipped word ended with PSLVERR");
      if (count_after - count_before != errors)
        env.sb.error($sformatf("escalation ring: DP_ERRORS rose by %0d for %0d PSLVERR reads",
                               count_after - count_before, errors));
      env.sb.expected[CNT_DP_ERRORS] += errors;
      p = pred(job);
      end_job(p, int'(p.slot < 0 ? 0 : p.slot));
      free_report();
      check_dp_irq("escalation ring");
    endtask

    // Descriptor words flipped after the job was taken: reason 5 and no host write
    task dp_job_table();
      ndb_job job;
      ndb_job_pred p;
      int unsigned entry;
      int unsigned errors;
      bit [31:0] words[REPORT_WORDS];
      bit [31:0] want[REPORT_WORDS];
      bit [31:0] mask[REPORT_WORDS];
      int unsigned distance = 0;
      longint count_before;
      longint count_after;
      read_dp_errors(count_before);
      page_job(0, 3'b010, O_OUTPUT, job);
      $display("[%0t] dp_errors: job table word of %s", $time, job.describe());

      // Flip the descriptor word right after the block writes it
      dp_fault.target = DP_JOB_TABLE;
      dp_fault.armed = 1;
      env.submit(job);
      while (dp_fault.armed) begin
        env.wait_cycles(1);
        if (pred(job) != null && env.clock.now - pred(job).job.accept_time > 1000) begin
          env.sb.error("job table: no descriptor write after the job was taken");
          env.finish();
        end
      end
      wait_report(400000, entry);
      read_report(entry, words, errors);
      read_dp_errors(count_after);
      p = pred(job);
      env.ref_model.report_words(p, 0, want, mask);
      for (int w = 0; w < 10; w++) distance += $countones(words[w] ^ want[w]);
      distance -= $countones(words[0][27:16] ^ want[0][27:16]);
      $display("[%0t] dp_errors: reason %0d, slot %0d, %0d descriptor bits differ, %0d rounds, DP_ERRORS %0d to %0d",
               $time, words[0][27:24], words[0][21:16], distance, words[0][31:28], count_before, count_after);
      if (errors != 0) env.sb.error($sformatf("job table: %0d report reads ended with PSLVERR", errors));
      if (words[0][27:24] != ESC_DESC)
        env.sb.error($sformatf("job table: reason %0d, expected 5", words[0][27:24]));
      if (distance > 1)
        env.sb.error($sformatf("job table: report descriptor differs from the job in %0d bits",
                               distance));
      if (p.data_written.num() != 0) env.sb.error("job table: host data written for the job");
      if (count_after <= count_before) env.sb.error("job table: DP_ERRORS did not rise");

      // How many readers find the bad word is not specified, so the count is taken as read
      env.sb.expected[CNT_DP_ERRORS] += count_after - count_before;
      end_job(p, int'(words[0][21:16]));
      if (words[0][31:28] != p.rounds_used)
        env.sb.error($sformatf("job table: report gives %0d rounds, %0d were sent", words[0][31:28],
                               p.rounds_used));
      free_report();
      check_dp_irq("job table");
    endtask

    // A bank word flipped once the job's data has started: reason 3, and the
    // flipped word and everything after it never reach the host
    task dp_hd_bank();
      ndb_job job;
      ndb_job_pred p;
      int unsigned entry;
      int unsigned errors;
      int unsigned first_byte;
      int unsigned written_after = 0;
      bit [31:0] words[REPORT_WORDS];
      longint start_time = env.clock.now;
      page_job(0, 3'b100, O_OUTPUT, job);
      $display("[%0t] dp_errors: hard-decision bank word %0d of %s", $time, HD_FLIP_WORD,
               job.describe());
      env.axi.w_stall_per_mille = OUTPUT_W_STALL;
      env.submit(job);
      forever begin
        @(posedge env.ctrl.clk);
        if (env.axi.vif.awvalid && env.axi.vif.awready && env.axi.vif.awaddr == job.data_addr) break;
        if (env.clock.now - start_time > 200000) begin
          env.sb.error("hard-decision bank: the job's data never started");
          env.finish();
        end
      end
      flip(DP_HD_BANK, 0, HD_FLIP_WORD);
      wait_report(200000, entry);
      read_report(entry, words, errors);
      env.axi.w_stall_per_mille = 0;
      p = pred(job);
      first_byte = HD_FLIP_WORD * hd_word_bytes;
      foreach (p.data_written[k]) if (k >= first_byte && k < USER_BYTES) written_after++;
      $display("[%0t] dp_errors: reason %0d, %0d of %0d host bytes written, %0d from byte %0d on",
               $time, words[0][27:24], p.data_written.num(), CRC_OFFSET, written_after, first_byte);
      if (errors != 0)
        env.sb.error($sformatf("hard-decision bank: %0d report reads ended with PSLVERR", errors));
      if (words[0][27:24] != ESC_OUT_DP)
        env.sb.error($sformatf("hard-decision bank: reason %0d, expected 3", words[0][27:24]));
      if (written_after != 0)
        env.sb.error($sformatf("hard-decision bank: %0d bytes written from the bad word on",
                               written_after));

      // The model's job has shown its data, so it now ends in the report
      if (p.state == J_OUTPUT) begin
        p.state  = J_ESCALATE;
        p.reason = ESC_OUT_DP;
      end
      env.sb.expected[CNT_DP_ERRORS]++;
      env.sb.on_escalation(words, env.clock.now);
      free_report();
      check_dp_irq("hard-decision bank");
    endtask

    // Data-path errors in the plane buffers, the history, the ring and the banks
    task dp_errors();
      start(8, 2, CFG_LONG_TIMEOUT, 16);
      env.fw.stop_service();
      set_profile(0, CLEAN_SIGMA, 0.0);
      set_profile(2 % env.num_dies, DEAD_SIGMA, DEAD_RETENTION);
      dp_plane_buffer();
      dp_history();
      dp_esc_ring();
      dp_hd_bank();
      dp_clean_end();
    endtask

    // A corrupted job descriptor alone
    task dp_descriptor();
      start(8, 2, CFG_LONG_TIMEOUT, 16);
      env.fw.stop_service();
      set_profile(0, CLEAN_SIGMA, 0.0);
      dp_job_table();
      dp_clean_end();
    endtask

    // A clean job after the faults still completes
    task dp_clean_end();
      submit_page(0, 3'b100);
      env.wait_done(200000, env.test_name);
      env.fw.drain_completions();
      $display("[%0t] dp_errors: %0d data-path errors expected", $time,
               env.sb.expected[CNT_DP_ERRORS]);
      fork
        env.fw.service();
      join_none
      finish_test(100000);
    endtask

    // CNT_CLEAR written in the cycle in which a job is taken
    task counters_clear();
      longint seen;
      start(8, 2, COUNTER_TIMEOUT, 16);
      fork
        monitor_ports();
      join_none
      env.fw.stop_service();
      set_profile(0, CLEAN_SIGMA, 0.0);
      clear_against_accept(0, seen);
      if (seen != 0)
        env.sb.error($sformatf("the job was taken %0d cycles after CNT_CLEAR, not in its cycle",
                               seen));
      fork
        env.fw.service();
      join_none
      finish_test(100000);
    endtask

    task run_test(string name);
      env.test_name = name;
      case (name)
        "counters": counters();
        "counters_clear": counters_clear();
        "cfg_traffic": cfg_traffic();
        "dp_errors": dp_errors();
        "dp_job_table": dp_descriptor();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
