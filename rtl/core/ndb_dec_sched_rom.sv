// Schedule ROM reader

module ndb_dec_sched_rom
  import ndb_pkg::*;
  import ndb_dec_core_pkg::*;
(
    input  logic                       [SCHED_W-1:0] index,
    input  code_size_e                               code,
    output ndb_code_pkg::sched_entry_t               entry
);

  import ndb_code_pkg::*;

  // Look up one circulant, an index past the table reads as zero
  // Both codes share the columns and flags of every entry, so only the shifts
  // come from the code's own table.
  always_comb begin
    entry = '0;
    if (int'(index) < CODE_CIRCULANTS) begin
      entry = SCHEDULE[index];
      if (code == CODE_SIZE_2K) begin
        entry.shift       = SCHEDULE_2K[index].shift;
        entry.shift_rel   = SCHEDULE_2K[index].shift_rel;
        entry.shift_check = SCHEDULE_2K[index].shift_check;
      end
    end
  end

endmodule
