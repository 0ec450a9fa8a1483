// Testbench shared types, CRCs and payloads

package ndb_tb_common_pkg;

  localparam int unsigned Z = 256;
  localparam int unsigned COLUMNS = 145;
  localparam int unsigned INFO_COLUMNS = 132;
  localparam int unsigned CW_BITS = COLUMNS * Z;
  localparam int unsigned PAYLOAD_BYTES = 4224;
  localparam int THRESHOLDS = 4;
  localparam int unsigned USER_BYTES = 4096;
  localparam int unsigned GUARD_OFFSET = 4096;
  localparam int unsigned APP_TAG_OFFSET = 4098;
  localparam int unsigned REF_TAG_OFFSET = 4100;
  localparam int unsigned META_OFFSET = 4104;
  localparam int unsigned CRC_OFFSET = 4220;
  localparam int unsigned HOST_META_BYTES = 124;
  localparam int unsigned XFER_DATA_BEATS = 290;
  localparam int unsigned XFER_BEATS = 291;
  localparam int unsigned XFER_BYTES = 4640;
  localparam int unsigned MAX_ROUNDS = 12;

  // Planes of the deepest read, at sense levels 0 to 3
  localparam int unsigned MAX_PLANES = 4;

  // Round transfer status, as in the round record
  localparam int unsigned ST_NONE = 0;
  localparam int unsigned ST_OK = 1;
  localparam int unsigned ST_CRC = 2;
  localparam int unsigned ST_FRAME = 3;
  localparam int unsigned ST_LEVEL = 4;
  localparam int unsigned ST_DUP = 5;
  localparam int unsigned ST_NAND = 6;
  localparam int unsigned ST_TIMEOUT = 7;
  localparam int unsigned ST_DP = 8;
  localparam int unsigned ST_ERASED = 9;

  // Check results, as in the round record
  localparam int unsigned CHK_NONE = 0;
  localparam int unsigned CHK_PASS = 1;
  localparam int unsigned CHK_DP = 2;
  localparam int unsigned CHK_CRC = 3;
  localparam int unsigned CHK_GUARD = 4;
  localparam int unsigned CHK_REF = 5;
  localparam int unsigned CHK_APP = 6;

  // Escalation reasons
  localparam int unsigned ESC_LADDER = 1;
  localparam int unsigned ESC_HOST_WRITE = 2;
  localparam int unsigned ESC_OUT_DP = 3;
  localparam int unsigned ESC_REBUILD = 4;
  localparam int unsigned ESC_DESC = 5;

  typedef bit [Z-1:0] col_t;
  typedef col_t plane_t[COLUMNS];
  typedef byte unsigned payload_t[PAYLOAD_BYTES];

  // Seeded generator, xorshift64*, so that every model draws its own stream
  class ndb_rng;
    bit  [63:0] state;
    bit         have_spare;
    real        spare;

    function new(int unsigned seed);
      state = {32'h9E37_79B9, seed} ^ 64'hD1B5_4A32_D192_ED03;
      if (state == 0) state = 64'h1;
      have_spare = 0;
      repeat (4) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned u32();
      bit [63:0] value = next();
      return value[63:32];
    endfunction

    // Uniform integer in [low, high]
    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(u32() % (32'(high - low) + 1));
    endfunction

    function bit chance(int unsigned per_mille);
      return (u32() % 1000) < per_mille;
    endfunction

    // Uniform in (0, 1)
    function real uniform();
      bit [63:0] value = next();
      return (real'(value[63:11]) + 0.5) / 9007199254740992.0;
    endfunction

    function void fill_words(ref bit [31:0] words[PAYLOAD_BYTES/4]);
      foreach (words[i]) words[i] = u32();
    endfunction

    // Standard normal by Box-Muller
    function real gauss();
      real u1, u2, radius;
      if (have_spare) begin
        have_spare = 0;
        return spare;
      end
      u1 = uniform();
      u2 = uniform();
      radius = $sqrt(-2.0 * $ln(u1));
      spare = radius * $sin(6.283185307179586 * u2);
      have_spare = 1;
      return radius * $cos(6.283185307179586 * u2);
    endfunction
  endclass

  // CRC-32C over the first bytes of a payload
  function automatic bit [31:0] crc32c_payload(const ref payload_t data, input int unsigned count);
    bit [31:0] c = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < count; i++) c = ndb_tb_crc_pkg::crc32c_step(c, data[i]);
    return ~c;
  endfunction

  // Transfer CRC over the 4,640 data bytes of a plane
  function automatic bit [31:0] crc32c_plane(const ref plane_t plane);
    bit [31:0] c = 32'hFFFF_FFFF;
    for (int w = 0; w < COLUMNS; w++) begin
      for (int k = 0; k < 32; k++) c = ndb_tb_crc_pkg::crc32c_step(c, plane[w][8*k+:8]);
    end
    return ~c;
  endfunction

  // Guard over the user data of a payload
  function automatic bit [15:0] guard_of(const ref payload_t data);
    bit [15:0] c = '0;
    for (int unsigned i = 0; i < USER_BYTES; i++) c = ndb_tb_crc_pkg::crc16_t10_step(c, data[i]);
    return c;
  endfunction

  // Payload fields
  function automatic void payload_fill(const ref bit [31:0] random_words[PAYLOAD_BYTES/4],
                                       ref payload_t data, input bit [63:0] lba,
                                       input bit [15:0] app_tag);
    bit [15:0] guard;
    bit [31:0] crc;
    for (int i = 0; i < USER_BYTES; i += 4) begin
      for (int k = 0; k < 4; k++) data[i+k] = random_words[i/4][8*k+:8];
    end
    for (int i = META_OFFSET; i < CRC_OFFSET; i++) data[i] = random_words[i/4][8*(i%4)+:8];
    guard = guard_of(data);
    data[GUARD_OFFSET] = guard[15:8];
    data[GUARD_OFFSET+1] = guard[7:0];
    data[APP_TAG_OFFSET] = app_tag[15:8];
    data[APP_TAG_OFFSET+1] = app_tag[7:0];
    for (int k = 0; k < 4; k++) data[REF_TAG_OFFSET+k] = lba[8*(3-k)+:8];
    crc = crc32c_payload(data, CRC_OFFSET);
    for (int k = 0; k < 4; k++) data[CRC_OFFSET+k] = crc[8*k+:8];
  endfunction

  function automatic bit [15:0] payload_app_tag(const ref payload_t data);
    return {data[APP_TAG_OFFSET], data[APP_TAG_OFFSET+1]};
  endfunction

  function automatic bit [31:0] payload_ref_tag(const ref payload_t data);
    return {
      data[REF_TAG_OFFSET], data[REF_TAG_OFFSET+1], data[REF_TAG_OFFSET+2], data[REF_TAG_OFFSET+3]
    };
  endfunction

  // Checker verdict on a payload, in the checker's priority order
  function automatic int unsigned payload_check(const ref payload_t data, input bit [63:0] lba,
                                                input bit [15:0] app_tag,
                                                input bit [15:0] app_mask);
    bit [31:0] crc = crc32c_payload(data, CRC_OFFSET);
    bit [31:0] stored = {
      data[CRC_OFFSET+3], data[CRC_OFFSET+2], data[CRC_OFFSET+1], data[CRC_OFFSET]
    };
    bit [15:0] guard = guard_of(data);
    if (crc != stored) return CHK_CRC;
    if (guard != {data[GUARD_OFFSET], data[GUARD_OFFSET+1]}) return CHK_GUARD;
    if (payload_ref_tag(data) != lba[31:0]) return CHK_REF;
    if (((payload_app_tag(data) ^ app_tag) & app_mask) != 0) return CHK_APP;
    return CHK_PASS;
  endfunction

  // Payload into the information columns, then the parity by the systematic encoder
  function automatic void payload_encode(const ref payload_t data, ref plane_t cw);
    ndb_encoder_pkg::codeword_t word;
    for (int w = 0; w < INFO_COLUMNS; w++) begin
      logic [Z-1:0] value;
      for (int k = 0; k < 32; k++) value[8*k+:8] = data[32*w+k];
      word[w] = value;
    end
    for (int w = INFO_COLUMNS; w < COLUMNS; w++) word[w] = '0;
    ndb_encoder_pkg::encode(word);
    for (int w = 0; w < COLUMNS; w++) cw[w] = col_t'(word[w]);
  endfunction

  function automatic int unsigned codeword_syndrome(const ref plane_t cw);
    ndb_encoder_pkg::codeword_t word;
    for (int w = 0; w < COLUMNS; w++) word[w] = cw[w];
    return ndb_encoder_pkg::syndrome_weight(word);
  endfunction

  // Hard-decision words 0..131 back into payload bytes
  function automatic void words_to_payload(const ref col_t words[INFO_COLUMNS], ref payload_t data);
    for (int w = 0; w < INFO_COLUMNS; w++) begin
      for (int k = 0; k < 32; k++) data[32*w+k] = words[w][8*k+:8];
    end
  endfunction

  // Soft bin of one cell, h + 2 s1 + 4 s2 + 8 s3, with 0 for the planes a round lacks
  function automatic int unsigned bin_of(const ref plane_t planes[MAX_PLANES],
                                         input int sense_count, input int column, input int lane);
    int unsigned bin = 0;
    for (int level = 0; level < MAX_PLANES; level++) begin
      if (level < sense_count && planes[level][column][lane]) bin += 1 << level;
    end
    return bin;
  endfunction

  function automatic int unsigned plane_ones(const ref plane_t plane);
    int unsigned count = 0;
    for (int w = 0; w < COLUMNS; w++) count += $countones(plane[w]);
    return count;
  endfunction

  // Job descriptor as the testbench offers it
  class ndb_job;
    int unsigned        uid;
    bit          [15:0] host_tag;
    bit          [ 3:0] die;
    bit          [23:0] row;
    bit          [ 1:0] cw_index;
    bit          [ 1:0] page_type;
    bit          [63:0] lba;
    bit          [15:0] app_tag;
    bit          [15:0] app_mask;
    bit          [63:0] data_addr;
    bit          [63:0] meta_addr;
    bit          [15:0] stripe_mask;
    bit          [ 3:0] parity_die;
    bit                 rebuild_en;
    longint             accept_time;

    function string describe();
      return $sformatf(
          "job %0d (tag %04h die %0d row %06h cw %0d page %0d lba %016h)",
          uid,
          host_tag,
          die,
          row,
          cw_index,
          page_type,
          lba
      );
    endfunction

    function bit same_page(bit [3:0] d, bit [23:0] r, bit [1:0] c, bit [1:0] p);
      return die == d && row == r && cw_index == c && page_type == p;
    endfunction
  endclass

  // Cycle count shared by the models
  class ndb_clock;
    longint now;
    function new();
      now = 0;
    endfunction
  endclass

  // One read request as seen on the port
  class ndb_read_req;
    int unsigned        uid;
    bit          [ 7:0] tag;
    bit          [ 3:0] die;
    bit          [23:0] row;
    bit          [ 1:0] cw_index;
    bit          [ 1:0] page_type;
    bit                 qlc;
    byte                offsets     [4];  // by read threshold
    int                 sense_count;
    bit                 neighbor;  // rd_req_neighbor
    longint             time_sent;
  endclass

  // What the channel delivered for one round, and how the block must see it
  class ndb_round_log;
    ndb_read_req req;
    int unsigned status;  // ST_OK or the failure the block must report
    plane_t      planes                                                            [MAX_PLANES];
    plane_t      neighbor_plane;  // planes of a neighbor round, as sent
    plane_t      parity_plane;
    int unsigned planes_ok;  // planes delivered intact before the round ended
    longint      planes_done;  // cycle of the last plane of a clean round
    longint      hard_done = -1;  // TLAST of the hard plane received intact, -1 if unknown
    longint      neighbor_done = -1;  // TLAST of the neighbor plane received intact, -1 if not
    longint      time_settled;  // last item of a clean round, or the failing event
    int unsigned stale_beats;
    int unsigned stale_responses;
    string       fault;
  endclass

  // One accepted write burst on the host bus
  class ndb_axi_burst;
    bit          [ 63:0] addr;
    int unsigned         len;
    bit          [127:0] data    [$];
    bit          [ 15:0] strb    [$];
    int unsigned         resp;
    longint              time_aw;
    longint              time_b;
  endclass

endpackage
