// TLC and QLC die array model

package ndb_nand_model_pkg;
  import ndb_tb_common_pkg::*;

  // Threshold voltages are held in eighths of a DAC step
  localparam int VT_SCALE = 8;
  localparam int STATES = 8;
  localparam int QLC_STATES = 16;
  localparam int MAX_STATES = 16;
  localparam int MAX_PAGE_TYPES = 4;

  // Half the spacing of two state means, in DAC steps: the signal amplitude
  // that the read windows are given in
  localparam int AMPLITUDE_STEPS = 40;
  localparam int QLC_AMPLITUDE_STEPS = 20;

  // Windows of reads of sense counts 2 and 3 on a QLC die, in DAC steps
  localparam int QLC_DELTA1 = 4;
  localparam int QLC_DELTA2 = 8;

  // Cell codes as the state boundaries of the read thresholds of each page
  // type, by cell type (TLC, QLC); 0 ends a short list
  localparam int BOUNDARIES[2][MAX_PAGE_TYPES][THRESHOLDS] = '{
      '{'{4, 0, 0, 0}, '{2, 6, 0, 0}, '{1, 3, 5, 7}, '{0, 0, 0, 0}},
      '{'{1, 4, 6, 11}, '{3, 7, 9, 13}, '{5, 10, 12, 15}, '{2, 8, 14, 0}}
  };

  // State boundary that the neighbor plane is sensed at, by cell type
  localparam int MIDDLE_BOUNDARY[2] = '{4, 8};

  // Windows of the four-level read, in units of the signal amplitude, as the
  // accuracy study chose them
  localparam real WINDOWS4[3] = '{0.16, 0.35, 0.64};

  // Offsets of one read, indexed by read threshold
  typedef int offsets_t[THRESHOLDS];

  // Noise and drift of one die
  class ndb_die_profile;
    real sigma;  // programmed states, DAC steps
    real erased_sigma;
    real retention;  // downward shift of the top state, DAC steps
    real disturb;  // upward shift of erased cells per read of the block, DAC steps
    bit  qlc;  // cell type of lines written from now on
    real coupling;  // share of a row's programmed rise that the row below takes

    function new(real sigma_value = 6.0, real retention_value = 0.0, real disturb_value = 0.0,
                 real coupling_value = 0.0);
      sigma = sigma_value;
      erased_sigma = 4.0;
      retention = retention_value;
      disturb = disturb_value;
      qlc = 0;
      coupling = coupling_value;
    endfunction
  endclass

  // The cells behind one codeword of a wordline, holding all of its pages
  class ndb_wordline;
    bit       [ 3:0] die;
    bit       [23:0] row;
    bit       [ 1:0] cw_index;
    bit              erased;
    bit              qlc;
    longint unsigned order;  // program sequence number on the model
    int              rise     [MAX_STATES];  // raise of the row below by state, eighths
    payload_t        payload  [MAX_PAGE_TYPES];
    plane_t          codeword [MAX_PAGE_TYPES];
    byte             state    [CW_BITS];
    int              vt       [CW_BITS];

    function int pages();
      return qlc ? 4 : 3;
    endfunction

    // Place every cell at its state's mean plus Gaussian noise of the state's
    // sigma, in eighths of a step. The loops run here rather than in the die
    // model because every access through a handle costs a reference count.
    function void place_cells(const ref int state_by_bits[MAX_STATES],
                              const ref int mean[MAX_STATES], input real erased_sigma,
                              input real sigma, input bit from_codeword, input ndb_rng rng);
      int page_count = pages();
      for (int n = 0; n < CW_BITS; n++) begin
        bit [3:0] bits = '0;
        int s = 0;
        real cell_sigma;
        if (from_codeword) begin
          for (int t = 0; t < page_count; t++) bits[page_count-1-t] = codeword[t][n/Z][n%Z];
          s = state_by_bits[bits];
        end
        cell_sigma = (s == 0) ? erased_sigma : sigma;
        state[n] = byte'(s);
        vt[n] = $rtoi((real'(mean[s]) + cell_sigma * rng.gauss()) * VT_SCALE + 1000000.5) - 1000000;
      end
    endfunction

    // Place every cell at a given state, and give each page the bits of the states
    function void place_states(const ref byte states[CW_BITS],
                               input bit [3:0] bits_by_state[MAX_STATES],
                               const ref int mean[MAX_STATES], input real erased_sigma,
                               input real sigma, input ndb_rng rng);
      int page_count = pages();
      for (int n = 0; n < CW_BITS; n++) begin
        int s = states[n];
        real cell_sigma = (s == 0) ? erased_sigma : sigma;
        for (int t = 0; t < page_count; t++)
        codeword[t][n/Z][n%Z] = bits_by_state[s][page_count-1-t];
        state[n] = byte'(s);
        vt[n] = $rtoi((real'(mean[s]) + cell_sigma * rng.gauss()) * VT_SCALE + 1000000.5) - 1000000;
      end
      for (int t = 0; t < page_count; t++)
      for (int k = 0; k < PAYLOAD_BYTES; k++) payload[t][k] = codeword[t][k/32][8*(k%32)+:8];
    endfunction

    // Sense every cell against the read edges: the hard bit flips at each edge
    // at or below the cell, and soft bit l is 0 within window l of any edge
    function void sense(const ref int shift[MAX_STATES], const ref int edges[THRESHOLDS],
                        input int edge_count, const ref int window[1:3], input int sense_count,
                        input bit raised, const ref int raise[CW_BITS],
                        ref plane_t planes[MAX_PLANES]);
      int soft_levels = (sense_count < MAX_PLANES) ? sense_count : MAX_PLANES;
      for (int w = 0; w < COLUMNS; w++) begin
        col_t bits[MAX_PLANES];
        for (int l = 0; l < MAX_PLANES; l++) bits[l] = '1;
        for (int i = 0; i < Z; i++) begin
          int n = w * Z + i;
          int v = vt[n] + shift[state[n]];
          bit h = 1;
          if (raised) v += raise[n];
          for (int k = 0; k < edge_count; k++) begin
            int distance = v - edges[k];
            if (distance >= 0) h = !h;
            if (distance < 0) distance = -distance;
            for (int l = 1; l < soft_levels; l++) if (distance <= window[l]) bits[l][i] = 0;
          end
          bits[0][i] = h;
        end
        for (int l = 0; l < MAX_PLANES; l++) planes[l][w] = (l < sense_count) ? bits[l] : '0;
      end
    endfunction

    // Sense every cell at a list of levels with no window: the bit is 1 where
    // an even number of levels lie at or below the cell
    function void sense_levels(const ref int shift[MAX_STATES], const ref int levels[$],
                               input bit raised, const ref int raise[CW_BITS],
                               ref plane_t plane);
      for (int w = 0; w < COLUMNS; w++) begin
        col_t bits = '1;
        for (int i = 0; i < Z; i++) begin
          int n = w * Z + i;
          int v = vt[n] + shift[state[n]];
          bit even = 1;
          if (raised) v += raise[n];
          foreach (levels[k]) if (v >= levels[k]) even = !even;
          bits[i] = even;
        end
        plane[w] = bits;
      end
    endfunction

    // Raise of each cell of the row below, from the state of this row's cell
    function void raise_below(ref int raise[CW_BITS]);
      for (int n = 0; n < CW_BITS; n++) raise[n] = rise[state[n]];
    endfunction
  endclass

  class ndb_nand_model;
    ndb_rng               rng;
    ndb_die_profile       profile        [        16];
    ndb_wordline          lines[bit                    [29:0]];
    int unsigned          block_reads[bit              [19:0]];
    int                   mean           [    STATES];
    int                   threshold      [      1: 7];
    int                   delta1;
    int                   delta2;
    int                   delta4         [      1: 3];
    int                   qlc_mean       [QLC_STATES];
    int                   qlc_threshold  [      1:15];
    int                   qlc_delta4     [      1: 3];
    int unsigned          reads;
    longint unsigned      programs;
    string                errors         [         $];

    // Gray codes by cell type: state by page bits, page type 0 in the top bit,
    // and page bits by state
    int                   state_of_bits  [         2]          [MAX_STATES];
    bit             [3:0] bits_of_state  [         2]          [MAX_STATES];

    function new(int unsigned seed);
      rng = new(seed ^ 32'h4E41_4E44);
      for (int d = 0; d < 16; d++) profile[d] = new();

      // TLC levels
      mean[0] = -60;
      for (int s = 1; s < STATES; s++) mean[s] = 80 * s - 40;
      for (int k = 1; k <= 7; k++) threshold[k] = 80 * k - 80;
      delta1 = 8;
      delta2 = 16;

      // QLC levels
      qlc_mean[0] = -60;
      for (int s = 1; s < QLC_STATES; s++) qlc_mean[s] = 40 * s - 20;
      for (int b = 1; b < QLC_STATES; b++) qlc_threshold[b] = 40 * (b - 1);

      // Keep the four-level windows in eighths of a step, since they fall between steps
      for (int k = 1; k <= 3; k++) begin
        delta4[k] = $rtoi(WINDOWS4[k-1] * AMPLITUDE_STEPS * VT_SCALE + 0.5);
        qlc_delta4[k] = $rtoi(WINDOWS4[k-1] * QLC_AMPLITUDE_STEPS * VT_SCALE + 0.5);
      end
      reads = 0;
      programs = 0;

      // Page bits of every state, from the boundary lists
      for (int c = 0; c < 2; c++) begin
        int pages = pages_of(c[0]);
        for (int s = 0; s < states_of(c[0]); s++) begin
          bit [3:0] bits = '0;
          for (int t = 0; t < pages; t++) bits[pages-1-t] = page_bit_of_cell(c[0], s, t);
          bits_of_state[c][s] = bits;
          state_of_bits[c][bits] = s;
        end
      end
    endfunction

    function void error(string text);
      errors.push_back(text);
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

    // Cell type geometry
    function int states_of(bit qlc);
      return qlc ? QLC_STATES : STATES;
    endfunction

    function int pages_of(bit qlc);
      return qlc ? 4 : 3;
    endfunction

    function string cell_name(bit qlc);
      return qlc ? "QLC" : "TLC";
    endfunction

    function int mean_of(bit qlc, int s);
      return qlc ? qlc_mean[s] : mean[s];
    endfunction

    // Read thresholds of a page type of a cell type, 0 for a page type it lacks
    function int thresholds_of_cell(bit qlc, int page);
      int count = 0;
      if (page < 0 || page >= MAX_PAGE_TYPES) return 0;
      for (int k = 0; k < THRESHOLDS; k++) if (BOUNDARIES[qlc][page][k] != 0) count++;
      return count;
    endfunction

    // State boundary of read threshold k of a page type of a cell type
    function int boundary_of_cell(bit qlc, int page, int k);
      return BOUNDARIES[qlc][page][k];
    endfunction

    // Voltage of a state boundary at offset 0, in DAC steps
    function int boundary_level(bit qlc, int b);
      return qlc ? qlc_threshold[b] : threshold[b];
    endfunction

    // Bit of a page type in a state: 1 when erased, flipping at each of its thresholds
    function bit page_bit_of_cell(bit qlc, int s, int page);
      bit value = 1;
      for (int k = 0; k < thresholds_of_cell(qlc, page); k++)
      if (s >= boundary_of_cell(qlc, page, k)) value = !value;
      return value;
    endfunction

    // Bit of a page type for each TLC state
    function bit page_bit(int s, int page);
      return page_bit_of_cell(0, s, page);
    endfunction

    // Read thresholds of a TLC page type
    function int thresholds_of(int page);
      return thresholds_of_cell(0, page);
    endfunction

    // State boundary of read threshold k of a TLC page type
    function int boundary_of(int page, int k);
      return boundary_of_cell(0, page, k);
    endfunction

    // State by page bits and mean by state of a cell type
    function void state_and_means(bit qlc, output int states[MAX_STATES],
                                  output int means[MAX_STATES]);
      for (int s = 0; s < MAX_STATES; s++) begin
        states[s] = state_of_bits[qlc][s];
        means[s]  = (s < states_of(qlc)) ? mean_of(qlc, s) : 0;
      end
    endfunction

    // Program one codeword's cells from the payload of each page type
    function void program_cells(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index, bit qlc,
                                const ref payload_t pages[MAX_PAGE_TYPES]);
      ndb_wordline wl = new();
      ndb_die_profile p = profile[die];
      int page_count = pages_of(qlc);
      int states[MAX_STATES];
      int means[MAX_STATES];
      wl.die = die;
      wl.row = row;
      wl.cw_index = cw_index;
      wl.erased = 0;
      wl.qlc = qlc;
      for (int t = 0; t < page_count; t++) begin
        wl.payload[t] = pages[t];
        payload_encode(wl.payload[t], wl.codeword[t]);
      end
      state_and_means(qlc, states, means);
      wl.place_cells(states, means, p.erased_sigma, p.sigma, 1, rng);
      store(wl, p.coupling);
    endfunction

    // Keep a new line with its program order and the raise it gives the row
    // below, which programmed cells of both cell types give by state
    function void store(ndb_wordline wl, real coupling);
      int spacing = 2 * (wl.qlc ? QLC_AMPLITUDE_STEPS : AMPLITUDE_STEPS);
      wl.order = ++programs;
      foreach (wl.rise[s])
        wl.rise[s] = wl.erased ? 0 : $rtoi(coupling * real'(s * spacing * VT_SCALE) + 0.5);
      lines[key(wl.die, wl.row, wl.cw_index)] = wl;
    endfunction

    // Program three pages of payload into one codeword's cells of a TLC die
    function void write_page(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index,
                             const ref payload_t lower, const ref payload_t middle,
                             const ref payload_t upper);
      payload_t pages[MAX_PAGE_TYPES];
      if (profile[die].qlc) begin
        error($sformatf(
              "write_page on die %0d row %06h cw %0d, whose profile is QLC", die, row, cw_index));
        return;
      end
      pages[0] = lower;
      pages[1] = middle;
      pages[2] = upper;
      program_cells(die, row, cw_index, 0, pages);
    endfunction

    // Program four pages of payload into one codeword's cells of a QLC die
    function void write_page4(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index,
                              const ref payload_t lower, const ref payload_t middle,
                              const ref payload_t upper, const ref payload_t top);
      payload_t pages[MAX_PAGE_TYPES];
      if (!profile[die].qlc) begin
        error($sformatf(
              "write_page4 on die %0d row %06h cw %0d, whose profile is TLC", die, row, cw_index));
        return;
      end
      pages[0] = lower;
      pages[1] = middle;
      pages[2] = upper;
      pages[3] = top;
      program_cells(die, row, cw_index, 1, pages);
    endfunction

    // Leave a codeword's cells erased, with some cells that read as 0 on one
    // page type. The cell type is the die's.
    function void erase(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index, int page,
                        int stray_zeros);
      bit qlc = profile[die].qlc;
      if (page < 0 || page >= pages_of(qlc)) begin
        error($sformatf(
              "erase of die %0d row %06h cw %0d with strays on page type %0d of a %s die",
              die,
              row,
              cw_index,
              page,
              cell_name(
                  qlc
              )
              ));
        return;
      end

      // The lowest state that reads 0 on the page sits at its first threshold
      erase_cells(die, row, cw_index, boundary_of_cell(qlc, page, 0), stray_zeros);
    endfunction

    // Leave a codeword's cells erased, with some cells at the middle state,
    // which read as 0 in the neighbor plane of the row below
    function void erase_neighbor(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index,
                                 int stray_zeros);
      erase_cells(die, row, cw_index, MIDDLE_BOUNDARY[profile[die].qlc], stray_zeros);
    endfunction

    // Erased cells of the die's cell type, with strays at one state
    function void erase_cells(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index, int stray_state,
                              int stray_zeros);
      ndb_wordline wl = new();
      bit qlc = profile[die].qlc;
      int placed = 0;
      int states[MAX_STATES];
      int means[MAX_STATES];
      wl.die = die;
      wl.row = row;
      wl.cw_index = cw_index;
      wl.erased = 1;
      wl.qlc = qlc;
      for (int t = 0; t < pages_of(qlc); t++) begin
        for (int k = 0; k < PAYLOAD_BYTES; k++) wl.payload[t][k] = 8'hFF;
        for (int w = 0; w < COLUMNS; w++) wl.codeword[t][w] = '1;
      end
      state_and_means(qlc, states, means);
      wl.place_cells(states, means, 4.0, 4.0, 0, rng);
      while (placed < stray_zeros) begin
        int n = rng.range(0, CW_BITS - 1);
        if (wl.state[n] != 0) continue;
        wl.state[n] = byte'(stray_state);
        wl.vt[n] = mean_of(qlc, stray_state) * VT_SCALE;
        placed++;
      end
      store(wl, 0.0);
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

    // The same for a stripe of QLC dies, with four page types
    function void write_stripe4(bit [15:0] dies, bit [3:0] parity_die, bit [23:0] row,
                                bit [1:0] cw_index, const ref payload_t data[16][4]);
      payload_t parity[4];
      for (int t = 0; t < 4; t++) for (int k = 0; k < PAYLOAD_BYTES; k++) parity[t][k] = 8'h00;
      for (int d = 0; d < 16; d++) begin
        if (!dies[d] || d == int'(parity_die)) continue;
        for (int t = 0; t < 4; t++)
        for (int k = 0; k < PAYLOAD_BYTES; k++) parity[t][k] ^= data[d][t][k];
        write_page4(4'(d), row, cw_index, data[d][0], data[d][1], data[d][2], data[d][3]);
      end
      if (dies[parity_die])
        write_page4(parity_die, row, cw_index, parity[0], parity[1], parity[2], parity[3]);
    endfunction

    // XOR of the stored payloads of a set of dies at one position, for checks;
    // lines without the page type add nothing
    function void stripe_xor(bit [15:0] dies, bit [23:0] row, bit [1:0] cw_index, int page,
                             ref payload_t sum);
      foreach (sum[k]) sum[k] = 8'h00;
      for (int d = 0; d < 16; d++) begin
        ndb_wordline wl = line(4'(d), row, cw_index);
        if (!dies[d] || wl == null || page >= wl.pages()) continue;
        foreach (sum[k]) sum[k] ^= wl.payload[page][k];
      end
    endfunction

    // Spread a codeword's cells over every state of its cell type, so reads
    // return noise while the stored payload stays what the stripe needs
    function void scramble(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index);
      ndb_wordline wl = line(die, row, cw_index);
      if (wl == null) return;
      for (int n = 0; n < CW_BITS; n++) begin
        int s = rng.range(0, states_of(wl.qlc) - 1);
        wl.state[n] = byte'(s);
        wl.vt[n] = mean_of(wl.qlc, s) * VT_SCALE;
      end
    endfunction

    // Drift of one state on a die and block, in eighths of a step. Retention
    // moves the top state of either cell type by the profile's figure.
    function int drift(int s, bit [3:0] die, bit [19:0] block_key, bit qlc = 0);
      ndb_die_profile p = profile[die];
      real shift = qlc ? -p.retention * real'(s) / 15.0 : -p.retention * real'(s) / 7.0;
      if (s == 0 && block_reads.exists(block_key))
        shift += p.disturb * real'(block_reads[block_key]);
      return $rtoi(shift * VT_SCALE + 1000000.5) - 1000000;
    endfunction

    // The same offset at every read threshold
    function offsets_t uniform(int offset);
      offsets_t offsets;
      foreach (offsets[k]) offsets[k] = offset;
      return offsets;
    endfunction

    // Windows of the soft levels of a read, in eighths of a step
    function void windows_of(bit qlc, int sense_count, output int window[1:3]);
      if (sense_count == 4) window = qlc ? qlc_delta4 : delta4;
      else if (qlc) window = '{QLC_DELTA1 * VT_SCALE, QLC_DELTA2 * VT_SCALE, 0};
      else window = '{delta1 * VT_SCALE, delta2 * VT_SCALE, 0};
    endfunction

    // Sense one page with an offset per read threshold, returning sense_count
    // planes. Offsets of thresholds that the page does not have are ignored.
    // A read of a page type that the line's cell type lacks returns 0.
    function bit read(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index, int page,
                      int offsets[THRESHOLDS], int sense_count, ref plane_t planes[MAX_PLANES]);
      ndb_wordline wl;
      int edges[THRESHOLDS];
      int edge_count;
      int shift[MAX_STATES];
      int window[1:3];
      int raise[CW_BITS];
      bit raised;
      bit [19:0] block_key = {die, row[23:8]};
      if (!has_line(die, row, cw_index)) return 0;
      wl = lines[key(die, row, cw_index)];
      if (page < 0 || page >= wl.pages()) return 0;
      drift_of_line(wl, shift);
      raised = raise_of(wl, raise);

      // Place each read threshold at its boundary moved by its own offset
      foreach (edges[k]) edges[k] = 0;
      edge_count = thresholds_of_cell(wl.qlc, page);
      for (int k = 0; k < edge_count; k++) begin
        int level = boundary_level(wl.qlc, boundary_of_cell(wl.qlc, page, k));
        edges[k] = (level + offsets[k]) * VT_SCALE;
      end

      // A soft bit is 0 inside its window around the nearest threshold
      windows_of(wl.qlc, sense_count, window);
      wl.sense(shift, edges, edge_count, window, sense_count, raised, raise, planes);
      if (block_reads.exists(block_key)) block_reads[block_key]++;
      else block_reads[block_key] = 1;
      reads++;
      return 1;
    endfunction

    // Drift of every state of a line, in eighths of a step
    function void drift_of_line(ndb_wordline wl, output int shift[MAX_STATES]);
      bit [19:0] block_key = {wl.die, wl.row[23:8]};
      foreach (shift[s]) shift[s] = 0;
      for (int s = 0; s < states_of(wl.qlc); s++) shift[s] = drift(s, wl.die, block_key, wl.qlc);
    endfunction

    // Raise of each cell of a line by the row above, which couples only when
    // it was programmed later; returns 0 when no cell is raised
    function bit raise_of(ndb_wordline wl, ref int raise[CW_BITS]);
      ndb_wordline above = line(wl.die, wl.row + 24'd1, wl.cw_index);
      if (wl.row == '1 || above == null || above.order < wl.order || above.rise[1] == 0) return 0;
      above.raise_below(raise);
      return 1;
    endfunction

    // Parity boundaries of a page type: between each pair of read thresholds,
    // a state midway going to the lower one
    function void parity_boundaries(bit qlc, int page, output int boundaries[$]);
      boundaries.delete();
      for (int k = 0; k + 1 < thresholds_of_cell(qlc, page); k++)
      boundaries.push_back(
          (boundary_of_cell(qlc, page, k) + boundary_of_cell(qlc, page, k + 1) + 1) / 2);
    endfunction

    // Neighbor and parity planes of a page, as a neighbor round returns them.
    // Both are sensed with no offset, and nothing of the model changes, so a
    // prediction may call it too. Returns 0 when the page does not exist.
    function bit read_neighbor(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index, int page,
                               ref plane_t neighbor, ref plane_t parity);
      ndb_wordline wl = line(die, row, cw_index);
      ndb_wordline above;
      int shift[MAX_STATES];
      int raise[CW_BITS];
      int boundaries[$];
      int levels[$];
      bit raised;
      if (wl == null || page < 0 || page >= wl.pages()) return 0;

      // Parity of the page's own cells
      parity_boundaries(wl.qlc, page, boundaries);
      foreach (boundaries[k]) levels.push_back(boundary_level(wl.qlc, boundaries[k]) * VT_SCALE);
      drift_of_line(wl, shift);
      raised = raise_of(wl, raise);
      wl.sense_levels(shift, levels, raised, raise, parity);

      // Class of the row above, all ones when it holds nothing
      above = (row == '1) ? null : line(die, row + 24'd1, cw_index);
      if (above == null) begin
        foreach (neighbor[w]) neighbor[w] = '1;
        return 1;
      end
      levels.delete();
      levels.push_back(boundary_level(above.qlc, MIDDLE_BOUNDARY[above.qlc]) * VT_SCALE);
      drift_of_line(above, shift);
      raised = raise_of(above, raise);
      above.sense_levels(shift, levels, raised, raise, neighbor);
      return 1;
    endfunction

    // Program a codeword's cells at given states of the die's cell type, each
    // page holding the bits of the states, which need not form a codeword
    function void program_states(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index,
                                 const ref byte states[CW_BITS]);
      ndb_wordline wl = new();
      ndb_die_profile p = profile[die];
      int unused[MAX_STATES];
      int means[MAX_STATES];
      wl.die = die;
      wl.row = row;
      wl.cw_index = cw_index;
      wl.erased = 0;
      wl.qlc = p.qlc;
      state_and_means(p.qlc, unused, means);
      wl.place_states(states, bits_of_state[p.qlc], means, p.erased_sigma, p.sigma, rng);
      store(wl, p.coupling);
    endfunction

    // Program the row above a page with random states, high_per_mille of its
    // cells in the high class (at or above the middle boundary), so the page
    // is raised by the die's coupling; 500 gives uniform states
    function void program_neighbor(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index,
                                   int unsigned high_per_mille = 500);
      byte states[CW_BITS];
      bit qlc = profile[die].qlc;
      int middle = MIDDLE_BOUNDARY[qlc];
      for (int n = 0; n < CW_BITS; n++) begin
        if (rng.chance(high_per_mille)) states[n] = byte'(rng.range(middle, states_of(qlc) - 1));
        else states[n] = byte'(rng.range(0, middle - 1));
      end
      program_states(die, row + 24'd1, cw_index, states);
    endfunction

    // Standard normal distribution function, erfc by Abramowitz and Stegun 7.1.26
    function real normal_cdf(real x);
      real z = ((x < 0.0) ? -x : x) / $sqrt(2.0);
      real t = 1.0 / (1.0 + 0.3275911 * z);
      real poly = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 +
          t * (-1.453152027 + t * 1.061405429))));
      real tail = 0.5 * poly * $exp(-z * z);
      return (x < 0.0) ? tail : 1.0 - tail;
    endfunction

    // Expected raw bit error rate of a hard read of a page type on a die, its
    // cells spread evenly over the states and drifted by the die's profile
    // (read disturb left out). With high_per_mille at 0 or above, the row
    // above is taken as program_neighbor writes it after the page, at the
    // die's coupling; below 0 the page is not raised. A test can search the
    // profile's sigma for the rate it needs.
    function real expected_raw_rate(bit [3:0] die, int page, offsets_t offsets,
                                    int high_per_mille = -1);
      ndb_die_profile p = profile[die];
      bit qlc = p.qlc;
      int states = states_of(qlc);
      int middle = MIDDLE_BOUNDARY[qlc];
      int spacing = 2 * (qlc ? QLC_AMPLITUDE_STEPS : AMPLITUDE_STEPS);
      int edge_count = thresholds_of_cell(qlc, page);
      real edges[THRESHOLDS];
      real wrong = 0.0;
      for (int k = 0; k < edge_count; k++)
        edges[k] = real'(boundary_level(qlc, boundary_of_cell(qlc, page, k)) + offsets[k]);
      for (int s = 0; s < states; s++) begin
        real spread = (s == 0) ? p.erased_sigma : p.sigma;
        real centre = real'(mean_of(qlc, s)) - p.retention * real'(s) / real'(states - 1);
        bit truth = page_bit_of_cell(qlc, s, page);
        for (int j = 0; j < ((high_per_mille < 0) ? 1 : states); j++) begin
          real weight = 1.0;
          real level = centre;
          if (high_per_mille >= 0) begin
            weight = (j < middle) ? (1000.0 - high_per_mille) / (1000.0 * middle) :
                real'(high_per_mille) / (1000.0 * (states - middle));
            level += real'($rtoi(p.coupling * real'(j * spacing * VT_SCALE) + 0.5)) / VT_SCALE;
          end
          for (int region = 0; region <= edge_count; region++) begin
            real low = (region == 0) ? 0.0 : normal_cdf((edges[region-1] - level) / spread);
            real high = (region == edge_count) ? 1.0 : normal_cdf((edges[region] - level) / spread);
            if (((region % 2) == 0) != truth) wrong += weight * (high - low);
          end
        end
      end
      return wrong / states;
    endfunction

    // Raw bit errors of a hard read against the programmed codeword
    function int unsigned hard_errors(bit [3:0] die, bit [23:0] row, bit [1:0] cw_index, int page,
                                      const ref plane_t hard);
      ndb_wordline wl = line(die, row, cw_index);
      int unsigned count = 0;
      if (wl == null) return 0;
      if (page < 0 || page >= wl.pages()) begin
        error($sformatf(
              "hard errors asked of page type %0d of a %s line, die %0d row %06h cw %0d",
              page,
              cell_name(
                  wl.qlc
              ),
              die,
              row,
              cw_index
              ));
        return CW_BITS;
      end
      for (int w = 0; w < COLUMNS; w++) count += $countones(hard[w] ^ wl.codeword[page][w]);
      return count;
    endfunction

  endclass

endpackage
