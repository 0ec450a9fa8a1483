// Decoder core bench

module tb_dec_bench
  import ndb_pkg::*;
  import ndb_tb_crc_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  ndb_dec_if #(.NUM_CORES(1)) dec_if ();
  ndb_llr_rd_if #(.NUM_CORES(1)) llr_rd_if ();
  ndb_hd_wr_if #(.NUM_CORES(1)) hd_wr_if ();

  ndb_dec_core #(
      .CORE_INDEX(0),
      .NUM_CORES (1)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .dec   (dec_if.core),
      .llr_rd(llr_rd_if.core),
      .hd_wr (hd_wr_if.core)
  );

  // CRC-32C of a stored word of the given width
  function automatic crc_t crc32c(input logic [LLR_WORD_W-1:0] data, input int bits);
    return crc32c_word(crc_word_t'(data), bits / 8);
  endfunction

  // LLR banks
  logic [LLR_WORD_W-1:0] llr_mem[BANKS_PER_CORE][CW_COLUMNS];
  crc_t llr_crc[BANKS_PER_CORE][CW_COLUMNS];
  logic rsp_valid_1, rsp_valid_2;
  logic [LLR_WORD_W-1:0] rsp_data_1, rsp_data_2;
  crc_t rsp_crc_1, rsp_crc_2;

  // Answer every request exactly two cycles later
  always @(posedge clk) begin
    rsp_valid_1 <= rst_n && llr_rd_if.req_valid[0];
    if (llr_rd_if.req_valid[0] && int'(llr_rd_if.req_addr[0]) < CW_COLUMNS) begin
      rsp_data_1 <= llr_mem[llr_rd_if.req_bank[0]][llr_rd_if.req_addr[0]];
      rsp_crc_1  <= llr_crc[llr_rd_if.req_bank[0]][llr_rd_if.req_addr[0]];
    end else begin
      rsp_data_1 <= 'x;
      rsp_crc_1  <= 'x;
    end
    rsp_valid_2 <= rsp_valid_1;
    rsp_data_2  <= rsp_data_1;
    rsp_crc_2   <= rsp_crc_1;
  end

  assign llr_rd_if.rsp_valid[0] = rsp_valid_2;
  assign llr_rd_if.rsp_data[0]  = rsp_data_2;
  assign llr_rd_if.rsp_crc[0]   = rsp_crc_2;

  // Store one LLR bank word with its CRC
  function automatic void write_llr(input int bank, input int column,
                                    input logic [LLR_WORD_W-1:0] data);
    llr_mem[bank][column] = data;
    llr_crc[bank][column] = crc32c(data, LLR_WORD_W);
  endfunction

endmodule
