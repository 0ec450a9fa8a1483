// TLC die array model

package ndb_nand_model_pkg;
  import ndb_tb_common_pkg::*;

  // Threshold voltages are held in eighths of a DAC step
  localparam int VT_SCALE = 8;
  localparam int STATES = 8;

  // Half the spacing of two state means, in DAC steps: the signal amplitude
  // that the read windows are given in
  localparam int AMPLITUDE_STEPS = 40;

  // Windows of the four-level read, in units of the signal amplitude, as the
  // accuracy study chose them
  localparam real WINDOWS4[3] = '{0.16, 0.35, 0.64};

  // Offsets of one read, indexed by read threshold
  localparam int THRESHOLDS = 4;
  typedef int offsets_t[THRESHOLDS];

  // Noise and drift of one die
  class ndb_die_profile;
    real sigma;  // programmed states, DAC steps
    real erased_sigma;
    real retention;  // downward shift of the top state, DAC steps
    real disturb;  // upward shift of erased cells per read of the block, DAC steps

    function new(real sigma_value = 6.0, real retention_value = 0.0, real disturb_value = 0.0);
      sigma = sigma_value;
      erased_sigma = 4.0;
      retention = retention_value;
      disturb = disturb_value;
    endfunction
  endclass

  // The cells behind one codeword of a wordline, holding all three pages
  class ndb_wordline;
    bit       [ 3:0] die;
    bit       [23:0] row;
    bit       [ 1:0] cw_index;
    bit              erased;
    payload_t        payload  [ 3];
    plane_t          codeword [ 3];
    byte             state    [];
    int              vt       [];

    function new();
      state = new[CW_BITS];
      vt = new[CW_BITS];
    endfunction
  endclass

  class ndb_nand_model;
    ndb_rng               rng;
    ndb_die_profile       profile        [    16];
    ndb_wordline          lines[bit                [29:0]];
    int unsigned          block_reads[bit          [19:0]];
    int                   mean           [STATES];
    int                   threshold      [   1:7];
    int                   delta1;
    int                   delta2;
    int                   delta4         [   1:3];
    int unsigned          reads;

    // Gray code: state by {lower, middle, upper} bits
    int                   state_of_bits  [     8]           = '{5, 4, 6, 7, 2, 3, 1, 0};
    bit             [2:0] bits_of_state  [STATES];

    function new(int unsigned seed);
      rng = new(seed ^ 32'h4E41_4E44);
      for (int d = 0; d < 16; d++) profile[d] = new();
      mean[0] = -60;
      for (int s = 1; s < STATES; s++) mean[s] = 80 * s - 40;
      for (int k = 1; k <= 7; k++) threshold[k] = 80 * k - 80;
      delta1 = 8;
      delta2 = 16;

      // Keep the four-level windows in eighths of a step, since they fall between steps
      for (int k = 1; k <= 3; k++)
        delta4[k] = $rtoi(WINDOWS4[k-1] * AMPLITUDE_STEPS * VT_SCALE + 0.5);
      reads = 0;
      for (int b = 0; b < 8; b++) bits_of_state[state_of_bits[b]] = 3'(b);
    endfunction

    function bit [29:0] key(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index);
      return {die, row, cw_index};
    endfunction

    function bit has_line(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index);
      return lines.exists(key(die, row, cw_index));
    endfunction

    function ndb_wordline line(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index);
      if (!lines.exists(key(die, row, cw_index))) return null;
      return lines[key(die, row, cw_index)];
    endfunction

    // Bit of a page type for each state: lower is bit 2, middle 1, upper 0
    function bit page_bit(int s, int page);
      return bits_of_state[s][2-page];
    endfunction

    // Program three pages of payload into one codeword's cells
    function void write_page(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index,
                             const ref payload_t lower, const ref payload_t middle,
                             const ref payload_t upper);
      ndb_wordline wl = new();
      ndb_die_profile p = profile[die];
      wl.die = die;
      wl.row = row;
      wl.cw_index = cw_index;
      wl.erased = 0;
      wl.payload[0] = lower;
      wl.payload[1] = middle;
      wl.payload[2] = upper;
      for (int t = 0; t < 3; t++) payload_encode(wl.payload[t], wl.codeword[t]);
      for (int n = 0; n < CW_BITS; n++) begin
        bit [2:0] bits;
        int s;
        real sigma;
        bits[2] = wl.codeword[0][n/Z][n%Z];
        bits[1] = wl.codeword[1][n/Z][n%Z];
        bits[0] = wl.codeword[2][n/Z][n%Z];
        s = state_of_bits[bits];
        sigma = (s == 0) ? p.erased_sigma : p.sigma;
        wl.state[n] = byte'(s);
        wl.vt[n] = $rtoi((real'(mean[s]) + sigma * rng.gauss()) * VT_SCALE + 1000000.5) - 1000000;
      end
      lines[key(die, row, cw_index)] = wl;
    endfunction

    // Leave a codeword's cells erased, with some cells that read as 0 on one page type
    function void erase(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index, int page,
                        int stray_zeros);
      ndb_wordline wl = new();
      int stray_state = (page == 0) ? 4 : (page == 1) ? 2 : 1;
      int placed = 0;
      wl.die = die;
      wl.row = row;
      wl.cw_index = cw_index;
      wl.erased = 1;
      for (int t = 0; t < 3; t++) begin
        for (int k = 0; k < PAYLOAD_BYTES; k++) wl.payload[t][k] = 8'hFF;
        for (int w = 0; w < COLUMNS; w++) wl.codeword[t][w] = '1;
      end
      for (int n = 0; n < CW_BITS; n++) begin
        wl.state[n] = 0;
        wl.vt[n] = $rtoi((real'(mean[0]) + 4.0 * rng.gauss()) * VT_SCALE + 1000000.5) - 1000000;
      end
      while (placed < stray_zeros) begin
        int n = rng.range(0, CW_BITS - 1);
        if (wl.state[n] != 0) continue;
        wl.state[n] = byte'(stray_state);
        wl.vt[n] = mean[stray_state] * VT_SCALE;
        placed++;
      end
      lines[key(die, row, cw_index)] = wl;
    endfunction

    // Program a stripe: every data die gets its own three pages, and the parity
    // die the XOR of theirs, so the members of each page type XOR to zero
    function void write_stripe(bit [15:0] dies, bit [3:0] parity_die, bit [23:0] row,
                               bit [1:0] cw_index, const ref payload_t data[16][3]);
      payload_t parity[3];
      for (int t = 0; t < 3; t++) for (int k = 0; k < PAYLOAD_BYTES; k++) parity[t][k] = 8'h00;
      for (int d = 0; d < 16; d++) begin
        if (!dies[d] || d == int'(parity_die)) continue;
        for (int t = 0; t < 3; t++)
        for (int k = 0; k < PAYLOAD_BYTES; k++) parity[t][k] ^= data[d][t][k];
        write_page(4'(d), row, cw_index, data[d][0], data[d][1], data[d][2]);
      end
      if (dies[parity_die]) write_page(parity_die, row, cw_index, parity[0], parity[1], parity[2]);
    endfunction

    // XOR of the stored payloads of a set of dies at one position, for checks
    function void stripe_xor(bit [15:0] dies, bit [23:0] row, bit [1:0] cw_index, int page,
                             ref payload_t sum);
      foreach (sum[k]) sum[k] = 8'h00;
      for (int d = 0; d < 16; d++) begin
        ndb_wordline wl = line(4'(d), row, cw_index);
        if (!dies[d] || wl == null) continue;
        foreach (sum[k]) sum[k] ^= wl.payload[page][k];
      end
    endfunction

    // Spread a codeword's cells over every state, so reads return noise while
    // the stored payload stays what the stripe needs
    function void scramble(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index);
      ndb_wordline wl = line(die, row, cw_index);
      if (wl == null) return;
      for (int n = 0; n < CW_BITS; n++) begin
        int s = rng.range(0, STATES - 1);
        wl.state[n] = byte'(s);
        wl.vt[n] = mean[s] * VT_SCALE;
      end
    endfunction

    // Drift of one state on a die and block, in eighths of a step
    function int drift(int s, bit [3:0] die, bit [19:0] block_key);
      ndb_die_profile p = profile[die];
      real shift = -p.retention * real'(s) / 7.0;
      if (s == 0 && block_reads.exists(block_key))
        shift += p.disturb * real'(block_reads[block_key]);
      return $rtoi(shift * VT_SCALE + 1000000.5) - 1000000;
    endfunction

    // Read thresholds of a page type
    function int thresholds_of(int page);
      if (page == 0) return 1;
      if (page == 1) return 2;
      return 4;
    endfunction

    // State boundary of read threshold k of a page type
    function int boundary_of(int page, int k);
      if (page == 0) return 4;
      if (page == 1) return (k == 0) ? 2 : 6;
      return 2 * k + 1;
    endfunction

    // The same offset at every read threshold
    function offsets_t uniform(int offset);
      offsets_t offsets;
      foreach (offsets[k]) offsets[k] = offset;
      return offsets;
    endfunction

    // Sense one page with an offset per read threshold, returning sense_count
    // planes. Offsets of thresholds that the page does not have are ignored.
    function bit read(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index, int page,
                      int offsets[THRESHOLDS], int sense_count, ref plane_t planes[MAX_PLANES]);
      ndb_wordline wl;
      int edges[$];
      int shift[STATES];
      int window[1:3];
      bit [19:0] block_key = {die, row[23:8]};
      if (!has_line(die, row, cw_index)) return 0;
      wl = lines[key(die, row, cw_index)];
      for (int s = 0; s < STATES; s++) shift[s] = drift(s, die, block_key);

      // Place each read threshold at its boundary moved by its own offset
      for (int k = 0; k < thresholds_of(page); k++)
      edges.push_back((threshold[boundary_of(page, k)] + offsets[k]) * VT_SCALE);

      // Pick the windows of the sense count, in eighths of a step
      if (sense_count == 4) window = delta4;
      else window = '{delta1 * VT_SCALE, delta2 * VT_SCALE, 0};
      for (int w = 0; w < COLUMNS; w++) begin
        col_t bits[MAX_PLANES];
        for (int i = 0; i < Z; i++) begin
          int n = w * Z + i;
          int v = wl.vt[n] + shift[wl.state[n]];
          bit h = 1;
          bit soft_bit[1:3] = '{1, 1, 1};
          foreach (edges[k]) begin
            int distance = v - edges[k];
            if (distance >= 0) h = !h;
            if (distance < 0) distance = -distance;
            for (int l = 1; l <= 3; l++) if (distance <= window[l]) soft_bit[l] = 0;
          end
          bits[0][i] = h;
          for (int l = 1; l <= 3; l++) bits[l][i] = soft_bit[l];
        end
        for (int l = 0; l < MAX_PLANES; l++) planes[l][w] = (l < sense_count) ? bits[l] : '0;
      end
      if (block_reads.exists(block_key)) block_reads[block_key]++;
      else block_reads[block_key] = 1;
      reads++;
      return 1;
    endfunction

    // Raw bit errors of a hard read against the programmed codeword
    function int unsigned hard_errors(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index, int page,
                                      const ref plane_t hard);
      ndb_wordline wl = line(die, row, cw_index);
      int unsigned errors = 0;
      if (wl == null) return 0;
      for (int w = 0; w < COLUMNS; w++) errors += $countones(hard[w] ^ wl.codeword[page][w]);
      return errors;
    endfunction

  endclass

endpackage
