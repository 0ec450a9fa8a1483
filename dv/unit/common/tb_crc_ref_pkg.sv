// Bit-serial CRC reference for the testbenches

package tb_crc_ref_pkg;

  typedef byte unsigned bytes_t[];

  // CRC-32C, reflected, taken bit by bit
  function automatic logic [31:0] crc32c(bytes_t data);
    logic [31:0] state = 32'hFFFF_FFFF;
    foreach (data[k]) begin
      for (int b = 0; b < 8; b++) begin
        logic feedback = state[0] ^ data[k][b];
        state = state >> 1;
        if (feedback) state = state ^ 32'h82F6_3B78;
      end
    end
    return state ^ 32'hFFFF_FFFF;
  endfunction

  // T10-DIF CRC-16, each byte MSB first, taken bit by bit
  function automatic logic [15:0] crc16_t10(bytes_t data);
    logic [15:0] state = 16'h0000;
    foreach (data[k]) begin
      for (int b = 7; b >= 0; b--) begin
        logic feedback = state[15] ^ data[k][b];
        state = state << 1;
        if (feedback) state = state ^ 16'h8BB7;
      end
    end
    return state;
  endfunction

endpackage
