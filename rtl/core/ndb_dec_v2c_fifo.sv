// v2c message FIFO

module ndb_dec_v2c_fifo
  import ndb_dec_core_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    // Copies of the push and the pop, one for each lane group
    input  logic [FIFO_GROUPS-1:0] push,
    input  logic [FIFO_WORD_W-1:0] push_data,
    input  logic [FIFO_GROUPS-1:0] pop,
    output logic [FIFO_WORD_W-1:0] pop_data,
    output logic [   FIFO_PTR_W:0] count,
    output logic                   full,
    output logic                   empty
);

  // Count the entries with the first group's strobes
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= '0;
    end else begin
      if (push[0] && !pop[0]) count <= count + 1'b1;
      if (pop[0] && !push[0]) count <= count - 1'b1;
    end
  end

  assign full  = (count == (FIFO_PTR_W + 1)'(FIFO_DEPTH));
  assign empty = (count == '0);

  // Store each lane group with its own pointers
  // The pointers are copied because one register cannot drive the address
  // pins of every tile in time. The copies carry keep so that synthesis does
  // not merge them back.
  for (genvar g = 0; g < FIFO_GROUPS; g++) begin : g_group
    localparam int First = g * FIFO_GROUP_W;

    (* keep *)logic [FIFO_PTR_W-1:0] write_ptr;
    (* keep *)logic [FIFO_PTR_W-1:0] read_ptr;

    // Advance the pointers, the depth is a power of two
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        write_ptr <= '0;
        read_ptr  <= '0;
      end else begin
        if (push[g]) write_ptr <= write_ptr + 1'b1;
        if (pop[g]) read_ptr <= read_ptr + 1'b1;
      end
    end

    // Read data arrives the cycle after the pop, an entry pushed earlier is always readable
    ndb_ram_1r1w #(
        .WIDTH(FIFO_GROUP_W),
        .DEPTH(FIFO_DEPTH)
    ) u_ram (
        .clk  (clk),
        .re   (pop[g]),
        .raddr(read_ptr),
        .rdata(pop_data[First+:FIFO_GROUP_W]),
        .we   (push[g]),
        .waddr(write_ptr),
        .wdata(push_data[First+:FIFO_GROUP_W])
    );
  end

endmodule
