// One two-port RAM instance against a reference array

module tb_ram_1r1w_lane #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    parameter int OPS   = 3000,
    parameter int KIND  = ndb_ram_macro_pkg::R1W_AUTO
) (
    input  logic clk,
    input  int   seed,
    output logic done,
    output int   errors
);

  localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              re;
  logic [ AddrW-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ AddrW-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] model         [DEPTH];
  bit                written       [DEPTH];
  logic [WIDTH+31:0] random_fill;
  int                reads_checked;
  int                collisions;

  ndb_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .MACRO_KIND(KIND)
  ) u_dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

`ifdef NDB_RAM_MACROS
  // Check that a fixed kind reached the tiling
  if (KIND != ndb_ram_macro_pkg::R1W_AUTO) begin : g_kind_check
    initial begin
      if (u_dut.g_macro.Kind != KIND) begin
        $error("tb_ram_1r1w_lane %0dx%0d: tiled from kind %0d, not %0d", DEPTH, WIDTH,
               u_dut.g_macro.Kind, KIND);
      end
    end
  end
`endif

  // Random reads and writes in the same cycle, some to one address
  initial begin
    bit               check_pending;
    logic [WIDTH-1:0] want;
    process::self().srandom(seed + WIDTH * 5 + DEPTH);
    errors        = 0;
    reads_checked = 0;
    collisions    = 0;
    done          = 1'b0;
    check_pending = 1'b0;
    re            = 1'b0;
    we            = 1'b0;
    raddr         = '0;
    waddr         = '0;
    wdata         = '0;
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (check_pending && rdata !== want) begin
        $error("ram_1r1w %0dx%0d: read got %h, expected %h", DEPTH, WIDTH, rdata, want);
        errors++;
      end
      if (check_pending) reads_checked++;
      check_pending = 1'b0;
      re = ($urandom_range(0, 3) != 0);
      we = ($urandom_range(0, 2) != 0);
      raddr = AddrW'($urandom_range(0, DEPTH - 1));
      waddr = ($urandom_range(0, 4) == 0) ? raddr : AddrW'($urandom_range(0, DEPTH - 1));
      for (int k = 0; k < WIDTH; k += 32) random_fill[k+:32] = $urandom;
      wdata = random_fill[WIDTH-1:0];
      // A read of the word being written returns the old word
      if (re && written[raddr]) begin
        check_pending = 1'b1;
        want = model[raddr];
        if (we && waddr == raddr) collisions++;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end
    @(negedge clk);
    re = 1'b0;
    we = 1'b0;
    $display("ram_1r1w %0dx%0d: %0d reads checked, %0d against a write to the same address", DEPTH,
             WIDTH, reads_checked, collisions);
    if (reads_checked < OPS / 8 || collisions == 0) begin
      $error("ram_1r1w %0dx%0d: too few reads or collisions checked", DEPTH, WIDTH);
      errors++;
    end
    done = 1'b1;
  end

endmodule
