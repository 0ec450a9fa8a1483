// Two-port RAM wrapper checker

module ndb_ram_1r1w_checker #(
    parameter  int DEPTH = 256,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic             clk,
    input logic             re,
    input logic [AddrW-1:0] raddr,
    input logic             we,
    input logic [AddrW-1:0] waddr
);

  // The enables come from registers that only the first reset edge clears, so
  // the check starts from the second edge
  bit armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  // Keep every access known and inside the array
  assert property (@(posedge clk) armed && re |-> !$isunknown(raddr) && (int'(raddr) < DEPTH))
  else $error("ndb_ram_1r1w: read of address %0d of %0d", raddr, DEPTH);

  assert property (@(posedge clk) armed && we |-> !$isunknown(waddr) && (int'(waddr) < DEPTH))
  else $error("ndb_ram_1r1w: write to address %0d of %0d", waddr, DEPTH);

endmodule

// Attach to every instance
bind ndb_ram_1r1w ndb_ram_1r1w_checker #(
    .DEPTH(DEPTH)
) u_ram_1r1w_checker (
    .clk  (clk),
    .re   (re),
    .raddr(raddr),
    .we   (we),
    .waddr(waddr)
);
