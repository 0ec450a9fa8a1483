// Decode scheduler unit test

module tb_dec_sched;
  import ndb_pkg::*;
  import ndb_tb_crc_pkg::*;

  localparam int unsigned NumCores = 2;
  localparam int unsigned NumJobs = 64;
  localparam int unsigned Banks = BANKS_PER_CORE;
  localparam int unsigned Readers = 4;
  localparam int unsigned WatchdogCycles = 300000;
  localparam int unsigned Requests = 160;
  localparam int unsigned HistRecords = MAX_ROUNDS + 1;
  localparam int unsigned HistEntryW = ROUND_REC_W + CRC_W;

  typedef enum int {
    M_FREE,
    M_MAPPING,
    M_FILLED,
    M_DECODING
  } llr_model_e;

  typedef enum int {
    H_FREE,
    H_DECODING,
    H_OWNED
  } hd_model_e;

  typedef struct {
    job_id_t     job;
    core_id_t    core;
    bank_id_t    bank;
    dec_result_t result;
  } dec_note_t;

  typedef struct {
    job_id_t  job;
    bank_id_t llr_bank;
    bank_id_t hd_bank;
  } start_note_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  events_t events;

  ndb_dec_req_if dec_req ();
  ndb_map_if map_if ();
  ndb_llr_wr_if llr_wr ();
  ndb_llr_rd_if #(.NUM_CORES(NumCores)) llr_rd ();
  ndb_dec_if #(.NUM_CORES(NumCores)) dec_if ();
  ndb_hd_wr_if #(.NUM_CORES(NumCores)) hd_wr ();
  ndb_hd_rd_if rd_if[Readers] ();
  ndb_hist_if hist ();

  ndb_dec_sched #(
      .NUM_CORES(NumCores),
      .NUM_JOBS (NumJobs)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (dec_req.sched),
      .map   (map_if.sched),
      .llr_wr(llr_wr.banks),
      .llr_rd(llr_rd.banks),
      .dec   (dec_if.sched),
      .hd_wr (hd_wr.banks),
      .chk_rd(rd_if[0].banks),
      .out_rd(rd_if[1].banks),
      .est_rd(rd_if[2].banks),
      .rb_rd (rd_if[3].banks),
      .hist  (hist.store),
      .cfg   (cfg),
      .events(events)
  );

  // Reader ports as arrays
  logic                       rd_req_valid[Readers];
  core_id_t                   rd_req_core [Readers];
  bank_id_t                   rd_req_bank [Readers];
  word_addr_t                 rd_req_addr [Readers];
  logic                       rd_req_ready[Readers];
  logic                       rd_rsp_valid[Readers];
  logic       [HD_WORD_W-1:0] rd_rsp_data [Readers];
  crc_t                       rd_rsp_crc  [Readers];

  for (genvar r = 0; r < Readers; r++) begin : g_reader
    assign rd_if[r].req_valid = rd_req_valid[r];
    assign rd_if[r].req_core  = rd_req_core[r];
    assign rd_if[r].req_bank  = rd_req_bank[r];
    assign rd_if[r].req_addr  = rd_req_addr[r];
    assign rd_req_ready[r]    = rd_if[r].req_ready;
    assign rd_rsp_valid[r]    = rd_if[r].rsp_valid;
    assign rd_rsp_data[r]     = rd_if[r].rsp_data;
    assign rd_rsp_crc[r]      = rd_if[r].rsp_crc;
  end

  int unsigned seed;
  int unsigned cycle;

  // Ownership model, updated from what the testbench sees at each edge
  llr_model_e m_llr[NumCores][Banks];
  job_id_t    m_llr_job[NumCores][Banks];
  int unsigned m_fill_stamp[NumCores][Banks];
  hd_model_e  m_hd[NumCores][Banks];
  job_id_t    m_hd_job[NumCores][Banks];
  int unsigned fill_counter;
  int unsigned last_bank_event;

  // Flow bookkeeping
  logic job_busy[NumJobs];
  sense_count_e job_sense[NumJobs];
  pbuf_id_t [MAX_PLANES-1:0] job_pbuf[NumJobs];
  logic job_nbr[NumJobs];
  logic [DIE_W-1:0] job_die[NumJobs];
  page_type_e job_page_type[NumJobs];
  cell_type_e job_cell[NumJobs];
  int unsigned maps_by_sense[MAX_LEVELS+1];
  int unsigned maps_by_cell[2];
  job_id_t req_order[$];
  job_id_t map_done_order[$];
  dec_note_t dec_done_order[$];
  start_note_t core_start[NumCores][$];
  start_note_t core_decode[NumCores][$];
  int unsigned requests_sent;
  int unsigned map_events;
  int unsigned map_dp_errors;
  int unsigned dec_events;
  int unsigned releases;
  int unsigned starts[NumCores];
  int unsigned results[NumCores];
  int unsigned counted_done[NumCores];
  int unsigned counted_dp[NumCores];
  int unsigned counted_events[NumCores];
  int unsigned expected_dp[NumCores];
  int unsigned choice_checked;
  int unsigned both_busy_cycles;
  int unsigned overlap_cycles;
  int unsigned max_wait;
  logic core_loading[NumCores];
  logic core_decoding[NumCores];
  int unsigned release_pending[$];

  logic traffic_done;

  // History model
  logic [ROUND_REC_W-1:0] hist_model[NumJobs][HistRecords];
  logic hist_known[NumJobs][HistRecords];
  logic [ROUND_REC_W:0] hist_expect[$];
  int unsigned hist_reads;
  int unsigned hist_errors_seen;

  // Deterministic word contents per job and address
  function automatic logic [31:0] mix(input int unsigned a, input int unsigned b,
                                      input int unsigned c);
    logic [31:0] x;
    x = a * 32'h9E37_79B1 ^ b * 32'h85EB_CA77 ^ c * 32'hC2B2_AE3D ^ seed;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x;
  endfunction

  function automatic logic [LLR_WORD_W-1:0] llr_word(input job_id_t job, input int unsigned addr);
    logic [LLR_WORD_W-1:0] word;
    for (int k = 0; k < LLR_WORD_W / 32; k++) word[32*k+:32] = mix(job, addr, k);
    return word;
  endfunction

  function automatic logic [HD_WORD_W-1:0] hd_word(input job_id_t job, input int unsigned addr);
    logic [HD_WORD_W-1:0] word;
    for (int k = 0; k < HD_WORD_W / 32; k++) word[32*k+:32] = mix(job, addr + 1000, k + 77);
    return word;
  endfunction

  // CRC-32C over the low bytes of a word
  function automatic crc_t crc32c(input logic [LLR_WORD_W-1:0] word, input int unsigned bytes);
    return crc32c_word(crc_word_t'(word), bytes);
  endfunction

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WatchdogCycles)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Random start state of every RAM
  for (genvar c = 0; c < NumCores; c++) begin : g_init_core
    for (genvar b = 0; b < Banks; b++) begin : g_init_bank
      initial begin
        for (int w = 0; w < LLR_WORDS; w++) begin
          for (int k = 0; k < LLR_WORD_W + CRC_W; k += 32) begin
            dut.u_llr_banks.g_core[c].g_bank[b].u_ram.g_flop.mem[w][k+:32] = $urandom();
          end
        end
        for (int w = 0; w < HD_WORDS; w++) begin
          for (int k = 0; k < HD_WORD_W + CRC_W; k += 32) begin
            dut.u_hd_banks.g_bank[c*Banks+b].u_ram.g_flop.mem[w][k+:32] = $urandom();
          end
        end
      end
    end
  end

  initial begin
    for (int a = 0; a < NumJobs * HistRecords; a++) begin
      dut.u_history.u_ram.g_flop.mem[a] = HistEntryW'({
        $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
      });
    end
  end

  // Count the event outputs at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumCores; c++) begin
        counted_dp[c] += events.dp_error[DP_SRC_CORE0+c];
        counted_events[c] += events.decode_done[c];
      end
    end
  end

  // Follow bank ownership from the ports, as the rules state it
  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned busy_cores;
      busy_cores = 0;
      for (int c = 0; c < NumCores; c++) begin
        if (core_decoding[c]) busy_cores++;
        if (core_decoding[c] && core_loading[c]) overlap_cycles++;
      end
      if (busy_cores == NumCores) both_busy_cycles++;

      if (map_if.done_valid) begin
        last_bank_event = cycle;
        if (m_llr[map_if.done_core][map_if.done_bank] != M_MAPPING)
          harness.fail("mapping done on a bank not mapping");
        if (map_if.done_dp_error) begin
          m_llr[map_if.done_core][map_if.done_bank] = M_FREE;
        end else begin
          m_llr[map_if.done_core][map_if.done_bank] = M_FILLED;
          m_fill_stamp[map_if.done_core][map_if.done_bank] = fill_counter++;
        end
      end
      for (int c = 0; c < NumCores; c++) begin
        if (dec_if.start_valid[c] && dec_if.start_ready[c]) begin
          last_bank_event = cycle;
        end
        if (dec_if.llr_done[c]) begin
          start_note_t note;
          last_bank_event = cycle;
          note = core_decode[c][$];
          if (m_llr[c][note.llr_bank] != M_DECODING)
            harness.fail("LLR done for a bank not decoding");
          m_llr[c][note.llr_bank] = M_FREE;
        end
        if (dec_if.done_valid[c]) begin
          last_bank_event = cycle;
          counted_done[c]++;
          if (dec_if.done_result[c].dp_error) expected_dp[c]++;
        end
      end
      if (dec_req.rel_valid) begin
        last_bank_event = cycle;
        if (m_hd[dec_req.rel_core][dec_req.rel_bank] != H_OWNED)
          harness.fail("release of a bank not owned");
        m_hd[dec_req.rel_core][dec_req.rel_bank] = H_FREE;
      end
    end
  end

  // Sequencer side: requests
  task automatic send_requests();
    for (int n = 0; n < Requests; n++) begin
      job_id_t job;
      int unsigned tries;
      tries = 0;
      do begin
        job = job_id_t'($urandom_range(NumJobs - 1));
        tries++;
        if (tries > 200) begin
          step();
          tries = 0;
        end
      end while (job_busy[job]);
      job_busy[job] = 1'b1;
      dec_req.req_valid = 1'b1;
      dec_req.req_job = job;
      dec_req.req_round = round_t'($urandom_range(11));
      dec_req.req_sense = sense_count_e'($urandom_range(1, MAX_LEVELS));
      for (int l = 0; l < MAX_PLANES; l++) dec_req.req_pbuf[l] = pbuf_id_t'($urandom());
      dec_req.req_nbr = 1'($urandom());
      job_sense[job] = dec_req.req_sense;
      job_pbuf[job] = dec_req.req_pbuf;
      job_nbr[job] = dec_req.req_nbr;
      dec_req.req_die = DIE_W'($urandom());
      dec_req.req_cell = cell_type_e'($urandom_range(1));
      dec_req.req_page_type = page_type_e'($urandom_range((dec_req.req_cell == CELL_QLC) ? 3 : 2));
      job_die[job] = dec_req.req_die;
      job_page_type[job] = dec_req.req_page_type;
      job_cell[job] = dec_req.req_cell;
      step();
      while (!dec_req.req_ready) step();
      req_order.push_back(job);
      requests_sent++;
      dec_req.req_valid = 1'b0;
      repeat ($urandom_range(0, 40)) step();
    end
  endtask

  // Sequencer side: mapping events
  task automatic take_map_events();
    forever begin
      logic taken;
      dec_req.map_ready = ($urandom_range(9) < 7);
      @(negedge clk);
      taken = dec_req.map_valid && dec_req.map_ready;
      @(posedge clk);
      if (taken) begin
        job_id_t want;
        want = map_done_order.pop_front();
        if (dec_req.map_job !== want)
          harness.fail($sformatf("map event for job %0d, expected %0d", dec_req.map_job, want));
        map_events++;
        if (dec_req.map_dp_error) begin
          map_dp_errors++;
          job_busy[dec_req.map_job] = 1'b0;
        end
      end
      #1;
    end
  endtask

  // Sequencer side: decode events, then readers, then release
  task automatic take_dec_events();
    forever begin
      logic taken;
      dec_req.dec_ready = ($urandom_range(9) < 6);
      @(negedge clk);
      taken = dec_req.dec_valid && dec_req.dec_ready;
      @(posedge clk);
      if (taken) begin
        dec_note_t got;
        int found;
        got   = '{dec_req.dec_job, dec_req.dec_core, dec_req.dec_bank, dec_req.dec_result};
        found = -1;
        foreach (dec_done_order[i]) if (dec_done_order[i].job == got.job) found = i;
        if (found < 0) begin
          harness.fail($sformatf("decode event for job %0d that no core finished", got.job));
        end else begin
          if (dec_done_order[found] !== got)
            harness.fail($sformatf("decode event for job %0d differs", got.job));
          dec_done_order.delete(found);
        end
        dec_events++;
        dispatch_reads(got);
      end
      #1;
    end
  endtask

  // Read the bank from one or two readers, then hand it back
  dec_note_t reader_jobs[Readers][$];
  int unsigned bank_reads_done[NumCores*Banks];
  int unsigned bank_readers[NumCores*Banks];
  dec_note_t bank_note[NumCores*Banks];

  task automatic read_bank(input int unsigned r, input dec_note_t note);
    int unsigned pending[$];
    int unsigned next_addr;
    int unsigned wait_cycles;
    next_addr   = 0;
    wait_cycles = 0;
    while (next_addr < HD_WORDS || pending.size() > 0) begin
      logic issue;
      logic taken;
      issue = (next_addr < HD_WORDS) && ($urandom_range(9) < 8);
      rd_req_valid[r] = issue;
      rd_req_core[r] = note.core;
      rd_req_bank[r] = note.bank;
      rd_req_addr[r] = word_addr_t'(next_addr);
      #4;
      taken = issue && rd_req_ready[r];
      if (rd_rsp_valid[r]) begin
        int unsigned addr;
        logic [HD_WORD_W-1:0] want;
        addr = pending.pop_front();
        want = hd_word(note.job, addr);
        if (rd_rsp_data[r] !== want)
          harness.fail($sformatf("reader %0d job %0d word %0d data differs", r, note.job, addr));
        if (rd_rsp_crc[r] !== crc32c(LLR_WORD_W'(want), HD_WORD_W / 8))
          harness.fail($sformatf("reader %0d word %0d CRC differs", r, addr));
      end
      @(posedge clk);
      if (taken) begin
        pending.push_back(next_addr);
        next_addr++;
        if (wait_cycles > max_wait) max_wait = wait_cycles;
        wait_cycles = 0;
      end else if (issue) begin
        wait_cycles++;
      end
      #1;
      // Keep a refused request up until it is taken
      if (issue && !taken) begin
        while (!taken) begin
          #4;
          taken = rd_req_ready[r];
          if (rd_rsp_valid[r]) begin
            int unsigned addr;
            addr = pending.pop_front();
            if (rd_rsp_data[r] !== hd_word(note.job, addr))
              harness.fail($sformatf("reader %0d word %0d data differs", r, addr));
          end
          @(posedge clk);
          if (!taken) wait_cycles++;
          #1;
        end
        pending.push_back(next_addr);
        next_addr++;
        if (wait_cycles > max_wait) max_wait = wait_cycles;
        wait_cycles = 0;
      end
    end
    rd_req_valid[r] = 1'b0;
  endtask

  task automatic run_reader(input int unsigned r);
    forever begin
      if (reader_jobs[r].size() == 0) begin
        step();
      end else begin
        dec_note_t note;
        note = reader_jobs[r].pop_front();
        read_bank(r, note);
        bank_reads_done[note.core*Banks+note.bank]++;
      end
    end
  endtask

  // Hand each result to one or two readers, release once all are done
  task automatic dispatch_reads(input dec_note_t note);
    int unsigned first;
    int unsigned second;
    int unsigned key;
    if (m_hd[note.core][note.bank] != H_OWNED) harness.fail("decode event names a bank not owned");
    key = note.core * Banks + note.bank;
    first = $urandom_range(Readers - 1);
    second = $urandom_range(Readers - 1);
    bank_reads_done[key] = 0;
    bank_note[key] = note;
    bank_readers[key] = (!note.result.dp_error && (second != first)) ? 2 : 1;
    reader_jobs[first].push_back(note);
    if (bank_readers[key] == 2) reader_jobs[second].push_back(note);
  endtask

  task automatic watch_reads();
    forever begin
      for (int k = 0; k < NumCores * Banks; k++) begin
        if (bank_readers[k] != 0 && bank_reads_done[k] == bank_readers[k]) begin
          bank_readers[k] = 0;
          release_pending.push_back(k);
          job_busy[bank_note[k].job] = 1'b0;
        end
      end
      step();
    end
  endtask

  task automatic send_releases();
    forever begin
      dec_req.rel_valid = 1'b0;
      if (release_pending.size() > 0) begin
        int unsigned which;
        which = release_pending.pop_front();
        dec_req.rel_valid = 1'b1;
        dec_req.rel_core = core_id_t'(which / Banks);
        dec_req.rel_bank = bank_id_t'(which % Banks);
        releases++;
      end
      step();
    end
  endtask

  // Mapper stand-in: take commands, check the choice, fill the bank
  typedef struct {
    job_id_t  job;
    core_id_t core;
    bank_id_t bank;
  } pass_t;
  pass_t passes[$];

  task automatic take_map_commands();
    forever begin
      logic taken;
      map_if.cmd_ready = ($urandom_range(9) < 5);
      @(negedge clk);
      taken = map_if.cmd_valid && map_if.cmd_ready;
      @(posedge clk);
      if (taken) begin
        job_id_t  want;
        core_id_t core;
        bank_id_t bank;
        want = req_order.pop_front();
        core = map_if.cmd_core;
        bank = map_if.cmd_bank;
        if (map_if.cmd_job !== want)
          harness.fail($sformatf("mapping job %0d, oldest waiting is %0d", map_if.cmd_job, want));
        // The pass reads the planes of its request, the neighbor and parity planes included, and
        // takes the neighbor table when the request asks for it
        if (map_if.cmd_sense !== job_sense[want] || map_if.cmd_pbuf !== job_pbuf[want]
            || map_if.cmd_nbr !== job_nbr[want])
          harness.fail($sformatf(
                       "mapping of job %0d with sense count %0d, requested %0d",
                       want,
                       map_if.cmd_sense,
                       job_sense[want]
                       ));
        if (int'(map_if.cmd_sense) <= MAX_LEVELS) maps_by_sense[map_if.cmd_sense]++;

        // The pass names the table of its request's die, page type and cell type
        if (map_if.cmd_die !== job_die[want] || map_if.cmd_page_type !== job_page_type[want]
            || map_if.cmd_cell !== job_cell[want]) begin
          harness.fail($sformatf(
                       "mapping of job %0d for die %0d page type %0d cell type %0d, requested %0d %0d %0d",
                       want,
                       map_if.cmd_die,
                       map_if.cmd_page_type,
                       map_if.cmd_cell,
                       job_die[want],
                       job_page_type[want],
                       job_cell[want]
                       ));
        end
        maps_by_cell[map_if.cmd_cell]++;
        if (m_llr[core][bank] != M_FREE)
          harness.fail($sformatf("mapping into core %0d bank %0d that is not free", core, bank));
        m_llr[core][bank] = M_MAPPING;
        m_llr_job[core][bank] = map_if.cmd_job;
        passes.push_back('{map_if.cmd_job, core, bank});
      end
      #1;
    end
  endtask

  // Bank use as the scheduler sees it when it picks a core: a command is
  // reserved from the edge that shows it, other events from the edge that
  // samples them. The check runs at the falling edge.
  logic used_m[NumCores][Banks];
  logic cap_map_done;
  logic cap_map_dp;
  core_id_t cap_map_core;
  bank_id_t cap_map_bank;
  logic cap_llr_done[NumCores];
  bank_id_t cap_llr_bank[NumCores];
  logic cmd_seen_q;

  always @(posedge clk) begin
    cap_map_done <= rst_n && map_if.done_valid;
    cap_map_dp   <= map_if.done_dp_error;
    cap_map_core <= map_if.done_core;
    cap_map_bank <= map_if.done_bank;
    for (int c = 0; c < NumCores; c++) begin
      cap_llr_done[c] <= rst_n && dec_if.llr_done[c];
      if (core_decode[c].size() > 0) cap_llr_bank[c] <= core_decode[c][$].llr_bank;
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      cmd_seen_q <= 1'b0;
      for (int c = 0; c < NumCores; c++) begin
        for (int b = 0; b < Banks; b++) used_m[c][b] = 1'b0;
      end
    end else begin
      if (map_if.cmd_valid && !cmd_seen_q) begin
        int used [NumCores];
        int best;
        best = -1;
        for (int c = 0; c < NumCores; c++) begin
          logic has_free;
          used[c]  = 0;
          has_free = 1'b0;
          for (int b = 0; b < Banks; b++) begin
            if (!used_m[c][b]) has_free = 1'b1;
            else used[c]++;
          end
          if (has_free && (best < 0 || used[c] < used[best])) best = c;
        end
        if (best != int'(map_if.cmd_core)) begin
          harness.fail($sformatf(
                       "mapping sent to core %0d, the rule picks %0d", map_if.cmd_core, best));
        end
        if (used_m[map_if.cmd_core][map_if.cmd_bank]) harness.fail("mapping bank already in use");
        used_m[map_if.cmd_core][map_if.cmd_bank] = 1'b1;
        choice_checked++;
      end
      if (cap_map_done && cap_map_dp) used_m[cap_map_core][cap_map_bank] = 1'b0;
      for (int c = 0; c < NumCores; c++) begin
        if (cap_llr_done[c]) used_m[c][cap_llr_bank[c]] = 1'b0;
      end
      cmd_seen_q <= map_if.cmd_valid && !map_if.cmd_ready;
    end
  end

  task automatic write_passes();
    forever begin
      if (passes.size() == 0) begin
        step();
      end else begin
        pass_t pass;
        pass = passes.pop_front();
        for (int a = 0; a < LLR_WORDS; a++) begin
          logic [LLR_WORD_W-1:0] word;
          while ($urandom_range(9) == 0) step();
          word = llr_word(pass.job, a);
          llr_wr.valid = 1'b1;
          llr_wr.core = pass.core;
          llr_wr.bank = pass.bank;
          llr_wr.addr = word_addr_t'(a);
          llr_wr.data = word;
          llr_wr.crc = crc32c(word, LLR_WORD_W / 8);
          step();
          llr_wr.valid = 1'b0;
        end
        step();
        map_if.done_valid    = 1'b1;
        map_if.done_job      = pass.job;
        map_if.done_core     = pass.core;
        map_if.done_bank     = pass.bank;
        map_if.done_dp_error = ($urandom_range(9) == 0);
        map_done_order.push_back(pass.job);
        step();
        map_if.done_valid = 1'b0;
      end
    end
  endtask

  // Core stand-in: load one codeword while the previous one decodes
  task automatic run_core_loader(input int unsigned c);
    forever begin
      logic taken;
      dec_if.start_ready[c] = (core_decode[c].size() < 2) && ($urandom_range(9) < 6);
      @(negedge clk);
      taken = dec_if.start_valid[c] && dec_if.start_ready[c];
      @(posedge clk);
      if (taken) begin
        start_note_t note;
        int unsigned oldest;
        note = '{dec_if.start_job[c], dec_if.start_llr_bank[c], dec_if.start_hd_bank[c]};
        #1;
        dec_if.start_ready[c] = 1'b0;
        starts[c]++;
        if (dec_if.start_cfg[c] !== cfg.dec) harness.fail("start carries other decoder settings");
        if (m_llr[c][note.llr_bank] != M_FILLED)
          harness.fail($sformatf("core %0d started on bank %0d not filled", c, note.llr_bank));
        if (m_llr_job[c][note.llr_bank] != note.job)
          harness.fail("start job differs from the bank's job");
        for (int b = 0; b < Banks; b++) begin
          if (m_llr[c][b] == M_FILLED && m_fill_stamp[c][b] < m_fill_stamp[c][note.llr_bank]) begin
            harness.fail($sformatf(
                         "core %0d started bank %0d ahead of an older filled bank", c, note.llr_bank
                         ));
          end
        end
        if (m_hd[c][note.hd_bank] != H_FREE)
          harness.fail($sformatf(
                       "core %0d started into hard-decision bank %0d not free", c, note.hd_bank));
        m_llr[c][note.llr_bank] = M_DECODING;
        m_hd[c][note.hd_bank] = H_DECODING;
        m_hd_job[c][note.hd_bank] = note.job;
        core_decode[c].push_back(note);
        core_loading[c] = 1'b1;

        // Read every LLR column and check it
        begin
          int unsigned pending[$];
          int unsigned next_addr;
          next_addr = 0;
          while (next_addr < LLR_WORDS || pending.size() > 0) begin
            logic issue;
            issue = (next_addr < LLR_WORDS) && ($urandom_range(9) < 8);
            llr_rd.req_valid[c] = issue;
            llr_rd.req_bank[c] = note.llr_bank;
            llr_rd.req_addr[c] = word_addr_t'(next_addr);
            @(negedge clk);
            if (llr_rd.rsp_valid[c]) begin
              int unsigned addr;
              logic [LLR_WORD_W-1:0] want;
              addr = pending.pop_front();
              want = llr_word(note.job, addr);
              if (llr_rd.rsp_data[c] !== want)
                harness.fail($sformatf("core %0d LLR word %0d of job %0d differs", c, addr, note.job
                             ));
              if (llr_rd.rsp_crc[c] !== crc32c(want, LLR_WORD_W / 8))
                harness.fail("LLR word CRC differs");
            end
            if (issue) begin
              pending.push_back(next_addr);
              next_addr++;
            end
            step();
          end
          llr_rd.req_valid[c] = 1'b0;
        end
        dec_if.llr_done[c] = 1'b1;
        step();
        dec_if.llr_done[c] = 1'b0;
        core_loading[c] = 1'b0;
      end else begin
        #1;
      end
    end
  endtask

  task automatic run_core_decoder(input int unsigned c);
    forever begin
      while (core_decode[c].size() == 0 || core_decode[c][0].job === 'x) step();
      // Wait until this codeword's LLR bank has been read
      while (m_llr[c][core_decode[c][0].llr_bank] == M_DECODING && core_loading[c]
             && core_decode[c].size() == 1)
      step();
      begin
        start_note_t note;
        dec_result_t result;
        note = core_decode[c][0];
        core_decoding[c] = 1'b1;
        repeat ($urandom_range(20, 300)) step();
        for (int a = 0; a < HD_WORDS; a++) begin
          logic [HD_WORD_W-1:0] word;
          while ($urandom_range(9) == 0) step();
          word = hd_word(note.job, a);
          hd_wr.valid[c] = 1'b1;
          hd_wr.bank[c] = note.hd_bank;
          hd_wr.addr[c] = word_addr_t'(a);
          hd_wr.data[c] = word;
          hd_wr.crc[c] = crc32c(LLR_WORD_W'(word), HD_WORD_W / 8);
          step();
          hd_wr.valid[c] = 1'b0;
        end
        result = '0;
        result.converged  = $urandom_range(1);
        result.dp_error   = ($urandom_range(19) == 0);
        result.iterations = ITER_W'($urandom_range(1, 32));
        result.synd_weight = SYND_W'($urandom());
        dec_if.done_valid[c]  = 1'b1;
        dec_if.done_job[c]    = note.job;
        dec_if.done_result[c] = result;
        dec_done_order.push_back('{note.job, core_id_t'(c), note.hd_bank, result});
        if (m_hd[c][note.hd_bank] != H_DECODING) harness.fail("result for a bank not decoding");
        m_hd[c][note.hd_bank] = H_OWNED;
        results[c]++;
        void'(core_decode[c].pop_front());
        step();
        dec_if.done_valid[c] = 1'b0;
        core_decoding[c] = 1'b0;
      end
    end
  endtask

  // History traffic against its model
  task automatic run_history();
    while (!traffic_done) begin
      logic do_write;
      logic do_sum;
      logic do_read;
      job_id_t wr_job;
      round_t wr_round;
      round_rec_t wr_rec;
      job_id_t sum_job;
      rebuild_sum_t sum_data;
      job_id_t rd_job;
      round_t rd_round;
      do_write = ($urandom_range(3) == 0);
      do_sum   = ($urandom_range(7) == 0);
      do_read  = ($urandom_range(2) == 0);
      wr_job   = job_id_t'($urandom_range(NumJobs - 1));
      wr_round = round_t'($urandom_range(MAX_ROUNDS - 1));
      // Fill every bit of the record, the neighbor word and its pad included
      wr_rec   = round_rec_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      sum_job  = ($urandom_range(1) == 0) ? wr_job : job_id_t'($urandom_range(NumJobs - 1));
      sum_data = rebuild_sum_t'($urandom());
      rd_job   = ($urandom_range(1) == 0) ? wr_job : job_id_t'($urandom_range(NumJobs - 1));
      rd_round = round_t'($urandom_range(MAX_ROUNDS));
      if ($urandom_range(1) == 0) rd_round = wr_round;
      hist.wr_valid  = do_write;
      hist.wr_job    = wr_job;
      hist.wr_round  = wr_round;
      hist.wr_rec    = wr_rec;
      hist.sum_valid = do_sum;
      hist.sum_job   = sum_job;
      hist.sum_data  = sum_data;
      hist.rd_valid  = do_read;
      hist.rd_job    = rd_job;
      hist.rd_round  = rd_round;
      // Writes of a cycle come before its read
      if (do_write) begin
        hist_model[wr_job][wr_round] = ROUND_REC_W'(wr_rec);
        hist_known[wr_job][wr_round] = 1'b1;
      end
      if (do_sum) begin
        hist_model[sum_job][MAX_ROUNDS] = ROUND_REC_W'(sum_data);
        hist_known[sum_job][MAX_ROUNDS] = 1'b1;
      end
      if (do_read)
        hist_expect.push_back({hist_known[rd_job][rd_round], hist_model[rd_job][rd_round]});
      step();
      hist.wr_valid  = 1'b0;
      hist.sum_valid = 1'b0;
      hist.rd_valid  = 1'b0;
      repeat ($urandom_range(0, 3)) step();
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && hist.rsp_valid) begin
      logic [ROUND_REC_W:0] want;
      if (hist_expect.size() == 0) begin
        harness.fail("history response without a read");
      end else begin
        want = hist_expect.pop_front();
        hist_reads++;
        if (want[ROUND_REC_W]) begin
          if (hist.rsp_data !== want[ROUND_REC_W-1:0]) harness.fail("history record differs");
          if (hist.rsp_error) harness.fail("history CRC error on a written record");
        end
      end
    end
  end

  // Flip a stored history bit and expect a CRC error on its read
  task automatic history_crc_error();
    job_id_t job;
    round_t round;
    int unsigned addr;
    int unsigned flip;
    logic [HistEntryW-1:0] stored;
    job = job_id_t'($urandom_range(NumJobs - 1));
    round = round_t'($urandom_range(MAX_ROUNDS - 1));
    hist.wr_valid = 1'b1;
    hist.wr_job = job;
    hist.wr_round = round;
    hist.wr_rec = round_rec_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    hist_model[job][round] = ROUND_REC_W'(hist.wr_rec);
    hist_known[job][round] = 1'b1;
    step();
    hist.wr_valid = 1'b0;
    repeat (10) step();
    addr   = job * HistRecords + round;
    stored = dut.u_history.u_ram.g_flop.mem[addr];
    if (stored[ROUND_REC_W-1:0] !== ROUND_REC_W'(hist.wr_rec))
      harness.fail("history record stored differs");
    if (stored[HistEntryW-1:ROUND_REC_W] !== crc32c(LLR_WORD_W'(hist.wr_rec), ROUND_REC_W / 8))
      harness.fail("history CRC-32C is not the CRC of the record bytes");
    flip = $urandom_range(HistEntryW - 1);
    dut.u_history.u_ram.g_flop.mem[addr][flip] = !dut.u_history.u_ram.g_flop.mem[addr][flip];
    hist.rd_valid = 1'b1;
    hist.rd_job = job;
    hist.rd_round = round;
    hist_expect.push_back('0);
    step();
    hist.rd_valid = 1'b0;
    while (!hist.rsp_valid) step();
    if (!hist.rsp_error) harness.fail("flipped history bit not reported");
    else begin
      hist_errors_seen++;
      $display("[%0d] flipped history bit reported as a CRC error", cycle);
    end
    hist_known[job][round] = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_dec_sched: seed %0d", seed);
    fill_counter = 0;
    last_bank_event = 0;
    requests_sent = 0;
    map_events = 0;
    map_dp_errors = 0;
    dec_events = 0;
    releases = 0;
    choice_checked = 0;
    both_busy_cycles = 0;
    overlap_cycles = 0;
    max_wait = 0;
    hist_reads = 0;
    hist_errors_seen = 0;
    traffic_done = 1'b0;
    for (int k = 0; k < NumCores * Banks; k++) begin
      bank_readers[k] = 0;
      bank_reads_done[k] = 0;
    end
    for (int r = 0; r < Readers; r++) begin
      rd_req_valid[r] = 1'b0;
      rd_req_core[r]  = '0;
      rd_req_bank[r]  = '0;
      rd_req_addr[r]  = '0;
    end
    for (int j = 0; j < NumJobs; j++) begin
      job_busy[j] = 1'b0;
      for (int k = 0; k < HistRecords; k++) begin
        hist_known[j][k] = 1'b0;
        hist_model[j][k] = '0;
      end
    end
    for (int c = 0; c < NumCores; c++) begin
      starts[c] = 0;
      results[c] = 0;
      counted_done[c] = 0;
      counted_dp[c] = 0;
      counted_events[c] = 0;
      expected_dp[c] = 0;
      core_loading[c] = 1'b0;
      core_decoding[c] = 1'b0;
      for (int b = 0; b < Banks; b++) begin
        m_llr[c][b] = M_FREE;
        m_hd[c][b] = H_FREE;
        m_fill_stamp[c][b] = 0;
      end
      dec_if.start_ready[c] = 1'b0;
      dec_if.llr_done[c] = 1'b0;
      dec_if.done_valid[c] = 1'b0;
      dec_if.done_job[c] = '0;
      dec_if.done_result[c] = '0;
      llr_rd.req_valid[c] = 1'b0;
      llr_rd.req_bank[c] = '0;
      llr_rd.req_addr[c] = '0;
      hd_wr.valid[c] = 1'b0;
      hd_wr.bank[c] = '0;
      hd_wr.addr[c] = '0;
      hd_wr.data[c] = '0;
      hd_wr.crc[c] = '0;
    end
    cfg = '0;
    cfg.dec.iter_cap = 6'd20;
    cfg.dec.beta = 4'd1;
    dec_req.req_valid = 1'b0;
    dec_req.map_ready = 1'b0;
    dec_req.dec_ready = 1'b0;
    dec_req.rel_valid = 1'b0;
    map_if.cmd_ready = 1'b0;
    map_if.done_valid = 1'b0;
    llr_wr.valid = 1'b0;
    hist.wr_valid = 1'b0;
    hist.sum_valid = 1'b0;
    hist.rd_valid = 1'b0;
    rst_n = 1'b0;
    repeat (5) step();
    rst_n = 1'b1;

    fork
      take_map_events();
      take_dec_events();
      send_releases();
      take_map_commands();
      write_passes();
      run_history();
      watch_reads();
    join_none
    for (int r = 0; r < Readers; r++) begin
      automatic int unsigned reader = r;
      fork
        run_reader(reader);
      join_none
    end
    for (int c = 0; c < NumCores; c++) begin
      automatic int unsigned core = c;
      fork
        run_core_loader(core);
        run_core_decoder(core);
      join_none
    end
    for (int r = 0; r < Readers; r++) begin
      rd_req_valid[r] = 1'b0;
    end

    $display("[%0d] %0d decode requests", cycle, Requests);
    send_requests();
    while ((map_events < requests_sent) || (dec_events < map_events - map_dp_errors)
           || (releases < dec_events) || (release_pending.size() > 0))
    step();
    repeat (20) step();
    traffic_done = 1'b1;
    repeat (40) step();
    history_crc_error();
    repeat (20) step();

    // Summary checks
    for (int c = 0; c < NumCores; c++) begin
      $display("[%0d] core %0d: %0d starts, %0d results", cycle, c, starts[c], results[c]);
      if (starts[c] == 0) harness.fail($sformatf("core %0d never used", c));
      if (counted_done[c] != results[c]) harness.fail("decode result count differs");
      if (counted_events[c] != results[c]) harness.fail("decode_done event count differs");
      if (counted_dp[c] != expected_dp[c]) harness.fail("core data-path error count differs");
      for (int b = 0; b < Banks; b++) begin
        if (m_llr[c][b] != M_FREE || m_hd[c][b] != H_FREE)
          harness.fail($sformatf("core %0d bank %0d still owned", c, b));
      end
    end
    if (req_order.size() != 0) harness.fail("requests never mapped");
    if (hist_expect.size() != 0) harness.fail("history reads never answered");
    if (both_busy_cycles == 0) harness.fail("never both cores decoding at once");
    if (overlap_cycles == 0) harness.fail("never a load while a decode ran");
    if (max_wait > Readers - 1) harness.fail($sformatf("a reader waited %0d cycles", max_wait));
    $display("[%0d] %0d map events (%0d data-path errors), %0d decode events, %0d releases", cycle,
             map_events, map_dp_errors, dec_events, releases);
    $display(
        "[%0d] core choice checked %0d times; both busy %0d cycles, overlap %0d cycles, longest reader wait %0d",
        cycle, choice_checked, both_busy_cycles, overlap_cycles, max_wait);
    if (choice_checked != map_events)
      harness.fail("a mapping command escaped the core choice check");
    $display("[%0d] %0d history reads", cycle, hist_reads);
    $display("[%0d] mapping passes by sense count: %0d/%0d/%0d/%0d", cycle, maps_by_sense[1],
             maps_by_sense[2], maps_by_sense[3], maps_by_sense[4]);
    for (int c = 1; c <= MAX_LEVELS; c++)
    if (maps_by_sense[c] == 0) harness.fail($sformatf("no mapping pass of sense count %0d", c));
    $display("[%0d] mapping passes by cell type: %0d TLC, %0d QLC", cycle, maps_by_cell[CELL_TLC],
             maps_by_cell[CELL_QLC]);
    foreach (maps_by_cell[c])
    if (maps_by_cell[c] == 0) harness.fail($sformatf("no mapping pass of cell type %0d", c));
    harness.finish("mismatches");
  end

endmodule
