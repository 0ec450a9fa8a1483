// Two-port RAM wrapper

module ndb_ram_1r1w #(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 256,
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

  // Macro table, in the order of ndb_ram_1r1w_macro
  localparam int NumKinds = 3;

  function automatic int macro_depth(int kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  // Footprint in square microns, with the 2 um placement halo on every side
  function automatic int macro_cost(int kind);
    case (kind)
      0: return 465;
      1: return 396;
      default: return 210;
    endcase
  endfunction

  // Pick the kind of least total footprint, then of fewest instances
  function automatic int pick_macro();
    int best_kind = 0;
    int best_cost = 0;
    int best_count = 0;
    for (int kind = 0; kind < NumKinds; kind++) begin
      int columns = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
      int rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
      int count = columns * rows;
      int cost = count * macro_cost(kind);
      if (kind == 0 || cost < best_cost || (cost == best_cost && count < best_count)) begin
        best_kind  = kind;
        best_cost  = cost;
        best_count = count;
      end
    end
    return best_kind;
  endfunction

  if (UseMacros) begin : g_macro
    localparam int Kind = pick_macro();
    localparam int TileW = macro_width(Kind);
    localparam int TileDepth = macro_depth(Kind);
    localparam int TileAddrW = $clog2(TileDepth);
    localparam int Columns = (WIDTH + TileW - 1) / TileW;
    localparam int Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int PadW = Columns * TileW;

    logic [TileAddrW+RowW-1:0] raddr_full;
    logic [TileAddrW+RowW-1:0] waddr_full;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row_q;
    logic [PadW-1:0] wdata_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits past WIDTH in the last column are never read
    logic [PadW-1:0] row_rdata[Rows];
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

    // Hold the row of the last read for the output mux
    always_ff @(posedge clk) begin
      if (re) read_row_q <= read_row;
    end

    assign rdata = row_rdata[read_row_q][WIDTH-1:0];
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
