// Payload model for the checker and output writer tests
package tb_payload_pkg;

  localparam int unsigned PayloadBytes = 4224;
  localparam int unsigned UserBytes = 4096;
  localparam int unsigned GuardOffset = 4096;
  localparam int unsigned AppTagOffset = 4098;
  localparam int unsigned RefTagOffset = 4100;
  localparam int unsigned MetaOffset = 4104;
  localparam int unsigned CrcOffset = 4220;
  localparam int unsigned WordBytes = 32;
  localparam int unsigned Words = PayloadBytes / WordBytes;

  typedef byte unsigned payload_t[PayloadBytes];

  function automatic logic [31:0] payload_crc32c(input payload_t p, input int unsigned count);
    logic [31:0] c = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < count; i++) c = ndb_tb_crc_pkg::crc32c_step(c, p[i]);
    return ~c;
  endfunction

  function automatic logic [15:0] payload_guard(input payload_t p);
    logic [15:0] c = '0;
    for (int unsigned i = 0; i < UserBytes; i++) c = ndb_tb_crc_pkg::crc16_t10_step(c, p[i]);
    return c;
  endfunction

  // CRC-32C of a stored 256-bit word, byte k in bits 8k+7:8k
  function automatic logic [31:0] word_crc32c(input logic [255:0] w);
    return ndb_tb_crc_pkg::crc32c_word(ndb_tb_crc_pkg::crc_word_t'(w), WordBytes);
  endfunction

  // Fill in guard, tags and CRC of a payload whose data and metadata are set
  function automatic void seal_payload(inout payload_t p, input logic [15:0] app_tag,
                                       input logic [31:0] ref_tag);
    logic [15:0] guard;
    logic [31:0] crc;
    guard = payload_guard(p);
    p[GuardOffset] = guard[15:8];
    p[GuardOffset+1] = guard[7:0];
    p[AppTagOffset] = app_tag[15:8];
    p[AppTagOffset+1] = app_tag[7:0];
    for (int i = 0; i < 4; i++) p[RefTagOffset+i] = ref_tag[31-8*i-:8];
    crc = payload_crc32c(p, CrcOffset);
    for (int i = 0; i < 4; i++) p[CrcOffset+i] = crc[8*i+:8];
  endfunction

  function automatic logic [255:0] payload_word(input payload_t p, input int unsigned w);
    logic [255:0] word;
    for (int k = 0; k < WordBytes; k++) word[8*k+:8] = p[WordBytes*w+k];
    return word;
  endfunction

  // Seeded xorshift generator, so a run repeats exactly
  function automatic logic [31:0] next_random(inout logic [31:0] state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

endpackage
