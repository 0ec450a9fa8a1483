// Single-port RAM wrapper checker

module ndb_ram_sp_checker #(
    parameter  int DEPTH = 256,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic             clk,
    input logic             en,
    input logic             we,
    input logic [AddrW-1:0] addr
);

  // The enables come from registers that only the first reset edge clears, so
  // the check starts from the second edge
  bit armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  // Keep every access known and inside the array
  assert property (@(posedge clk) armed && en |-> !$isunknown({we, addr}) && (int'(addr) < DEPTH))
  else $error("ndb_ram_sp: access to address %0d of %0d", addr, DEPTH);

endmodule

// Attach to every instance
bind ndb_ram_sp ndb_ram_sp_checker #(
    .DEPTH(DEPTH)
) u_ram_sp_checker (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
