// LLR mapper cover points

module ndb_llr_mapper_cover
  import ndb_pkg::*;
#(
    parameter  int unsigned SLOTS       = 2,
    localparam int unsigned TableIndexW = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   commit_take,
    input logic [TableIndexW-1:0] commit_table,
    input logic                   slot_busy     [SLOTS],
    input logic                   slot_fetched  [SLOTS],
    input logic [TableIndexW-1:0] slot_table    [SLOTS],
    input logic                   plane_error,
    input logic                   fetch_error,
    input logic                   register_error
);

  logic old_table_in_use;

  // A pass that has read the committed table and still writes its bank
  always_comb begin
    old_table_in_use = 1'b0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (slot_busy[s] && slot_fetched[s] && (slot_table[s] == commit_table)) begin
        old_table_in_use = 1'b1;
      end
    end
  end

  cov_commit_while_mapping_old_table :
  cover property (@(posedge clk) disable iff (!rst_n) commit_take && old_table_in_use);

  // Data-path errors of the plane buffers and the LLR tables
  cov_dp_error_plane_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) plane_error);

  cov_dp_error_llr_table_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_error);

  cov_dp_error_llr_table_register :
  cover property (@(posedge clk) disable iff (!rst_n) register_error);

endmodule
