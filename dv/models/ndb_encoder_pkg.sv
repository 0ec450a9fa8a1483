// Systematic encoder for the code table

package ndb_encoder_pkg;
  import ndb_code_pkg::*;

  localparam int unsigned Z = CODE_Z;
  localparam int unsigned WEIGHT3_COLUMN = CODE_INFO_COLUMNS;

  typedef logic [Z-1:0] column_bits_t;
  typedef column_bits_t codeword_t[CODE_COLUMNS];

  // Put a column into the alignment of a shift: out[r] = in[(r + d) mod Z]
  function automatic column_bits_t rotate(column_bits_t value, int unsigned amount);
    int unsigned shift = amount % Z;
    if (shift == 0) return value;
    return (value >> shift) | (value << (Z - shift));
  endfunction

  // Check sums of one layer, lane r = check r
  function automatic column_bits_t layer_checks(const ref codeword_t word,
                                                input int unsigned layer);
    column_bits_t sum = '0;
    for (int unsigned c = 0; c < CODE_COLUMNS; c++) begin
      if (BASE_PRESENT[layer][c]) sum ^= rotate(word[c], int'(BASE_SHIFT[layer][c]));
    end
    return sum;
  endfunction

  // Count the unsatisfied checks of a word
  function automatic int unsigned syndrome_weight(const ref codeword_t word);
    int unsigned weight = 0;
    for (int unsigned l = 0; l < CODE_LAYERS; l++) weight += $countones(layer_checks(word, l));
    return weight;
  endfunction

  // Fill columns 132 to 144 from the information columns 0 to 131
  function automatic void encode(ref codeword_t word);
    column_bits_t info_sum[CODE_LAYERS];
    column_bits_t total = '0;

    // Sum the information part of every layer
    for (int unsigned l = 0; l < CODE_LAYERS; l++) begin
      info_sum[l] = '0;
      for (int unsigned c = 0; c < CODE_INFO_COLUMNS; c++) begin
        if (BASE_PRESENT[l][c]) info_sum[l] ^= rotate(word[c], int'(BASE_SHIFT[l][c]));
      end
      total ^= info_sum[l];
    end

    // The sum of all layers leaves column 132 with an identity circulant
    word[WEIGHT3_COLUMN] = total;

    // Solve the dual diagonal one layer after another
    for (int unsigned l = 0; l + 1 < CODE_LAYERS; l++) begin
      column_bits_t rhs = info_sum[l];
      for (int unsigned c = WEIGHT3_COLUMN; c <= WEIGHT3_COLUMN + l; c++) begin
        if (BASE_PRESENT[l][c]) rhs ^= rotate(word[c], int'(BASE_SHIFT[l][c]));
      end
      word[WEIGHT3_COLUMN+1+l] = rhs;
    end
  endfunction

endpackage
