// Testbench CRC reference

package ndb_tb_crc_pkg;

  localparam bit [31:0] CRC32C_POLY_REFLECTED = 32'h82F6_3B78;
  localparam bit [15:0] CRC16_T10_POLY = 16'h8BB7;

  // Widest stored word a testbench hands over whole
  localparam int unsigned WORD_MAX_W = 4096;

  typedef byte unsigned crc_bytes_t[];
  typedef logic [WORD_MAX_W-1:0] crc_word_t;

  // CRC-32C register after one more byte, one bit at a time
  function automatic bit [31:0] crc32c_bit_step(bit [31:0] state, byte unsigned value);
    for (int b = 0; b < 8; b++) begin
      bit feedback = state[0] ^ value[b];
      state = state >> 1;
      if (feedback) state = state ^ CRC32C_POLY_REFLECTED;
    end
    return state;
  endfunction

  // CRC-16/T10-DIF register after one more byte, one bit at a time
  function automatic bit [15:0] crc16_t10_bit_step(bit [15:0] state, byte unsigned value);
    for (int b = 7; b >= 0; b--) begin
      bit feedback = state[15] ^ value[b];
      state = state << 1;
      if (feedback) state = state ^ CRC16_T10_POLY;
    end
    return state;
  endfunction

  // Byte tables of both CRCs, from the bit steps
  typedef bit [31:0] crc32c_table_t[256];
  typedef bit [15:0] crc16_t10_table_t[256];

  function automatic crc32c_table_t crc32c_table_of();
    crc32c_table_t table_value;
    for (int i = 0; i < 256; i++) table_value[i] = crc32c_bit_step(32'(i), 8'h00);
    return table_value;
  endfunction

  function automatic crc16_t10_table_t crc16_t10_table_of();
    crc16_t10_table_t table_value;
    for (int i = 0; i < 256; i++) table_value[i] = crc16_t10_bit_step(16'(i) << 8, 8'h00);
    return table_value;
  endfunction

  localparam crc32c_table_t CRC32C_TABLE = crc32c_table_of();
  localparam crc16_t10_table_t CRC16_T10_TABLE = crc16_t10_table_of();

  // CRC-32C register after one more byte, bits least significant first
  function automatic bit [31:0] crc32c_step(bit [31:0] state, byte unsigned value);
    return (state >> 8) ^ CRC32C_TABLE[state[7:0]^value];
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
    return (state << 8) ^ CRC16_T10_TABLE[state[15:8]^value];
  endfunction

  // CRC-16/T10-DIF of a byte string
  function automatic bit [15:0] crc16_t10_bytes(crc_bytes_t data);
    bit [15:0] state = '0;
    foreach (data[k]) state = crc16_t10_step(state, data[k]);
    return state;
  endfunction

endpackage
