// LLR table store definitions

package ndb_llr_tables_pkg;
  import ndb_pkg::*;

  localparam int unsigned IMAGE_W = NBR_TABLE_ENTRIES * 8;
  localparam int unsigned COMMIT_DEPTH = 4;
  localparam int unsigned COMMIT_COUNT_W = $clog2(COMMIT_DEPTH + 1);

  typedef llr_t [NBR_TABLE_ENTRIES-1:0] table_t;

  // Every table as the engine sees it, with the entries past its size at 0
  typedef struct packed {
    crc_t   crc;
    table_t entries;
  } word_t;

  typedef enum logic [2:0] {
    OP_NONE,
    OP_COMMIT,
    OP_REFIT,
    OP_FETCH,
    OP_FW_READ,
    OP_FW_WRITE,
    OP_REFIT_NBR
  } op_e;

  // Word that a RAM write takes
  typedef enum logic [1:0] {
    SRC_CHECK,
    SRC_WALK,
    SRC_REFIT,
    SRC_MERGED
  } source_e;

  localparam int unsigned SOURCES = 2 ** $bits(source_e);

  // Registered access of one RAM
  typedef struct packed {
    logic    en;
    logic    install;
    logic    we;
    source_e source;
  } access_t;

  // Reset magnitudes by sense count and soft bits {s3, s2, s1}
  // A combination that the read cannot produce takes the outermost cell's
  // magnitude.
  function automatic int unsigned reset_magnitude(input int unsigned sense,
                                                  input int unsigned soft_bits);
    case (sense)
      1: return 7;
      2: return (soft_bits % 4 == 0) ? 2 : 9;
      3: return (soft_bits % 4 == 0) ? 2 : ((soft_bits % 4 == 1) ? 5 : 12);
      default: begin
        case (soft_bits)
          0: return 1;
          1: return 4;
          3: return 7;
          default: return 13;
        endcase
      end
    endcase
  endfunction

  // Build the reset table of a sense count, + for a hard bit of 0
  function automatic table_t reset_table(input int unsigned sense);
    table_t entries;
    int unsigned count;
    entries = '0;
    count   = (sense == 4) ? LLR_TABLE_ENTRIES : SHORT_TABLE_ENTRIES;
    for (int unsigned bin = 0; bin < count; bin++) begin
      int magnitude;
      magnitude    = int'(reset_magnitude(sense, bin >> 1));
      entries[bin] = ((bin & 1) != 0) ? llr_t'(-magnitude) : llr_t'(magnitude);
    end
    return entries;
  endfunction

  localparam table_t RESET_HARD = reset_table(1);
  localparam table_t RESET_SOFT2 = reset_table(2);
  localparam table_t RESET_SOFT3 = reset_table(3);
  localparam table_t RESET_SOFT4 = reset_table(4);

  // Neighbor reset entries by class, neighbor low first
  // The bins with s3 set hold the outer pair of their class.
  localparam int NBR_RESET3_LOW[SHORT_TABLE_ENTRIES] = '{4, 1, 8, -2, 14, -9, 14, -9};
  localparam int NBR_RESET3_HIGH[SHORT_TABLE_ENTRIES] = '{-1, -4, 2, -8, 9, -14, 9, -14};
  localparam int NBR_RESET4_LOW[SHORT_TABLE_ENTRIES] = '{4, 2, 6, -1, 15, -10, 9, -4};
  localparam int NBR_RESET4_HIGH[SHORT_TABLE_ENTRIES] = '{-2, -4, 1, -6, 10, -15, 4, -9};
  localparam int NBR_RESET4_OUTER[2][2] = '{'{15, -10}, '{10, -15}};

  function automatic table_t nbr_reset_table(input logic wide);
    table_t entries;
    entries = '0;
    if (!wide) begin
      for (int e = 0; e < SHORT_TABLE_ENTRIES; e++) begin
        entries[e] = llr_t'(NBR_RESET3_LOW[e]);
        entries[SHORT_TABLE_ENTRIES+e] = llr_t'(NBR_RESET3_HIGH[e]);
      end
    end else begin
      for (int e = 0; e < SHORT_TABLE_ENTRIES; e++) begin
        entries[e] = llr_t'(NBR_RESET4_LOW[e]);
        entries[SHORT_TABLE_ENTRIES+e] = llr_t'(NBR_RESET4_OUTER[0][e%2]);
        entries[LLR_TABLE_ENTRIES+e] = llr_t'(NBR_RESET4_HIGH[e]);
        entries[LLR_TABLE_ENTRIES+SHORT_TABLE_ENTRIES+e] = llr_t'(NBR_RESET4_OUTER[1][e%2]);
      end
    end
    return entries;
  endfunction

  localparam table_t RESET_NBR3 = nbr_reset_table(1'b0);
  localparam table_t RESET_NBR4 = nbr_reset_table(1'b1);

  // Byte e of the CRC image holds entry e
  function automatic logic [IMAGE_W-1:0] image(input table_t entries);
    logic [IMAGE_W-1:0] bytes;
    for (int e = 0; e < NBR_TABLE_ENTRIES; e++) bytes[8*e+:8] = {3'b000, entries[e]};
    return bytes;
  endfunction

  function automatic llr_t clamp(input llr_t value);
    return (value == llr_t'(-16)) ? llr_t'(-15) : value;
  endfunction

  function automatic int unsigned entry_count(input logic nbr, input logic wide);
    int unsigned plain_count;
    int unsigned nbr_count;
    plain_count = wide ? LLR_TABLE_ENTRIES : SHORT_TABLE_ENTRIES;
    nbr_count   = wide ? NBR_TABLE_ENTRIES : NBR_SHORT_ENTRIES;
    return nbr ? nbr_count : plain_count;
  endfunction

  // Keep the entries that a table of its size holds
  function automatic table_t trim(input logic nbr, input logic wide, input table_t entries);
    table_t kept;
    kept = entries;
    for (int e = 0; e < NBR_TABLE_ENTRIES; e++) begin
      if (e >= entry_count(nbr, wide)) kept[e] = '0;
    end
    return kept;
  endfunction

  // Split a stored word into its CRC and its entries
  function automatic word_t unpack_word(input logic [$bits(word_t)-1:0] raw,
                                        input int unsigned count);
    word_t word;
    word.entries = '0;
    for (int e = 0; e < NBR_TABLE_ENTRIES; e++) begin
      if (e < count) word.entries[e] = raw[LLR_W*e+:LLR_W];
    end
    word.crc = raw[LLR_W*count+:CRC_W];
    return word;
  endfunction

  // Keep an access only for the RAM that it selects
  function automatic access_t select_access(input access_t access, input logic selected);
    access_t kept;
    kept         = access;
    kept.en      = access.en && selected;
    kept.install = access.install && selected;
    return kept;
  endfunction

endpackage
