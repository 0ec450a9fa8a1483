// Schedule walker

module ndb_dec_sched_walk
  import ndb_dec_core_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    input  logic                                     advance,
    // Copy of advance for the look-ahead register
    input  logic                                     advance_ahead,
    output logic                       [SCHED_W-1:0] index,
    output ndb_code_pkg::sched_entry_t               entry
);

  import ndb_code_pkg::*;

  localparam int unsigned LastIndex = CODE_CIRCULANTS - 1;

  sched_entry_t               entry_following;
  sched_entry_t               entry_after;
  logic         [SCHED_W-1:0] index_after_q;

  function automatic logic [SCHED_W-1:0] step(logic [SCHED_W-1:0] value);
    return (value == SCHED_W'(LastIndex)) ? '0 : value + 1'b1;
  endfunction

  // Look two circulants ahead, so that the advance only selects between registers
  // and never reaches the table. The index two ahead is a register of its own,
  // so the table is read straight from a register.
  ndb_dec_sched_rom u_rom (
      .index(index_after_q),
      .entry(entry_after)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      index <= '0;
      entry <= SCHEDULE[0];
    end else if (advance) begin
      index <= step(index);
      entry <= entry_following;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      index_after_q   <= SCHED_W'(2);
      entry_following <= SCHEDULE[1];
    end else if (advance_ahead) begin
      index_after_q   <= step(index_after_q);
      entry_following <= entry_after;
    end
  end

endmodule
