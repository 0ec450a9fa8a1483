// One single-port RAM instance against a reference array

module tb_ram_sp_lane #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    parameter int OPS   = 3000
) (
    input  logic clk,
    input  int   seed,
    output logic done,
    output int   errors
);

  localparam int AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              we;
  logic [ AddrW-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model         [DEPTH];
  bit                written       [DEPTH];
  logic [WIDTH+31:0] random_fill;
  int                reads_checked;

  ndb_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Random reads and writes, with idle cycles between
  initial begin
    bit               check_pending;
    logic [WIDTH-1:0] want;
    process::self().srandom(seed + WIDTH * 7 + DEPTH);
    errors        = 0;
    reads_checked = 0;
    done          = 1'b0;
    check_pending = 1'b0;
    en            = 1'b0;
    we            = 1'b0;
    addr          = '0;
    wdata         = '0;
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      // Check the read of the last cycle
      if (check_pending && rdata !== want) begin
        $error("ram_sp %0dx%0d: read got %h, expected %h", DEPTH, WIDTH, rdata, want);
        errors++;
      end
      if (check_pending) reads_checked++;
      check_pending = 1'b0;
      en = ($urandom_range(0, 5) != 0);
      we = ($urandom_range(0, 1) != 0) || (op < DEPTH / 2);
      addr = AddrW'($urandom_range(0, DEPTH - 1));
      for (int k = 0; k < WIDTH; k += 32) random_fill[k+:32] = $urandom;
      wdata = random_fill[WIDTH-1:0];
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (en && written[addr]) begin
        check_pending = 1'b1;
        want = model[addr];
      end
    end
    @(negedge clk);
    en = 1'b0;
    $display("ram_sp %0dx%0d: %0d reads checked", DEPTH, WIDTH, reads_checked);
    if (reads_checked < OPS / 8) begin
      $error("ram_sp %0dx%0d: too few reads checked", DEPTH, WIDTH);
      errors++;
    end
    done = 1'b1;
  end

endmodule
