// LLR mapper cover points

module ndb_llr_mapper_cover
  import ndb_pkg::*;
#(
    parameter int unsigned NUM_DIES = MAX_DIES,
    parameter int unsigned SLOTS    = 2,
    parameter int unsigned INDEX_W  = 9
) (
    input logic               clk,
    input logic               rst_n,
    input logic               commit_install,
    input logic               commit_refused,
    input logic               commit_wide,
    input logic               commit_nbr,
    input logic [INDEX_W-1:0] commit_table,
    input logic               fetch_take,
    input logic               fetch_wide,
    input logic [INDEX_W-1:0] fetch_table,
    input logic               slot_busy     [SLOTS],
    input logic               slot_fetched  [SLOTS],
    input logic               slot_wide     [SLOTS],
    input logic               slot_nbr      [SLOTS],
    input logic [INDEX_W-1:0] slot_table    [SLOTS],
    input logic               pass_end,
    input logic               pass_wide,
    input logic               pass_nbr,
    input logic               pass_error,
    input logic               refit_install,
    input logic               refit_wide,
    input logic               refit_keep_any,
    input logic               refit_refused,
    input logic               read_refused,
    input logic               write_repair,
    input logic               plane_error,
    input logic               fetch_error,
    input logic               register_error
);

  localparam int unsigned TlcWide = NUM_DIES * PAGE_TYPES;
  localparam int unsigned TlcShort = TlcWide * SHORT_TABLE_SENSES;

  logic old_table_in_use;
  logic op_qlc;
  logic fetch_qlc;

  // A QLC table sits behind the TLC tables of its size
  function automatic logic qlc_index(input logic wide, input logic [INDEX_W-1:0] index);
    return wide ? (int'(index) >= TlcWide) : (int'(index) >= TlcShort);
  endfunction

  // The engine holds the table of a commit or refit in one register
  assign op_qlc    = qlc_index(commit_wide, commit_table);
  assign fetch_qlc = qlc_index(fetch_wide, fetch_table);

  // A pass that has read the committed table and still writes its bank
  always_comb begin
    old_table_in_use = 1'b0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (slot_busy[s] && slot_fetched[s] && (slot_wide[s] == commit_wide)
          && (slot_nbr[s] == commit_nbr) && (slot_table[s] == commit_table)) begin
        old_table_in_use = 1'b1;
      end
    end
  end

  cov_commit_while_mapping_old_table :
  cover property (@(posedge clk) disable iff (!rst_n) commit_install && old_table_in_use);

  cov_tbl_commit_wide_while_mapping :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_install && commit_wide && old_table_in_use);

  // QLC tables in use
  cov_tbl_qlc_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_take && fetch_qlc);

  cov_tbl_qlc_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_install && op_qlc);

  cov_tbl_qlc_refit :
  cover property (@(posedge clk) disable iff (!rst_n) refit_install && op_qlc);

  cov_tbl_qlc_commit_while_mapping :
  cover property (@(posedge clk) disable iff (!rst_n) commit_install && op_qlc && old_table_in_use);

  // Wide tables in use
  cov_map_wide_pass :
  cover property (@(posedge clk) disable iff (!rst_n) pass_end && pass_wide && !pass_error);

  cov_refit_wide_installed :
  cover property (@(posedge clk) disable iff (!rst_n) refit_install && refit_wide);

  // Neighbor tables in use
  cov_map_nbr_pass_3level :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass_end && pass_nbr && !pass_wide && !pass_error);

  cov_map_nbr_pass_4level :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass_end && pass_nbr && pass_wide && !pass_error);

  cov_tbl_nbr_commit_while_mapping :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_install && commit_nbr && old_table_in_use);

  cov_refit_nbr_keep :
  cover property (@(posedge clk) disable iff (!rst_n) refit_install && commit_nbr && refit_keep_any);

  cov_refit_nbr_crc_refused :
  cover property (@(posedge clk) disable iff (!rst_n) refit_refused);

  // Shadow words that fail their CRC
  cov_tbl_commit_crc_refused :
  cover property (@(posedge clk) disable iff (!rst_n) commit_refused);

  cov_tbl_read_crc_error :
  cover property (@(posedge clk) disable iff (!rst_n) read_refused);

  cov_tbl_write_repair :
  cover property (@(posedge clk) disable iff (!rst_n) write_repair);

  // Data-path errors of the plane buffers and the LLR tables
  cov_dp_error_plane_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) plane_error);

  cov_dp_error_llr_table_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_error);

  cov_dp_error_llr_table_register :
  cover property (@(posedge clk) disable iff (!rst_n) register_error);

endmodule
