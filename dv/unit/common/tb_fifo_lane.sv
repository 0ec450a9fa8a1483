// One FIFO instance against a queue

module tb_fifo_lane #(
    parameter int WIDTH       = 8,
    parameter int DEPTH       = 5,
    parameter int ALMOST_FULL = DEPTH,
    parameter int OPS         = 4000
) (
    input  logic clk,
    input  int   seed,
    output logic done,
    output int   errors
);

  localparam int CountW = $clog2(DEPTH + 1);

  logic              rst_n;
  logic              push;
  logic [ WIDTH-1:0] push_data;
  logic              full;
  logic              almost_full;
  logic              pop;
  logic [ WIDTH-1:0] pop_data;
  logic              empty;
  logic [CountW-1:0] count;
  logic [ WIDTH-1:0] model        [$];
  logic [WIDTH+31:0] random_fill;
  int                pops_checked;
  int                full_cycles;
  int                empty_cycles;

  ndb_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .ALMOST_FULL(ALMOST_FULL)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_data  (push_data),
      .full       (full),
      .almost_full(almost_full),
      .pop        (pop),
      .pop_data   (pop_data),
      .empty      (empty),
      .count      (count)
  );

  task automatic check(bit condition, string what);
    if (!condition) begin
      $error("fifo %0dx%0d: %s (count %0d, model %0d)", DEPTH, WIDTH, what, count, model.size());
      errors++;
    end
  endtask

  // Random pushes and pops in phases that fill, drain and mix, with a reset
  // in mid-traffic and an access in the first cycle after it
  initial begin
    int push_odds;
    int pop_odds;
    process::self().srandom(seed + WIDTH * 3 + DEPTH);
    errors       = 0;
    pops_checked = 0;
    full_cycles  = 0;
    empty_cycles = 0;
    done         = 1'b0;
    rst_n        = 1'b0;
    push         = 1'b0;
    pop          = 1'b0;
    push_data    = '0;
    repeat (3) @(negedge clk);
    check(full && empty, "flags not held during reset");
    rst_n = 1'b1;
    #1;
    for (int op = 0; op < OPS; op++) begin
      if (op % 400 == 0) begin
        case ((op / 400) % 4)
          0: begin
            push_odds = 9;
            pop_odds  = 2;
          end
          1: begin
            push_odds = 2;
            pop_odds  = 9;
          end
          2: begin
            push_odds = 9;
            pop_odds  = 9;
          end
          default: begin
            push_odds = 5;
            pop_odds  = 5;
          end
        endcase
      end
      if (op == OPS / 2) begin
        rst_n = 1'b0;
        push  = 1'b0;
        pop   = 1'b0;
        @(negedge clk);
        @(negedge clk);
        model.delete();
        rst_n = 1'b1;
        #1;
      end

      // Compare the outputs with the queue
      check(count == CountW'(model.size()), "count differs");
      check(empty == (model.size() == 0), "empty differs");
      check(full == (model.size() == DEPTH), "full differs");
      check(almost_full == (model.size() >= ALMOST_FULL), "almost full differs");
      if (!empty && model.size() != 0) begin
        check(pop_data === model[0], "head word differs");
      end
      if (full) full_cycles++;
      if (empty) empty_cycles++;

      // Drive the next cycle
      push = !full && ($urandom_range(0, 9) < push_odds);
      pop  = !empty && ($urandom_range(0, 9) < pop_odds);
      for (int k = 0; k < WIDTH; k += 32) random_fill[k+:32] = $urandom;
      push_data = random_fill[WIDTH-1:0];
      @(posedge clk);
      if (pop) begin
        void'(model.pop_front());
        pops_checked++;
      end
      if (push) model.push_back(push_data);
      @(negedge clk);
    end
    push = 1'b0;
    pop  = 1'b0;
    $display("fifo %0dx%0d: %0d pops checked, full in %0d cycles, empty in %0d", DEPTH, WIDTH,
             pops_checked, full_cycles, empty_cycles);
    if (full_cycles == 0 || empty_cycles == 0) begin
      $error("fifo %0dx%0d: never reached full or empty", DEPTH, WIDTH);
      errors++;
    end
    done = 1'b1;
  end

endmodule
