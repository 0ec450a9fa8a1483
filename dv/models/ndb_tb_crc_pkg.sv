// Testbench CRC reference

package ndb_tb_crc_pkg;

  localparam bit [31:0] CRC32C_POLY_REFLECTED = 32'h82F6_3B78;
  localparam bit [15:0] CRC16_T10_POLY = 16'h8BB7;

  // Widest stored word a testbench hands over whole
  localparam int unsigned WORD_MAX_W = 4096;

  typedef byte unsigned crc_bytes_t[];
  typedef logic [WORD_MAX_W-1:0] crc_word_t;

  // CRC-32C register after one more byte, bits least significant first
  function automatic bit [31:0] crc32c_step(bit [31:0] state, byte unsigned value);
    for (int b = 0; b < 8; b++) begin
      bit feedback = state[0] ^ value[b];
      state = state >> 1;
      if (feedback) state = state ^ CRC32C_POLY_REFLECTED;
    end
    return state;
  endfunction

  // CRC-32C of a byte string
  function automatic bit [31:0] crc32c_bytes(crc_bytes_t data);
    bit [31:0] state = '1;
    foreach (data[k]) state = crc32c_step(state, data[k]);
    return ~state;
  endfunction

  // CRC-32C of the low bytes of a word, byte k in bits 8k+7:8k
  function automatic bit [31:0] crc32c_word(crc_word_t word, int unsigned bytes);
    bit [31:0] state = '1;
    for (int unsigned k = 0; k < bytes; k++) state = crc32c_step(state, word[8*k+:8]);
    return ~state;
  endfunction

  // CRC-16/T10-DIF register after one more byte, bits most significant first
  function automatic bit [15:0] crc16_t10_step(bit [15:0] state, byte unsigned value);
    for (int b = 7; b >= 0; b--) begin
      bit feedback = state[15] ^ value[b];
      state = state << 1;
      if (feedback) state = state ^ CRC16_T10_POLY;
    end
    return state;
  endfunction

  // CRC-16/T10-DIF of a byte string
  function automatic bit [15:0] crc16_t10_bytes(crc_bytes_t data);
    bit [15:0] state = '0;
    foreach (data[k]) state = crc16_t10_step(state, data[k]);
    return state;
  endfunction

endpackage
