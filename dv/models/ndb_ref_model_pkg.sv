// Transaction-level reference model of the block

package ndb_ref_model_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_dec_model_pkg::ndb_dec_model;

  // Register offsets
  localparam bit [15:0] R_ID = 16'h000;
  localparam bit [15:0] R_BUILD = 16'h004;
  localparam bit [15:0] R_CTRL = 16'h008;
  localparam bit [15:0] R_ITER_CAP = 16'h00C;
  localparam bit [15:0] R_OFFSETS = 16'h010;
  localparam bit [15:0] R_ERASED_THRESHOLD = 16'h014;
  localparam bit [15:0] R_ROUND_TIMEOUT = 16'h018;
  localparam bit [15:0] R_RETRY_CTRL = 16'h01C;
  localparam bit [15:0] R_CPL_BASE_LO = 16'h020;
  localparam bit [15:0] R_CPL_BASE_HI = 16'h024;
  localparam bit [15:0] R_CPL_SIZE = 16'h028;
  localparam bit [15:0] R_CPL_TAIL = 16'h02C;
  localparam bit [15:0] R_CPL_HEAD = 16'h030;
  localparam bit [15:0] R_ESC_TAIL = 16'h034;
  localparam bit [15:0] R_ESC_HEAD = 16'h038;
  localparam bit [15:0] R_LLR_COMMIT = 16'h03C;
  localparam bit [15:0] R_IRQ_STATUS = 16'h040;
  localparam bit [15:0] R_IRQ_ENABLE = 16'h044;
  localparam bit [15:0] R_CNT_CLEAR = 16'h048;
  localparam bit [15:0] R_COUNTERS = 16'h100;
  localparam bit [15:0] R_DECODES0 = 16'h140;
  localparam bit [15:0] R_RETRY_TABLE = 16'h400;
  localparam bit [15:0] R_LLR_TABLE = 16'h800;
  localparam bit [15:0] R_LLR_TABLE4 = 16'h2000;
  localparam bit [15:0] R_ESC_RING = 16'h1000;

  // Counter order from 0x100
  typedef enum int {
    CNT_ACCEPTED,
    CNT_COMPLETED,
    CNT_ESCALATED,
    CNT_MISCORRECTIONS,
    CNT_XFER_ERRORS,
    CNT_NAND_ERRORS,
    CNT_TIMEOUTS,
    CNT_STALE_BEATS,
    CNT_STALE_RSP,
    CNT_DP_ERRORS,
    CNT_ERASED_PAGES,
    CNT_ROUNDS,
    CNT_REBUILDS,
    CNT_REBUILD_FAILURES,
    CNT_REFITS,
    CNT_REFIT_SKIPS,
    CNT_COUNT
  } counter_e;

  localparam int unsigned IRQ_CPL = 0;
  localparam int unsigned IRQ_ESC = 1;
  localparam int unsigned IRQ_DP = 2;
  localparam int unsigned IRQ_XFER = 3;
  localparam int unsigned IRQ_MISCORRECT = 4;
  localparam int unsigned IRQ_STALE = 5;
  localparam int unsigned IRQ_REBUILD_FAIL = 6;

  // Estimator constants
  localparam int unsigned HALF_CELLS = 18560;
  localparam int unsigned REFIT_MIN_COUNT = 1024;
  localparam int REFIT_SCALE = 284;
  localparam int unsigned RETRY_ENTRIES = 16;

  // LLR tables: short ones for sense counts 1 to 3, wide ones for sense count 4
  localparam int unsigned SHORT_ENTRIES = 8;
  localparam int unsigned WIDE_ENTRIES = 16;
  localparam int unsigned SHORT_TABLE_BYTES = 8;
  localparam int unsigned WIDE_TABLE_BYTES = 16;
  localparam int unsigned WIDE_SENSE = 4;
  localparam int unsigned COMMIT_WIDE_BIT = 8;

  // ERASED_THRESHOLD writes that the register mirror remembers
  localparam int unsigned THRESHOLD_HISTORY = 16;

  // Soft reads kept for step 2 by the deepest soft read of a job
  function automatic int unsigned soft_reads_kept(int deepest);
    return deepest - 1;
  endfunction

  // Round record layout
  localparam int unsigned REC_SENSE_LSB = 8;
  localparam int unsigned REC_STATUS_LSB = 11;
  localparam int unsigned REC_ONES_LSB = 15;
  localparam int unsigned REC_ITER_LSB = 31;
  localparam int unsigned REC_SYND_LSB = 37;
  localparam int unsigned REC_CONVERGED = 49;
  localparam int unsigned REC_CHECK_LSB = 50;
  localparam int unsigned REC_ERASED = 53;
  localparam int unsigned REC_VALID = 54;

  // Fields of a round record that a failed transfer fixes: offset, sense,
  // status, and the erased, valid and zero bits
  localparam bit [63:0] REC_FAILED_MASK = 64'hFFE0_0000_0000_7FFF;

  // Register values that the recovery depends on, as firmware wrote them
  class ndb_reg_mirror;
    int unsigned        num_cores;
    int unsigned        num_jobs;
    int unsigned        num_dies;
    int unsigned        num_esc;
    bit          [31:0] ctrl;
    bit          [31:0] iter_cap;
    bit          [31:0] offsets;
    bit          [31:0] erased_threshold;
    bit          [31:0] round_timeout;
    bit          [31:0] retry_ctrl;
    bit          [31:0] cpl_base_lo;
    bit          [31:0] cpl_base_hi;
    bit          [31:0] cpl_size;
    bit          [31:0] cpl_head;
    bit          [31:0] esc_head;
    bit          [31:0] irq_enable;
    byte                retry_table      [ 3][          16];
    // Short tables 0 to NUM_DIES x 9 - 1, then the wide tables
    int                 llr_shadow       [ ] [WIDE_ENTRIES];
    int                 llr_active       [ ] [WIDE_ENTRIES];
    int                 llr_previous     [ ] [WIDE_ENTRIES];
    longint             commit_time      [];
    bit                 refit_open       [];

    // A kept refit and a commit of one table in either order: the refit may be last
    int                 llr_alternate    [ ] [WIDE_ENTRIES];
    bit                 alternate_valid  [];

    // Stored table words that fail their CRC-32C, set by a fault injection
    bit                 shadow_bad       [];
    bit                 active_bad       [];

    // ERASED_THRESHOLD writes, newest last: the value each one replaced and
    // the edge that sampled its PREADY, -1 until the firmware model knows it
    bit          [31:0] threshold_before [$];
    longint             threshold_edge   [$];

    function new(int unsigned cores, int unsigned jobs, int unsigned dies,
                 int unsigned esc_entries);
      num_cores = cores;
      num_jobs = jobs;
      num_dies = dies;
      num_esc = esc_entries;
      llr_shadow = new[table_count()];
      llr_active = new[table_count()];
      llr_previous = new[table_count()];
      commit_time = new[table_count()];
      refit_open = new[table_count()];
      llr_alternate = new[table_count()];
      alternate_valid = new[table_count()];
      shadow_bad = new[table_count()];
      active_bad = new[table_count()];
      reset();
    endfunction

    function int unsigned short_count();
      return num_dies * 9;
    endfunction

    function int unsigned table_count();
      return num_dies * 12;
    endfunction

    // Reset LLR of a bin for a sense count. A wide entry takes the three-level
    // default of its bin modulo 8, until the accuracy reference gives the
    // four-level defaults.
    static function int default_llr(int sense_count, int bin);
      int magnitude;
      bit hard = bin[0];
      bit [2:0] soft_bits = 3'(bin >> 1);
      if (sense_count != WIDE_SENSE && bin >= SHORT_ENTRIES) return 0;
      if (sense_count == 1) magnitude = 7;
      else if (sense_count == 2) magnitude = (soft_bits[1:0] != 2'b00) ? 9 : 2;
      else if (sense_count == 3)
        magnitude = (soft_bits[1:0] == 2'b00) ? 2 : (soft_bits[1:0] == 2'b01) ? 5 : 12;
      else magnitude = (soft_bits == 3'b000) ? 1 : (soft_bits == 3'b001) ? 4 :
                       (soft_bits == 3'b011) ? 7 : 13;
      return hard ? -magnitude : magnitude;
    endfunction

    // Sense count of a table
    function int sense_of(int unsigned table_id);
      return (table_id >= short_count()) ? WIDE_SENSE : table_id % 3 + 1;
    endfunction

    function int unsigned entries_of(int unsigned table_id);
      return (table_id >= short_count()) ? WIDE_ENTRIES : SHORT_ENTRIES;
    endfunction

    function void reset();
      ctrl = 32'h6;
      iter_cap = 32'h1F;
      offsets = 32'h1;
      erased_threshold = 32'h40;
      threshold_before.delete();
      threshold_edge.delete();
      round_timeout = 32'h0004_0000;
      retry_ctrl = 32'h9;
      cpl_base_lo = 0;
      cpl_base_hi = 0;
      cpl_size = 32'h10;
      cpl_head = 0;
      esc_head = 0;
      irq_enable = 0;
      for (int p = 0; p < 3; p++) begin
        for (int e = 0; e < 16; e++) begin
          int magnitude = 4 * ((e + 1) / 2);
          retry_table[p][e] = byte'((e % 2) ? -magnitude : magnitude);
        end
      end
      for (int t = 0; t < table_count(); t++) begin
        for (int b = 0; b < WIDE_ENTRIES; b++) begin
          llr_shadow[t][b]   = (b < entries_of(t)) ? default_llr(sense_of(t), b) : 0;
          llr_active[t][b]   = llr_shadow[t][b];
          llr_previous[t][b] = llr_shadow[t][b];
        end
        commit_time[t] = -1000000;
        refit_open[t]  = 0;
        alternate_valid[t] = 0;
        shadow_bad[t]  = 0;
        active_bad[t]  = 0;
      end
    endfunction

    function int unsigned build_value();
      return num_cores | (num_jobs << 8) | (num_dies << 16) | (num_esc << 24);
    endfunction

    function int unsigned retry_count();
      return retry_ctrl[3:0];
    endfunction

    function bit [63:0] cpl_base();
      return {cpl_base_hi, cpl_base_lo[31:4], 4'h0};
    endfunction

    function int unsigned table_index(int die, int page_type, int sense_count);
      if (sense_count == WIDE_SENSE) return short_count() + die * 3 + page_type;
      return (die * 3 + page_type) * 3 + sense_count - 1;
    endfunction

    // Table and first entry of a table register, or -1 outside both windows.
    // The windows never overlap, so ambiguous stays clear.
    function int table_of_addr(bit [15:0] addr, output int first, output bit ambiguous);
      bit in_short = addr >= R_LLR_TABLE && addr < R_LLR_TABLE + 16'(SHORT_TABLE_BYTES * short_count());
      bit in_wide = addr >= R_LLR_TABLE4 && addr < R_LLR_TABLE4 + 16'(WIDE_TABLE_BYTES * 3 * num_dies);
      ambiguous = in_short && in_wide;
      first = 0;
      if (in_short) begin
        first = ((addr - R_LLR_TABLE) % SHORT_TABLE_BYTES) / 4 * 4;
        return (addr - R_LLR_TABLE) / SHORT_TABLE_BYTES;
      end
      if (in_wide) begin
        first = ((addr - R_LLR_TABLE4) % WIDE_TABLE_BYTES) / 4 * 4;
        return short_count() + (addr - R_LLR_TABLE4) / WIDE_TABLE_BYTES;
      end
      return -1;
    endfunction

    // Register address of the entries of a table from first on
    function bit [15:0] table_addr(int unsigned table_id, int first);
      if (table_id >= short_count())
        return R_LLR_TABLE4 + 16'(WIDE_TABLE_BYTES * (table_id - short_count()) + first);
      return R_LLR_TABLE + 16'(SHORT_TABLE_BYTES * table_id + first);
    endfunction

    // Short table window below the escalation ring, or the wide table window
    function bit in_table_window(bit [15:0] addr);
      return (addr >= R_LLR_TABLE && addr < R_ESC_RING) || addr >= R_LLR_TABLE4;
    endfunction

    // Table that an LLR_COMMIT value copies, or -1 when the write is ignored
    function int commit_target(bit [31:0] data);
      int unsigned index = data[7:0];
      if (data[COMMIT_WIDE_BIT]) return (index < 3 * num_dies) ? int'(short_count() + index) : -1;
      return (index < short_count()) ? int'(index) : -1;
    endfunction

    // PSLVERR of an accepted address: unmapped, or a read of a table that fails its CRC
    function bit access_error(bit [15:0] addr, bit write);
      int first;
      bit ambiguous;
      int t;
      if (!mapped(addr, write)) return 1;
      t = table_of_addr(addr, first, ambiguous);
      return !write && t >= 0 && !ambiguous && shadow_bad[t];
    endfunction

    // Mapped or not, and for a write whether it is writable
    function bit mapped(bit [15:0] addr, bit write);
      if (addr[1:0] != 0) return 0;
      if (addr >= R_LLR_TABLE4) begin
        int first;
        bit ambiguous;
        return table_of_addr(addr, first, ambiguous) >= 0;
      end
      if (addr >= R_ESC_RING) return !write && addr < R_ESC_RING + 16'(256 * num_esc);
      if (addr >= R_LLR_TABLE) begin
        int first;
        bit ambiguous;
        return table_of_addr(addr, first, ambiguous) >= 0;
      end
      if (addr >= R_RETRY_TABLE) return addr < R_RETRY_TABLE + 16'h30;
      if (addr >= R_DECODES0) return !write && addr < R_DECODES0 + 16'(8 * num_cores);
      if (addr >= R_COUNTERS) return !write && addr <= R_COUNTERS + 16'h3C;
      case (addr)
        R_ID, R_BUILD, R_CPL_TAIL, R_ESC_TAIL: return !write;
        R_CTRL, R_ITER_CAP, R_OFFSETS, R_ERASED_THRESHOLD, R_ROUND_TIMEOUT, R_RETRY_CTRL,
        R_CPL_BASE_LO, R_CPL_BASE_HI, R_CPL_SIZE, R_CPL_HEAD, R_ESC_HEAD, R_LLR_COMMIT,
        R_IRQ_STATUS, R_IRQ_ENABLE, R_CNT_CLEAR:
        return 1;
        default: return 0;
      endcase
    endfunction

    // Expected read value of a configuration register, or 0 with known = 0
    function bit [31:0] read_value(bit [15:0] addr, output bit known);
      known = 1;
      if (in_table_window(addr)) begin
        int first;
        bit ambiguous;
        int t = table_of_addr(addr, first, ambiguous);
        bit [31:0] value = 0;
        if (t < 0 || ambiguous) begin
          known = 0;
          return 0;
        end
        if (shadow_bad[t]) return 0;
        for (int k = 0; k < 4; k++) value[8*k+:5] = 5'(llr_shadow[t][first+k]);
        return value;
      end
      if (addr >= R_RETRY_TABLE && addr < R_RETRY_TABLE + 16'h30) begin
        int p = (addr - R_RETRY_TABLE) / 16;
        int first = ((addr - R_RETRY_TABLE) % 16) / 4 * 4;
        bit [31:0] value;
        for (int k = 0; k < 4; k++) value[8*k+:8] = retry_table[p][first+k];
        return value;
      end
      case (addr)
        R_ID: return 32'h4E44_4201;
        R_BUILD: return build_value();
        R_CTRL: return ctrl & 32'hF;
        R_ITER_CAP: return iter_cap & 32'h1F;
        R_OFFSETS: return offsets & 32'hF0F;
        R_ERASED_THRESHOLD: return erased_threshold & 32'hFFFF;
        R_ROUND_TIMEOUT: return round_timeout;
        R_RETRY_CTRL: return retry_ctrl;
        R_CPL_BASE_LO: return cpl_base_lo & 32'hFFFF_FFF0;
        R_CPL_BASE_HI: return cpl_base_hi;
        R_CPL_SIZE: return cpl_size & 32'hFFFF;
        R_CPL_HEAD: return cpl_head & 32'hFFFF;
        R_ESC_HEAD: return esc_head & 32'h1F;
        R_IRQ_ENABLE: return irq_enable & 32'h7F;
        R_LLR_COMMIT, R_CNT_CLEAR: return 0;
        default: begin
          known = 0;
          return 0;
        end
      endcase
    endfunction

    // Apply a firmware write that the block accepted; 1 when it wrote into a
    // table that failed its CRC-32C, which counts a data-path error
    function bit write(bit [15:0] addr, bit [31:0] data, longint now);
      if (in_table_window(addr)) begin
        int first;
        bit ambiguous;
        int t = table_of_addr(addr, first, ambiguous);
        bit repaired = 0;
        if (t < 0) return 0;

        // A bad table keeps only the entries written, every other entry reads 0
        if (shadow_bad[t]) begin
          foreach (llr_shadow[t][b]) llr_shadow[t][b] = 0;
          shadow_bad[t] = 0;
          repaired = 1;
        end
        for (int k = 0; k < 4; k++) begin
          int value = int'($signed(data[8*k+:5]));
          llr_shadow[t][first+k] = (value == -16) ? -15 : value;
        end
        return repaired;
      end
      if (addr >= R_RETRY_TABLE && addr < R_RETRY_TABLE + 16'h30) begin
        int p = (addr - R_RETRY_TABLE) / 16;
        int first = ((addr - R_RETRY_TABLE) % 16) / 4 * 4;
        for (int k = 0; k < 4; k++) retry_table[p][first+k] = byte'(data[8*k+:8]);
        return 0;
      end
      case (addr)
        R_CTRL: ctrl = data & 32'hF;
        R_ITER_CAP: iter_cap = data & 32'h1F;
        R_OFFSETS: offsets = data & 32'hF0F;
        R_ERASED_THRESHOLD: begin
          threshold_before.push_back(erased_threshold);
          threshold_edge.push_back(-1);
          if (threshold_edge.size() > THRESHOLD_HISTORY) begin
            void'(threshold_before.pop_front());
            void'(threshold_edge.pop_front());
          end
          erased_threshold = data & 32'hFFFF;
        end
        R_ROUND_TIMEOUT: round_timeout = data;
        R_RETRY_CTRL: retry_ctrl = {data[31:16], 12'h0, (data[3:0] > 9) ? 4'd9 : data[3:0]};
        R_CPL_BASE_LO: cpl_base_lo = data & 32'hFFFF_FFF0;
        R_CPL_BASE_HI: cpl_base_hi = data;
        R_CPL_SIZE: cpl_size = data & 32'hFFFF;
        R_CPL_HEAD: cpl_head = data & 32'hFFFF;
        R_ESC_HEAD: esc_head = data & 32'h1F;
        R_IRQ_ENABLE: irq_enable = data & 32'h7F;
        R_LLR_COMMIT: begin
          int t = commit_target(data);
          if (t >= 0 && !shadow_bad[t]) begin
            llr_previous[t] = llr_active[t];
            llr_active[t]   = llr_shadow[t];
            active_bad[t]   = 0;
            commit_time[t]  = now;
            alternate_valid[t] = 0;
          end
          return t >= 0 && shadow_bad[t];
        end
        default: ;
      endcase
      return 0;
    endfunction

    // The oldest ERASED_THRESHOLD write without an edge had its PREADY sampled at ready_edge
    function void threshold_sampled(longint ready_edge);
      foreach (threshold_edge[i]) begin
        if (threshold_edge[i] < 0) begin
          threshold_edge[i] = ready_edge;
          return;
        end
      end
    endfunction

    // Threshold that judges a hard plane whose TLAST was taken at the edge given.
    // The block samples it two cycles after TLAST, so a write whose PREADY is
    // sampled up to two edges after TLAST still applies. A write whose edge is
    // not known yet has not reached any plane.
    function bit [31:0] erased_threshold_for(longint tlast_edge);
      bit [31:0] value = erased_threshold;
      if (tlast_edge < 0) return value;
      for (int i = threshold_edge.size() - 1; i >= 0; i--) begin
        if (threshold_edge[i] >= 0 && threshold_edge[i] <= tlast_edge + 2) break;
        value = threshold_before[i];
      end
      return value;
    endfunction

    // Deepest soft read of a job accepted now
    function int deepest_read();
      return ctrl[3] ? WIDE_SENSE : 3;
    endfunction
  endclass

  typedef enum int {
    O_NEXT,
    O_OUTPUT,
    O_ERASED,
    O_ESCALATE,
    O_REBUILD
  } outcome_e;

  // What one settled round leads to
  class ndb_outcome;
    outcome_e           kind;
    int unsigned        next_index;
    int                 next_offset;
    int                 next_sense;
    bit          [63:0] rec;
    bit          [63:0] rec_mask;
    bit                 decoded;
    bit                 converged;
    bit                 miscorrection;
    bit                 erased;
    bit                 dp_error;
    int unsigned        iterations;
    int unsigned        synd_weight;
    int unsigned        check;
    int                 sense;
    string              table_name;
    int                 table_used      [WIDE_ENTRIES];
    payload_t           decoded_payload;

    // Estimator state after the round
    bit                 best_valid;
    int                 best_offset;
    int unsigned        best_synd;

    // Soft success and its refit
    bit                 soft_decode;
    bit                 refit_skip;
    int unsigned        refit_table;
    int                 refit_entries   [WIDE_ENTRIES];
  endclass

  typedef enum int {
    J_ROUND,     // next request expected
    J_WAIT,      // request out, round not settled
    J_DECIDE,    // round settled, outcome not yet seen
    J_OUTPUT,    // data and completion expected
    J_ERASED,    // erased completion expected
    J_ESCALATE,  // escalation report expected
    J_DONE,
    J_REBUILD    // stripe rebuild
  } job_state_e;

  // Prediction for one accepted job
  class ndb_job_pred;
    ndb_job              job;
    job_state_e          state;
    int unsigned         rounds_used;
    int unsigned         retry_index;
    int unsigned         reason;
    int                  deepest;
    bit           [63:0] rec                 [   MAX_ROUNDS];
    bit           [63:0] rec_mask            [   MAX_ROUNDS];
    ndb_outcome          candidates          [            $];
    ndb_outcome          final_outcome;
    int unsigned         outstanding_req;
    ndb_round_log        last_log;
    bit                  host_error;
    bit                  has_page;
    payload_t            stored_payload;
    bit                  stored_erased;
    int                  slot;
    longint              end_time;
    longint              last_activity;
    int unsigned         data_written[bit                     [63:0]];
    int unsigned         data_bursts_pending;
    longint              last_data_b;
    longint              first_data_aw;

    // Estimator state of the job
    bit                  tried               [RETRY_ENTRIES];
    bit                  have_ones;
    int unsigned         last_ones;
    int                  last_offset;
    bit                  best_valid;
    int                  best_offset;
    int unsigned         best_synd;

    // Next request as predicted
    int                  next_offset;
    int                  next_sense;

    // Refit put into the active table ahead of the job's output
    bit                  refit_held;
    int unsigned         refit_held_table;
    longint              refit_held_time;
    int                  refit_saved         [ WIDE_ENTRIES];

    // Every request the job sent, in order
    string               order               [            $];

    // Other ladder histories that the block's output has not yet ruled out,
    // and the outcomes whose counts wait until one history is left
    ndb_job_pred         branches            [            $];
    ndb_outcome          deferred            [            $];
    string               path;
    string               dropped             [            $];

    function new();
      foreach (tried[e]) tried[e] = (e == 0);
      have_ones = 0;
      last_ones = 0;
      last_offset = 0;
      best_valid = 0;
      best_offset = 0;
      best_synd = 0;
      next_offset = 0;
      next_sense = 1;
      deepest = 3;
      retry_index = 0;
      refit_held = 0;
      first_data_aw = -1;
      path = "";
    endfunction

    // Take over the ladder history of another branch of the same job
    function void adopt(ndb_job_pred from, bit with_state);
      rec = from.rec;
      rec_mask = from.rec_mask;
      deferred = from.deferred;
      path = from.path;
      final_outcome = from.final_outcome;
      if (!with_state) return;
      state = from.state;
      retry_index = from.retry_index;
      reason = from.reason;
      candidates = from.candidates;
      tried = from.tried;
      have_ones = from.have_ones;
      last_ones = from.last_ones;
      last_offset = from.last_offset;
      best_valid = from.best_valid;
      best_offset = from.best_offset;
      best_synd = from.best_synd;
      next_offset = from.next_offset;
      next_sense = from.next_sense;
      refit_held = from.refit_held;
      refit_held_table = from.refit_held_table;
      refit_held_time = from.refit_held_time;
      refit_saved = from.refit_saved;
    endfunction
  endclass

  class ndb_ref_model;
    ndb_reg_mirror regs;
    ndb_dec_model  dec;
    longint        commit_window;
    int unsigned   decodes_run;
    int            log_table     [64];

    function new(ndb_reg_mirror mirror);
      regs = mirror;
      dec = new();
      commit_window = 64;
      decodes_run = 0;
      for (int f = 0; f < 64; f++)
        log_table[f] = int'($floor(256.0 * $ln(1.0 + real'(f) / 64.0) / $ln(2.0) + 0.5));
    endfunction

    function int self_check();
      int errors = dec.self_check();
      if (log_table[0] != 0 || log_table[63] != 253) errors++;
      if (log_fixed(1) != 0 || log_fixed(2) != 256 || log_fixed(65535) != 256 * 15 + 253) errors++;
      return errors;
    endfunction

    // Round record field masks
    static function bit [63:0] rec_fields(int offset, int sense, int status, int ones,
                                          int iterations, int synd, bit converged, int check,
                                          bit erased);
      bit [63:0] value = 0;
      value[7:0] = 8'(offset);
      value[REC_SENSE_LSB+:3] = 3'(sense);
      value[REC_STATUS_LSB+:4] = 4'(status);
      value[REC_ONES_LSB+:16] = 16'(ones);
      value[REC_ITER_LSB+:6] = 6'(iterations);
      value[REC_SYND_LSB+:12] = 12'(synd);
      value[REC_CONVERGED] = converged;
      value[REC_CHECK_LSB+:3] = 3'(check);
      value[REC_ERASED] = erased;
      value[REC_VALID] = 1;
      return value;
    endfunction

    // Offset of a retry index for a job
    function int offset_of(ndb_job_pred p, int unsigned index);
      return int'(regs.retry_table[p.job.page_type][index]);
    endfunction

    // Fixed-point log2 of x in units of 1/256
    function int log_fixed(int unsigned x);
      int lead = 0;
      int unsigned fraction;
      for (int k = 31; k >= 0; k--) begin
        if (x[k]) begin
          lead = k;
          break;
        end
      end
      if (lead >= 6) fraction = (x >> (lead - 6)) & 63;
      else fraction = (x << (6 - lead)) & 63;
      return 256 * lead + log_table[fraction];
    endfunction

    // Refitted table from the bins of a soft round and the decoded bits
    function bit refit(const ref plane_t planes[MAX_PLANES], input int sense_count,
                       const ref col_t decoded[INFO_COLUMNS], output int entries[WIDE_ENTRIES]);
      int unsigned count0[WIDE_ENTRIES];
      int unsigned count1[WIDE_ENTRIES];
      int unsigned bin_limit = (sense_count == WIDE_SENSE) ? WIDE_ENTRIES : SHORT_ENTRIES;
      int unsigned total0 = 0;
      int unsigned total1 = 0;
      foreach (count0[b]) begin
        count0[b]  = 0;
        count1[b]  = 0;
        entries[b] = 0;
      end
      for (int c = 0; c < INFO_COLUMNS; c++) begin
        for (int i = 0; i < Z; i++) begin
          int bin = bin_of(planes, sense_count, c, i);
          if (decoded[c][i]) count1[bin]++;
          else count0[bin]++;
        end
      end
      foreach (count0[b]) begin
        total0 += count0[b];
        total1 += count1[b];
      end
      if (total0 < REFIT_MIN_COUNT || total1 < REFIT_MIN_COUNT) return 1;
      for (int b = 0; b < bin_limit; b++) begin
        longint distance = longint'(log_fixed(
            count0[b] + 1
        )) - log_fixed(
            count1[b] + 1
        ) - log_fixed(
            total0 + 1
        ) + log_fixed(
            total1 + 1
        );
        longint scaled = (REFIT_SCALE * distance + 32768) >>> 16;
        entries[b] = (scaled > 15) ? 15 : (scaled < -15) ? -15 : int'(scaled);
      end
      return 0;
    endfunction

    // Estimator: next hard retry entry, or -1 when every entry has been tried
    function int choose_entry(ndb_job_pred p);
      int unsigned margin = regs.retry_ctrl[31:16];
      int side = 0;
      if (p.have_ones && longint'(p.last_ones) > longint'(HALF_CELLS) + margin) side = -1;
      else if (p.have_ones && longint'(p.last_ones) < longint'(HALF_CELLS) - margin) side = 1;
      if (side != 0) begin
        for (int e = 1; e < RETRY_ENTRIES; e++) begin
          int offset = offset_of(p, e);
          if (p.tried[e]) continue;
          if ((side < 0 && offset < p.last_offset) || (side > 0 && offset > p.last_offset))
            return e;
        end
      end
      for (int e = 1; e < RETRY_ENTRIES; e++) if (!p.tried[e]) return e;
      return -1;
    endfunction

    function int unsigned retries_used(ndb_job_pred p);
      int unsigned count = 0;
      for (int e = 1; e < RETRY_ENTRIES; e++) count += p.tried[e];
      return count;
    endfunction

    // Step 3, or escalation when rebuild is off for the job
    function void after_soft(ndb_job_pred p, ndb_outcome o);
      if (p.job.rebuild_en && regs.ctrl[2]) o.kind = O_REBUILD;
      else o.kind = O_ESCALATE;
    endfunction

    // Next step after a round that settled without output
    function void next_step(ndb_job_pred p, ndb_outcome o, int sense, int offset,
                            bit transfer_failed);
      o.next_index = p.retry_index;
      if (transfer_failed) begin
        if (p.rounds_used < MAX_ROUNDS) begin
          o.kind = O_NEXT;
          o.next_offset = offset;
          o.next_sense = sense;
        end else begin
          after_soft(p, o);
        end
        return;
      end
      if (sense == 1) begin
        int entry = choose_entry(p);
        // A new hard retry leaves a round for every soft read still to come
        if (entry >= 0 && retries_used(
                p
            ) < regs.retry_count() && p.rounds_used + 1 + soft_reads_kept(
                p.deepest
            ) <= MAX_ROUNDS) begin
          o.kind = O_NEXT;
          o.next_index = entry;
          o.next_offset = offset_of(p, entry);
          o.next_sense = 1;
          return;
        end
        if (regs.ctrl[1] && p.rounds_used < MAX_ROUNDS) begin
          o.kind = O_NEXT;
          o.next_offset = o.best_valid ? o.best_offset : offset_of(p, 0);
          o.next_sense = 2;
          return;
        end
        after_soft(p, o);
        return;
      end
      if (sense >= 2 && sense < p.deepest && p.rounds_used < MAX_ROUNDS) begin
        o.kind = O_NEXT;
        o.next_offset = offset;
        o.next_sense = sense + 1;
        return;
      end
      after_soft(p, o);
    endfunction

    // Decode a settled round with one LLR table
    function ndb_outcome decode_round(ndb_job_pred p, ndb_round_log log,
                                      const ref int llr_table[WIDE_ENTRIES],
                                      input string table_name, input bit table_bad = 0);
      ndb_outcome o = new();
      int unsigned ones = plane_ones(log.planes[0]);
      int unsigned zeros = CW_BITS - ones;
      bit [31:0] threshold = regs.erased_threshold_for(log.hard_done);
      int offset = int'(log.req.offset);
      int sense = log.req.sense_count;
      o.sense = sense;
      o.table_name = table_name;
      o.table_used = llr_table;
      o.decoded = 0;
      o.converged = 0;
      o.miscorrection = 0;
      o.erased = 0;
      o.dp_error = 0;
      o.iterations = 0;
      o.synd_weight = 0;
      o.check = CHK_NONE;
      o.rec_mask = '1;
      o.best_valid = p.best_valid;
      o.best_offset = p.best_offset;
      o.best_synd = p.best_synd;
      o.soft_decode = 0;
      o.refit_skip = 0;
      if (log.status != ST_OK) begin
        // Fields after the transfer status are not fixed for a failed transfer
        o.rec = rec_fields(offset, sense, log.status, 0, 0, 0, 0, 0, 0);
        o.rec_mask = REC_FAILED_MASK;
        next_step(p, o, sense, offset, 1);
        return o;
      end
      if (zeros > threshold && table_bad) begin
        // The mapping pass finds its active table failing its CRC-32C
        o.dp_error = 1;
        o.rec = rec_fields(offset, sense, ST_DP, 0, 0, 0, 0, 0, 0);
        o.rec_mask = REC_FAILED_MASK;
        next_step(p, o, sense, offset, 1);
        return o;
      end
      if (zeros <= threshold) begin
        o.erased = 1;
        o.kind = O_ERASED;
        o.rec = rec_fields(offset, sense, ST_ERASED, ones, 0, 0, 0, 0, 1);
        return o;
      end

      // Map every plane by bin and decode
      for (int c = 0; c < COLUMNS; c++) begin
        for (int i = 0; i < Z; i++) begin
          dec.llr[c][i] = byte'(llr_table[bin_of(log.planes, sense, c, i)]);
        end
      end
      dec.decode(regs.iter_cap[4:0] + 1, regs.ctrl[0], regs.offsets[3:0], regs.offsets[11:8]);
      decodes_run++;
      o.decoded = 1;
      o.converged = dec.converged;
      o.iterations = dec.iterations;
      o.synd_weight = dec.synd_weight;
      if (dec.converged) begin
        col_t words[INFO_COLUMNS];
        for (int c = 0; c < INFO_COLUMNS; c++) words[c] = dec.hd_final[c];
        words_to_payload(words, o.decoded_payload);
        o.check = payload_check(o.decoded_payload, p.job.lba, p.job.app_tag, p.job.app_mask);
        o.miscorrection = (o.check != CHK_PASS);
        if (!o.miscorrection && sense > 1) begin
          o.soft_decode = 1;
          o.refit_table = regs.table_index(p.job.die, p.job.page_type, sense);
          o.refit_skip  = refit(log.planes, sense, words, o.refit_entries);
        end
      end
      o.rec = rec_fields(offset, sense, ST_OK, ones, o.iterations, o.synd_weight, o.converged,
                         o.check, 0);

      // Best offset: lowest weight, converged counts as 0, earlier round on a tie
      begin
        int unsigned weight = o.converged ? 0 : o.synd_weight;
        if (!o.best_valid || weight < o.best_synd) begin
          o.best_valid  = 1;
          o.best_offset = offset;
          o.best_synd   = weight;
        end
      end
      if (o.converged && o.check == CHK_PASS) o.kind = O_OUTPUT;
      else next_step(p, o, sense, offset, 0);
      return o;
    endfunction

    // Candidate outcomes of a settled round, one for each table that the mapping pass could have
    // used. The pass starts once the last plane is in, so a table changed after that, or
    // shortly before it while the commit may still be on its way, is a candidate as well.
    function void settle(ndb_job_pred p, ndb_round_log log, longint now);
      int unsigned t = regs.table_index(p.job.die, p.job.page_type, log.req.sense_count);
      int llr_table[WIDE_ENTRIES];
      p.candidates.delete();
      p.last_log = log;
      if (log.status == ST_OK) begin
        p.have_ones   = 1;
        p.last_ones   = plane_ones(log.planes[0]);
        p.last_offset = int'(log.req.offset);
      end
      llr_table = regs.llr_active[t];
      p.candidates.push_back(decode_round(p, log, llr_table, "active", regs.active_bad[t]));
      if (log.status != ST_OK) begin
        p.state = J_DECIDE;
        return;
      end
      if (regs.commit_time[t] + commit_window > log.planes_done || regs.refit_open[t]) begin
        llr_table = regs.llr_previous[t];
        add_candidate(p, log, llr_table, "previous");
      end
      if (regs.alternate_valid[t]) begin
        llr_table = regs.llr_alternate[t];
        add_candidate(p, log, llr_table, "refit after commit");
      end
      p.state = J_DECIDE;
    endfunction

    // An ERASED_THRESHOLD write reached the hard plane of a round already
    // settled in the model: settle it again if the verdict changed
    function bit rejudge_erased(ndb_job_pred p, longint now);
      int unsigned zeros;
      bit erased;
      if (p.state != J_DECIDE || p.last_log == null || p.last_log.status != ST_OK ||
          p.candidates.size() == 0)
        return 0;
      zeros = CW_BITS - plane_ones(p.last_log.planes[0]);
      erased = zeros <= regs.erased_threshold_for(p.last_log.hard_done);
      if (erased == p.candidates[0].erased) return 0;
      settle(p, p.last_log, now);
      return 1;
    endfunction

    // Decode with one more table unless a candidate already used it
    function void add_candidate(ndb_job_pred p, ndb_round_log log,
                                const ref int llr_table[WIDE_ENTRIES], input string table_name);
      foreach (p.candidates[i]) if (p.candidates[i].table_used == llr_table) return;
      p.candidates.push_back(decode_round(p, log, llr_table, table_name));
    endfunction

    // A table change while a job's outcome is still open adds the new table as a candidate
    function void table_committed(ndb_job_pred p);
      int unsigned t;
      int llr_table[WIDE_ENTRIES];
      if (p.state != J_DECIDE || p.last_log == null || p.last_log.status != ST_OK) return;
      t = regs.table_index(p.job.die, p.job.page_type, p.last_log.req.sense_count);
      llr_table = regs.llr_active[t];
      add_candidate(p, p.last_log, llr_table, "changed later");
    endfunction

    // Put a refit into the active table; the previous table stays a candidate until released
    function void hold_refit(ndb_job_pred p, ndb_outcome o, longint now);
      int unsigned t = o.refit_table;
      p.refit_held = 1;
      p.refit_held_table = t;
      p.refit_held_time = now;
      p.refit_saved = regs.llr_active[t];
      regs.llr_previous[t] = regs.llr_active[t];
      regs.llr_active[t] = o.refit_entries;
      regs.refit_open[t] = 1;
    endfunction

    // The job's outcome is known: keep or undo a held refit. A firmware commit
    // of the table since the hold stays in force, since no refit was applied
    // when the outcome has none. With a kept refit, the block can have applied
    // the refit before or after that commit, so the refit stays a candidate.
    function void release_refit(ndb_job_pred p, ndb_outcome o, longint now);
      int unsigned t = p.refit_held_table;
      bit kept = o.kind == O_OUTPUT && o.soft_decode && !o.refit_skip;
      bit committed = regs.commit_time[t] >= p.refit_held_time;
      if (!p.refit_held) return;
      p.refit_held = 0;
      regs.refit_open[t] = 0;
      if (!kept && !committed) regs.llr_active[t] = p.refit_saved;
      else if (!kept) regs.llr_previous[t] = p.refit_saved;
      else if (committed && regs.llr_active[t] != o.refit_entries) begin
        regs.llr_alternate[t]   = o.refit_entries;
        regs.alternate_valid[t] = 1;
      end
      regs.commit_time[t] = now;
    endfunction

    // A decode shows which table was in force after a refit and a commit raced
    function void settle_alternate(ndb_job_pred p, ndb_outcome o);
      int unsigned t;
      if (!o.decoded || p.last_log == null) return;
      t = regs.table_index(p.job.die, p.job.page_type, p.last_log.req.sense_count);
      if (!regs.alternate_valid[t] || p.last_log.planes_done <= regs.commit_time[t] + commit_window)
        return;

      // Decide nothing when a candidate of another table shows the same
      foreach (p.candidates[i]) begin
        ndb_outcome other = p.candidates[i];
        if (other != o && other.table_used != o.table_used && other.kind == o.kind &&
            other.rec == o.rec && other.next_offset == o.next_offset &&
            other.next_sense == o.next_sense)
          return;
      end
      if (o.table_used == regs.llr_alternate[t]) begin
        regs.llr_active[t] = regs.llr_alternate[t];
        regs.alternate_valid[t] = 0;
      end else if (o.table_used == regs.llr_active[t]) regs.alternate_valid[t] = 0;
    endfunction

    // Make an outcome the job's history
    function void apply(ndb_job_pred p, ndb_outcome o);
      p.rec[p.rounds_used-1] = o.rec;
      p.rec_mask[p.rounds_used-1] = o.rec_mask;
      p.final_outcome = o;
      p.candidates.delete();
      p.best_valid  = o.best_valid;
      p.best_offset = o.best_offset;
      p.best_synd   = o.best_synd;
      case (o.kind)
        O_NEXT: begin
          p.retry_index = o.next_index;
          p.tried[o.next_index] = 1;
          p.next_offset = o.next_offset;
          p.next_sense = o.next_sense;
          p.state = J_ROUND;
        end
        O_OUTPUT:  p.state = J_OUTPUT;
        O_ERASED:  p.state = J_ERASED;
        O_REBUILD: p.state = J_REBUILD;
        default: begin
          p.state  = J_ESCALATE;
          p.reason = ESC_LADDER;
        end
      endcase
    endfunction
    // Escalation report words 0 to 35 as predicted
    function void report_words(ndb_job_pred p, int slot, ref bit [31:0] words[36],
                               ref bit [31:0] masks[36]);
      ndb_job j = p.job;
      for (int w = 0; w < 36; w++) begin
        words[w] = 0;
        masks[w] = '1;
      end
      words[0] = {4'(p.rounds_used), 4'(p.reason), 2'b00, 6'(slot), j.host_tag};
      words[1] = {
        j.stripe_mask, j.parity_die, 3'b000, j.rebuild_en, j.cw_index, j.page_type, j.die
      };
      words[2] = {8'h00, j.row};
      words[3] = j.lba[31:0];
      words[4] = j.lba[63:32];
      words[5] = {j.app_mask, j.app_tag};
      words[6] = j.data_addr[31:0];
      words[7] = j.data_addr[63:32];
      words[8] = j.meta_addr[31:0];
      words[9] = j.meta_addr[63:32];
      for (int r = 0; r < MAX_ROUNDS; r++) begin
        if (r < p.rounds_used) begin
          words[12+2*r] = p.rec[r][31:0];
          words[13+2*r] = p.rec[r][63:32];
          masks[12+2*r] = p.rec_mask[r][31:0];
          masks[13+2*r] = p.rec_mask[r][63:32];
        end
      end
    endfunction
  endclass

endpackage
