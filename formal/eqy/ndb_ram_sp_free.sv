// Single-port RAM without contents for equivalence checks

module ndb_ram_sp #(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 256,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [WIDTH-1:0] rdata
);

  // Take the read data from the miter, so both copies read the same word
  assign rdata = ndb_escalation_miter.ram_rdata[WIDTH-1:0];

endmodule
