// Layered decoder reference model

package ndb_dec_model_pkg;
  import ndb_pkg::LLR_W;
  import ndb_pkg::LLR_WORD_W;
  import ndb_pkg::dec_cfg_t;
  import ndb_pkg::dec_result_t;
  import ndb_pkg::ITER_W;
  import ndb_pkg::SYND_W;
  import ndb_code_pkg::*;

  localparam int Z = CODE_Z;
  localparam int LAYERS = CODE_LAYERS;
  localparam int COLUMNS = CODE_COLUMNS;
  localparam int INFO_COLUMNS = CODE_INFO_COLUMNS;
  localparam int EDGES = CODE_CIRCULANTS;
  localparam int MAX_WEIGHT = CODE_MAX_LAYER_WEIGHT;
  localparam int MSG_LIMIT = 15;
  localparam int POST_LIMIT = 127;
  localparam int V2C_LIMIT = 60;
  localparam int STOP_LAYERS = 13;
  localparam int MAX_CAP = 32;

  // Number scaling: one LLR unit in nats, and the fine bits of the corrected mode
  localparam real LLR_UNIT = 0.625;
  localparam int FINE_BITS = 2;
  localparam int FINE_SCALE = 1 << FINE_BITS;

  // The corrected mode's running sums take |v| up to 31
  localparam int RUNNING_LIMIT = 31;
  localparam int FINE_LIMIT = RUNNING_LIMIT * FINE_SCALE;
  localparam int J_ENTRIES = 2 * FINE_LIMIT + 1;

  typedef logic [Z-1:0] hd_word_t;

  // One hard-decision bank write
  typedef struct {
    int       iteration;
    int       layer;
    int       column;
    hd_word_t data;
  } hd_write_t;

  class ndb_dec_model;

    // Schedule, built from the base matrix by the documented order
    int        edge_column     [       EDGES];
    int        edge_shift      [       EDGES];
    int        edge_layer      [       EDGES];
    int        layer_start     [      LAYERS];
    int        layer_weight    [      LAYERS];
    int        edge_of         [      LAYERS] [COLUMNS];
    int        j_table         [   J_ENTRIES];

    // Decode inputs
    byte       llr             [     COLUMNS] [      Z];
    int        cap;
    bit        corrected_mode;
    int        beta;
    int        beta_c;

    // Decode results
    bit        converged;
    int        iterations;
    int        synd_weight;
    int        layers_run;
    bit        check_pass_ran;
    int        check_weight    [      LAYERS];
    int        saturations;
    int        v2c_overflows;

    // Largest values reached, for the saturation tests
    int        v2c_high;
    int        v2c_low;
    int        msg_high;
    int        msg_low;
    int        post_high;
    int        post_low;
    int        total_peak;
    int        except_peak;
    int        offset_floors;

    // Keep the message and posterior records, the bank writes and the
    // largest values. A model that reads only the result clears it.
    bit        keep_records;

    // Per-layer records, indexed by iteration, then edge or layer, then lane
    byte       msg_rec         [          ];
    byte       post_rec        [          ];
    int        layer_synd      [          ];
    bit        layer_flip      [          ];
    hd_write_t hd_writes       [           $];
    hd_word_t  hd_final        [INFO_COLUMNS];
    bit        hd_final_written[INFO_COLUMNS];

    // Working state
    int        posterior       [     COLUMNS] [      Z];
    byte       c2v             [       EDGES] [      Z];

    function new();
      build_schedule();
      build_j_table();
      cap = 1;
      keep_records = 1;
      corrected_mode = 0;
      beta = 0;
      beta_c = 0;
      for (int c = 0; c < COLUMNS; c++) for (int i = 0; i < Z; i++) llr[c][i] = 0;
    endfunction

    // Order each layer: the column shared with the next layer first, the one
    // shared with the previous layer last, the rest ascending
    function void build_schedule();
      int e = 0;
      for (int l = 0; l < LAYERS; l++) begin
        int first_column = (l == LAYERS - 1) ? INFO_COLUMNS : INFO_COLUMNS + 1 + l;
        int last_column = (l == 0) ? INFO_COLUMNS : INFO_COLUMNS + l;
        layer_start[l] = e;
        for (int c = 0; c < COLUMNS; c++) edge_of[l][c] = -1;
        add_edge(l, first_column, e);
        for (int c = 0; c < COLUMNS; c++) begin
          if (BASE_PRESENT[l][c] && c != first_column && c != last_column) add_edge(l, c, e);
        end
        add_edge(l, last_column, e);
        layer_weight[l] = e - layer_start[l];
      end
    endfunction

    function void add_edge(int layer, int column, inout int e);
      if (!BASE_PRESENT[layer][column]) begin
        $display("ndb_dec_model: layer %0d has no circulant in column %0d", layer, column);
        return;
      end
      edge_column[e] = column;
      edge_shift[e] = int'(BASE_SHIFT[layer][column]);
      edge_layer[e] = layer;
      edge_of[layer][column] = e;
      e++;
    endfunction

    // J(x) = round(2^F / u ln(1 + exp(-x u / 2^F))), halves up
    function void build_j_table();
      for (int x = 0; x < J_ENTRIES; x++) begin
        real step = LLR_UNIT / real'(FINE_SCALE);
        real value = $ln(1.0 + $exp(-real'(x) * step)) / step;
        j_table[x] = int'($floor(value + 0.5));
      end
    endfunction

    // Compare the table against its defining properties and the schedule ROM
    function int self_check();
      int errors = 0;
      for (int x = 0; x < J_ENTRIES; x++) begin
        if (j_table[x] < 0 || (x > 0 && j_table[x] > j_table[x-1])) begin
          $display("ndb_dec_model: J(%0d) = %0d is negative or above J(%0d)", x, j_table[x], x - 1);
          errors++;
        end
      end
      if (j_table[J_ENTRIES-1] != 0) begin
        $display("ndb_dec_model: J(%0d) = %0d, expected 0", J_ENTRIES - 1, j_table[J_ENTRIES-1]);
        errors++;
      end
      for (int l = 0; l < LAYERS; l++) begin
        if (layer_start[l] != int'(LAYER_START[l]) || layer_weight[l] != int'(LAYER_WEIGHT[l])) begin
          $display("ndb_dec_model: layer %0d spans %0d+%0d, table %0d+%0d", l, layer_start[l],
                   layer_weight[l], LAYER_START[l], LAYER_WEIGHT[l]);
          errors++;
        end
      end
      for (int e = 0; e < EDGES; e++) begin
        if (edge_column[e] != int'(SCHEDULE[e].column) || edge_shift[e] != int'(SCHEDULE[e].shift)) begin
          $display("ndb_dec_model: edge %0d is %0d:%0d, schedule ROM %0d:%0d", e, edge_column[e],
                   edge_shift[e], SCHEDULE[e].column, SCHEDULE[e].shift);
          errors++;
        end
      end
      return errors;
    endfunction

    function void set_llr(int column, int lane, int value);
      llr[column][lane] = byte'(value);
    endfunction

    function int sat(int value, int limit);
      if (value > limit) begin
        saturations++;
        return limit;
      end
      if (value < -limit) begin
        saturations++;
        return -limit;
      end
      return value;
    endfunction

    // Load one LLR bank word, lane i at bits 5i+4..5i
    function void set_llr_word(int column, logic [LLR_WORD_W-1:0] word);
      for (int i = 0; i < Z; i++) llr[column][i] = byte'($signed(word[i*LLR_W+:LLR_W]));
    endfunction

    // Decode with the settings a start carries
    function void decode_cfg(dec_cfg_t cfg);
      decode(int'(cfg.iter_cap), cfg.cn_mode, int'(cfg.beta), int'(cfg.beta_c));
    endfunction

    // Result fields that the model fixes; the iteration time is left at zero
    function dec_result_t result();
      dec_result_t fields = '0;
      fields.converged   = converged;
      fields.iterations  = ITER_W'(iterations);
      fields.synd_weight = SYND_W'(synd_weight);
      return fields;
    endfunction

    // Record accessors
    function int rec_index(int iteration, int e, int lane);
      return (iteration * EDGES + e) * Z + lane;
    endfunction

    function int msg(int iteration, int layer, int column, int lane);
      return int'(msg_rec[rec_index(iteration, edge_of[layer][column], lane)]);
    endfunction

    function int post(int iteration, int layer, int column, int lane);
      return int'(post_rec[rec_index(iteration, edge_of[layer][column], lane)]);
    endfunction

    function int synd(int iteration, int layer);
      return layer_synd[iteration*LAYERS+layer];
    endfunction

    function bit flip(int iteration, int layer);
      return layer_flip[iteration*LAYERS+layer];
    endfunction

    // Layers processed before the stop, counting the stopping layer
    function bit layer_ran(int iteration, int layer);
      return iteration * LAYERS + layer < layers_run;
    endfunction

    // Decode the loaded channel LLRs
    function void decode(int iteration_cap, bit mode, int beta_value, int beta_c_value);
      int clean_layers = 0;
      bit stopped = 0;
      if (iteration_cap < 1 || iteration_cap > MAX_CAP) begin
        $display("ndb_dec_model: iteration cap %0d outside 1..%0d", iteration_cap, MAX_CAP);
      end
      cap = iteration_cap;
      corrected_mode = mode;
      beta = beta_value;
      beta_c = beta_c_value;
      converged = 0;
      iterations = 0;
      synd_weight = 0;
      layers_run = 0;
      check_pass_ran = 0;
      saturations = 0;
      v2c_overflows = 0;
      v2c_high = 0;
      v2c_low = 0;
      msg_high = 0;
      msg_low = 0;
      post_high = 0;
      post_low = 0;
      total_peak = 0;
      except_peak = 0;
      offset_floors = 0;
      msg_rec = new[keep_records ? cap * EDGES * Z : 0];
      post_rec = new[keep_records ? cap * EDGES * Z : 0];
      layer_synd = new[cap * LAYERS];
      layer_flip = new[cap * LAYERS];
      hd_writes.delete();
      for (int c = 0; c < INFO_COLUMNS; c++) hd_final_written[c] = 0;
      for (int c = 0; c < COLUMNS; c++)
      for (int i = 0; i < Z; i++) posterior[c][i] = int'(llr[c][i]);
      for (int e = 0; e < EDGES; e++) for (int r = 0; r < Z; r++) c2v[e][r] = 0;

      for (int it = 0; it < cap && !stopped; it++) begin
        for (int l = 0; l < LAYERS && !stopped; l++) begin
          int weight;
          bit flipped;
          process_layer(it, l, weight, flipped);
          layers_run++;
          if (weight == 0 && !flipped) clean_layers++;
          else clean_layers = 0;
          if (clean_layers >= STOP_LAYERS) begin
            stopped = 1;
            converged = 1;
            iterations = it + 1;
            synd_weight = 0;
          end
        end
      end

      if (!stopped) run_check_pass();
    endfunction

    // One layer: read, check-node update, write
    function void process_layer(int it, int l, output int weight, output bit flipped);
      int v2c                     [MAX_WEIGHT] [Z];
      bit old_hd                  [MAX_WEIGHT] [Z];
      int new_msg                 [MAX_WEIGHT] [Z];
      bit syndrome                [         Z];
      int base = layer_start[l];
      int count = layer_weight[l];
      flipped = 0;

      // Read every column in the layer alignment
      for (int k = 0; k < count; k++) begin
        int e = base + k;
        int c = edge_column[e];
        int s = edge_shift[e];
        for (int r = 0; r < Z; r++) begin
          int p = posterior[c][(r+s)%Z];
          v2c[k][r] = p - int'(c2v[e][r]);
          old_hd[k][r] = p < 0;
          if (v2c[k][r] > V2C_LIMIT || v2c[k][r] < -V2C_LIMIT) v2c_overflows++;
          if (keep_records && v2c[k][r] > v2c_high) v2c_high = v2c[k][r];
          if (keep_records && v2c[k][r] < v2c_low) v2c_low = v2c[k][r];
        end
      end

      // Update the check nodes lane by lane, the edges in schedule order.
      // The running sums feed only the corrected mode and the peaks.
      for (int r = 0; r < Z; r++) begin
        bit sums = corrected_mode || keep_records;
        int min1 = MSG_LIMIT + 1;
        int min2 = MSG_LIMIT + 1;
        int index = 0;
        bit parity = 0;
        int total = 0;
        int except = 0;
        bit except_empty = 1;
        int out_min;
        int out_other;
        for (int k = 0; k < count; k++) begin
          int magnitude = v2c[k][r] < 0 ? -v2c[k][r] : v2c[k][r];
          int fine = (magnitude > RUNNING_LIMIT ? RUNNING_LIMIT : magnitude) * FINE_SCALE;
          if (magnitude > MSG_LIMIT) magnitude = MSG_LIMIT;
          parity ^= v2c[k][r] < 0;

          // Running sums of every edge and of every edge but the minimum's
          if (sums && k == 0) begin
            total = fine;
          end else if (sums) begin
            if (magnitude < min1) except = total;
            else if (except_empty) except = fine;
            else except = box_plus(except, fine);
            except_empty = 0;
            total = box_plus(total, fine);
          end
          if (total > total_peak) total_peak = total;
          if (!except_empty && except > except_peak) except_peak = except;

          // Two smallest magnitudes, the first edge at the minimum
          if (magnitude < min1) begin
            min2  = min1;
            min1  = magnitude;
            index = k;
          end else if (magnitude < min2) begin
            min2 = magnitude;
          end
        end
        if (count < 2) begin
          $display("ndb_dec_model: layer %0d has a single edge", l);
          except = FINE_LIMIT;
        end
        if (corrected_mode) begin
          out_min   = offset_magnitude(fine_round(except), beta_c);
          out_other = offset_magnitude(fine_round(total), beta_c);
        end else begin
          out_min   = offset_magnitude(min2, beta);
          out_other = offset_magnitude(min1, beta);
        end
        for (int k = 0; k < count; k++) begin
          int magnitude = (k == index) ? out_min : out_other;
          new_msg[k][r] = (parity ^ (v2c[k][r] < 0)) ? -magnitude : magnitude;
        end
        syndrome[r] = 0;
      end

      // Write the new posteriors back and record them
      for (int k = 0; k < count; k++) begin
        int e = base + k;
        int c = edge_column[e];
        int s = edge_shift[e];
        hd_word_t word;
        for (int r = 0; r < Z; r++) begin
          int p = sat(v2c[k][r] + new_msg[k][r], POST_LIMIT);
          bit hd = p < 0;
          if (keep_records) begin
            if (p > post_high) post_high = p;
            if (p < post_low) post_low = p;
            if (new_msg[k][r] > msg_high) msg_high = new_msg[k][r];
            if (new_msg[k][r] < msg_low) msg_low = new_msg[k][r];
            msg_rec[rec_index(it, e, r)] = byte'(new_msg[k][r]);
          end
          posterior[c][(r+s)%Z] = p;
          c2v[e][r] = byte'(new_msg[k][r]);
          syndrome[r] ^= hd;
          if (hd != old_hd[k][r]) flipped = 1;
        end
        for (int i = 0; i < Z; i++) begin
          if (keep_records) post_rec[rec_index(it, e, i)] = byte'(posterior[c][i]);
          word[i] = posterior[c][i] < 0;
        end
        if (c < INFO_COLUMNS) begin
          hd_write_t write;
          write.iteration = it;
          write.layer = l;
          write.column = c;
          write.data = word;
          if (keep_records) hd_writes.push_back(write);
          hd_final[c] = word;
          hd_final_written[c] = 1;
        end
      end

      weight = 0;
      for (int r = 0; r < Z; r++) weight += int'(syndrome[r]);
      layer_synd[it*LAYERS+l] = weight;
      layer_flip[it*LAYERS+l] = flipped;
    endfunction

    function int clamp_magnitude(int value);
      if (value < 0) return 0;
      if (value > MSG_LIMIT) return MSG_LIMIT;
      return value;
    endfunction

    // A magnitude less the offset, counting the times the offset is the larger
    function int offset_magnitude(int magnitude, int offset);
      if (offset > magnitude) offset_floors++;
      return clamp_magnitude(magnitude - offset);
    endfunction

    // x boxplus y = max(min(x, y) + J(x + y) - J(|x - y|), 0), in fine units
    function int box_plus(int x, int y);
      int smaller = (x < y) ? x : y;
      int distance = (x < y) ? y - x : x - y;
      int value = smaller + j_table[x+y] - j_table[distance];
      return (value < 0) ? 0 : value;
    endfunction

    // R(z) = floor((z + 2^(F-1)) / 2^F), or z when F = 0
    function int fine_round(int value);
      if (FINE_BITS == 0) return value;
      return (value + FINE_SCALE / 2) / FINE_SCALE;
    endfunction

    // Syndromes of the stored hard decisions after the last iteration
    function void run_check_pass();
      int total = 0;
      check_pass_ran = 1;
      for (int l = 0; l < LAYERS; l++) begin
        int weight = 0;
        for (int r = 0; r < Z; r++) begin
          bit check = 0;
          for (int k = 0; k < layer_weight[l]; k++) begin
            int e = layer_start[l] + k;
            check ^= posterior[edge_column[e]][(r+edge_shift[e])%Z] < 0;
          end
          weight += int'(check);
        end
        check_weight[l] = weight;
        total += weight;
      end
      converged   = total == 0;
      iterations  = cap;
      synd_weight = total;
    endfunction

    // Hard decisions of every column, natural order
    function hd_word_t decided(int column);
      hd_word_t word;
      for (int i = 0; i < Z; i++) word[i] = posterior[column][i] < 0;
      return word;
    endfunction

  endclass

endpackage
