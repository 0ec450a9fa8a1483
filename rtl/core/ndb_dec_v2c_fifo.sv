// v2c message FIFO

module ndb_dec_v2c_fifo
  import ndb_dec_core_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   push,
    input  logic [FIFO_WORD_W-1:0] push_data,
    input  logic                   pop,
    output logic [FIFO_WORD_W-1:0] pop_data,
    output logic [   FIFO_PTR_W:0] count,
    output logic                   full,
    output logic                   empty
);

  logic [FIFO_PTR_W-1:0] write_ptr;
  logic [FIFO_PTR_W-1:0] read_ptr;

  // Advance the pointers, the depth is a power of two
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr + 1'b1;
      if (push && !pop) count <= count + 1'b1;
      if (pop && !push) count <= count - 1'b1;
    end
  end

  assign full  = (count == (FIFO_PTR_W + 1)'(FIFO_DEPTH));
  assign empty = (count == '0);

  // Read data arrives the cycle after the pop, an entry pushed earlier is always readable
  ndb_ram_1r1w #(
      .WIDTH(FIFO_WORD_W),
      .DEPTH(FIFO_DEPTH)
  ) u_ram (
      .clk  (clk),
      .re   (pop),
      .raddr(read_ptr),
      .rdata(pop_data),
      .we   (push),
      .waddr(write_ptr),
      .wdata(push_data)
  );

endmodule
