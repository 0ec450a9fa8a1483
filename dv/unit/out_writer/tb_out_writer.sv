// Output writer unit test
module tb_out_writer;
  import ndb_pkg::*;
  import tb_payload_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned Jobs = 64;
  localparam int unsigned Banks = 4;
  localparam int unsigned RingSize = 5;
  localparam logic [63:0] RingBase = 64'h0000_0007_FFFF_FFC0;
  localparam logic [63:0] RegionBase = 64'h0000_0001_FFFF_0000;
  localparam logic [63:0] RegionStride = 64'h4000;
  localparam logic [63:0] MetaRegion = 64'h2400;
  localparam int unsigned HostBytes = CrcOffset;
  localparam int unsigned RecordBytes = 16;

  // Job indexes where the test changes its conditions
  localparam int unsigned StressStart = 12;
  localparam int unsigned FaultStart = 26;
  localparam int unsigned RingStart = 42;
  localparam int unsigned RingJobs = 7;
  localparam int unsigned RingHoldCycles = 4000;
  localparam int unsigned ResetStart = 56;
  localparam int unsigned ResetJobs = 3;

  typedef enum int {
    FAULT_NONE,
    FAULT_WORD_DATA,
    FAULT_WORD_CRC,
    FAULT_DATA_RESP,
    FAULT_META_RESP,
    FAULT_RECORD_RESP
  } fault_e;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  // Device under test and its ports
  ndb_out_if out_if ();
  ndb_hd_rd_if hd_if ();
  cfg_t cfg;
  logic [RING_INDEX_W-1:0] cpl_tail;
  events_t events;

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  ndb_out_writer u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .out          (out_if.writer),
      .hd_rd        (hd_if.reader),
      .cfg          (cfg),
      .cpl_tail     (cpl_tail),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .events       (events)
  );

  // Jobs, generated up front
  byte unsigned payload[Jobs][PayloadBytes];
  logic [63:0] job_data_addr[Jobs];
  logic [63:0] job_meta_addr[Jobs];
  logic [15:0] job_host_tag[Jobs];
  logic [63:0] job_lba[Jobs];
  job_id_t job_slot[Jobs];
  logic job_erased[Jobs];
  logic job_soft[Jobs];
  sense_count_e job_sense[Jobs];
  int unsigned sense_records[MAX_LEVELS+1];
  logic job_rebuilt[Jobs];
  round_t job_rounds[Jobs];
  logic [ITER_W-1:0] job_iterations[Jobs];
  fault_e job_fault[Jobs];
  int unsigned job_fault_word[Jobs];
  int unsigned job_fault_byte[Jobs];
  out_status_e job_expect[Jobs];
  bit job_record_try[Jobs];
  int unsigned job_record_tail[Jobs];
  bit job_record_phase[Jobs];
  int unsigned job_tail_after[Jobs];

  // Observations per job
  int unsigned bytes_written[Jobs];
  int unsigned bursts_received[Jobs];
  int unsigned bursts_answered[Jobs];
  int unsigned record_writes[Jobs];
  bit job_open[Jobs];

  // Host memory and bank contents
  byte unsigned host_mem[logic [63:0]];
  logic [HD_WORD_W-1:0] bank_data[Banks][HD_WORDS];
  crc_t bank_crc[Banks][HD_WORDS];
  bit bank_busy[Banks];

  // Test conditions, changed between phases
  int unsigned aw_ready_pct = 70;
  int unsigned w_ready_pct = 80;
  int unsigned b_delay_max = 20;
  int unsigned bank_ready_pct = 70;
  int unsigned done_ready_pct = 60;
  int unsigned gap_max = 30;
  bit consume_enable = 1'b1;

  // Counters
  int unsigned jobs_issued;
  int unsigned jobs_done;
  int unsigned overlap_count;
  int unsigned full_wait_cycles;
  int unsigned dp_events;
  int unsigned records_ok;
  int unsigned record_expect_next;
  int unsigned dp_jobs;

  logic [31:0] gen_state;
  logic [31:0] axi_state;
  logic [31:0] bank_state;
  logic [31:0] seq_state;

  function automatic int unsigned roll(inout logic [31:0] state, input int unsigned range);
    return next_random(state) % range;
  endfunction

  // Clock, cycle count and watchdog
  ndb_tb_harness #(
      .WATCHDOG_CYCLES(WatchdogCycles),
      .PRINT_LIMIT(20)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  `include "tb_out_writer_model.svh"

  // Hard-decision bank with random acceptance and the fixed latency
  logic bank_stage1_valid;
  logic bank_stage2_valid;
  logic [1:0] bank_stage1_bank;
  logic [1:0] bank_stage2_bank;
  word_addr_t bank_stage1_addr;
  word_addr_t bank_stage2_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      hd_if.req_ready   <= 1'b0;
      bank_stage1_valid <= 1'b0;
      bank_stage2_valid <= 1'b0;
    end else begin
      hd_if.req_ready   <= roll(bank_state, 100) < bank_ready_pct;
      bank_stage1_valid <= hd_if.req_valid && hd_if.req_ready;
      bank_stage1_bank  <= {hd_if.req_core, hd_if.req_bank};
      bank_stage1_addr  <= hd_if.req_addr;
      bank_stage2_valid <= bank_stage1_valid;
      bank_stage2_bank  <= bank_stage1_bank;
      bank_stage2_addr  <= bank_stage1_addr;
      if (hd_if.req_valid && hd_if.req_ready && hd_if.req_addr >= HD_WORDS) begin
        harness.fail($sformatf("bank read of word %0d", hd_if.req_addr));
      end
    end
  end

  assign hd_if.rsp_valid = bank_stage2_valid;
  assign hd_if.rsp_data  = bank_data[bank_stage2_bank][bank_stage2_addr%HD_WORDS];
  assign hd_if.rsp_crc   = bank_crc[bank_stage2_bank][bank_stage2_addr%HD_WORDS];

  // Host memory: address queue, data beats and delayed responses
  logic [63:0] aw_queue_addr[$];
  int unsigned aw_queue_len[$];
  logic [1:0] b_queue_resp[$];
  int unsigned b_queue_due[$];
  int b_queue_job[$];
  int unsigned w_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bid     <= '0;
      m_axi_bresp   <= '0;
      w_beat = 0;
      aw_queue_addr.delete();
      aw_queue_len.delete();
      b_queue_resp.delete();
      b_queue_due.delete();
      b_queue_job.delete();
    end else begin
      // Address handshake
      if (m_axi_awvalid && m_axi_awready) begin
        int unsigned j;
        int unsigned index;
        if (m_axi_awaddr >= RingBase && m_axi_awaddr < RingBase + RecordBytes * RingSize) begin
          check_record_address(m_axi_awaddr);
        end else if (locate(m_axi_awaddr, j, index)) begin
          if (j > jobs_done) overlap_count++;
        end
        aw_queue_addr.push_back(m_axi_awaddr);
        aw_queue_len.push_back(int'(m_axi_awlen));
      end

      // Data beat
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_queue_addr.size() == 0) begin
          harness.fail("W beat with no address");
        end else begin
          logic [63:0] addr;
          logic [63:0] burst_addr;
          int job;
          int unsigned len;
          burst_addr = aw_queue_addr[0];
          len = aw_queue_len[0];
          addr = burst_addr + 64'(16 * w_beat);
          job = -1;
          if (burst_addr >= RingBase && burst_addr < RingBase + RecordBytes * RingSize) begin
            job = record_beat(addr, m_axi_wdata, m_axi_wstrb);
          end else begin
            for (int b = 0; b < AXI_STRB_W; b++) begin
              int byte_job;
              if (m_axi_wstrb[b]) begin
                data_byte(addr + 64'(b), m_axi_wdata[8*b+:8], byte_job);
                if (byte_job >= 0) job = byte_job;
              end
            end
          end
          if (m_axi_wlast != (w_beat == len)) begin
            harness.fail($sformatf("WLAST %0d on beat %0d of %0d", m_axi_wlast, w_beat, len + 1));
          end
          if (w_beat == len) begin
            logic [1:0] resp;
            if (burst_addr >= RingBase && burst_addr < RingBase + RecordBytes * RingSize) begin
              resp = (job >= 0 && job_fault[job] == FAULT_RECORD_RESP) ? 2'b10 : 2'b00;
              b_queue_job.push_back(-1);
            end else begin
              resp = data_response(job, burst_addr, len);
              b_queue_job.push_back(job);
              if (job >= 0) bursts_received[job]++;
            end
            b_queue_resp.push_back(resp);
            b_queue_due.push_back(cycle + roll(axi_state, b_delay_max + 1));
            void'(aw_queue_addr.pop_front());
            void'(aw_queue_len.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      // Response handshake, then the next response when it is due
      if (m_axi_bvalid && m_axi_bready) begin
        if (b_queue_job[0] >= 0) bursts_answered[b_queue_job[0]]++;
        if (b_queue_job[0] < 0 && m_axi_bresp == 2'b00) records_ok++;
        void'(b_queue_resp.pop_front());
        void'(b_queue_due.pop_front());
        void'(b_queue_job.pop_front());
        m_axi_bvalid <= 1'b0;
      end else if (!m_axi_bvalid && b_queue_resp.size() != 0 && b_queue_due[0] <= cycle) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= b_queue_resp[0];
      end

      m_axi_awready <= roll(axi_state, 100) < aw_ready_pct;
      m_axi_wready  <= roll(axi_state, 100) < w_ready_pct;
    end
  end

  // Firmware: consume records, and count cycles spent waiting on a full ring
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg.cpl_head <= '0;
    end else begin
      if (consume_enable && cfg.cpl_head != cpl_tail && roll(seq_state, 4) == 0) begin
        cfg.cpl_head <= (cfg.cpl_head + 1'b1) % RING_INDEX_W'(RingSize);
      end
      if ((cpl_tail + 1) % RingSize == cfg.cpl_head && jobs_issued > jobs_done) begin
        full_wait_cycles++;
      end
      if (events.dp_error[DP_SRC_WRITER]) dp_events++;
      if (events != '0 && events.dp_error != (1 << DP_SRC_WRITER)) harness.fail("unexpected event");
    end
  end

  // Job outcomes, in order
  always @(posedge clk) begin
    if (!rst_n) begin
      out_if.done_ready <= 1'b0;
    end else begin
      if (out_if.done_valid && out_if.done_ready) begin
        int unsigned j;
        j = jobs_done;
        if (j >= jobs_issued) begin
          harness.fail("done with no job open");
        end else begin
          if (out_if.done_job != job_slot[j]) begin
            harness.fail(
                $sformatf(
                "done for slot %0d, expected job %0d slot %0d", out_if.done_job, j, job_slot[j]));
          end
          if (out_if.done_status != job_expect[j]) begin
            harness.fail(
                $sformatf(
                "job %0d status %s, expected %s", j, out_if.done_status.name(), job_expect[j].name()
                ));
          end
          if (bursts_answered[j] != bursts_received[j])
            harness.fail($sformatf("job %0d done with responses outstanding", j));
          if (record_writes[j] != (job_record_try[j] ? 1 : 0)) begin
            harness.fail($sformatf("job %0d wrote %0d records", j, record_writes[j]));
          end
          if (job_expect[j] == OUT_OK || job_fault[j] == FAULT_RECORD_RESP) begin
            if (bytes_written[j] != (job_erased[j] ? 0 : HostBytes)) begin
              harness.fail($sformatf("job %0d wrote %0d bytes", j, bytes_written[j]));
            end
          end
          if (job_expect[j] == OUT_OK && cpl_tail != RING_INDEX_W'(job_tail_after[j])) begin
            harness.fail($sformatf(
                         "job %0d left tail %0d, expected %0d", j, cpl_tail, job_tail_after[j]));
          end
          job_open[j] = 1'b0;
          bank_busy[j%Banks] = 1'b0;
          if (j % 8 == 7 || j + 1 == Jobs) begin
            $display("cycle %0d: %0d jobs done, tail %0d, %0d bytes checked so far", cycle, j + 1,
                     cpl_tail, host_mem.size());
          end
        end
        jobs_done <= jobs_done + 1;
      end
      out_if.done_ready <= roll(seq_state, 100) < done_ready_pct;
    end
  end

  // Sequencer: offer each job once its bank is free. Inputs change and
  // outputs are read at the falling edge, away from the DUT's clock edge.
  task automatic issue_job(input int unsigned j, input bit immediate = 1'b0);
    if (!immediate) begin
      while (bank_busy[j%Banks]) @(negedge clk);
      repeat (roll(seq_state, gap_max + 1)) @(negedge clk);
      @(negedge clk);
    end
    load_bank(j);
    bank_busy[j%Banks] = 1'b1;
    job_open[j] = 1'b1;
    out_if.cmd_valid = 1'b1;
    out_if.cmd_job = job_slot[j];
    out_if.cmd_host_tag = job_host_tag[j];
    out_if.cmd_data_addr = job_data_addr[j];
    out_if.cmd_meta_addr = job_meta_addr[j];
    out_if.cmd_lba = job_lba[j];
    out_if.cmd_source = SRC_HD_BANK;
    out_if.cmd_core = core_id_t'((j % Banks) / 2);
    out_if.cmd_bank = bank_id_t'(j % 2);
    out_if.cmd_erased = job_erased[j];
    out_if.cmd_soft = job_soft[j];
    out_if.cmd_sense = job_sense[j];
    out_if.cmd_rebuilt = job_rebuilt[j];
    out_if.cmd_rounds = job_rounds[j];
    out_if.cmd_iterations = job_iterations[j];
    if (immediate) begin
      #1;
      if (!out_if.cmd_ready) harness.fail($sformatf("job %0d refused in the first cycle", j));
    end
    while (!out_if.cmd_ready) @(negedge clk);
    @(negedge clk);
    out_if.cmd_valid = 1'b0;
    jobs_issued++;
  endtask

  task automatic wait_idle();
    while (jobs_done != jobs_issued) @(posedge clk);
  endtask

  initial begin
    int unsigned seed;
    int unsigned tail_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    gen_state  = 32'h1234_5678 ^ seed;
    axi_state  = 32'h9E37_79B9 ^ (seed * 7);
    bank_state = 32'h7F4A_7C15 ^ (seed * 13);
    seq_state  = 32'h2545_F491 ^ (seed * 31);
    $display("tb_out_writer: seed %0d", seed);

    build_jobs();
    jobs_issued = 0;
    jobs_done = 0;
    record_expect_next = 0;
    for (int j = 0; j < Jobs; j++) begin
      bytes_written[j] = 0;
      bursts_received[j] = 0;
      bursts_answered[j] = 0;
      record_writes[j] = 0;
      job_open[j] = 1'b0;
    end
    for (int b = 0; b < Banks; b++) bank_busy[b] = 1'b0;

    cfg = '0;
    cfg.cpl_base = RingBase;
    cfg.cpl_size = RING_INDEX_W'(RingSize);
    out_if.cmd_valid = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    $display("phase 1: clean jobs, moderate backpressure");
    for (int unsigned j = 0; j < StressStart; j++) issue_job(j);

    $display("phase 2: heavy backpressure and slow responses");
    aw_ready_pct = 30;
    w_ready_pct = 40;
    b_delay_max = 120;
    bank_ready_pct = 25;
    done_ready_pct = 20;
    gap_max = 3;
    for (int unsigned j = StressStart; j < FaultStart; j++) issue_job(j);

    $display("phase 3: word CRC errors and error responses");
    aw_ready_pct = 80;
    w_ready_pct = 90;
    b_delay_max = 40;
    bank_ready_pct = 80;
    done_ready_pct = 70;
    for (int unsigned j = FaultStart; j < RingStart; j++) issue_job(j);

    $display("phase 4: full completion ring");
    wait_idle();
    while (cfg.cpl_head != cpl_tail) @(posedge clk);
    consume_enable = 1'b0;
    tail_before = cpl_tail;
    fork
      for (int unsigned j = RingStart; j < RingStart + RingJobs; j++) issue_job(j);
    join_none
    repeat (RingHoldCycles) @(posedge clk);
    if ((cpl_tail + 1) % RingSize != cfg.cpl_head) begin
      harness.fail($sformatf(
                   "ring not full after the hold: tail %0d head %0d", cpl_tail, cfg.cpl_head));
    end
    if (jobs_done != RingStart + RingSize - 1) begin
      harness.fail(
          $sformatf(
          "%0d jobs done while the ring was full, expected %0d", jobs_done, RingStart + RingSize - 1
          ));
    end
    $display("cycle %0d: ring full at tail %0d (was %0d), %0d jobs waiting", cycle, cpl_tail,
             tail_before, jobs_issued - jobs_done);
    consume_enable = 1'b1;
    while (jobs_issued != RingStart + RingJobs) @(posedge clk);

    $display("phase 5: remaining clean jobs");
    gap_max = 0;
    for (int unsigned j = RingStart + RingJobs; j < ResetStart; j++) issue_job(j);
    wait_idle();

    $display("phase 6: reset in mid-traffic, then a job in the first cycle after it");
    gap_max = 0;
    w_ready_pct = 50;
    b_delay_max = 150;
    for (int unsigned j = ResetStart; j < ResetStart + ResetJobs; j++) issue_job(j);
    repeat (10 + roll(seq_state, 150)) @(negedge clk);
    $display("cycle %0d: reset with %0d jobs open, %0d bytes of them written", cycle,
             jobs_issued - jobs_done,
             bytes_written[ResetStart] + bytes_written[ResetStart+1] + bytes_written[ResetStart+2]);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    for (int unsigned j = ResetStart; j < ResetStart + ResetJobs; j++) job_open[j] = 1'b0;
    for (int b = 0; b < Banks; b++) bank_busy[b] = 1'b0;
    jobs_done = jobs_issued;
    record_expect_next = ResetStart + ResetJobs;
    plan_records(ResetStart + ResetJobs);
    rst_n = 1'b1;
    issue_job(ResetStart + ResetJobs, 1'b1);
    for (int unsigned j = ResetStart + ResetJobs + 1; j < Jobs; j++) issue_job(j);
    wait_idle();
    repeat (50) @(posedge clk);

    // Totals
    if (overlap_count == 0) harness.fail("no job's data overlapped an earlier job's completion");
    if (full_wait_cycles < RingHoldCycles / 2) harness.fail("ring-full wait not exercised");
    if (dp_events != dp_jobs) begin
      harness.fail($sformatf("%0d writer data-path events, expected %0d", dp_events, dp_jobs));
    end
    if (aw_queue_addr.size() != 0 || b_queue_resp.size() != 0)
      harness.fail("bus traffic left over");
    if (cpl_tail != RING_INDEX_W'(job_tail_after[Jobs-1])) begin
      harness.fail($sformatf("final tail %0d, expected %0d", cpl_tail, job_tail_after[Jobs-1]));
    end
    $display("overlapping bursts %0d, ring-full cycles %0d, records %0d, data-path events %0d",
             overlap_count, full_wait_cycles, records_ok, dp_events);

    // Every sense count reaches byte 7 of some record
    for (int c = 0; c <= int'(MAX_LEVELS); c++) begin
      $display("records with sense count %0d: %0d", c, sense_records[c]);
      if (sense_records[c] == 0) harness.fail($sformatf("no record with sense count %0d", c));
    end

    harness.finish("errors");
  end

endmodule
