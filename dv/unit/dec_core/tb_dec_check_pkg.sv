// Decoder core result and trace checks

package tb_dec_check_pkg;
  import ndb_pkg::*;
  import ndb_code_pkg::*;
  import ndb_dec_model_pkg::*;

  localparam int IterationBudget = 640;
  // Cycles between the trace and the core's own iteration clock
  localparam int SpanSlack = 4;
  localparam int MinIterationCycles = CODE_CIRCULANTS;
  localparam int ReportLimit = 8;

  // Trace and monitor records
  class trace_event;
    int cycle;
    int iteration;
    int layer;
    int column;
    int value[CODE_Z];
  endclass

  class synd_event;
    int cycle;
    int iteration;
    int layer;
    int weight;
    bit flip;
  endclass

  class hd_event;
    int                   cycle;
    int                   bank;
    int                   column;
    logic [HD_WORD_W-1:0] data;
    bit                   crc_ok;
  endclass

  // Everything seen between a start and its result
  class capture;
    int          start_cycle;
    int          done_cycle;
    int          first_read_cycle;
    int          llr_done_count;
    int          llr_done_cycle;
    int          reads            [CW_COLUMNS];
    int          stray_reads;
    job_id_t     job;
    int          llr_bank;
    int          hd_bank;
    dec_result_t result;
    trace_event  posts            [         $];
    trace_event  msgs             [         $];
    synd_event   synds            [         $];
    hd_event     writes           [         $];

    function new();
      first_read_cycle = -1;
      llr_done_count = 0;
      stray_reads = 0;
      for (int c = 0; c < CW_COLUMNS; c++) reads[c] = 0;
    endfunction
  endclass

  // Model comparison, with coverage kept across decodes
  class dec_checker;
    bit trace_enabled;
    bit pair_covered[CODE_LAYERS];
    int full_iterations_checked;
    int worst_period;

    function new(bit trace);
      trace_enabled = trace;
      full_iterations_checked = 0;
      worst_period = 0;
      for (int l = 0; l < CODE_LAYERS; l++) pair_covered[l] = 0;
    endfunction

    function string lane_text(int lane, int seen, int expected);
      return $sformatf("lane %0d seen %0d expected %0d", lane, seen, expected);
    endfunction

    // Compare posterior or message trace records with the model and mark each
    // edge seen; records past the stopping layer are only counted
    function int check_trace(string name, string what, bit is_message, ndb_dec_model model,
                             trace_event records[$], int processed, ref bit seen[],
                             ref int reported, ref int extra_trace);
      int errors = 0;
      foreach (records[k]) begin
        trace_event ev = records[k];
        int n = ev.iteration * CODE_LAYERS + ev.layer;
        int e;
        int slot;
        if (ev.layer >= CODE_LAYERS || ev.column >= CW_COLUMNS || n >= processed) begin
          extra_trace++;
          continue;
        end
        e = model.edge_of[ev.layer][ev.column];
        if (e < 0) begin
          if (reported++ < ReportLimit)
            $display(
                "  FAIL %s: %s trace of layer %0d column %0d, which has no circulant",
                name,
                what,
                ev.layer,
                ev.column
            );
          errors++;
          continue;
        end
        slot = n * MAX_WEIGHT + e - model.layer_start[ev.layer];
        if (seen[slot]) begin
          if (reported++ < ReportLimit)
            $display(
                "  FAIL %s: %s of iteration %0d layer %0d column %0d traced twice",
                name,
                what,
                ev.iteration,
                ev.layer,
                ev.column
            );
          errors++;
        end
        seen[slot] = 1;
        for (int i = 0; i < CODE_Z; i++) begin
          int want = is_message ? model.msg(
              ev.iteration, ev.layer, ev.column, i
          ) : model.post(
              ev.iteration, ev.layer, ev.column, i
          );
          if (ev.value[i] != want) begin
            if (reported++ < ReportLimit)
              $display(
                  "  FAIL %s: %s of iteration %0d layer %0d column %0d differs first at %s",
                  name,
                  what,
                  ev.iteration,
                  ev.layer,
                  ev.column,
                  lane_text(
                      i, ev.value[i], want
                  )
              );
            errors++;
            break;
          end
        end
      end
      return errors;
    endfunction

    // Compare one decode with the model; return the number of mismatches
    function int check_decode(string name, ndb_dec_model model, capture record, int hd_bank,
                              bit expect_dp_error, int corrupt_column);
      int errors = 0;
      int reported = 0;
      int layer_writes[$];
      int write_index = 0;
      int extra_trace = 0;
      int processed = model.layers_run;
      int layer0_cycle[$];
      int bad_layer = CODE_LAYERS * MAX_CAP;
      int layer0_write_cycle[MAX_CAP];

      // Result fields
      if (expect_dp_error) begin
        if (!record.result.dp_error || record.result.converged) begin
          $display("  FAIL %s: dp_error %0d converged %0d, expected a data-path error", name,
                   record.result.dp_error, record.result.converged);
          errors++;
        end
        bad_layer = CODE_LAYERS;
        for (int l = CODE_LAYERS - 1; l >= 0; l--) begin
          if (model.edge_of[l][corrupt_column] >= 0) bad_layer = l;
        end
      end else begin
        if (record.result.dp_error) begin
          $display("  FAIL %s: unexpected dp_error", name);
          errors++;
        end
        if (record.result.converged != model.converged || int'(record.result.iterations) != model.iterations
            || int'(record.result.synd_weight) != model.synd_weight) begin
          $display(
              "  FAIL %s: result converged %0d iterations %0d synd_weight %0d, model %0d %0d %0d",
              name, record.result.converged, record.result.iterations, record.result.synd_weight,
              model.converged, model.iterations, model.synd_weight);
          errors++;
        end
        if (int'(record.result.max_iter_cycles) > IterationBudget
            || int'(record.result.max_iter_cycles) < MinIterationCycles) begin
          $display("  FAIL %s: max_iter_cycles %0d outside %0d..%0d", name,
                   record.result.max_iter_cycles, MinIterationCycles, IterationBudget);
          errors++;
        end
      end

      // The model itself must never saturate a posterior or exceed the v2c range
      if (model.saturations != 0 || model.v2c_overflows != 0) begin
        $display("  FAIL %s: model saturated %0d posteriors and exceeded the v2c range %0d times",
                 name, model.saturations, model.v2c_overflows);
        errors++;
      end

      // LLR reads and release
      if (record.llr_done_count != 1) begin
        $display("  FAIL %s: llr_done seen %0d times", name, record.llr_done_count);
        errors++;
      end
      if (record.stray_reads != 0) begin
        $display("  FAIL %s: %0d LLR reads outside the bank", name, record.stray_reads);
        errors++;
      end
      if (!expect_dp_error) begin
        for (int c = 0; c < CW_COLUMNS; c++) begin
          if (record.reads[c] == 0) begin
            $display("  FAIL %s: LLR column %0d never read", name, c);
            errors++;
            break;
          end
        end
      end

      // Hard-decision writes, layer by layer, any order inside a layer
      for (int it = 0; it < MAX_CAP; it++) layer0_write_cycle[it] = -1;
      foreach (record.writes[k]) begin
        hd_event write = record.writes[k];
        bit matched = 0;
        if (write.bank != hd_bank || !write.crc_ok) begin
          if (reported++ < ReportLimit)
            $display(
                "  FAIL %s: write %0d to bank %0d column %0d, crc ok %0d, expected bank %0d",
                name,
                k,
                write.bank,
                write.column,
                write.crc_ok,
                hd_bank
            );
          errors++;
        end
        if (layer_writes.size() == 0 && write_index < model.hd_writes.size()) begin
          int it = model.hd_writes[write_index].iteration;
          int l = model.hd_writes[write_index].layer;
          while (write_index < model.hd_writes.size() && model.hd_writes[write_index].iteration == it
                 && model.hd_writes[write_index].layer == l) begin
            layer_writes.push_back(write_index);
            write_index++;
          end
        end
        foreach (layer_writes[j]) begin
          hd_write_t want = model.hd_writes[layer_writes[j]];
          if (want.column == write.column) begin
            if (want.layer == 0 && layer0_write_cycle[want.iteration] < 0)
              layer0_write_cycle[want.iteration] = write.cycle;
            if (want.data !== write.data) begin
              int lane = 0;
              while (lane < CODE_Z - 1 && want.data[lane] === write.data[lane]) lane++;
              if (reported++ < ReportLimit)
                $display(
                    "  FAIL %s: hard decisions of iteration %0d layer %0d column %0d differ first at %s",
                    name,
                    want.iteration,
                    want.layer,
                    want.column,
                    lane_text(
                        lane, int'(write.data[lane]), int'(want.data[lane])
                    )
                );
              errors++;
            end
            if (expect_dp_error && want.iteration * CODE_LAYERS + want.layer >= bad_layer) begin
              if (reported++ < ReportLimit)
                $display(
                    "  FAIL %s: write of layer %0d after the corrupted column", name, want.layer
                );
              errors++;
            end
            layer_writes.delete(j);
            matched = 1;
            break;
          end
        end
        if (!matched) begin
          if (reported++ < ReportLimit)
            $display(
                "  FAIL %s: unexpected hard-decision write %0d of column %0d at cycle %0d",
                name,
                k,
                write.column,
                write.cycle
            );
          errors++;
        end
      end
      if (expect_dp_error) begin
        $display(
            "  %s: %0d hard-decision writes before the data-path error, column %0d first read in layer %0d",
            name, record.writes.size(), corrupt_column, bad_layer);
      end

      // Iteration periods between the first layer-0 writes
      for (int it = 1; it < MAX_CAP; it++) begin
        if (layer0_write_cycle[it] >= 0 && layer0_write_cycle[it-1] >= 0) begin
          int period = layer0_write_cycle[it] - layer0_write_cycle[it-1];
          if (period > worst_period) worst_period = period;
          if (period > IterationBudget) begin
            $display("  FAIL %s: iteration %0d took %0d cycles between its first layer-0 writes",
                     name, it - 1, period);
            errors++;
          end
        end
      end

      if (!expect_dp_error && (layer_writes.size() != 0 || write_index != model.hd_writes.size())) begin
        $display("  FAIL %s: %0d of %0d hard-decision writes missing", name,
                 layer_writes.size() + model.hd_writes.size() - write_index,
                 model.hd_writes.size());
        errors++;
      end

      if (trace_enabled && !expect_dp_error) begin
        bit post_seen [];
        bit msg_seen  [];
        int synd_seen [];
        bit check_seen[CODE_LAYERS];
        post_seen = new[processed * MAX_WEIGHT];
        msg_seen  = new[processed * MAX_WEIGHT];
        synd_seen = new[processed];
        for (int l = 0; l < CODE_LAYERS; l++) check_seen[l] = 0;

        // Posteriors in natural order, messages in layer alignment
        errors += check_trace(
            name,
            "posterior",
            1'b0,
            model,
            record.posts,
            processed,
            post_seen,
            reported,
            extra_trace
        );
        errors += check_trace(
            name, "message", 1'b1, model, record.msgs, processed, msg_seen, reported, extra_trace
        );

        // Layer syndromes, and the check pass tagged with the cap as its iteration
        foreach (record.synds[k]) begin
          synd_event ev = record.synds[k];
          int n = ev.iteration * CODE_LAYERS + ev.layer;
          if (model.check_pass_ran && ev.iteration == model.cap && ev.layer < CODE_LAYERS) begin
            if (check_seen[ev.layer] || ev.weight != model.check_weight[ev.layer] || ev.flip) begin
              if (reported++ < ReportLimit)
                $display(
                    "  FAIL %s: check pass layer %0d: weight %0d flip %0d (again %0d), model weight %0d",
                    name,
                    ev.layer,
                    ev.weight,
                    ev.flip,
                    check_seen[ev.layer],
                    model.check_weight[ev.layer]
                );
              errors++;
            end
            check_seen[ev.layer] = 1;
            continue;
          end
          if (ev.layer >= CODE_LAYERS || n >= processed) begin
            extra_trace++;
            continue;
          end
          if (ev.layer == 0) layer0_cycle.push_back(ev.cycle);
          if (synd_seen[n] != 0 || ev.weight != model.synd(
                  ev.iteration, ev.layer
              ) || ev.flip != model.flip(
                  ev.iteration, ev.layer
              )) begin
            if (reported++ < ReportLimit)
              $display(
                  "  FAIL %s: iteration %0d layer %0d: syndrome weight %0d flip %0d (again %0d), model %0d %0d",
                  name,
                  ev.iteration,
                  ev.layer,
                  ev.weight,
                  ev.flip,
                  synd_seen[n],
                  model.synd(
                      ev.iteration, ev.layer
                  ),
                  model.flip(
                      ev.iteration, ev.layer
                  )
              );
            errors++;
          end
          synd_seen[n]++;
        end

        $display("  %s: %0d posterior, %0d message and %0d syndrome trace records received", name,
                 record.posts.size(), record.msgs.size(), record.synds.size());

        // Every layer that ran must be traced completely
        for (int n = 0; n < processed; n++) begin
          int l = n % CODE_LAYERS;
          int missing = 0;
          for (int k = 0; k < model.layer_weight[l]; k++) begin
            if (!post_seen[n*MAX_WEIGHT+k]) missing++;
            if (!msg_seen[n*MAX_WEIGHT+k]) missing++;
          end
          if (synd_seen[n] == 0) missing++;
          if (missing != 0) begin
            if (reported++ < ReportLimit)
              $display(
                  "  FAIL %s: iteration %0d layer %0d: %0d trace records missing",
                  name,
                  n / CODE_LAYERS,
                  l,
                  missing
              );
            errors++;
          end
        end
        if (model.check_pass_ran) begin
          for (int l = 0; l < CODE_LAYERS; l++) begin
            if (!check_seen[l]) begin
              if (reported++ < ReportLimit)
                $display("  FAIL %s: check pass layer %0d not traced", name, l);
              errors++;
            end
          end
        end

        // Iteration periods between the layer-0 syndromes
        for (int k = 1; k < layer0_cycle.size(); k++) begin
          int period = layer0_cycle[k] - layer0_cycle[k-1];
          if (period > worst_period) worst_period = period;
          if (period > IterationBudget) begin
            $display("  FAIL %s: iteration %0d took %0d cycles", name, k - 1, period);
            errors++;
          end
        end
        if (layer0_cycle.size() > 1) begin
          int total = layer0_cycle[layer0_cycle.size()-1] - layer0_cycle[0];
          $display("  %s: %0d cycles per iteration on average over %0d iterations (trace)", name,
                   total / (layer0_cycle.size() - 1), layer0_cycle.size() - 1);
        end

        // Layer pairs checked back to back
        if (errors == 0) begin
          for (int n = 0; n + 1 < processed; n++) pair_covered[n%CODE_LAYERS] = 1;
          full_iterations_checked += processed / CODE_LAYERS;
        end
      end

      // Whole-decode time against the budget
      if (!expect_dp_error && record.first_read_cycle >= 0) begin
        int spent = record.done_cycle - record.first_read_cycle;
        int rounds = (processed + CODE_LAYERS - 1) / CODE_LAYERS + (model.check_pass_ran ? 1 : 0);
        string passes_text = "";
        if (model.check_pass_ran) passes_text = " and the check pass";
        $display(
            "  %s: %0d cycles from the first LLR read to the result, %0d iteration(s)%s, max_iter_cycles %0d",
            name, spent, (processed + CODE_LAYERS - 1) / CODE_LAYERS, passes_text,
            record.result.max_iter_cycles);
        if (spent > rounds * IterationBudget + 100) begin
          $display("  FAIL %s: %0d cycles exceed %0d for %0d passes", name, spent,
                   rounds * IterationBudget + 100, rounds);
          errors++;
        end
      end

      // A single iteration ended by the cap runs from the first LLR read to the end
      // of layer 12's write phase, so max_iter_cycles is that span
      if (!expect_dp_error && model.check_pass_ran && processed == CODE_LAYERS
          && record.first_read_cycle >= 0) begin
        int last_write = -1;
        int span;
        foreach (record.posts[k]) begin
          if (record.posts[k].iteration == 0 && record.posts[k].layer == CODE_LAYERS - 1)
            last_write = record.posts[k].cycle;
        end
        span = last_write - record.first_read_cycle;
        if (last_write < 0 || int'(record.result.max_iter_cycles) < span - SpanSlack
            || int'(record.result.max_iter_cycles) > span + SpanSlack) begin
          $display("  FAIL %s: max_iter_cycles %0d, single iteration measured as %0d", name,
                   record.result.max_iter_cycles, span);
          errors++;
        end
      end

      if (extra_trace != 0)
        $display(
            "  %s: %0d trace records after the stopping layer, not compared", name, extra_trace
        );
      return errors;
    endfunction

    // Every pair of consecutive layers, the iteration boundary included (design review R1 and S4)
    function int missing_pairs();
      int missing = 0;
      for (int l = 0; l < CODE_LAYERS; l++) begin
        if (!pair_covered[l]) begin
          $display("  FAIL: layers %0d and %0d never checked back to back", l,
                   (l + 1) % CODE_LAYERS);
          missing++;
        end
      end
      return missing;
    endfunction
  endclass

endpackage
