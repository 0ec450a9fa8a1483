// Code table test

module tb_code_table;
  import ndb_code_pkg::*;

  localparam int unsigned HeavyWeight = 43;
  localparam int unsigned LightWeight = 42;
  localparam int unsigned HeavyLayers = 9;
  localparam int unsigned LightLayers = 4;
  localparam int unsigned Weight3Column = CODE_INFO_COLUMNS;
  localparam int unsigned MinInfoSpacing = 3;

  logic clk;
  int unsigned cycle;

  // Tables of the code under check
  string code_name;
  int unsigned lift;
  logic [7:0] base_shift[CODE_LAYERS][CODE_COLUMNS];
  logic base_present[CODE_LAYERS][CODE_COLUMNS];
  sched_entry_t schedule[CODE_CIRCULANTS];
  int unsigned layer_weight[CODE_LAYERS];
  int unsigned layer_start[CODE_LAYERS];
  int unsigned max_layer_weight;

  ndb_tb_harness #(
      .WATCHDOG_CYCLES(100)
  ) harness (
      .clk  (clk),
      .cycle(cycle)
  );

  function automatic int unsigned next_layer(input int unsigned layer);
    return (layer + 1) % CODE_LAYERS;
  endfunction

  function automatic int unsigned prev_layer(input int unsigned layer);
    return (layer + CODE_LAYERS - 1) % CODE_LAYERS;
  endfunction

  function automatic int unsigned lowest_layer(input int unsigned column);
    for (int unsigned l = 0; l < CODE_LAYERS; l++) begin
      if (base_present[l][column]) return l;
    end
    return CODE_LAYERS;
  endfunction

  function automatic int unsigned highest_layer(input int unsigned column);
    for (int l = CODE_LAYERS - 1; l >= 0; l--) begin
      if (base_present[l][column]) return unsigned'(l);
    end
    return CODE_LAYERS;
  endfunction

  // Walk back cyclically to the column's previous layer
  function automatic int unsigned previous_layer_of(input int unsigned layer,
                                                    input int unsigned column);
    int unsigned l;
    l = prev_layer(layer);
    while (l != layer) begin
      if (base_present[l][column]) return l;
      l = prev_layer(l);
    end
    return layer;
  endfunction

  // Find the parity column a layer shares with another
  function automatic int unsigned shared_parity(input int unsigned layer, input int unsigned other);
    for (int unsigned c = CODE_INFO_COLUMNS; c < CODE_COLUMNS; c++) begin
      if (base_present[layer][c] && base_present[other][c]) return c;
    end
    return CODE_COLUMNS;
  endfunction

  task automatic check_layer_weights();
    int unsigned total;
    int unsigned heavy;
    int unsigned light;
    int unsigned weight;
    int unsigned widest;
    total  = 0;
    heavy  = 0;
    light  = 0;
    widest = 0;
    for (int unsigned l = 0; l < CODE_LAYERS; l++) begin
      weight = 0;
      for (int unsigned c = 0; c < CODE_COLUMNS; c++) weight += base_present[l][c];
      if (weight != layer_weight[l])
        harness.fail($sformatf("layer %0d weight %0d, layer_weight %0d", l, weight, layer_weight[l]
                     ));
      if (total != layer_start[l])
        harness.fail($sformatf("layer %0d starts at %0d, layer_start %0d", l, total, layer_start[l]
                     ));
      if (weight == HeavyWeight) heavy++;
      if (weight == LightWeight) light++;
      if (weight > widest) widest = weight;
      total += weight;
    end
    if (total != CODE_CIRCULANTS)
      harness.fail($sformatf("%0d circulants, not %0d", total, CODE_CIRCULANTS));
    if (heavy != HeavyLayers || light != LightLayers) begin
      harness.fail($sformatf("%0d layers of 43 and %0d of 42", heavy, light));
    end
    if (widest != max_layer_weight)
      harness.fail($sformatf("widest layer %0d, max_layer_weight %0d", widest, max_layer_weight));
    $display("layer weights: %0d circulants, %0d layers of 43, %0d of 42", total, heavy, light);
  endtask

  task automatic check_columns();
    int unsigned weight;
    int unsigned expected;
    int unsigned distance;
    for (int unsigned c = 0; c < CODE_COLUMNS; c++) begin
      weight = 0;
      for (int unsigned l = 0; l < CODE_LAYERS; l++) begin
        weight += base_present[l][c];
        if (base_present[l][c] && base_shift[l][c] >= lift)
          harness.fail($sformatf(
                       "layer %0d column %0d: shift %0d not below %0d", l, c, base_shift[l][c], lift
                       ));
      end
      expected = (c < CODE_INFO_COLUMNS) ? 4 : (c == Weight3Column) ? 3 : 2;
      if (weight != expected)
        harness.fail($sformatf("column %0d weight %0d, expected %0d", c, weight, expected));
    end

    // Check information column spacing
    for (int unsigned c = 0; c < CODE_INFO_COLUMNS; c++) begin
      for (int unsigned a = 0; a < CODE_LAYERS; a++) begin
        for (int unsigned b = a + 1; b < CODE_LAYERS; b++) begin
          if (base_present[a][c] && base_present[b][c]) begin
            distance = b - a;
            if (CODE_LAYERS - distance < distance) distance = CODE_LAYERS - distance;
            if (distance < MinInfoSpacing)
              harness.fail($sformatf("column %0d layers %0d and %0d too close", c, a, b));
          end
        end
      end
    end

    // Check the dual diagonal and the weight-3 column
    for (int unsigned j = 1; j < CODE_LAYERS; j++) begin
      if (!base_present[j-1][Weight3Column+j] || !base_present[j][Weight3Column+j] ||
          base_shift[j-1][Weight3Column+j] != 0 || base_shift[j][Weight3Column+j] != 0) begin
        harness.fail($sformatf("dual-diagonal column %0d misplaced", Weight3Column + j));
      end
    end
    if (!base_present[0][Weight3Column] || !base_present[6][Weight3Column] ||
        !base_present[12][Weight3Column] || base_shift[0][Weight3Column] == 0 ||
        base_shift[6][Weight3Column] != 0 ||
        base_shift[0][Weight3Column] != base_shift[12][Weight3Column]) begin
      harness.fail("weight-3 column is not at layers 0, 6, 12 with shifts a, 0, a");
    end
    $display("column weights and parity structure checked");
  endtask

  task automatic check_four_cycles();
    int unsigned sum;
    int unsigned pairs;
    pairs = 0;
    for (int unsigned c1 = 0; c1 < CODE_COLUMNS; c1++) begin
      for (int unsigned c2 = c1 + 1; c2 < CODE_COLUMNS; c2++) begin
        for (int unsigned a = 0; a < CODE_LAYERS; a++) begin
          if (!(base_present[a][c1] && base_present[a][c2])) continue;
          for (int unsigned b = a + 1; b < CODE_LAYERS; b++) begin
            if (!(base_present[b][c1] && base_present[b][c2])) continue;
            pairs++;
            sum = (2 * lift + base_shift[a][c1] - base_shift[a][c2] + base_shift[b][c2] -
                   base_shift[b][c1]) % lift;
            if (sum == 0)
              harness.fail($sformatf("4-cycle: columns %0d, %0d at layers %0d, %0d", c1, c2, a, b));
          end
        end
      end
    end
    $display("4-cycles: %0d column pairs on shared layer pairs checked", pairs);
  endtask

  task automatic check_schedule();
    logic seen[CODE_COLUMNS];
    sched_entry_t entry;
    int unsigned index;
    int unsigned column;
    int unsigned previous;
    int unsigned last;
    int unsigned expected_rel;
    int unsigned expected_check;
    for (int unsigned l = 0; l < CODE_LAYERS; l++) begin
      foreach (seen[c]) seen[c] = 1'b0;
      for (int unsigned i = 0; i < layer_weight[l]; i++) begin
        index  = layer_start[l] + i;
        entry  = schedule[index];
        column = int'(entry.column);
        if (column >= CODE_COLUMNS || !base_present[l][column]) begin
          harness.fail($sformatf("entry %0d: column %0d not in layer %0d", index, column, l));
          continue;
        end
        if (seen[column])
          harness.fail($sformatf("entry %0d: column %0d repeated in layer %0d", index, column, l));
        seen[column] = 1'b1;

        // Recompute shifts and flags from the base matrix
        previous = previous_layer_of(l, column);
        last = highest_layer(column);
        expected_rel = (lift + base_shift[l][column] - base_shift[previous][column]) % lift;
        expected_check = (lift + base_shift[l][column] - base_shift[last][column]) % lift;
        if (entry.shift != base_shift[l][column])
          harness.fail($sformatf(
                       "entry %0d: shift %0d, base %0d", index, entry.shift, base_shift[l][column]
                       ));
        if (entry.shift_rel != expected_rel)
          harness.fail(
              $sformatf(
              "entry %0d: shift_rel %0d, expected %0d", index, entry.shift_rel, expected_rel));
        if (entry.shift_check != expected_check)
          harness.fail(
              $sformatf(
              "entry %0d: shift_check %0d, expected %0d", index, entry.shift_check, expected_check
              ));
        if (entry.first_in_iter != (l == lowest_layer(column)))
          harness.fail($sformatf("entry %0d: first_in_iter %0b", index, entry.first_in_iter));
        if (entry.last_in_iter != (l == last))
          harness.fail($sformatf("entry %0d: last_in_iter %0b", index, entry.last_in_iter));
        if (entry.layer_last != (i == layer_weight[l] - 1))
          harness.fail($sformatf("entry %0d: layer_last %0b", index, entry.layer_last));

        // Check the order inside the layer
        if (i == 0) begin
          if (column != shared_parity(l, next_layer(l)))
            harness.fail($sformatf("layer %0d starts with column %0d", l, column));
        end else if (i == layer_weight[l] - 1) begin
          if (column != shared_parity(l, prev_layer(l)))
            harness.fail($sformatf("layer %0d ends with column %0d", l, column));
        end else if (i > 1 && column <= schedule[index-1].column) begin
          harness.fail($sformatf("layer %0d entry %0d: column %0d not ascending", l, i, column));
        end
      end
    end
    $display("schedule: %0d entries checked",
             layer_start[CODE_LAYERS-1] + layer_weight[CODE_LAYERS-1]);
  endtask

  // Sum every layer over GF(2): parity columns must cancel except the weight-3 one
  task automatic check_encodable();
    int unsigned count[CODE_Z];
    int unsigned odd;
    for (int unsigned c = CODE_INFO_COLUMNS; c < CODE_COLUMNS; c++) begin
      foreach (count[s]) count[s] = 0;
      for (int unsigned l = 0; l < CODE_LAYERS; l++) begin
        if (base_present[l][c]) count[base_shift[l][c]]++;
      end
      odd = 0;
      foreach (count[s]) odd += count[s] % 2;
      if (c == Weight3Column && odd % 2 == 0)
        harness.fail("weight-3 column sums to a singular circulant");
      if (c != Weight3Column && odd != 0)
        harness.fail($sformatf("column %0d left over in the layer sum", c));
    end
    $display("parity part encodable");
  endtask

  // Take the tables of one code
  task automatic load_code(input bit half);
    if (half) begin
      code_name = "2 KiB";
      lift = CODE_Z_2K;
      base_shift = BASE_SHIFT_2K;
      base_present = BASE_PRESENT_2K;
      schedule = SCHEDULE_2K;
      layer_weight = LAYER_WEIGHT_2K;
      layer_start = LAYER_START_2K;
      max_layer_weight = CODE_MAX_LAYER_WEIGHT_2K;
    end else begin
      code_name = "4 KiB";
      lift = CODE_Z;
      base_shift = BASE_SHIFT;
      base_present = BASE_PRESENT;
      schedule = SCHEDULE;
      layer_weight = LAYER_WEIGHT;
      layer_start = LAYER_START;
      max_layer_weight = CODE_MAX_LAYER_WEIGHT;
    end
    $display("tb_code_table: checking the %s code, Z = %0d", code_name, lift);
  endtask

  // The 2 KiB code keeps the support and schedule order of the first
  task automatic check_same_support();
    int unsigned mismatches;
    mismatches = 0;
    for (int unsigned l = 0; l < CODE_LAYERS; l++) begin
      if (LAYER_WEIGHT_2K[l] != LAYER_WEIGHT[l] || LAYER_START_2K[l] != LAYER_START[l])
        mismatches++;
      for (int unsigned c = 0; c < CODE_COLUMNS; c++) begin
        if (BASE_PRESENT_2K[l][c] != BASE_PRESENT[l][c]) mismatches++;
      end
    end
    for (int unsigned i = 0; i < CODE_CIRCULANTS; i++) begin
      if (SCHEDULE_2K[i].column != SCHEDULE[i].column ||
          SCHEDULE_2K[i].first_in_iter != SCHEDULE[i].first_in_iter ||
          SCHEDULE_2K[i].last_in_iter != SCHEDULE[i].last_in_iter ||
          SCHEDULE_2K[i].layer_last != SCHEDULE[i].layer_last) begin
        mismatches++;
      end
    end
    if (mismatches != 0)
      harness.fail($sformatf(
                   "2 KiB code differs from the first code's support in %0d places", mismatches));
    if (CODE_Z_2K * 2 != CODE_Z || CODE_MAX_LAYER_WEIGHT_2K != CODE_MAX_LAYER_WEIGHT)
      harness.fail("2 KiB code dimensions");
    $display("2 KiB support, layer weights and schedule order match the first code");
  endtask

  task automatic check_code(input bit half);
    load_code(half);
    @(posedge clk);
    check_layer_weights();
    @(posedge clk);
    check_columns();
    @(posedge clk);
    check_four_cycles();
    @(posedge clk);
    check_schedule();
    @(posedge clk);
    check_encodable();
    @(posedge clk);
  endtask

  initial begin
    $display("tb_code_table: checking ndb_code_pkg");
    check_code(1'b0);
    check_code(1'b1);
    check_same_support();
    @(posedge clk);
    harness.finish("mismatches in the code table");
  end

endmodule
