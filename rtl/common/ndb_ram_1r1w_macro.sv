// Two-port register file macro select

module ndb_ram_1r1w_macro #(
    parameter int KIND   = 0,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = 7
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // Write every bit, the mask is not used
  localparam logic [WIDTH-1:0] FullMask = '1;

  // Instantiate the macro that the wrapper picked
  if (KIND == 0) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re),
        .wen_in   (we),
        .raddr_in (raddr),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (FullMask),
        .rdata_out(rdata)
    );
  end else if (KIND == 1) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re),
        .wen_in   (we),
        .raddr_in (raddr),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (FullMask),
        .rdata_out(rdata)
    );
  end else if (KIND == 2) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re),
        .wen_in   (we),
        .raddr_in (raddr),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (FullMask),
        .rdata_out(rdata)
    );
  end else begin : g_unknown
    $error("ndb_ram_1r1w_macro: no macro of kind %0d", KIND);
  end

endmodule
