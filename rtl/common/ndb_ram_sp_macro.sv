// Single-port RAM macro select

module ndb_ram_sp_macro #(
    parameter int KIND   = 0,
    parameter int WIDTH  = 256,
    parameter int ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Instantiate the macro that the wrapper picked
  if (KIND == 0) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (KIND == 1) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (KIND == 2) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (KIND == 3) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (KIND == 4) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (KIND == 5) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (KIND == 6) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (KIND == 7) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (KIND == 8) begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_unknown
    $error("ndb_ram_sp_macro: no macro of kind %0d", KIND);
  end

endmodule
