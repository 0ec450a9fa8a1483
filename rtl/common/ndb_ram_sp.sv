// Single-port RAM wrapper

module ndb_ram_sp #(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 256,
    localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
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

  // Macro table, in the order of ndb_ram_sp_macro
  localparam int NumKinds = 9;

  function automatic int macro_depth(int kind);
    case (kind)
      0: return 256;
      1: return 64;
      2: return 256;
      3: return 256;
      4: return 2048;
      5: return 128;
      6: return 64;
      7: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    case (kind)
      0: return 256;
      1: return 256;
      2: return 32;
      3: return 34;
      4: return 39;
      5: return 64;
      6: return 21;
      7: return 25;
      default: return 28;
    endcase
  endfunction

  // Footprint in square microns, with the 2 um placement halo on every side
  function automatic int macro_cost(int kind);
    case (kind)
      0: return 3278;
      1: return 1892;
      2: return 569;
      3: return 595;
      4: return 4151;
      5: return 530;
      6: return 145;
      7: return 171;
      default: return 186;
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

    logic [TileAddrW+RowW-1:0] addr_full;
    logic [TileAddrW-1:0] tile_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] row_q;
    logic [PadW-1:0] wdata_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits past WIDTH in the last column are never read
    logic [PadW-1:0] row_rdata[Rows];
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the address into row and macro address
    assign addr_full = (TileAddrW + RowW)'(addr);
    assign tile_addr = addr_full[TileAddrW-1:0];
    assign row = addr_full[TileAddrW+:RowW];
    assign wdata_pad = PadW'(wdata);

    // Tile rows by depth and columns by width
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_ce;
      assign row_ce = en && (row == RowW'(r));
      for (genvar c = 0; c < Columns; c++) begin : g_column
        ndb_ram_sp_macro #(
            .KIND  (Kind),
            .WIDTH (TileW),
            .ADDR_W(TileAddrW)
        ) u_tile (
            .clk  (clk),
            .ce   (row_ce),
            .we   (we),
            .addr (tile_addr),
            .wdata(wdata_pad[c*TileW+:TileW]),
            .rdata(row_rdata[r][c*TileW+:TileW])
        );
      end
    end

    // Hold the row of the last read for the output mux
    always_ff @(posedge clk) begin
      if (en && !we) row_q <= row;
    end

    assign rdata = row_rdata[row_q][WIDTH-1:0];
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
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
        if (en && !we) rdata_q <= read_choice[addr];
      end
    end else begin : g_plain
      always_ff @(posedge clk) begin
        if (en && !we) rdata_q <= mem[addr];
      end
    end

    assign rdata = rdata_q;
  end

endmodule
