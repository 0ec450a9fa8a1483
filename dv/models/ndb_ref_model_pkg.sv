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
  localparam bit [15:0] R_CELL_TYPE = 16'h04C;
  localparam bit [15:0] R_FEATURES = 16'h050;
  localparam bit [15:0] R_BLOCK_ROWS = 16'h054;
  localparam bit [15:0] R_COUNTERS = 16'h100;
  localparam bit [15:0] R_DECODES0 = 16'h140;
  localparam bit [15:0] R_RETRY_TABLE = 16'h400;
  localparam bit [15:0] R_LLR_TABLE = 16'h800;
  localparam bit [15:0] R_LLR_TABLE4 = 16'h2000;
  localparam bit [15:0] R_ESC_RING = 16'h1000;
  localparam bit [15:0] R_QLC_LLR_TABLE = 16'h3000;
  localparam bit [15:0] R_QLC_LLR_TABLE4 = 16'h3800;
  localparam bit [15:0] R_NBR_LLR_TABLE = 16'h4000;
  localparam bit [15:0] R_NBR_LLR_TABLE4 = 16'h4800;

  // Escalation reason of page type 3 on a die sampled as TLC
  localparam int unsigned ESC_PAGE_TYPE = 6;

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
  localparam int unsigned PAGE_KINDS = 7;
  localparam int unsigned TLC_PAGE_KINDS = 3;
  localparam int unsigned QLC_PAGE_TYPES = 4;
  localparam bit [15:0] RETRY_KIND_BYTES = 16'h40;

  // LLR tables: short ones for sense counts 1 to 3, wide ones for sense count 4
  localparam int unsigned SHORT_ENTRIES = 8;
  localparam int unsigned WIDE_ENTRIES = 16;
  localparam int unsigned SHORT_TABLE_BYTES = 8;
  localparam int unsigned WIDE_TABLE_BYTES = 16;
  localparam int unsigned WIDE_SENSE = 4;
  localparam int unsigned COMMIT_WIDE_BIT = 8;
  localparam int unsigned COMMIT_QLC_BIT = 9;

  // Tables of one die: TLC short and wide, QLC short and wide
  localparam int unsigned TLC_SHORT_PER_DIE = 9;
  localparam int unsigned TLC_WIDE_PER_DIE = 3;
  localparam int unsigned QLC_SHORT_PER_DIE = 12;
  localparam int unsigned QLC_WIDE_PER_DIE = 4;

  // Neighbor tables: 16 entries at sense count 3, 32 at sense count 4, one
  // of each for every page kind of a die
  localparam int unsigned NBR_SHORT_ENTRIES = 16;
  localparam int unsigned NBR_ENTRIES = 32;
  localparam int unsigned NBR_SHORT_BYTES = 16;
  localparam int unsigned NBR_WIDE_BYTES = 32;
  localparam int unsigned NBR_MIN_CELLS = 64;
  localparam int unsigned COMMIT_NBR_BIT = 10;

  // CTRL bits and BLOCK_ROWS
  localparam int unsigned CTRL_NEIGHBOR = 4;
  localparam bit [31:0] CTRL_MASK = 32'h1F;
  localparam bit [31:0] CTRL_MASK_PLAIN = 32'hF;
  localparam int unsigned BLOCK_ROWS_MAX = 24;
  localparam int unsigned BLOCK_ROWS_RESET = 8;

  // ERASED_THRESHOLD writes that the register mirror remembers
  localparam int unsigned THRESHOLD_HISTORY = 16;

  // Soft reads kept for step 2 by the deepest soft read of a job
  function automatic int unsigned soft_reads_kept(int deepest);
    return deepest - 1;
  endfunction

  // Escalation report: words written, the first offset word and the first neighbor word
  localparam int unsigned REPORT_WORDS = 60;
  localparam int unsigned REPORT_OFFSETS = 36;
  localparam int unsigned REPORT_NEIGHBOR = 48;

  // Neighbor word layout
  localparam int unsigned NBR_WORD_ROUND = 16;
  localparam int unsigned NBR_WORD_ERASED = 17;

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

  // Fields of a round record that a data-path error in mapping fixes: entry,
  // sense, status, and the erased, valid and zero bits
  localparam bit [63:0] REC_FAILED_MASK = 64'hFFE0_0000_0000_7FFF;

  // Fields of a round record that a failure on the channel fixes: those, and
  // the ones count of a hard plane that arrived intact before the round ended
  localparam bit [63:0] REC_CHANNEL_MASK = 64'hFFE0_0000_7FFF_FFFF;

  // Register values that the recovery depends on, as firmware wrote them
  // Store one firmware word of four entries in a shadow table. A table that
  // fails its CRC-32C keeps only the entries written, and every other entry
  // reads 0. Returns 1 for such a repair.
  class ndb_table_row #(int unsigned ENTRIES = WIDE_ENTRIES);
    static function bit store(inout int row[ENTRIES], inout bit bad, input int first,
                              input bit [31:0] data);
      bit repaired = bad;
      if (bad) begin
        foreach (row[b]) row[b] = 0;
        bad = 0;
      end
      for (int k = 0; k < 4; k++) begin
        int value = int'($signed(data[8*k+:5]));
        row[first+k] = (value == -16) ? -15 : value;
      end
      return repaired;
    endfunction
  endclass

  class ndb_reg_mirror;
    int unsigned        num_cores;
    int unsigned        num_jobs;
    int unsigned        num_dies;
    int unsigned        num_esc;

    // The block has the neighbor read: CTRL bit 4, BLOCK_ROWS and the
    // neighbor tables, as FEATURES bit 2 says
    bit                 neighbor_read;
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
    bit          [15:0] cell_type;
    bit          [31:0] block_rows;
    // Retry entries as they read back, and the word each last write replaced
    bit          [31:0] retry_table      [PAGE_KINDS][RETRY_ENTRIES];
    bit          [31:0] retry_before     [PAGE_KINDS][RETRY_ENTRIES];
    longint             retry_time       [PAGE_KINDS][RETRY_ENTRIES];
    // TLC short tables from 0, then TLC wide, QLC short and QLC wide tables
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

    // Neighbor tables: sense count 3 from 0, then sense count 4
    int                 nbr_shadow       [ ] [NBR_ENTRIES];
    int                 nbr_active       [ ] [NBR_ENTRIES];
    int                 nbr_previous     [ ] [NBR_ENTRIES];
    longint             nbr_commit_time  [];
    bit                 nbr_refit_open   [];
    bit                 nbr_shadow_bad   [];
    bit                 nbr_active_bad   [];

    // A kept neighbor refit and a commit of its table: the refit may be last
    int                 nbr_alternate    [ ] [NBR_ENTRIES];
    bit                 nbr_alternate_valid [];

    // ERASED_THRESHOLD writes, newest last: the value each one replaced and
    // the edge that sampled its PREADY, -1 until the firmware model knows it
    bit          [31:0] threshold_before [$];
    longint             threshold_edge   [$];

    // CELL_TYPE writes in the same form
    bit          [15:0] cell_before      [$];
    longint             cell_edge        [$];

    function new(int unsigned cores, int unsigned jobs, int unsigned dies,
                 int unsigned esc_entries);
      num_cores = cores;
      num_jobs = jobs;
      num_dies = dies;
      num_esc = esc_entries;
      neighbor_read = 1;
      llr_shadow = new[table_count()];
      llr_active = new[table_count()];
      llr_previous = new[table_count()];
      commit_time = new[table_count()];
      refit_open = new[table_count()];
      llr_alternate = new[table_count()];
      alternate_valid = new[table_count()];
      shadow_bad = new[table_count()];
      active_bad = new[table_count()];
      nbr_shadow = new[nbr_count()];
      nbr_active = new[nbr_count()];
      nbr_previous = new[nbr_count()];
      nbr_commit_time = new[nbr_count()];
      nbr_refit_open = new[nbr_count()];
      nbr_shadow_bad = new[nbr_count()];
      nbr_active_bad = new[nbr_count()];
      nbr_alternate = new[nbr_count()];
      nbr_alternate_valid = new[nbr_count()];
      reset();
    endfunction

    // TLC short tables, the first table set
    function int unsigned short_count();
      return num_dies * TLC_SHORT_PER_DIE;
    endfunction

    function int unsigned tlc_count();
      return num_dies * (TLC_SHORT_PER_DIE + TLC_WIDE_PER_DIE);
    endfunction

    function int unsigned qlc_short_count();
      return num_dies * QLC_SHORT_PER_DIE;
    endfunction

    function int unsigned table_count();
      return tlc_count() + num_dies * (QLC_SHORT_PER_DIE + QLC_WIDE_PER_DIE);
    endfunction

    function bit is_qlc_table(int unsigned table_id);
      return table_id >= tlc_count();
    endfunction

    function bit is_wide(int unsigned table_id);
      if (is_qlc_table(table_id)) return table_id >= tlc_count() + qlc_short_count();
      return table_id >= short_count();
    endfunction

    // Index of a table within its set, as LLR_COMMIT names it
    function int unsigned set_index(int unsigned table_id);
      if (!is_qlc_table(table_id)) return is_wide(table_id) ? table_id - short_count() : table_id;
      return is_wide(table_id) ? table_id - tlc_count() - qlc_short_count() :
          table_id - tlc_count();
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

    // Sense count of a table; a QLC table has the defaults of its sense count
    function int sense_of(int unsigned table_id);
      return is_wide(table_id) ? WIDE_SENSE : set_index(table_id) % 3 + 1;
    endfunction

    function int unsigned entries_of(int unsigned table_id);
      return is_wide(table_id) ? WIDE_ENTRIES : SHORT_ENTRIES;
    endfunction

    // Neighbor tables of one sense count, and of both
    function int unsigned nbr_set_count();
      return num_dies * PAGE_KINDS;
    endfunction

    function int unsigned nbr_count();
      return 2 * nbr_set_count();
    endfunction

    function bit nbr_is_wide(int unsigned nbr_id);
      return nbr_id >= nbr_set_count();
    endfunction

    function int unsigned nbr_entries_of(int unsigned nbr_id);
      return nbr_is_wide(nbr_id) ? NBR_ENTRIES : NBR_SHORT_ENTRIES;
    endfunction

    // Neighbor table of a die, page kind and sense count, 3 or 4
    function int unsigned nbr_index(int die, int kind, int sense_count);
      return (sense_count == WIDE_SENSE ? nbr_set_count() : 0) + die * PAGE_KINDS + kind;
    endfunction

    // Reset entry of a neighbor table, by sense count
    static function int nbr_default(int sense_count, int entry);
      int short_values[NBR_SHORT_ENTRIES] = '{
          4, 1, 8, -2, 14, -9, 14, -9, -1, -4, 2, -8, 9, -14, 9, -14
      };
      int wide_low[SHORT_ENTRIES] = '{4, 2, 6, -1, 15, -10, 9, -4};
      int wide_high[SHORT_ENTRIES] = '{-2, -4, 1, -6, 10, -15, 4, -9};
      bit high = entry >= WIDE_ENTRIES;
      int bin = entry % WIDE_ENTRIES;
      if (sense_count != WIDE_SENSE) return (entry < NBR_SHORT_ENTRIES) ? short_values[entry] : 0;
      if (bin < SHORT_ENTRIES) return high ? wide_high[bin] : wide_low[bin];
      if (high) return bin[0] ? -15 : 10;
      return bin[0] ? -10 : 15;
    endfunction

    // Neighbor table and first entry of a register, or -1 outside both windows
    function int nbr_of_addr(bit [15:0] addr, output int first);
      first = 0;
      if (addr >= R_NBR_LLR_TABLE && int'(addr) < int'(R_NBR_LLR_TABLE) + NBR_SHORT_BYTES *
          nbr_set_count()) begin
        first = ((addr - R_NBR_LLR_TABLE) % NBR_SHORT_BYTES) / 4 * 4;
        return (addr - R_NBR_LLR_TABLE) / NBR_SHORT_BYTES;
      end
      if (addr >= R_NBR_LLR_TABLE4 && int'(addr) < int'(R_NBR_LLR_TABLE4) + NBR_WIDE_BYTES *
          nbr_set_count()) begin
        first = ((addr - R_NBR_LLR_TABLE4) % NBR_WIDE_BYTES) / 4 * 4;
        return nbr_set_count() + (addr - R_NBR_LLR_TABLE4) / NBR_WIDE_BYTES;
      end
      return -1;
    endfunction

    function bit [15:0] nbr_addr(int unsigned nbr_id, int first);
      if (nbr_is_wide(nbr_id))
        return R_NBR_LLR_TABLE4 + 16'(NBR_WIDE_BYTES * (nbr_id - nbr_set_count()) + first);
      return R_NBR_LLR_TABLE + 16'(NBR_SHORT_BYTES * nbr_id + first);
    endfunction

    // LLR_COMMIT value that copies a neighbor table
    function bit [31:0] nbr_commit_value(int unsigned nbr_id);
      bit [31:0] value = 32'(nbr_is_wide(nbr_id) ? nbr_id - nbr_set_count() : nbr_id);
      value[COMMIT_WIDE_BIT] = nbr_is_wide(nbr_id);
      value[COMMIT_NBR_BIT]  = 1;
      return value;
    endfunction

    // Neighbor table that an LLR_COMMIT value with bit 10 set copies, or -1
    function int nbr_commit_target(bit [31:0] data);
      int unsigned index = data[7:0];
      if (index >= nbr_set_count()) return -1;
      return data[COMMIT_WIDE_BIT] ? int'(nbr_set_count() + index) : int'(index);
    endfunction

    function bit [31:0] ctrl_mask();
      return neighbor_read ? CTRL_MASK : CTRL_MASK_PLAIN;
    endfunction

    // Last row of its block by the BLOCK_ROWS value held now
    function bit last_row(bit [23:0] row);
      bit [23:0] low = 24'((32'(1) << block_rows[4:0]) - 1);
      return (row & low) == low;
    endfunction

    // Whether a job accepted now may run the neighbor read
    function bit neighbor_allowed(bit [23:0] row);
      return neighbor_read && ctrl[CTRL_NEIGHBOR] && !last_row(row);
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
      cell_type = 0;
      block_rows = BLOCK_ROWS_RESET;
      cell_before.delete();
      cell_edge.delete();
      for (int kind = 0; kind < PAGE_KINDS; kind++) begin
        for (int e = 0; e < RETRY_ENTRIES; e++) begin
          retry_table[kind][e]  = retry_reset_word(kind, e);
          retry_before[kind][e] = retry_table[kind][e];
          retry_time[kind][e]   = -1000000;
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
      for (int t = 0; t < nbr_count(); t++) begin
        int sense = nbr_is_wide(t) ? WIDE_SENSE : 3;
        for (int b = 0; b < NBR_ENTRIES; b++) begin
          nbr_shadow[t][b]   = nbr_default(sense, b);
          nbr_active[t][b]   = nbr_shadow[t][b];
          nbr_previous[t][b] = nbr_shadow[t][b];
        end
        nbr_commit_time[t] = -1000000;
        nbr_refit_open[t]  = 0;
        nbr_shadow_bad[t]  = 0;
        nbr_active_bad[t]  = 0;
        nbr_alternate_valid[t] = 0;
      end
    endfunction

    function int unsigned build_value();
      return num_cores | (num_jobs << 8) | (num_dies << 16) | (num_esc << 24);
    endfunction

    function int unsigned retry_count();
      return retry_ctrl[3:0];
    endfunction

    // Page kind of a cell type and page type: TLC 0 to 2, QLC 3 to 6
    static function int kind_of(bit qlc, int page_type);
      return qlc ? int'(TLC_PAGE_KINDS) + page_type : page_type;
    endfunction

    // State boundary of read threshold k of a page kind, 0 where it has none
    static function int boundary_of(int kind, int k);
      int boundaries[PAGE_KINDS][THRESHOLDS] = '{
          '{4, 0, 0, 0},
          '{2, 6, 0, 0},
          '{1, 3, 5, 7},
          '{1, 4, 6, 11},
          '{3, 7, 9, 13},
          '{5, 10, 12, 15},
          '{2, 8, 14, 0}
      };
      if (kind < 0 || kind >= PAGE_KINDS || k < 0 || k >= THRESHOLDS) return 0;
      return boundaries[kind][k];
    endfunction

    // Bytes of a retry entry that its page kind has
    static function bit [31:0] threshold_bytes(int kind);
      bit [31:0] bytes = 0;
      for (int k = 0; k < THRESHOLDS; k++) if (boundary_of(kind, k) != 0) bytes[8*k+:8] = 8'hFF;
      return bytes;
    endfunction

    // Reset entry e from r = (-1)^e x 4 x ceil(e / 2): r on every TLC
    // threshold, 2 r b / 15 to the nearest integer on a QLC threshold at
    // boundary b. The magnitude is rounded, since no value falls halfway.
    static function bit [31:0] retry_reset_word(int kind, int e);
      int magnitude = 4 * ((e + 1) / 2);
      bit [31:0] word = 0;
      for (int k = 0; k < THRESHOLDS; k++) begin
        int b = boundary_of(kind, k);
        int offset = (kind < TLC_PAGE_KINDS) ? magnitude : (4 * magnitude * b + 15) / 30;
        if (e % 2 == 1) offset = -offset;
        if (b != 0) word[8*k+:8] = 8'(offset);
      end
      return word;
    endfunction

    // Page kind and entry of a retry table register, or -1 outside the table
    static function int retry_of_addr(bit [15:0] addr, output int entry);
      entry = 0;
      if (addr < R_RETRY_TABLE || int'(addr) >= int'(R_RETRY_TABLE) + PAGE_KINDS * RETRY_KIND_BYTES)
        return -1;
      entry = ((addr - R_RETRY_TABLE) % RETRY_KIND_BYTES) / 4;
      return (addr - R_RETRY_TABLE) / RETRY_KIND_BYTES;
    endfunction

    static function bit [15:0] retry_addr(int kind, int entry);
      return R_RETRY_TABLE + 16'(RETRY_KIND_BYTES * kind + 4 * entry);
    endfunction

    // Whether a copy of an entry taken at or after since can be the word
    // given: the entry now, or the one it held before a write after since
    function bit retry_copy_fits(int kind, int entry, bit [31:0] word, longint since);
      if (word == retry_table[kind][entry]) return 1;
      return retry_time[kind][entry] >= since && word == retry_before[kind][entry];
    endfunction

    function bit [63:0] cpl_base();
      return {cpl_base_hi, cpl_base_lo[31:4], 4'h0};
    endfunction

    // Table of a die, page type and sense count, of the cell type given
    function int unsigned table_index(int die, int page_type, int sense_count, bit qlc = 0);
      if (qlc && sense_count == WIDE_SENSE)
        return tlc_count() + qlc_short_count() + die * QLC_PAGE_TYPES + page_type;
      if (qlc) return tlc_count() + (die * QLC_PAGE_TYPES + page_type) * 3 + sense_count - 1;
      if (sense_count == WIDE_SENSE) return short_count() + die * 3 + page_type;
      return (die * 3 + page_type) * 3 + sense_count - 1;
    endfunction

    function int unsigned qlc_table_index(int die, int page_type, int sense_count);
      return table_index(die, page_type, sense_count, 1);
    endfunction

    // Table and first entry of a table register, or -1 outside the four
    // windows. The windows never overlap, so ambiguous stays clear.
    function int table_of_addr(bit [15:0] addr, output int first, output bit ambiguous);
      int unsigned tlc_wide = num_dies * TLC_WIDE_PER_DIE;
      int unsigned qlc_wide = num_dies * QLC_WIDE_PER_DIE;
      bit in_short = addr >= R_LLR_TABLE &&
          int'(addr) < int'(R_LLR_TABLE) + SHORT_TABLE_BYTES * short_count();
      bit in_wide = addr >= R_LLR_TABLE4 && addr < R_QLC_LLR_TABLE &&
          int'(addr) < int'(R_LLR_TABLE4) + WIDE_TABLE_BYTES * tlc_wide;
      bit in_qlc_short = addr >= R_QLC_LLR_TABLE && addr < R_QLC_LLR_TABLE4 &&
          int'(addr) < int'(R_QLC_LLR_TABLE) + SHORT_TABLE_BYTES * qlc_short_count();
      bit in_qlc_wide = addr >= R_QLC_LLR_TABLE4 &&
          int'(addr) < int'(R_QLC_LLR_TABLE4) + WIDE_TABLE_BYTES * qlc_wide;
      ambiguous = int'(in_short) + int'(in_wide) + int'(in_qlc_short) + int'(in_qlc_wide) > 1;
      first = 0;
      if (in_short) begin
        first = ((addr - R_LLR_TABLE) % SHORT_TABLE_BYTES) / 4 * 4;
        return (addr - R_LLR_TABLE) / SHORT_TABLE_BYTES;
      end
      if (in_wide) begin
        first = ((addr - R_LLR_TABLE4) % WIDE_TABLE_BYTES) / 4 * 4;
        return short_count() + (addr - R_LLR_TABLE4) / WIDE_TABLE_BYTES;
      end
      if (in_qlc_short) begin
        first = ((addr - R_QLC_LLR_TABLE) % SHORT_TABLE_BYTES) / 4 * 4;
        return tlc_count() + (addr - R_QLC_LLR_TABLE) / SHORT_TABLE_BYTES;
      end
      if (in_qlc_wide) begin
        first = ((addr - R_QLC_LLR_TABLE4) % WIDE_TABLE_BYTES) / 4 * 4;
        return tlc_count() + qlc_short_count() + (addr - R_QLC_LLR_TABLE4) / WIDE_TABLE_BYTES;
      end
      return -1;
    endfunction

    // Register address of the entries of a table from first on
    function bit [15:0] table_addr(int unsigned table_id, int first);
      int unsigned index = set_index(table_id);
      bit [15:0] base;
      int unsigned bytes = is_wide(table_id) ? WIDE_TABLE_BYTES : SHORT_TABLE_BYTES;
      if (is_qlc_table(table_id)) base = is_wide(table_id) ? R_QLC_LLR_TABLE4 : R_QLC_LLR_TABLE;
      else base = is_wide(table_id) ? R_LLR_TABLE4 : R_LLR_TABLE;
      return base + 16'(bytes * index + first);
    endfunction

    // LLR_COMMIT value that copies a table
    function bit [31:0] commit_value(int unsigned table_id);
      bit [31:0] value = 32'(set_index(table_id));
      value[COMMIT_WIDE_BIT] = is_wide(table_id);
      value[COMMIT_QLC_BIT]  = is_qlc_table(table_id);
      return value;
    endfunction

    // Short table window below the escalation ring, or the wide table window
    function bit in_table_window(bit [15:0] addr);
      return (addr >= R_LLR_TABLE && addr < R_ESC_RING) || addr >= R_LLR_TABLE4;
    endfunction

    // Table that an LLR_COMMIT value copies, or -1 when the write is ignored
    function int commit_target(bit [31:0] data);
      int unsigned index = data[7:0];
      if (data[COMMIT_QLC_BIT] && data[COMMIT_WIDE_BIT])
        return (index < num_dies * QLC_WIDE_PER_DIE) ?
            int'(tlc_count() + qlc_short_count() + index) : -1;
      if (data[COMMIT_QLC_BIT]) return (index < qlc_short_count()) ? int'(tlc_count() + index) : -1;
      if (data[COMMIT_WIDE_BIT])
        return (index < num_dies * TLC_WIDE_PER_DIE) ? int'(short_count() + index) : -1;
      return (index < short_count()) ? int'(index) : -1;
    endfunction

    // PSLVERR of an accepted address: unmapped, or a read of a table that fails its CRC
    function bit access_error(bit [15:0] addr, bit write);
      int first;
      bit ambiguous;
      int t;
      if (!mapped(addr, write)) return 1;
      t = nbr_of_addr(addr, first);
      if (t >= 0) return !write && nbr_shadow_bad[t];
      t = table_of_addr(addr, first, ambiguous);
      return !write && t >= 0 && !ambiguous && shadow_bad[t];
    endfunction

    // Mapped or not, and for a write whether it is writable
    function bit mapped(bit [15:0] addr, bit write);
      if (addr[1:0] != 0) return 0;
      if (addr >= R_NBR_LLR_TABLE) begin
        int first;
        return neighbor_read && nbr_of_addr(addr, first) >= 0;
      end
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
      if (addr >= R_RETRY_TABLE)
        return int'(addr) < int'(R_RETRY_TABLE) + PAGE_KINDS * RETRY_KIND_BYTES;
      if (addr >= R_DECODES0) return !write && addr < R_DECODES0 + 16'(8 * num_cores);
      if (addr >= R_COUNTERS) return !write && addr <= R_COUNTERS + 16'h3C;
      case (addr)
        R_ID, R_BUILD, R_CPL_TAIL, R_ESC_TAIL, R_FEATURES: return !write;
        R_CTRL, R_ITER_CAP, R_OFFSETS, R_ERASED_THRESHOLD, R_ROUND_TIMEOUT, R_RETRY_CTRL,
        R_CPL_BASE_LO, R_CPL_BASE_HI, R_CPL_SIZE, R_CPL_HEAD, R_ESC_HEAD, R_LLR_COMMIT,
        R_IRQ_STATUS, R_IRQ_ENABLE, R_CNT_CLEAR, R_CELL_TYPE:
        return 1;
        R_BLOCK_ROWS: return neighbor_read;
        default: return 0;
      endcase
    endfunction

    // Expected read value of a configuration register, or 0 with known = 0
    function bit [31:0] read_value(bit [15:0] addr, output bit known);
      known = 1;
      if (addr >= R_NBR_LLR_TABLE) begin
        int first;
        int t = nbr_of_addr(addr, first);
        bit [31:0] value = 0;
        if (t < 0 || !neighbor_read) begin
          known = 0;
          return 0;
        end
        if (nbr_shadow_bad[t]) return 0;
        for (int k = 0; k < 4; k++) value[8*k+:5] = 5'(nbr_shadow[t][first+k]);
        return value;
      end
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
      begin
        int entry;
        int kind = retry_of_addr(addr, entry);
        if (kind >= 0) return retry_table[kind][entry];
      end
      case (addr)
        R_ID: return 32'h4E44_4201;
        R_FEATURES: return 32'h0000_0007;
        R_BUILD: return build_value();
        R_CTRL: return ctrl & ctrl_mask();
        R_BLOCK_ROWS: begin
          known = neighbor_read;
          return neighbor_read ? block_rows : 0;
        end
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
        R_CELL_TYPE: return 32'(cell_type & die_bits());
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
      if (addr >= R_NBR_LLR_TABLE) begin
        int first;
        int t = nbr_of_addr(addr, first);
        if (t < 0 || !neighbor_read) return 0;
        return ndb_table_row#(NBR_ENTRIES)::store(nbr_shadow[t], nbr_shadow_bad[t], first, data);
      end
      if (in_table_window(addr)) begin
        int first;
        bit ambiguous;
        int t = table_of_addr(addr, first, ambiguous);
        if (t < 0) return 0;
        return ndb_table_row#(WIDE_ENTRIES)::store(llr_shadow[t], shadow_bad[t], first, data);
      end
      begin
        int entry;
        int kind = retry_of_addr(addr, entry);
        if (kind >= 0) begin
          retry_before[kind][entry] = retry_table[kind][entry];
          retry_time[kind][entry] = now;
          retry_table[kind][entry] = data & threshold_bytes(kind);
          return 0;
        end
      end
      case (addr)
        R_CTRL: ctrl = data & ctrl_mask();
        R_BLOCK_ROWS:
        if (neighbor_read)
          block_rows = (data[4:0] > BLOCK_ROWS_MAX) ? BLOCK_ROWS_MAX : 32'(data[4:0]);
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
        R_CELL_TYPE: begin
          cell_before.push_back(cell_type);
          cell_edge.push_back(-1);
          if (cell_edge.size() > THRESHOLD_HISTORY) begin
            void'(cell_before.pop_front());
            void'(cell_edge.pop_front());
          end
          cell_type = data[15:0] & die_bits();
        end
        R_LLR_COMMIT: begin
          int t;
          if (data[COMMIT_NBR_BIT] && neighbor_read) begin
            t = nbr_commit_target(data);
            if (t >= 0 && !nbr_shadow_bad[t]) begin
              nbr_previous[t]    = nbr_active[t];
              nbr_active[t]      = nbr_shadow[t];
              nbr_active_bad[t]  = 0;
              nbr_commit_time[t] = now;
              nbr_alternate_valid[t] = 0;
            end
            return t >= 0 && nbr_shadow_bad[t];
          end
          t = commit_target(data);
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

    // Bits of CELL_TYPE that the build has dies for
    function bit [15:0] die_bits();
      return 16'((32'(1) << num_dies) - 1);
    endfunction

    // Cell type of a die as the mirror holds it now, 1 for QLC
    function bit cell_of(int die);
      return cell_type[die];
    endfunction

    // The oldest CELL_TYPE write without an edge had its PREADY sampled at ready_edge
    function void cell_sampled(longint ready_edge);
      foreach (cell_edge[i]) begin
        if (cell_edge[i] < 0) begin
          cell_edge[i] = ready_edge;
          return;
        end
      end
    endfunction

    // Cell type that a job on the die accepted at the edge given samples. A
    // write whose PREADY edge is not known yet was taken in this very cycle,
    // since its edge is learned at the falling edge after it, and a job
    // accepted with it takes the value before it, as does one accepted with
    // a write whose PREADY is at that edge or later.
    function bit cell_at_accept(int die, longint accept_edge);
      bit [15:0] value = cell_type;
      for (int i = cell_edge.size() - 1; i >= 0; i--) begin
        if (cell_edge[i] >= 0 && cell_edge[i] < accept_edge) break;
        value = cell_before[i];
      end
      return value[die];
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
    bit          [31:0] next_word;
    int                 next_sense;
    bit                 next_chosen;
    bit                 next_neighbor;
    bit          [63:0] rec;
    bit          [63:0] rec_mask;
    bit          [31:0] nbr_word;
    bit          [31:0] nbr_mask;
    bit                 decoded;
    bit                 converged;
    bit                 miscorrection;
    bit                 erased;  // an intact erased hard plane, counted in ERASED_PAGES
    bit                 dp_error;
    int unsigned        iterations;
    int unsigned        synd_weight;
    int unsigned        check;
    int                 sense;
    string              table_name;
    int                 table_used      [WIDE_ENTRIES];
    payload_t           decoded_payload;

    // Neighbor round: its table, and whether its neighbor row read erased
    bit                 neighbor;
    bit                 nbr_erased;
    int                 nbr_used        [NBR_ENTRIES];

    // Estimator state after the round
    bit                 best_valid;
    int unsigned        best_index;
    bit          [31:0] best_word;
    int unsigned        best_synd;

    // Soft success and its refit
    bit                 soft_decode;
    bit                 refit_skip;
    int unsigned        refit_table;
    int                 refit_entries   [WIDE_ENTRIES];

    // Neighbor refit: none after an erased neighbor row, or one that wrote
    // nothing because an entry to keep failed its CRC-32C. Indexes in
    // nbr_keep take the entry of the table active when the refit is written.
    bit                 refit_none;
    bit                 refit_nbr;
    bit                 refit_crc;
    int                 nbr_refit       [NBR_ENTRIES];
    bit [NBR_ENTRIES-1:0] nbr_keep;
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

    // Cell type sampled at acceptance, 1 for QLC, kept for the whole job
    bit                  qlc;
    int unsigned         rounds_used;
    int unsigned         retry_index;
    int unsigned         reason;
    int                  deepest;
    bit           [63:0] rec                 [   MAX_ROUNDS];
    bit           [63:0] rec_mask            [   MAX_ROUNDS];
    bit           [31:0] nbr_word            [   MAX_ROUNDS];
    bit           [31:0] nbr_mask            [   MAX_ROUNDS];

    // Neighbor read allowed at acceptance, and whether the next round is one
    bit                  may_neighbor;
    bit                  next_neighbor;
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
    int                  last_key;
    bit                  best_valid;
    int unsigned         best_index;
    bit           [31:0] best_word;
    int unsigned         best_synd;

    // Copy of entry 0 that the first round sent, and the offsets of every round
    bit           [31:0] first_word;
    bit           [31:0] sent_word           [   MAX_ROUNDS];

    // Next request as predicted, and whether the estimator chose its entry
    bit           [31:0] next_word;
    int                  next_sense;
    bit                  next_chosen;

    // Refit put into the active table ahead of the job's output
    bit                  refit_held;
    int unsigned         refit_held_table;
    longint              refit_held_time;
    int                  refit_saved         [ WIDE_ENTRIES];
    bit                  refit_held_nbr;
    int                  nbr_saved           [  NBR_ENTRIES];

    // Every request the job sent, in order
    string               order               [            $];

    // Other ladder histories that the block's output has not yet ruled out,
    // and the outcomes whose counts wait until one history is left
    ndb_job_pred         branches            [            $];
    ndb_outcome          deferred            [            $];
    string               path;
    string               dropped             [            $];

    function new();
      qlc = 0;
      foreach (tried[e]) tried[e] = (e == 0);
      have_ones = 0;
      last_ones = 0;
      last_key = 0;
      best_valid = 0;
      best_index = 0;
      best_word = 0;
      best_synd = 0;
      first_word = 0;
      foreach (sent_word[r]) sent_word[r] = 0;
      next_word = 0;
      next_sense = 1;
      next_chosen = 0;
      next_neighbor = 0;
      may_neighbor = 0;
      foreach (nbr_word[r]) begin
        nbr_word[r] = 0;
        nbr_mask[r] = '1;
      end
      deepest = 3;
      retry_index = 0;
      refit_held = 0;
      refit_held_nbr = 0;
      first_data_aw = -1;
      path = "";
    endfunction

    // Page kind of the job: its cell type and page type
    function int kind();
      return ndb_reg_mirror::kind_of(qlc, job.page_type);
    endfunction

    // Page type 3 on a die sampled as TLC: no read, reason 6 at once
    function bit page_illegal();
      return !qlc && job.page_type == 3;
    endfunction

    // Take over the ladder history of another branch of the same job
    function void adopt(ndb_job_pred from, bit with_state);
      rec = from.rec;
      rec_mask = from.rec_mask;
      nbr_word = from.nbr_word;
      nbr_mask = from.nbr_mask;
      sent_word = from.sent_word;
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
      last_key = from.last_key;
      best_valid = from.best_valid;
      best_index = from.best_index;
      best_word = from.best_word;
      best_synd = from.best_synd;
      first_word = from.first_word;
      next_word = from.next_word;
      next_sense = from.next_sense;
      next_chosen = from.next_chosen;
      next_neighbor = from.next_neighbor;
      refit_held = from.refit_held;
      refit_held_table = from.refit_held_table;
      refit_held_time = from.refit_held_time;
      refit_saved = from.refit_saved;
      refit_held_nbr = from.refit_held_nbr;
      nbr_saved = from.nbr_saved;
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
      dec.keep_records = 0;
      commit_window = 64;
      decodes_run = 0;
      for (int f = 0; f < 64; f++)
        log_table[f] = int'($floor(256.0 * $ln(1.0 + real'(f) / 64.0) / $ln(2.0) + 0.5));
    endfunction

    function int self_check();
      int errors = dec.self_check();
      if (log_table[0] != 0 || log_table[63] != 253) errors++;
      if (log_fixed(1) != 0 || log_fixed(2) != 256 || log_fixed(65535) != 256 * 15 + 253) errors++;
      errors += retry_self_check();
      errors += keep_self_check();
      return errors;
    endfunction

    // Neighbor refit of a page whose row above is all neighbor high, with
    // every cell reliable: indexes 14 and 15 are refitted, every other one is
    // kept, and a refit written over another table keeps that table's entries
    function int keep_self_check();
      int errors = 0;
      ndb_round_log log = new();
      col_t decoded[INFO_COLUMNS];
      int active[NBR_ENTRIES];
      int other[NBR_ENTRIES];
      int written[NBR_ENTRIES];
      bit crc_fail;
      ndb_outcome o = new();
      for (int c = 0; c < COLUMNS; c++) begin
        log.planes[0][c] = {(Z / 2) {2'b10}};
        log.planes[1][c] = '1;
        log.planes[2][c] = '1;
        log.neighbor_plane[c] = '0;
        log.parity_plane[c] = '1;
      end
      for (int c = 0; c < INFO_COLUMNS; c++) decoded[c] = log.planes[0][c];
      foreach (active[b]) begin
        active[b] = b - 16;
        other[b] = 15 - b;
      end
      if (nbr_refit(log, 3, decoded, active, 0, o.nbr_refit, o.nbr_keep, crc_fail)) begin
        $display("keep self-check: refit skipped");
        errors++;
      end
      errors += expect_int("kept indexes", int'(o.nbr_keep[NBR_SHORT_ENTRIES-1:0]), 32'h3FFF);
      errors += expect_int("index 14, all zeros", o.nbr_refit[14], 15);
      errors += expect_int("index 15, all ones", o.nbr_refit[15], -15);
      errors += expect_int("index 3 kept from the active table", o.nbr_refit[3], -13);
      refit_over(o, other, written);
      errors += expect_int("index 3 over another table", written[3], 12);
      errors += expect_int("index 14 over another table", written[14], 15);
      return errors;
    endfunction

    // Retry table reset words as the register map lists them, by entry then TLC page kind
    static function bit [31:0] listed_reset(int kind, int entry);
      bit [31:0] listed[RETRY_ENTRIES][TLC_PAGE_KINDS] = '{
          '{32'h0000_0000, 32'h0000_0000, 32'h0000_0000},
          '{32'h0000_00FC, 32'h0000_FCFC, 32'hFCFC_FCFC},
          '{32'h0000_0004, 32'h0000_0404, 32'h0404_0404},
          '{32'h0000_00F8, 32'h0000_F8F8, 32'hF8F8_F8F8},
          '{32'h0000_0008, 32'h0000_0808, 32'h0808_0808},
          '{32'h0000_00F4, 32'h0000_F4F4, 32'hF4F4_F4F4},
          '{32'h0000_000C, 32'h0000_0C0C, 32'h0C0C_0C0C},
          '{32'h0000_00F0, 32'h0000_F0F0, 32'hF0F0_F0F0},
          '{32'h0000_0010, 32'h0000_1010, 32'h1010_1010},
          '{32'h0000_00EC, 32'h0000_ECEC, 32'hECEC_ECEC},
          '{32'h0000_0014, 32'h0000_1414, 32'h1414_1414},
          '{32'h0000_00E8, 32'h0000_E8E8, 32'hE8E8_E8E8},
          '{32'h0000_0018, 32'h0000_1818, 32'h1818_1818},
          '{32'h0000_00E4, 32'h0000_E4E4, 32'hE4E4_E4E4},
          '{32'h0000_001C, 32'h0000_1C1C, 32'h1C1C_1C1C},
          '{32'h0000_00E0, 32'h0000_E0E0, 32'hE0E0_E0E0}
      };
      return listed[entry][kind];
    endfunction

    // A few QLC reset words as the register map lists them: kind, entry, word
    static function void listed_qlc_resets(ref int kinds[$], ref int entries[$],
                                           ref bit [31:0] words[$]);
      kinds   = '{3, 3, 4, 4, 5, 5, 6, 6, 6};
      entries = '{1, 14, 2, 9, 7, 15, 1, 8, 13};
      words   = '{
          32'hFAFD_FEFF,
          32'h2916_0F04,
          32'h0705_0402,
          32'hDDE8_EDF8,
          32'hE0E6_EBF5,
          32'hC0CD_D5EB,
          32'h00F9_FCFF,
          32'h001E_1104,
          32'h00CC_E2F9
      };
    endfunction

    // Report a self-check failure and count it
    static function int expect_int(string what, int seen, int want);
      if (seen == want) return 0;
      $display("ERROR: retry self-check: %s is %0d, expected %0d", what, seen, want);
      return 1;
    endfunction

    // Reset table, register mirror, keys and the estimator's choice, on a mirror of their own
    function int retry_self_check();
      ndb_reg_mirror saved = regs;
      ndb_reg_mirror scratch = new(1, 16, 8, 8);
      ndb_job_pred p = new();
      int errors = 0;
      bit known;

      // Reset words from the rule against the listed table
      for (int kind = 0; kind < TLC_PAGE_KINDS; kind++) begin
        for (int e = 0; e < RETRY_ENTRIES; e++) begin
          bit [15:0] addr = ndb_reg_mirror::retry_addr(kind, e);
          if (scratch.read_value(addr, known) != listed_reset(kind, e) || !known) begin
            $display("ERROR: retry self-check: kind %0d entry %0d resets to %h, listed %h", kind, e,
                     scratch.read_value(addr, known), listed_reset(kind, e));
            errors++;
          end
        end
      end

      begin
        int kinds[$];
        int entries[$];
        bit [31:0] words[$];
        listed_qlc_resets(kinds, entries, words);
        foreach (kinds[i]) begin
          bit [15:0] addr = ndb_reg_mirror::retry_addr(kinds[i], entries[i]);
          if (scratch.read_value(addr, known) != words[i] || !known) begin
            $display("ERROR: retry self-check: kind %0d entry %0d resets to %h, listed %h",
                     kinds[i], entries[i], scratch.read_value(addr, known), words[i]);
            errors++;
          end
        end
      end

      // Register map: bytes of absent thresholds, and the unmapped tail
      void'(scratch.write(16'h0400, 32'hAABB_CCDD, 0));
      void'(scratch.write(16'h0444, 32'hAABB_CCDD, 0));
      void'(scratch.write(16'h04BC, 32'hAABB_CCDD, 0));
      void'(scratch.write(16'h04C8, 32'hAABB_CCDD, 0));
      void'(scratch.write(16'h05BC, 32'hAABB_CCDD, 0));
      errors += expect_int("lower entry 0 after a full write", int'(scratch.retry_table[0][0]),
                           32'h0000_00DD);
      errors += expect_int("middle entry 1 after a full write", int'(scratch.retry_table[1][1]),
                           32'h0000_CCDD);
      errors += expect_int("upper entry 15 after a full write", int'(scratch.retry_table[2][15]),
                           32'hAABB_CCDD);
      errors += expect_int("QLC lower entry 2 after a full write", int'(scratch.retry_table[3][2]),
                           32'hAABB_CCDD);
      errors += expect_int("QLC top entry 15 after a full write", int'(scratch.retry_table[6][15]),
                           32'h00BB_CCDD);
      errors += expect_int("0x4BC mapped", scratch.mapped(16'h04BC, 1), 1);
      errors += expect_int("0x4C0 mapped", scratch.mapped(16'h04C0, 0), 1);
      errors += expect_int("0x5BC mapped", scratch.mapped(16'h05BC, 1), 1);
      errors += expect_int("0x5C0 mapped", scratch.mapped(16'h05C0, 0), 0);
      errors += expect_int("0x7FC mapped", scratch.mapped(16'h07FC, 1), 0);

      // CELL_TYPE: dies of the build only, and the value before a write in its PREADY cycle
      void'(scratch.write(R_CELL_TYPE, 32'hFFFF_FF05, 100));
      errors += expect_int("CELL_TYPE after writing FFFFFF05", int'(scratch.read_value(
                           R_CELL_TYPE, known)), 32'h0000_0005);
      scratch.cell_sampled(100);
      void'(scratch.write(R_CELL_TYPE, 32'h0000_0004, 110));
      errors += expect_int("die 2 accepted before the first PREADY", scratch.cell_at_accept(
                           2, 100), 0);
      errors += expect_int("die 2 accepted after the first PREADY", scratch.cell_at_accept(
                           2, 101), 1);
      errors += expect_int("die 0 accepted with an unsampled write", scratch.cell_at_accept(
                           0, 110), 1);
      scratch.cell_sampled(110);
      errors += expect_int("die 0 accepted after the second PREADY", scratch.cell_at_accept(
                           0, 111), 0);

      // Table windows: LLR_TABLE4 ends below 0x3000, QLC windows by index
      begin
        int first;
        bit ambiguous;
        errors += expect_int("TLC wide table 23 at 0x2170", scratch.table_of_addr(
                             16'h2170, first, ambiguous), 9 * 8 + 23);
        errors += expect_int("0x2180 mapped", scratch.mapped(16'h2180, 0), 0);
        errors += expect_int("0x2FFC mapped", scratch.mapped(16'h2FFC, 1), 0);
        errors += expect_int("QLC short table 95 at 0x32FC", scratch.table_of_addr(
                             16'h32FC, first, ambiguous), 12 * 8 + 95);
        errors += expect_int("0x3300 mapped", scratch.mapped(16'h3300, 0), 0);
        errors += expect_int("QLC wide table 31 at 0x39FC", scratch.table_of_addr(
                             16'h39FC, first, ambiguous), 24 * 8 + 31);
        errors += expect_int("first entry at 0x39FC", first, 12);
        errors += expect_int("0x3A00 mapped", scratch.mapped(16'h3A00, 0), 0);
        errors += expect_int("QLC table of die 7 top sense 3", scratch.table_index(7, 3, 3, 1),
                             12 * 8 + 95);
        errors += expect_int("QLC wide table of die 7 top", scratch.table_index(7, 3, 4, 1),
                             24 * 8 + 31);
        errors += expect_int("commit of the QLC wide table of die 7 top", int'(
                             scratch.commit_value(scratch.table_index(7, 3, 4, 1))), 32'h31F);
        errors += expect_int("QLC short commit target", scratch.commit_target(32'h25F),
                             12 * 8 + 95);
        errors += expect_int("QLC short commit out of range", scratch.commit_target(32'h260), -1);
        errors += expect_int("QLC wide commit out of range", scratch.commit_target(32'h320), -1);
        errors += expect_int("QLC wide default", scratch.llr_shadow[scratch.table_index(
                             3, 3, 4, 1)][5], ndb_reg_mirror::default_llr(4, 5));
        errors += expect_int("QLC hard default", scratch.llr_shadow[scratch.table_index(
                             3, 1, 1, 1)][2], ndb_reg_mirror::default_llr(1, 2));
      end

      // Neighbor windows, commits, reset entries and the last row of a block
      begin
        int first;
        scratch.neighbor_read = 1;
        errors += expect_int("neighbor table at 0x4000", scratch.nbr_of_addr(16'h4000, first), 0);
        errors += expect_int("neighbor table at 0x437C", scratch.nbr_of_addr(16'h437C, first), 55);
        errors += expect_int("first entry at 0x437C", first, 12);
        errors += expect_int("neighbor table at 0x4380", scratch.nbr_of_addr(16'h4380, first), -1);
        errors += expect_int("wide neighbor table at 0x4EFC", scratch.nbr_of_addr(
                             16'h4EFC, first), 111);
        errors += expect_int("first entry at 0x4EFC", first, 28);
        errors += expect_int("0x4F00 mapped", scratch.mapped(16'h4F00, 0), 0);
        errors += expect_int("neighbor commit 0x437", scratch.nbr_commit_target(32'h437), 55);
        errors += expect_int("wide neighbor commit 0x737", scratch.nbr_commit_target(32'h737),
                             111);
        errors += expect_int("neighbor commit out of range", scratch.nbr_commit_target(32'h438),
                             -1);
        errors += expect_int("neighbor commit value", int'(scratch.nbr_commit_value(
                             scratch.nbr_index(7, 6, 4))), 32'h537);
        errors += expect_int("3-level neighbor entry 9", ndb_reg_mirror::nbr_default(3, 9), -4);
        errors += expect_int("4-level neighbor entry 7", ndb_reg_mirror::nbr_default(4, 7), -4);
        errors += expect_int("4-level neighbor entry 12", ndb_reg_mirror::nbr_default(4, 12), 15);
        errors += expect_int("4-level neighbor entry 21", ndb_reg_mirror::nbr_default(4, 21), -15);
        errors += expect_int("4-level neighbor entry 31", ndb_reg_mirror::nbr_default(4, 31), -15);
        void'(scratch.write(R_BLOCK_ROWS, 32'd30, 0));
        errors += expect_int("BLOCK_ROWS after writing 30", int'(scratch.block_rows), 24);
        void'(scratch.write(R_BLOCK_ROWS, 32'd8, 0));
        errors += expect_int("row 1FF last of its block", scratch.last_row(24'h0001FF), 1);
        errors += expect_int("row 1FE last of its block", scratch.last_row(24'h0001FE), 0);
        void'(scratch.write(R_BLOCK_ROWS, 32'd0, 0));
        errors += expect_int("row 1FE last with BLOCK_ROWS 0", scratch.last_row(24'h0001FE), 1);
        scratch.neighbor_read = 0;
        void'(scratch.write(R_BLOCK_ROWS, 32'd8, 0));
      end

      // Mapping index: neighbor low near an even threshold takes the lower half
      begin
        ndb_round_log nlog = new();
        nlog.neighbor_plane[3] = '0;
        nlog.parity_plane[3] = '1;
        nlog.neighbor_plane[3][7] = 1;
        errors += expect_int("index of class 1 parity 1, bin 5", nbr_entry(nlog, 3, 5, 3, 7), 5);
        errors += expect_int("index of class 0 parity 1, bin 5", nbr_entry(nlog, 3, 5, 3, 8), 13);
        nlog.parity_plane[3][8] = 0;
        errors += expect_int("index of class 0 parity 0, 4-level bin 5", nbr_entry(
                             nlog, 4, 5, 3, 8), 5);
        errors += expect_int("index of class 1 parity 1, 4-level bin 9", nbr_entry(
                             nlog, 4, 9, 3, 7), 9);
        nlog.parity_plane[3][7] = 0;
        errors += expect_int("index of class 1 parity 0, 4-level bin 9", nbr_entry(
                             nlog, 4, 9, 3, 7), 25);
        errors += expect_int("BLOCK_ROWS mapped without the neighbor read", scratch.mapped(
                             R_BLOCK_ROWS, 1), 0);
      end

      // Keys: thresholds 0 and 2 added, 1 and 3 subtracted, -510 to 510
      errors += expect_int("key of 000000FC", key_of(32'h0000_00FC), -4);
      errors += expect_int("key of FCFCFCFC", key_of(32'hFCFC_FCFC), 0);
      errors += expect_int("key of 01020304", key_of(32'h0102_0304), 2);
      errors += expect_int("key of 00000A05", key_of(32'h0000_0A05), -5);
      errors += expect_int("key of 807F807F", key_of(32'h807F_807F), 510);
      errors += expect_int("key of 7F807F80", key_of(32'h7F80_7F80), -510);

      // Estimator on an upper page: entry 1 key 5, entry 2 key -3, entry 4 key 7, others 0
      regs = scratch;
      scratch.reset();
      scratch.retry_ctrl = 32'h0010_0009;
      scratch.retry_table[2][1] = 32'h0000_0005;
      scratch.retry_table[2][2] = 32'h0000_0300;
      scratch.retry_table[2][3] = 32'h0000_0202;
      scratch.retry_table[2][4] = 32'h0000_0007;
      p.job = new();
      p.job.page_type = 2'd2;
      p.have_ones = 0;
      p.last_key = 0;
      errors += expect_int("choice before a hard plane", choose_entry(p), 1);
      p.have_ones = 1;
      p.last_ones = HALF_CELLS + 17;
      errors += expect_int("choice on too many ones", choose_entry(p), 2);
      p.last_ones = HALF_CELLS - 17;
      errors += expect_int("choice on too few ones", choose_entry(p), 1);
      p.last_ones = HALF_CELLS + 16;
      errors += expect_int("choice within the margin", choose_entry(p), 1);
      p.last_key = 5;
      p.last_ones = HALF_CELLS - 17;
      errors += expect_int("choice above an equal key", choose_entry(p), 4);
      p.last_key  = -3;
      p.last_ones = HALF_CELLS + 17;
      errors += expect_int("choice with no key below", choose_entry(p), 1);
      p.last_key = 0;
      p.tried[2] = 1;
      errors += expect_int("choice with the entry below tried", choose_entry(p), 1);
      foreach (p.tried[e]) p.tried[e] = 1;
      errors += expect_int("choice with every entry tried", choose_entry(p), -1);

      // A lower page at reset moves as one offset does: -4 for too many ones, 4 for too few
      foreach (p.tried[e]) p.tried[e] = (e == 0);
      p.job.page_type = 2'd0;
      p.last_ones = HALF_CELLS + 17;
      errors += expect_int("lower page choice on too many ones", choose_entry(p), 1);
      p.last_ones = HALF_CELLS - 17;
      errors += expect_int("lower page choice on too few ones", choose_entry(p), 2);

      // A round that failed after its hard plane arrived intact gives that plane's ones count
      // and key, and one that failed before it leaves the last ones count
      begin
        ndb_round_log log = new();
        log.req = new();
        log.req.page_type = 2'd0;
        log.req.sense_count = 1;
        foreach (log.req.offsets[k]) log.req.offsets[k] = 0;
        log.status = ST_NAND;
        log.hard_done = 100;
        p.rounds_used = 2;
        p.have_ones = 1;
        p.last_key = 0;
        p.last_ones = HALF_CELLS + 17;
        settle(p, log, 200);
        errors += expect_int("ones count of a round failed after its hard plane", p.last_ones, 0);
        errors += expect_int("lower page choice after that round", choose_entry(p), 2);
        p.last_ones = HALF_CELLS + 17;
        log.hard_done = -1;
        settle(p, log, 200);
        errors += expect_int("ones count kept over a round failed before its hard plane",
                             p.last_ones, HALF_CELLS + 17);
        errors += expect_int("lower page choice after that round", choose_entry(p), 1);
      end

      // QLC reset keys: a four-threshold page short of ones walks entries 1, 3, 5, and a
      // top page with too many ones walks the same entries
      p.qlc = 1;
      p.last_key = 0;
      p.last_ones = HALF_CELLS - 1000;
      errors += expect_int("key of QLC lower entry 1", key_of(scratch.retry_table[3][1]), 4);
      errors += expect_int("QLC lower choice on too few ones", choose_entry(p), 1);
      p.tried[1] = 1;
      p.last_key = key_of(scratch.retry_table[3][1]);
      errors += expect_int("QLC lower second choice on too few ones", choose_entry(p), 3);
      foreach (p.tried[e]) p.tried[e] = (e == 0);
      p.job.page_type = 2'd3;
      p.last_key = 0;
      p.last_ones = HALF_CELLS + 1000;
      errors += expect_int("key of QLC top entry 1", key_of(scratch.retry_table[6][1]), -4);
      errors += expect_int("QLC top choice on too many ones", choose_entry(p), 1);
      p.tried[1] = 1;
      p.last_key = key_of(scratch.retry_table[6][1]);
      errors += expect_int("QLC top second choice on too many ones", choose_entry(p), 3);
      p.qlc = 0;
      errors += expect_int("page type 3 on TLC is illegal", p.page_illegal(), 1);
      regs = saved;
      return errors;
    endfunction

    // Round record field masks
    static function bit [63:0] rec_fields(int entry, int sense, int status, int ones,
                                          int iterations, int synd, bit converged, int check,
                                          bit erased);
      bit [63:0] value = 0;
      value[3:0] = 4'(entry);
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

    // Retry entry of a job's page kind as the table holds it now
    function bit [31:0] entry_word(ndb_job_pred p, int unsigned index);
      return regs.retry_table[p.kind()][index];
    endfunction

    // Key of an entry: thresholds 0 and 2 added, 1 and 3 subtracted
    static function int key_of(bit [31:0] word);
      return int'($signed(word[7:0])) - int'($signed(word[15:8])) + int'($signed(word[23:16])) -
          int'($signed(word[31:24]));
    endfunction

    // Offsets of a request packed as on rd_req_offsets, threshold 0 low
    static function bit [31:0] word_of(byte offsets[THRESHOLDS]);
      bit [31:0] word;
      for (int k = 0; k < THRESHOLDS; k++) word[8*k+:8] = offsets[k];
      return word;
    endfunction

    static function void offsets_of(bit [31:0] word, output int offsets[THRESHOLDS]);
      for (int k = 0; k < THRESHOLDS; k++) offsets[k] = int'($signed(word[8*k+:8]));
    endfunction

    // Request that a prediction sends next, as the channel would deliver it
    static function void fill_request(ndb_job_pred p, ndb_read_req req);
      req.die = p.job.die;
      req.row = p.job.row;
      req.cw_index = p.job.cw_index;
      req.page_type = p.job.page_type;
      req.qlc = p.qlc;
      for (int k = 0; k < THRESHOLDS; k++) req.offsets[k] = byte'(p.next_word[8*k+:8]);
      req.sense_count = p.next_sense;
      req.neighbor = p.next_neighbor;
    endfunction

    // Offsets and sense count of a request as a ladder text item
    static function string request_text(bit [31:0] word, int sense);
      return $sformatf("%08h/%0d", word, sense);
    endfunction

    // Prediction of a job that has sent nothing yet: entry 0 of its page kind
    function void start_job(ndb_job_pred p);
      p.retry_index = 0;
      p.next_word = entry_word(p, 0);
      p.next_sense = 1;
      p.next_chosen = 0;
      p.next_neighbor = 0;
    endfunction

    // Entries that the next hard read of a job can send after entry was
    // written: the choice made again with the new keys, and the entry chosen
    // before the write copied after it
    function void retry_choices(ndb_job_pred p, bit chosen, int unsigned index, int entry,
                                ref int unsigned indexes[$]);
      indexes.delete();
      if (index == entry) indexes.push_back(index);
      if (chosen) begin
        bit was_tried = p.tried[index];
        int again;
        p.tried[index] = 0;
        again = choose_entry(p);
        p.tried[index] = was_tried;
        if (again >= 0 && again != index) indexes.push_back(again);
      end
    endfunction

    // A retry entry written while a job can still copy it. A job whose next
    // request is due gets a branch for each other entry it can send, added to
    // the list given, and a round still deciding gets a candidate for each.
    function void retry_written(ndb_job_pred p, int kind, int entry, ref ndb_job_pred added[$]);
      int unsigned indexes[$];
      if (p.kind() != kind) return;

      // Next request due: the first read or a chosen hard retry
      if (p.state == J_ROUND && p.next_sense == 1 && (p.rounds_used == 0 || p.next_chosen)) begin
        retry_choices(p, p.next_chosen, p.retry_index, entry, indexes);
        foreach (indexes[i]) begin
          ndb_job_pred split;
          bit [31:0] word = entry_word(p, indexes[i]);
          if (indexes[i] == p.retry_index && word == p.next_word) continue;
          split = new p;
          split.branches.delete();
          split.dropped.delete();
          split.tried[p.retry_index] = (p.retry_index == 0);
          split.tried[indexes[i]] = 1;
          split.retry_index = indexes[i];
          split.next_word = word;
          split.path = {p.path, $sformatf(" round %0d retry entry %0d written", p.rounds_used + 1,
                                          entry)};
          added.push_back(split);
        end
        return;
      end

      // Round deciding: its hard retry candidates with the new table
      if (p.state != J_DECIDE) return;
      for (int c = 0, count = p.candidates.size(); c < count; c++) begin
        ndb_outcome o = p.candidates[c];
        if (o.kind != O_NEXT || !o.next_chosen) continue;
        retry_choices(p, 1, o.next_index, entry, indexes);
        foreach (indexes[i]) begin
          ndb_outcome other;
          bit [31:0] word = entry_word(p, indexes[i]);
          bit known = 0;
          foreach (p.candidates[k])
          known |= p.candidates[k].kind == O_NEXT && p.candidates[k].next_chosen &&
              p.candidates[k].table_used == o.table_used &&
              p.candidates[k].next_index == indexes[i] && p.candidates[k].next_word == word;
          if (known) continue;
          other = new o;
          other.next_index = indexes[i];
          other.next_word = word;
          other.table_name = $sformatf("%s, retry entry %0d written", o.table_name, entry);
          p.candidates.push_back(other);
        end
      end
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
          int key = key_of(entry_word(p, e));
          if (p.tried[e]) continue;
          if ((side < 0 && key < p.last_key) || (side > 0 && key > p.last_key)) return e;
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

    // Stripe rebuild, or escalation when rebuild is off for the job
    function void after_soft(ndb_job_pred p, ndb_outcome o);
      if (p.job.rebuild_en && regs.ctrl[2]) o.kind = O_REBUILD;
      else o.kind = O_ESCALATE;
    endfunction

    // Next step after a round that settled without output
    function void next_step(ndb_job_pred p, ndb_outcome o, int sense, bit [31:0] word,
                            bit transfer_failed, bit neighbor = 0);
      o.next_index = p.retry_index;
      o.next_chosen = 0;
      o.next_neighbor = 0;
      if (transfer_failed) begin
        if (p.rounds_used < MAX_ROUNDS) begin
          o.kind = O_NEXT;
          o.next_word = word;
          o.next_sense = sense;
          o.next_neighbor = neighbor;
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
            ) + p.may_neighbor <= MAX_ROUNDS) begin
          o.kind = O_NEXT;
          o.next_index = entry;
          o.next_word = entry_word(p, entry);
          o.next_sense = 1;
          o.next_chosen = 1;
          return;
        end
        if (regs.ctrl[1] && p.rounds_used < MAX_ROUNDS) begin
          o.kind = O_NEXT;
          o.next_index = o.best_valid ? o.best_index : 0;
          o.next_word = o.best_valid ? o.best_word : p.first_word;
          o.next_sense = 2;
          return;
        end
        after_soft(p, o);
        return;
      end
      if (neighbor || p.rounds_used >= MAX_ROUNDS) begin
        after_soft(p, o);
        return;
      end
      if (sense >= 2 && sense < p.deepest) begin
        o.kind = O_NEXT;
        o.next_word = word;
        o.next_sense = sense + 1;
        return;
      end

      // Step 3 with the copy that step 2 sent
      if (sense >= 2 && p.may_neighbor) begin
        o.kind = O_NEXT;
        o.next_word = word;
        o.next_sense = p.deepest;
        o.next_neighbor = 1;
        return;
      end
      after_soft(p, o);
    endfunction

    // Decode a settled round with one LLR table
    function ndb_outcome decode_round(ndb_job_pred p, ndb_round_log log,
                                      const ref int llr_table[WIDE_ENTRIES],
                                      input string table_name, input bit table_bad = 0,
                                      input int nbr_table[NBR_ENTRIES] = '{default: 0});
      ndb_outcome o = new();
      int unsigned ones = plane_ones(log.planes[0]);
      int unsigned zeros = CW_BITS - ones;
      bit [31:0] threshold = regs.erased_threshold_for(log.hard_done);
      bit [31:0] word = word_of(log.req.offsets);
      int entry = p.retry_index;
      int sense = log.req.sense_count;
      bit neighbor = log.req.neighbor;
      o.sense = sense;
      o.table_name = table_name;
      o.table_used = llr_table;
      o.neighbor = neighbor;
      o.nbr_erased = neighbor_erased(log);
      o.nbr_used = nbr_table;
      o.nbr_word = neighbor_word(log);
      o.nbr_mask = '1;
      o.refit_none = 0;
      o.refit_nbr = 0;
      o.refit_crc = 0;
      o.nbr_keep = 0;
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
      o.best_index = p.best_index;
      o.best_word = p.best_word;
      o.best_synd = p.best_synd;
      o.next_chosen = 0;
      o.soft_decode = 0;
      o.refit_skip = 0;
      if (log.status != ST_OK) begin
        // A hard plane that arrived intact before the round failed keeps its
        // ones count, and counts in ERASED_PAGES when erased, but the record's
        // erased bit stays 0 and the round is retried all the same
        bit intact = log.hard_done >= 0;
        o.erased = intact && zeros <= threshold;
        o.rec = rec_fields(entry, sense, log.status, intact ? ones : 0, 0, 0, 0, 0, 0);
        o.rec_mask = REC_CHANNEL_MASK;
        next_step(p, o, sense, word, 1, neighbor);
        return o;
      end
      if (zeros > threshold && table_bad) begin
        // The mapping pass finds its active table failing its CRC-32C
        o.dp_error = 1;
        o.rec = rec_fields(entry, sense, ST_DP, 0, 0, 0, 0, 0, 0);
        o.rec_mask = REC_FAILED_MASK;
        next_step(p, o, sense, word, 1, neighbor);
        return o;
      end
      if (zeros <= threshold) begin
        o.erased = 1;
        o.kind = O_ERASED;
        o.rec = rec_fields(entry, sense, ST_ERASED, ones, 0, 0, 0, 0, 1);
        return o;
      end

      // Map every plane by bin, or by class XOR parity above the bin
      for (int c = 0; c < COLUMNS; c++) begin
        for (int i = 0; i < Z; i++) begin
          int bin = bin_of(log.planes, sense, c, i);
          if (neighbor && !o.nbr_erased)
            dec.llr[c][i] = byte'(nbr_table[nbr_entry(log, sense, bin, c, i)]);
          else dec.llr[c][i] = byte'(llr_table[bin]);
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
          if (neighbor && o.nbr_erased) begin
            o.refit_none = 1;
          end else if (neighbor) begin
            o.refit_nbr = 1;
            o.refit_table = regs.nbr_index(p.job.die, p.kind(), sense);
            o.refit_skip = nbr_refit(log, sense, words, regs.nbr_active[o.refit_table],
                                     regs.nbr_active_bad[o.refit_table], o.nbr_refit,
                                     o.nbr_keep, o.refit_crc);
          end else begin
            o.refit_table = regs.table_index(p.job.die, p.job.page_type, sense, p.qlc);
            o.refit_skip  = refit(log.planes, sense, words, o.refit_entries);
          end
        end
      end
      o.rec = rec_fields(entry, sense, ST_OK, ones, o.iterations, o.synd_weight, o.converged,
                         o.check, 0);

      // Best entry: lowest weight, converged counts as 0, earlier round on a tie
      begin
        int unsigned weight = o.converged ? 0 : o.synd_weight;
        if (!o.best_valid || weight < o.best_synd) begin
          o.best_valid = 1;
          o.best_index = entry;
          o.best_word  = word;
          o.best_synd  = weight;
        end
      end
      if (o.converged && o.check == CHK_PASS) o.kind = O_OUTPUT;
      else next_step(p, o, sense, word, 0, neighbor);
      return o;
    endfunction

    // Neighbor row erased: its plane arrived intact with few enough zeros
    function bit neighbor_erased(ndb_round_log log);
      if (!log.req.neighbor || log.neighbor_done < 0) return 0;
      return CW_BITS - plane_ones(log.neighbor_plane) <= regs.erased_threshold_for(
          log.neighbor_done);
    endfunction

    // Neighbor word of a round, 0 for a round that is not a neighbor round
    function bit [31:0] neighbor_word(ndb_round_log log);
      bit [31:0] value = 0;
      if (!log.req.neighbor) return 0;
      value[NBR_WORD_ROUND] = 1;
      if (log.neighbor_done >= 0) begin
        value[15:0] = 16'(CW_BITS - plane_ones(log.neighbor_plane));
        value[NBR_WORD_ERASED] = neighbor_erased(log);
      end
      return value;
    endfunction

    // Neighbor table entry of a cell: class XOR parity above the bin
    static function int unsigned nbr_entry(ndb_round_log log, int sense_count, int unsigned bin,
                                           int column, int lane);
      int unsigned stride = (sense_count == WIDE_SENSE) ? WIDE_ENTRIES : SHORT_ENTRIES;
      bit side = log.neighbor_plane[column][lane] ^ log.parity_plane[column][lane];
      return bin + (side ? stride : 0);
    endfunction

    // Refitted neighbor table. An index with fewer than 64 cells keeps the
    // entry of the active table (keep), and a refit that must keep an entry
    // of a table failing its CRC-32C writes nothing (crc_fail). The entries
    // kept here are those of the table active now. A commit that lands before
    // the refit is written changes them, see refit_over.
    function bit nbr_refit(ndb_round_log log, int sense_count, const ref col_t decoded[INFO_COLUMNS],
                           input int active[NBR_ENTRIES], input bit active_bad,
                           output int entries[NBR_ENTRIES], output bit [NBR_ENTRIES-1:0] keep,
                           output bit crc_fail);
      int unsigned count0[NBR_ENTRIES];
      int unsigned count1[NBR_ENTRIES];
      int unsigned limit = (sense_count == WIDE_SENSE) ? NBR_ENTRIES : NBR_SHORT_ENTRIES;
      int unsigned total0 = 0;
      int unsigned total1 = 0;
      crc_fail = 0;
      keep = 0;
      foreach (count0[b]) begin
        count0[b]  = 0;
        count1[b]  = 0;
        entries[b] = 0;
      end
      for (int c = 0; c < INFO_COLUMNS; c++) begin
        for (int i = 0; i < Z; i++) begin
          int unsigned index = nbr_entry(log, sense_count, bin_of(log.planes, sense_count, c, i),
                                         c, i);
          if (decoded[c][i]) count1[index]++;
          else count0[index]++;
        end
      end
      foreach (count0[b]) begin
        total0 += count0[b];
        total1 += count1[b];
      end
      if (total0 < REFIT_MIN_COUNT || total1 < REFIT_MIN_COUNT) return 1;
      for (int b = 0; b < limit; b++) begin
        longint distance;
        longint scaled;
        if (count0[b] + count1[b] < NBR_MIN_CELLS) begin
          entries[b] = active[b];
          keep[b] = 1;
          crc_fail |= active_bad;
          continue;
        end
        distance = longint'(log_fixed(count0[b] + 1)) - log_fixed(count1[b] + 1) -
            log_fixed(total0 + 1) + log_fixed(total1 + 1);
        scaled = (REFIT_SCALE * distance + 32768) >>> 16;
        entries[b] = (scaled > 15) ? 15 : (scaled < -15) ? -15 : int'(scaled);
      end
      return 0;
    endfunction

    // A neighbor refit written over an active table: the kept indexes take
    // that table's entries
    static function void refit_over(ndb_outcome o, const ref int active[NBR_ENTRIES],
                                    output int entries[NBR_ENTRIES]);
      foreach (entries[b]) entries[b] = o.nbr_keep[b] ? active[b] : o.nbr_refit[b];
    endfunction

    // Candidate outcomes of a settled round, one for each table that the mapping pass could have
    // used. The pass starts once the last plane is in, so a table changed after that, or
    // shortly before it while the commit may still be on its way, is a candidate as well.
    function void settle(ndb_job_pred p, ndb_round_log log, longint now);
      int unsigned t = regs.table_index(p.job.die, p.job.page_type, log.req.sense_count, p.qlc);
      int llr_table[WIDE_ENTRIES];
      p.candidates.delete();
      if (log.req.neighbor && !neighbor_erased(log)) begin
        settle_neighbor(p, log);
        return;
      end
      p.last_log = log;
      if (p.rounds_used == 1) p.first_word = word_of(log.req.offsets);
      // Take the ones count from an intact hard plane even when the round failed after it
      if (log.status == ST_OK || log.hard_done >= 0) begin
        p.have_ones = 1;
        p.last_ones = plane_ones(log.planes[0]);
        p.last_key  = key_of(word_of(log.req.offsets));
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

    // Candidates of a neighbor round mapped with its neighbor table: the
    // active one, the one before a recent commit or an open refit, and a
    // refit that may have landed after a commit
    function void settle_neighbor(ndb_job_pred p, ndb_round_log log);
      int unsigned n = regs.nbr_index(p.job.die, p.kind(), log.req.sense_count);
      int unsigned t = regs.table_index(p.job.die, p.job.page_type, log.req.sense_count, p.qlc);
      int llr_table[WIDE_ENTRIES] = regs.llr_active[t];
      p.last_log = log;
      if (p.rounds_used == 1) p.first_word = word_of(log.req.offsets);
      if (log.status == ST_OK || log.hard_done >= 0) begin
        p.have_ones = 1;
        p.last_ones = plane_ones(log.planes[0]);
        p.last_key  = key_of(word_of(log.req.offsets));
      end
      p.candidates.push_back(decode_round(p, log, llr_table, "neighbor active",
                                          regs.nbr_active_bad[n], regs.nbr_active[n]));
      if (log.status == ST_OK &&
          (regs.nbr_commit_time[n] + commit_window > log.planes_done || regs.nbr_refit_open[n]) &&
          regs.nbr_previous[n] != regs.nbr_active[n])
        p.candidates.push_back(decode_round(p, log, llr_table, "neighbor previous", 0,
                                            regs.nbr_previous[n]));
      if (log.status == ST_OK && regs.nbr_alternate_valid[n]) begin
        bit known = 0;
        foreach (p.candidates[i]) known |= p.candidates[i].nbr_used == regs.nbr_alternate[n];
        if (!known)
          p.candidates.push_back(decode_round(p, log, llr_table, "neighbor refit after commit", 0,
                                              regs.nbr_alternate[n]));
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
      if (p.last_log.req.neighbor && !neighbor_erased(p.last_log)) return;
      t = regs.table_index(p.job.die, p.job.page_type, p.last_log.req.sense_count, p.qlc);
      llr_table = regs.llr_active[t];
      add_candidate(p, p.last_log, llr_table, "changed later");
    endfunction

    // Put a refit into the active table; the previous table stays a candidate until released
    function void hold_refit(ndb_job_pred p, ndb_outcome o, longint now);
      int unsigned t = o.refit_table;
      if (o.refit_nbr) begin
        p.refit_held = 1;
        p.refit_held_nbr = 1;
        p.refit_held_table = t;
        p.refit_held_time = now;
        p.nbr_saved = regs.nbr_active[t];
        regs.nbr_previous[t] = regs.nbr_active[t];
        regs.nbr_active[t] = o.nbr_refit;
        regs.nbr_refit_open[t] = 1;
        return;
      end
      p.refit_held = 1;
      p.refit_held_nbr = 0;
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
    // A neighbor refit written after the commit keeps the committed entries
    // at its sparse indexes, not those of the table that the pass mapped with.
    function void release_refit(ndb_job_pred p, ndb_outcome o, longint now);
      int unsigned t = p.refit_held_table;
      bit kept = o.kind == O_OUTPUT && o.soft_decode && !o.refit_skip;
      bit committed = regs.commit_time[t] >= p.refit_held_time;
      if (!p.refit_held) return;
      p.refit_held = 0;
      if (p.refit_held_nbr) begin
        bit nbr_kept = o.kind == O_OUTPUT && o.refit_nbr && !o.refit_skip && !o.refit_crc;
        bit nbr_committed = regs.nbr_commit_time[t] >= p.refit_held_time;
        p.refit_held_nbr = 0;
        regs.nbr_refit_open[t] = 0;
        if (!nbr_kept && !nbr_committed) regs.nbr_active[t] = p.nbr_saved;
        else if (!nbr_kept) regs.nbr_previous[t] = p.nbr_saved;
        else if (!nbr_committed) begin
          regs.nbr_active[t] = o.nbr_refit;
          regs.nbr_alternate_valid[t] = 0;
        end else begin
          int after_commit[NBR_ENTRIES];
          refit_over(o, regs.nbr_active[t], after_commit);
          if (regs.nbr_active[t] != after_commit) begin
            regs.nbr_alternate[t] = after_commit;
            regs.nbr_alternate_valid[t] = 1;
          end
        end
        regs.nbr_commit_time[t] = now;
        return;
      end
      regs.refit_open[t] = 0;
      if (!kept && !committed) regs.llr_active[t] = p.refit_saved;
      else if (!kept) regs.llr_previous[t] = p.refit_saved;
      else if (committed && regs.llr_active[t] != o.refit_entries) begin
        regs.llr_alternate[t]   = o.refit_entries;
        regs.alternate_valid[t] = 1;
      end
      regs.commit_time[t] = now;
    endfunction

    // Another outcome that the block would show in the same way
    static function bit look_alike(ndb_outcome other, ndb_outcome o);
      return other != o && other.kind == o.kind && other.rec == o.rec &&
          other.next_word == o.next_word && other.next_sense == o.next_sense;
    endfunction

    // A decode shows which table was in force after a refit and a commit raced
    function void settle_alternate(ndb_job_pred p, ndb_outcome o);
      int unsigned t;
      if (!o.decoded || p.last_log == null) return;
      if (o.neighbor && !o.nbr_erased) begin
        settle_nbr_alternate(p, o);
        return;
      end
      t = regs.table_index(p.job.die, p.job.page_type, p.last_log.req.sense_count, p.qlc);
      if (!regs.alternate_valid[t] || p.last_log.planes_done <= regs.commit_time[t] + commit_window)
        return;

      // Decide nothing when a candidate of another table shows the same
      foreach (p.candidates[i])
        if (p.candidates[i].table_used != o.table_used && look_alike(p.candidates[i], o)) return;
      if (o.table_used == regs.llr_alternate[t]) begin
        regs.llr_active[t] = regs.llr_alternate[t];
        regs.alternate_valid[t] = 0;
      end else if (o.table_used == regs.llr_active[t]) regs.alternate_valid[t] = 0;
    endfunction

    // The same for a neighbor round and its neighbor table
    function void settle_nbr_alternate(ndb_job_pred p, ndb_outcome o);
      int unsigned n = regs.nbr_index(p.job.die, p.kind(), p.last_log.req.sense_count);
      if (!regs.nbr_alternate_valid[n] ||
          p.last_log.planes_done <= regs.nbr_commit_time[n] + commit_window)
        return;
      foreach (p.candidates[i])
        if (p.candidates[i].nbr_used != o.nbr_used && look_alike(p.candidates[i], o)) return;
      if (o.nbr_used == regs.nbr_alternate[n]) begin
        regs.nbr_active[n] = regs.nbr_alternate[n];
        regs.nbr_alternate_valid[n] = 0;
      end else if (o.nbr_used == regs.nbr_active[n]) regs.nbr_alternate_valid[n] = 0;
    endfunction

    // Make an outcome the job's history
    function void apply(ndb_job_pred p, ndb_outcome o);
      p.rec[p.rounds_used-1] = o.rec;
      p.rec_mask[p.rounds_used-1] = o.rec_mask;
      p.nbr_word[p.rounds_used-1] = o.nbr_word;
      p.nbr_mask[p.rounds_used-1] = o.nbr_mask;
      p.final_outcome = o;
      p.candidates.delete();
      p.best_valid = o.best_valid;
      p.best_index = o.best_index;
      p.best_word  = o.best_word;
      p.best_synd  = o.best_synd;
      case (o.kind)
        O_NEXT: begin
          p.retry_index = o.next_index;
          p.tried[o.next_index] = 1;
          p.next_word = o.next_word;
          p.next_chosen = o.next_chosen;
          p.next_sense = o.next_sense;
          p.next_neighbor = o.next_neighbor;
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
    // Escalation report words 0 to 59 as predicted
    function void report_words(ndb_job_pred p, int slot, ref bit [31:0] words[REPORT_WORDS],
                               ref bit [31:0] masks[REPORT_WORDS]);
      ndb_job j = p.job;
      for (int w = 0; w < REPORT_WORDS; w++) begin
        words[w] = 0;
        masks[w] = '1;
      end
      words[0] = {4'(p.rounds_used), 4'(p.reason), 2'b00, 6'(slot), j.host_tag};
      words[1] = {
        j.stripe_mask, j.parity_die, 2'b00, p.qlc, j.rebuild_en, j.cw_index, j.page_type, j.die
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
          words[REPORT_OFFSETS+r] = p.sent_word[r];
          words[REPORT_NEIGHBOR+r] = p.nbr_word[r];
          masks[REPORT_NEIGHBOR+r] = p.nbr_mask[r];
        end
      end
    endfunction
  endclass

endpackage
