// Schedule ROM reader

module ndb_dec_sched_rom
  import ndb_dec_core_pkg::*;
(
    input  logic                       [SCHED_W-1:0] index,
    output ndb_code_pkg::sched_entry_t               entry
);

  import ndb_code_pkg::*;

  // Look up one circulant, an index past the table reads as zero
  always_comb begin
    entry = '0;
    if (int'(index) < CODE_CIRCULANTS) entry = SCHEDULE[index];
  end

endmodule
