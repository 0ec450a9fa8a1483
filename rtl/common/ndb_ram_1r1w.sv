// Two-port RAM wrapper

module ndb_ram_1r1w
  import ndb_ram_macro_pkg::*;
#(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    // Register-file kind of the tiles, R1W_AUTO for the least footprint
    parameter int MACRO_KIND = R1W_AUTO,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata
);

  // Arrays up to this size are flops
  localparam int FlopLimitBits = 4096;

  // Simulation keeps the behavioral array unless the tiling is asked for
`ifdef SYNTHESIS
  localparam bit MacroBuild = 1'b1;
`elsif NDB_RAM_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  localparam bit UseMacros = MacroBuild && (WIDTH * DEPTH > FlopLimitBits);

  // A read of the address written in the same cycle returns the old word.
  // Nothing else is promised for that case.

  if (UseMacros) begin : g_macro
    localparam int AutoKind = pick_macro(R1W_MACROS, R1W_MACRO_KINDS, WIDTH, DEPTH);
    localparam int Kind = (MACRO_KIND == R1W_AUTO) ? AutoKind : MACRO_KIND;

    // Stop on a kind outside the list
    if (Kind < 0 || Kind >= R1W_MACRO_KINDS) begin : g_bad_kind
      $error("ndb_ram_1r1w: no register-file macro of kind %0d", MACRO_KIND);
    end

    localparam int TileW = R1W_MACROS[Kind].width;
    localparam int TileDepth = R1W_MACROS[Kind].depth;
    localparam int TileAddrW = $clog2(TileDepth);
    localparam int Columns = (WIDTH + TileW - 1) / TileW;
    localparam int Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int PadW = Columns * TileW;
    localparam int RowSlots = 2 ** RowW;

    logic [TileAddrW+RowW-1:0] raddr_full;
    logic [TileAddrW+RowW-1:0] waddr_full;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] write_row;
    logic [PadW-1:0] wdata_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits past WIDTH in the last column and the padding rows are never read
    logic [PadW-1:0] row_rdata[RowSlots];
    logic [PadW-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // Split both addresses into row and macro address
    assign raddr_full = (TileAddrW + RowW)'(raddr);
    assign waddr_full = (TileAddrW + RowW)'(waddr);
    assign read_row   = raddr_full[TileAddrW+:RowW];
    assign write_row  = waddr_full[TileAddrW+:RowW];
    assign wdata_pad  = PadW'(wdata);

    // Tile rows by depth and columns by width
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_re;
      logic row_we;
      assign row_re = re && (read_row == RowW'(r));
      assign row_we = we && (write_row == RowW'(r));
      for (genvar c = 0; c < Columns; c++) begin : g_column
        ndb_ram_1r1w_macro #(
            .KIND  (Kind),
            .WIDTH (TileW),
            .ADDR_W(TileAddrW)
        ) u_tile (
            .clk  (clk),
            .re   (row_re),
            .raddr(raddr_full[TileAddrW-1:0]),
            .rdata(row_rdata[r][c*TileW+:TileW]),
            .we   (row_we),
            .waddr(waddr_full[TileAddrW-1:0]),
            .wdata(wdata_pad[c*TileW+:TileW])
        );
      end
    end

    // Fill the row slots past the last row, so no row select leaves the array
    for (genvar r = Rows; r < RowSlots; r++) begin : g_row_pad
      assign row_rdata[r] = '0;
    end

    // Select the row of the last read
    // Every column holds its own copy of the row, because one register cannot
    // drive the output mux of every column in time. The copies carry keep so
    // that synthesis does not merge them back.
    if (Rows == 1) begin : g_one_row
      assign rdata_pad = row_rdata[0];
    end else begin : g_rows
      for (genvar c = 0; c < Columns; c++) begin : g_column
        (* keep *) logic [RowW-1:0] read_row_q;

        always_ff @(posedge clk) begin
          if (re) read_row_q <= read_row;
        end

        assign rdata_pad[c*TileW+:TileW] = row_rdata[read_row_q][c*TileW+:TileW];
      end
    end

    assign rdata = rdata_pad[WIDTH-1:0];
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
    end

    // Pad the read mux of a flop array to a power of two, so no select
    // leaves the array. Larger arrays reach here only in simulation.
    if (WIDTH * DEPTH <= FlopLimitBits) begin : g_padded
      logic [WIDTH-1:0] read_choice[2**AddrW];

      for (genvar i = 0; i < 2 ** AddrW; i++) begin : g_read_choice
        if (i < DEPTH) begin : g_entry
          assign read_choice[i] = mem[i];
        end else begin : g_pad
          assign read_choice[i] = '0;
        end
      end

      always_ff @(posedge clk) begin
        if (re) rdata_q <= read_choice[raddr];
      end
    end else begin : g_plain
      always_ff @(posedge clk) begin
        if (re) rdata_q <= mem[raddr];
      end
    end

    assign rdata = rdata_q;
  end

endmodule
