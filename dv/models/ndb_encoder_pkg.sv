// Systematic encoder for the code table

package ndb_encoder_pkg;
  import ndb_code_pkg::*;

  localparam int unsigned Z = CODE_Z;
  localparam int unsigned WEIGHT3_COLUMN = CODE_INFO_COLUMNS;

  typedef logic [Z-1:0] column_bits_t;
  typedef column_bits_t codeword_t[CODE_COLUMNS];

  // Put a column into the alignment of a shift: out[r] = in[(r + d) mod z]
  // A 2 KiB column (z = 128) sits in lanes 0 to 127 with the upper lanes 0.
  function automatic column_bits_t rotate(column_bits_t value, int unsigned amount,
                                          int unsigned z = Z);
    column_bits_t lanes = (z == Z) ? '1 : (column_bits_t'(1) << z) - 1'b1;
    int unsigned  shift = amount % z;
    if (shift == 0) return value & lanes;
    return ((value >> shift) | (value << (z - shift))) & lanes;
  endfunction

  // Circulant of a layer and column in the code of lifting z
  function automatic bit present(int unsigned z, int unsigned layer, int unsigned column);
    return (z == Z) ? BASE_PRESENT[layer][column] : BASE_PRESENT_2K[layer][column];
  endfunction

  function automatic int unsigned shift_of(int unsigned z, int unsigned layer, int unsigned column);
    return (z == Z) ? int'(BASE_SHIFT[layer][column]) : int'(BASE_SHIFT_2K[layer][column]);
  endfunction

  // Check sums of one layer, lane r = check r
  function automatic column_bits_t layer_checks(const ref codeword_t word, input int unsigned layer,
                                                input int unsigned z = Z);
    column_bits_t sum = '0;
    for (int unsigned c = 0; c < CODE_COLUMNS; c++) begin
      if (present(z, layer, c)) sum ^= rotate(word[c], shift_of(z, layer, c), z);
    end
    return sum;
  endfunction

  // Count the unsatisfied checks of a word
  function automatic int unsigned syndrome_weight(const ref codeword_t word,
                                                  input int unsigned z = Z);
    int unsigned weight = 0;
    for (int unsigned l = 0; l < CODE_LAYERS; l++) weight += $countones(layer_checks(word, l, z));
    return weight;
  endfunction

  // Fill columns 132 to 144 from the information columns 0 to 131
  function automatic void encode(ref codeword_t word, input int unsigned z = Z);
    column_bits_t info_sum[CODE_LAYERS];
    column_bits_t total = '0;

    // Sum the information part of every layer
    for (int unsigned l = 0; l < CODE_LAYERS; l++) begin
      info_sum[l] = '0;
      for (int unsigned c = 0; c < CODE_INFO_COLUMNS; c++) begin
        if (present(z, l, c)) info_sum[l] ^= rotate(word[c], shift_of(z, l, c), z);
      end
      total ^= info_sum[l];
    end

    // The sum of all layers leaves column 132 with an identity circulant
    word[WEIGHT3_COLUMN] = total;

    // Solve the dual diagonal one layer after another
    for (int unsigned l = 0; l + 1 < CODE_LAYERS; l++) begin
      column_bits_t rhs = info_sum[l];
      for (int unsigned c = WEIGHT3_COLUMN; c <= WEIGHT3_COLUMN + l; c++) begin
        if (present(z, l, c)) rhs ^= rotate(word[c], shift_of(z, l, c), z);
      end
      word[WEIGHT3_COLUMN+1+l] = rhs;
    end
  endfunction

endpackage
