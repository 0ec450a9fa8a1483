// Firmware model on the register bus

package ndb_apb_fw_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_axi_mem_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;

  class ndb_apb_fw;
    virtual ndb_tb_apb_if vif;
    ndb_reg_mirror regs;
    ndb_scoreboard sb;
    ndb_axi_mem axi;
    ndb_clock clock;
    ndb_rng rng;
    semaphore bus;

    // Channel model that takes ROUND_TIMEOUT writes, null to leave it alone
    ndb_channel_model chan;

    // Knobs
    int unsigned poll_min;
    int unsigned poll_max;
    int unsigned cpl_batch;  // records consumed before CPL_HEAD is written, 0 for all
    int unsigned hold_cpl;  // cycles to leave the completion ring alone
    bit stop;
    bit running;

    // Ring state as firmware keeps it
    int unsigned cpl_head;
    bit cpl_head_phase;
    int unsigned esc_head;
    int unsigned irq_seen;
    int unsigned reports_read;
    int unsigned records_read;
    int unsigned accesses;
    int unsigned table_errors;
    int unsigned refused_commits;

    // Wait states of the last access, timed writes waiting for the bus, and
    // the edge that sampled the PREADY of the last write
    int unsigned last_waits;
    int unsigned timed_waiting;
    longint last_write_edge;
    int unsigned rejudged;

    function new(virtual ndb_tb_apb_if apb_vif, ndb_reg_mirror mirror, ndb_scoreboard scoreboard,
                 ndb_axi_mem mem, ndb_clock clk_count, int unsigned seed);
      vif = apb_vif;
      regs = mirror;
      sb = scoreboard;
      axi = mem;
      clock = clk_count;
      rng = new(seed ^ 32'h4657_4657);
      bus = new(1);
      poll_min = 100;
      poll_max = 400;
      cpl_batch = 0;
      hold_cpl = 0;
      stop = 0;
      running = 0;
      accesses = 0;
      table_errors = 0;
      refused_commits = 0;
      last_waits = 0;
      timed_waiting = 0;
      last_write_edge = -1;
      rejudged = 0;
      chan = null;
      reset_state();
    endfunction

    function void reset_state();
      cpl_head = 0;
      cpl_head_phase = 1;
      esc_head = 0;
      irq_seen = 0;
      reports_read = 0;
      records_read = 0;
    endfunction

    // Drive an access starting in the current cycle, then wait for PREADY
    task access_now(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                    output bit slverr);
      int unsigned waits = 0;
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      vif.pstrb <= 4'(rng.u32());
      vif.pprot <= 3'(rng.u32());
      @(posedge vif.clk);
      vif.penable <= 1;
      do begin
        @(posedge vif.clk);
        waits++;
        if (waits > 2000) begin
          sb.error($sformatf("register access at %h never completed", addr));
          break;
        end
      end while (!vif.pready);
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      vif.psel <= 0;
      vif.penable <= 0;
      last_waits = waits;
      accesses++;
    endtask

    task access (bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                 output bit slverr);
      while (timed_waiting != 0) @(posedge vif.clk);
      bus.get(1);
      @(posedge vif.clk);
      access_now(write, addr, wdata, rdata, slverr);
      took(write, addr, wdata, slverr);

      // Learn the edge of PREADY at the next falling edge, where the cycle count is settled
      if (write && !slverr) begin
        fork
          begin
            @(negedge vif.clk);
            sampled(addr, wdata, clock.now);
          end
        join_none
      end
      bus.put(1);
    endtask

    // Start a write so that its PREADY is sampled at the edge given, and return
    // the edge that did sample it, or -1 when the start had already passed.
    // Other accesses hold back while a timed write waits for the bus.
    task write_at(bit [15:0] addr, bit [31:0] data, longint ready_edge, output longint seen_edge);
      bit [31:0] unused;
      bit slverr;
      longint start_edge = ready_edge - 3;
      timed_waiting++;
      bus.get(1);
      timed_waiting--;
      @(negedge vif.clk);
      if (clock.now > start_edge - 1) begin
        sb.error($sformatf("write of %h aimed at edge %0d could start only after edge %0d", addr,
                           ready_edge, clock.now));
        seen_edge = -1;
        bus.put(1);
        return;
      end
      while (clock.now < start_edge - 1) @(negedge vif.clk);

      // The setup phase is sampled one edge after the start, then one wait state
      @(posedge vif.clk);
      access_now(1, addr, data, unused, slverr);
      seen_edge = start_edge + 1 + last_waits;
      took(1, addr, data, slverr);
      if (!slverr) sampled(addr, data, seen_edge);
      bus.put(1);
      if (slverr != !regs.mapped(addr, 1))
        sb.error($sformatf(
                 "write of %h: PSLVERR %0d, expected %0d", addr, slverr, !regs.mapped(addr, 1)));
    endtask

    // Keep the mirror in step with an access that the block took
    function void took(bit write, bit [15:0] addr, bit [31:0] wdata, bit slverr);
      if (write && !slverr) begin
        int target = (addr == R_LLR_COMMIT && !(wdata[COMMIT_NBR_BIT] && regs.neighbor_read)) ? regs.commit_target(wdata) :
            -1;
        bit bad_commit = target >= 0 && regs.shadow_bad[target];
        int entry;
        int kind = ndb_reg_mirror::retry_of_addr(addr, entry);
        if (regs.write(addr, wdata, clock.now)) table_error(addr, bad_commit);
        if (target >= 0 && !bad_commit) sb.on_commit(target);
        if (kind >= 0) sb.retry_written(kind, entry);
      end

      // A read of a table that fails its CRC-32C counts a data-path error
      if (!write && slverr && regs.mapped(addr, 0) && regs.access_error(addr, 0))
        table_error(addr, 0);
    endfunction

    // A write whose PREADY was sampled at ready_edge: the settings that apply
    // by that edge go to the models that use them
    function void sampled(bit [15:0] addr, bit [31:0] data, longint ready_edge);
      last_write_edge = ready_edge;
      if (addr == R_ROUND_TIMEOUT && chan != null) chan.timeout_written(data, ready_edge);
      if (addr == R_CELL_TYPE) regs.cell_sampled(ready_edge);
      if (addr != R_ERASED_THRESHOLD) return;
      regs.threshold_sampled(ready_edge);

      // Rounds already settled whose hard plane the new threshold reaches
      foreach (sb.jobs[i]) begin
        ndb_job_pred p = sb.jobs[i];
        if (sb.ref_model.rejudge_erased(p, clock.now)) rejudged++;
        foreach (p.branches[b]) if (sb.ref_model.rejudge_erased(p.branches[b], clock.now)) rejudged++;
      end
    endfunction

    // A table access that found a stored word failing its CRC-32C
    function void table_error(bit [15:0] addr, bit refused_commit);
      sb.expected[CNT_DP_ERRORS]++;
      table_errors++;
      if (refused_commit) refused_commits++;
      sb.note($sformatf("table access at %h found a bad CRC-32C", addr));
    endfunction

    // Write and check PSLVERR against the register map
    task write(bit [15:0] addr, bit [31:0] data);
      bit [31:0] unused;
      bit slverr;
      access (1, addr, data, unused, slverr);
      if (slverr != !regs.mapped(addr, 1))
        sb.error($sformatf(
                 "write of %h: PSLVERR %0d, expected %0d", addr, slverr, !regs.mapped(addr, 1)));
    endtask

    task read(bit [15:0] addr, output bit [31:0] data);
      bit slverr;
      access (0, addr, 0, data, slverr);
      if (slverr != regs.access_error(addr, 0))
        sb.error($sformatf(
                 "read of %h: PSLVERR %0d, expected %0d", addr, slverr, regs.access_error(addr, 0)
                 ));
    endtask

    // Read a configuration register and compare it with the mirror
    task check_reg(bit [15:0] addr);
      bit [31:0] value;
      bit [31:0] want;
      bit known;
      read(addr, value);
      want = regs.read_value(addr, known);
      if (known && value != want)
        sb.error($sformatf("register %h reads %h, expected %h", addr, value, want));
    endtask

    // Program the block for a test
    task configure(bit [31:0] ctrl, int unsigned cap, int unsigned retries, bit [31:0] timeout,
                   bit [63:0] ring_base, int unsigned ring_size);
      write(R_CTRL, ctrl);
      write(R_ITER_CAP, cap - 1);
      write(R_RETRY_CTRL, retries);
      write(R_ROUND_TIMEOUT, timeout);
      write(R_CPL_BASE_LO, ring_base[31:0]);
      write(R_CPL_BASE_HI, ring_base[63:32]);
      write(R_CPL_SIZE, ring_size);
      write(R_IRQ_ENABLE, 32'h3F);
    endtask

    // Write one retry entry, offsets by read threshold
    task write_retry_entry(int kind, int entry, int offsets[THRESHOLDS]);
      bit [31:0] value;
      for (int k = 0; k < THRESHOLDS; k++) value[8*k+:8] = 8'(offsets[k]);
      write(ndb_reg_mirror::retry_addr(kind, entry), value);
    endtask

    // Read one retry entry, compare it with the mirror and return its offsets
    task read_retry_entry(int kind, int entry, output int offsets[THRESHOLDS]);
      bit [15:0] addr = ndb_reg_mirror::retry_addr(kind, entry);
      bit [31:0] value;
      read(addr, value);
      if (value != regs.retry_table[kind][entry])
        sb.error($sformatf("retry entry %0d of page kind %0d reads %h, expected %h", entry, kind,
                           value, regs.retry_table[kind][entry]));
      ndb_ref_model::offsets_of(value, offsets);
    endtask

    // Set the cell type of every die, bit d for die d, 1 for QLC
    task set_cell_type(bit [15:0] cells);
      write(R_CELL_TYPE, 32'(cells));
    endtask

    // Write one short LLR shadow table of the mirror's numbering, TLC or QLC, entries by bin
    task write_llr_table(int unsigned table_index, int entries[8]);
      for (int half = 0; half < 2; half++) begin
        bit [31:0] value = 0;
        for (int k = 0; k < 4; k++) value[8*k+:5] = 5'(entries[4*half+k]);
        write(regs.table_addr(table_index, 4 * half), value);
      end
    endtask

    // Write any shadow table of the mirror's numbering, 8 or 16 entries by bin
    task write_table(int unsigned table_index, int entries[WIDE_ENTRIES]);
      for (int first = 0; first < int'(regs.entries_of(table_index)); first += 4) begin
        bit [31:0] value = 0;
        for (int k = 0; k < 4; k++) value[8*k+:5] = 5'(entries[first+k]);
        write(regs.table_addr(table_index, first), value);
      end
    endtask

    // Commit any table of the mirror's numbering
    task commit_table(int unsigned table_index);
      write(R_LLR_COMMIT, regs.commit_value(table_index));
    endtask

    // Write one wide LLR shadow table of die x 3 + page type, entries by bin
    task write_llr_table4(int unsigned wide_index, int entries[WIDE_ENTRIES]);
      for (int k = 0; k < WIDE_ENTRIES / 4; k++) begin
        bit [31:0] value = 0;
        for (int e = 0; e < 4; e++) value[8*e+:5] = 5'(entries[4*k+e]);
        write(R_LLR_TABLE4 + 16'(WIDE_TABLE_BYTES * wide_index + 4 * k), value);
      end
    endtask

    // Commit a wide table
    task commit_wide(int unsigned wide_index);
      write(R_LLR_COMMIT, (32'(1) << COMMIT_WIDE_BIT) | 32'(wide_index));
    endtask

    // Consume completion records up to CPL_TAIL
    task drain_completions();
      bit [31:0] tail_reg;
      int unsigned tail;
      int unsigned taken = 0;
      read(R_CPL_TAIL, tail_reg);
      tail = tail_reg[15:0];
      if (tail >= regs.cpl_size[15:0]) sb.error($sformatf("CPL_TAIL %0d beyond the ring", tail));
      while (cpl_head != tail && tail < regs.cpl_size[15:0]) begin
        bit [ 63:0] addr = regs.cpl_base() + 64'(16 * cpl_head);
        bit [127:0] rec;
        for (int b = 0; b < 16; b++) rec[8*b+:8] = axi.read_byte(addr + 64'(b));
        if (rec[47] != cpl_head_phase)
          sb.error($sformatf(
                   "record %0d has phase %0d, expected %0d", cpl_head, rec[47], cpl_head_phase));
        sb.on_record_consumed(cpl_head, rec);
        records_read++;
        cpl_head = (cpl_head + 1) % regs.cpl_size[15:0];
        if (cpl_head == 0) cpl_head_phase = !cpl_head_phase;
        taken++;
        if (cpl_batch != 0 && taken % cpl_batch == 0) write(R_CPL_HEAD, cpl_head);
      end
      if (taken != 0) write(R_CPL_HEAD, cpl_head);
    endtask

    // Read every new escalation report and free its entry
    task drain_escalations();
      bit [31:0] tail_reg;
      int unsigned tail;
      read(R_ESC_TAIL, tail_reg);
      tail = tail_reg[4:0];
      if (tail >= 2 * regs.num_esc) sb.error($sformatf("ESC_TAIL %0d out of range", tail));
      while (esc_head != tail && tail < 2 * regs.num_esc) begin
        bit [31:0] words[REPORT_WORDS];
        bit [31:0] extra;
        int unsigned entry = esc_head % regs.num_esc;
        int unsigned past = rng.range(REPORT_WORDS, 63);
        for (int w = 0; w < REPORT_WORDS; w++)
          read(R_ESC_RING + 16'(256 * entry + 4 * w), words[w]);
        read(R_ESC_RING + 16'(256 * entry + 4 * past), extra);
        if (extra != 0)
          sb.error($sformatf("escalation entry %0d: word %0d reads %h, expected 0", entry, past,
                             extra));
        reports_read++;
        sb.on_escalation(words, clock.now);
        esc_head = (esc_head + 1) % (2 * regs.num_esc);
        write(R_ESC_HEAD, esc_head);
      end
    endtask

    // Interrupt and ring service until stopped
    task service();
      running = 1;
      while (!stop) begin
        int unsigned wait_cycles = rng.range(poll_min, poll_max);
        bit [31:0] status;
        for (int c = 0; c < wait_cycles && !stop && !vif.irq; c++) @(posedge vif.clk);
        if (stop) break;
        if (!vif.rst_n) begin
          @(posedge vif.clk);
          continue;
        end
        read(R_IRQ_STATUS, status);
        if (status != 0) begin
          irq_seen |= status;
          write(R_IRQ_STATUS, status);
        end
        if (hold_cpl > 0) begin
          if (hold_cpl > wait_cycles) hold_cpl -= wait_cycles;
          else hold_cpl = 0;
        end else begin
          drain_completions();
        end
        drain_escalations();
      end
      running = 0;
    endtask

    // Stop the service loop, also one forked in this cycle that has not started yet
    task stop_service();
      stop = 1;

      // Wait one edge so that a loop forked just before this call starts and sees the stop
      if (!running) @(posedge vif.clk);
      while (running) @(posedge vif.clk);
      stop = 0;
    endtask

    // Counters in register order, then decodes and iterations of every core
    task read_counters(output longint values[CNT_COUNT], output longint decodes,
                       output longint iterations, output longint per_core_decodes[2]);
      bit [31:0] value;
      for (int k = 0; k < CNT_COUNT; k++) begin
        read(R_COUNTERS + 16'(4 * k), value);
        values[k] = value;
      end
      decodes = 0;
      iterations = 0;
      per_core_decodes[0] = 0;
      per_core_decodes[1] = 0;
      for (int c = 0; c < regs.num_cores; c++) begin
        read(R_DECODES0 + 16'(8 * c), value);
        decodes += value;
        per_core_decodes[c] = value;
        read(R_DECODES0 + 16'(8 * c + 4), value);
        iterations += value;
      end
    endtask

  endclass

endpackage
