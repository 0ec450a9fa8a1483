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
    CNT_COUNT
  } counter_e;

  localparam int unsigned IRQ_CPL = 0;
  localparam int unsigned IRQ_ESC = 1;
  localparam int unsigned IRQ_DP = 2;
  localparam int unsigned IRQ_XFER = 3;
  localparam int unsigned IRQ_MISCORRECT = 4;
  localparam int unsigned IRQ_STALE = 5;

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
    byte                retry_table      [ 3][16];
    int                 llr_shadow       [ ] [ 8];
    int                 llr_active       [ ] [ 8];
    int                 llr_previous     [ ] [ 8];
    longint             commit_time      [];

    function new(int unsigned cores, int unsigned jobs, int unsigned dies,
                 int unsigned esc_entries);
      num_cores = cores;
      num_jobs = jobs;
      num_dies = dies;
      num_esc = esc_entries;
      llr_shadow = new[dies * 9];
      llr_active = new[dies * 9];
      llr_previous = new[dies * 9];
      commit_time = new[dies * 9];
      reset();
    endfunction

    // Default LLR of a bin for a sense count
    static function int default_llr(int sense_count, int bin);
      int magnitude;
      bit hard = bin[0];
      bit [1:0] soft_bits = 2'(bin >> 1);
      if (sense_count == 1) magnitude = 12;
      else if (sense_count == 2) magnitude = soft_bits[0] ? 14 : 4;
      else magnitude = (soft_bits == 2'b00) ? 2 : (soft_bits == 2'b01) ? 7 : 15;
      return hard ? -magnitude : magnitude;
    endfunction

    function void reset();
      ctrl = 32'h6;
      iter_cap = 32'h1F;
      offsets = 32'h1;
      erased_threshold = 32'h40;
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
      for (int t = 0; t < num_dies * 9; t++) begin
        for (int b = 0; b < 8; b++) begin
          llr_shadow[t][b]   = default_llr(t % 3 + 1, b);
          llr_active[t][b]   = llr_shadow[t][b];
          llr_previous[t][b] = llr_shadow[t][b];
        end
        commit_time[t] = -1000000;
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
      return (die * 3 + page_type) * 3 + sense_count - 1;
    endfunction

    // Mapped or not, and for a write whether it is writable
    function bit mapped(bit [15:0] addr, bit write);
      if (addr[1:0] != 0) return 0;
      if (addr >= R_ESC_RING) return !write && addr < R_ESC_RING + 16'(256 * num_esc);
      if (addr >= R_LLR_TABLE) return addr < R_LLR_TABLE + 16'(8 * 9 * num_dies);
      if (addr >= R_RETRY_TABLE) return addr < R_RETRY_TABLE + 16'h30;
      if (addr >= R_DECODES0) return !write && addr < R_DECODES0 + 16'(8 * num_cores);
      if (addr >= R_COUNTERS) return !write && addr <= R_COUNTERS + 16'h2C;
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
      if (addr >= R_LLR_TABLE && addr < R_LLR_TABLE + 16'(8 * 9 * num_dies)) begin
        int t = (addr - R_LLR_TABLE) / 8;
        int first = ((addr - R_LLR_TABLE) % 8) / 4 * 4;
        bit [31:0] value = 0;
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
        R_CTRL: return ctrl & 32'h7;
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
        R_IRQ_ENABLE: return irq_enable & 32'h3F;
        R_LLR_COMMIT, R_CNT_CLEAR: return 0;
        default: begin
          known = 0;
          return 0;
        end
      endcase
    endfunction

    // Apply a firmware write that the block accepted
    function void write(bit [15:0] addr, bit [31:0] data, longint now);
      if (addr >= R_LLR_TABLE && addr < R_LLR_TABLE + 16'(8 * 9 * num_dies)) begin
        int t = (addr - R_LLR_TABLE) / 8;
        int first = ((addr - R_LLR_TABLE) % 8) / 4 * 4;
        for (int k = 0; k < 4; k++) begin
          int value = int'($signed(data[8*k+:5]));
          llr_shadow[t][first+k] = (value == -16) ? -15 : value;
        end
        return;
      end
      if (addr >= R_RETRY_TABLE && addr < R_RETRY_TABLE + 16'h30) begin
        int p = (addr - R_RETRY_TABLE) / 16;
        int first = ((addr - R_RETRY_TABLE) % 16) / 4 * 4;
        for (int k = 0; k < 4; k++) retry_table[p][first+k] = byte'(data[8*k+:8]);
        return;
      end
      case (addr)
        R_CTRL: ctrl = data & 32'h7;
        R_ITER_CAP: iter_cap = data & 32'h1F;
        R_OFFSETS: offsets = data & 32'hF0F;
        R_ERASED_THRESHOLD: erased_threshold = data & 32'hFFFF;
        R_ROUND_TIMEOUT: round_timeout = data;
        R_RETRY_CTRL: retry_ctrl = {data[31:16], 12'h0, (data[3:0] > 9) ? 4'd9 : data[3:0]};
        R_CPL_BASE_LO: cpl_base_lo = data & 32'hFFFF_FFF0;
        R_CPL_BASE_HI: cpl_base_hi = data;
        R_CPL_SIZE: cpl_size = data & 32'hFFFF;
        R_CPL_HEAD: cpl_head = data & 32'hFFFF;
        R_ESC_HEAD: esc_head = data & 32'h1F;
        R_IRQ_ENABLE: irq_enable = data & 32'h3F;
        R_LLR_COMMIT: begin
          int t = data[7:0];
          if (t < num_dies * 9) begin
            llr_previous[t] = llr_active[t];
            llr_active[t]   = llr_shadow[t];
            commit_time[t]  = now;
          end
        end
        default: ;
      endcase
    endfunction
  endclass

  typedef enum int {
    O_NEXT,
    O_OUTPUT,
    O_ERASED,
    O_ESCALATE
  } outcome_e;

  // What one settled round leads to
  class ndb_outcome;
    outcome_e           kind;
    int unsigned        next_index;
    bit          [63:0] rec;
    bit          [63:0] rec_mask;
    bit                 decoded;
    bit                 converged;
    bit                 miscorrection;
    bit                 erased;
    int unsigned        iterations;
    int unsigned        synd_weight;
    int unsigned        check;
    string              table_name;
    payload_t           decoded_payload;
  endclass

  typedef enum int {
    J_ROUND,     // next request expected
    J_WAIT,      // request out, round not settled
    J_DECIDE,    // round settled, outcome not yet seen
    J_OUTPUT,    // data and completion expected
    J_ERASED,    // erased completion expected
    J_ESCALATE,  // escalation report expected
    J_DONE
  } job_state_e;

  // Prediction for one accepted job
  class ndb_job_pred;
    ndb_job              job;
    job_state_e          state;
    int unsigned         rounds_used;
    int unsigned         retry_index;
    int unsigned         reason;
    bit           [63:0] rec                 [MAX_ROUNDS];
    bit           [63:0] rec_mask            [MAX_ROUNDS];
    ndb_outcome          candidates          [         $];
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
    int unsigned         data_written[bit                  [63:0]];
    int unsigned         data_bursts_pending;
    longint              last_data_b;
  endclass

  class ndb_ref_model;
    ndb_reg_mirror regs;
    ndb_dec_model  dec;
    longint        commit_window;
    int unsigned   decodes_run;

    function new(ndb_reg_mirror mirror);
      regs = mirror;
      dec = new();
      commit_window = 64;
      decodes_run = 0;
    endfunction

    function int self_check();
      return dec.self_check();
    endfunction

    // Round record field masks
    static function bit [63:0] rec_fields(int offset, int sense, int status, int ones,
                                          int iterations, int synd, bit converged, int check,
                                          bit erased);
      bit [63:0] value = 0;
      value[7:0] = 8'(offset);
      value[9:8] = 2'(sense);
      value[13:10] = 4'(status);
      value[29:14] = 16'(ones);
      value[35:30] = 6'(iterations);
      value[47:36] = 12'(synd);
      value[48] = converged;
      value[51:49] = 3'(check);
      value[52] = erased;
      value[53] = 1;
      return value;
    endfunction

    // Offset of a retry index for a job
    function int offset_of(ndb_job_pred p, int unsigned index);
      return int'(regs.retry_table[p.job.page_type][index]);
    endfunction

    // Decode a settled hard round with one LLR llr_table
    function ndb_outcome decode_round(ndb_job_pred p, ndb_round_log log, const ref int llr_table[8],
                                      input string table_name);
      ndb_outcome o = new();
      int unsigned ones = plane_ones(log.planes[0]);
      int unsigned zeros = CW_BITS - ones;
      int offset = int'(log.req.offset);
      o.table_name = table_name;
      o.decoded = 0;
      o.converged = 0;
      o.miscorrection = 0;
      o.erased = 0;
      o.iterations = 0;
      o.synd_weight = 0;
      o.check = CHK_NONE;
      o.rec_mask = '1;
      if (log.status != ST_OK) begin
        // Fields after the transfer status are not fixed for a failed transfer
        o.rec = rec_fields(offset, log.req.sense_count, log.status, 0, 0, 0, 0, 0, 0);
        o.rec_mask = 64'hFFF0_0000_0000_3FFF;
        if (p.rounds_used < MAX_ROUNDS) begin
          o.kind = O_NEXT;
          o.next_index = p.retry_index;
        end else begin
          o.kind = O_ESCALATE;
        end
        return o;
      end
      if (zeros <= regs.erased_threshold) begin
        o.erased = 1;
        o.kind = O_ERASED;
        o.rec = rec_fields(offset, log.req.sense_count, ST_ERASED, ones, 0, 0, 0, 0, 1);
        return o;
      end

      // Map the hard plane and decode
      for (int c = 0; c < COLUMNS; c++) begin
        for (int i = 0; i < Z; i++) dec.llr[c][i] = byte'(llr_table[{2'b00, log.planes[0][c][i]}]);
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
      end
      o.rec = rec_fields(
          offset,
          log.req.sense_count,
          ST_OK,
          ones,
          o.iterations,
          o.synd_weight,
          o.converged,
          o.check,
          0
      );
      if (o.converged && o.check == CHK_PASS) begin
        o.kind = O_OUTPUT;
      end else if (p.retry_index < regs.retry_count() && p.rounds_used <= 9) begin
        o.kind = O_NEXT;
        o.next_index = p.retry_index + 1;
      end else begin
        o.kind = O_ESCALATE;
      end
      return o;
    endfunction

    // Candidate outcomes of a settled round, one for each llr_table that the mapping pass could have used
    function void settle(ndb_job_pred p, ndb_round_log log, longint now);
      int unsigned t = regs.table_index(p.job.die, p.job.page_type, log.req.sense_count);
      int llr_table[8];
      p.candidates.delete();
      p.last_log = log;
      llr_table  = regs.llr_active[t];
      p.candidates.push_back(decode_round(p, log, llr_table, "active"));
      if (log.status == ST_OK && now - regs.commit_time[t] < commit_window) begin
        llr_table = regs.llr_previous[t];
        p.candidates.push_back(decode_round(p, log, llr_table, "previous"));
      end
      p.state = J_DECIDE;
    endfunction

    // A commit while a job's outcome is still open adds the new llr_table as a candidate
    function void table_committed(ndb_job_pred p);
      int unsigned t;
      int llr_table[8];
      if (p.state != J_DECIDE || p.last_log == null || p.last_log.status != ST_OK) return;
      t = regs.table_index(p.job.die, p.job.page_type, p.last_log.req.sense_count);
      llr_table = regs.llr_active[t];
      p.candidates.push_back(decode_round(p, p.last_log, llr_table, "committed later"));
    endfunction

    // Make an outcome the job's history
    function void apply(ndb_job_pred p, ndb_outcome o);
      p.rec[p.rounds_used-1] = o.rec;
      p.rec_mask[p.rounds_used-1] = o.rec_mask;
      p.final_outcome = o;
      p.candidates.delete();
      case (o.kind)
        O_NEXT: begin
          p.retry_index = o.next_index;
          p.state = J_ROUND;
        end
        O_OUTPUT: p.state = J_OUTPUT;
        O_ERASED: p.state = J_ERASED;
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
