// Top-level cover tests

package ndb_top_cover_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;

  // CTRL with the corrected check-node mode and soft steps on, rebuild off
  localparam bit [31:0] CTRL_SOFT_CORRECTED = 32'h3;

  // Cycles that a full escalation ring is held before firmware drains it
  localparam int unsigned RING_HOLD_CYCLES = 4000;

  // Jobs of the iteration cap test, and the pages tried for each
  localparam int unsigned CAP_JOBS = 6;
  localparam int unsigned CAP_TRIES = 20;

  class ndb_top_cover_tests extends ndb_top_tests;

    function new(ndb_top_env environment);
      super.new(environment);
    endfunction

    static function bit handles(string name);
      case (name)
        "soft_corrected", "esc_full", "cap_converged": return 1;
        default: return 0;
      endcase
    endfunction

    function int unsigned sense3_jobs();
      int unsigned count = 0;
      foreach (env.sb.jobs[i]) begin
        string text = "";
        foreach (env.sb.jobs[i].order[k]) text = {text, " ", env.sb.jobs[i].order[k]};
        if (has_sense3(text)) count++;
      end
      return count;
    endfunction

    // Soft ladder in the corrected check-node mode, with clean dies beside it
    task soft_corrected();
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT_CORRECTED);
      for (int d = 0; d < env.num_dies; d++) set_soft_profile(d, d % 4);
      env.chan.credit_per_mille = 400;
      $display("[%0t] soft_corrected: %0d dies, one lower-page job each, corrected mode", $time,
               env.num_dies);
      for (int d = 0; d < env.num_dies; d++) begin
        ndb_job jobs[$];
        env.add_page_jobs(d, 3'b001, jobs);
        jobs[0].rebuild_en = 0;
        env.submit(jobs[0]);
      end
      env.wait_done(3000000, env.test_name);
      print_orders();
      $display("[%0t] soft_corrected: %0d soft completions, %0d jobs with a three-level read",
               $time, env.sb.soft_outputs, sense3_jobs());
      if (env.sb.soft_outputs == 0) env.sb.error("no job completed on a soft decode");
      if (sense3_jobs() == 0) env.sb.error("no job reached the three-level read");
      finish_test(100000);
    endtask

    // Firmware leaves the escalation ring alone until it fills and jobs wait for it
    task esc_full();
      bit [31:0] tail;
      int unsigned want = env.num_esc + 4;
      int unsigned submitted = 0;
      int unsigned tried = 0;
      longint start_cycle;
      start(2, 2, 32'h0004_0000, 16, CTRL_HARD);

      // Keep the firmware away from the ring
      env.fw.stop_service();
      for (int d = 0; d < env.num_dies; d++) set_profile(d, DEAD_SIGMA, DEAD_RETENTION);
      $display("[%0t] esc_full: %0d undecodable jobs with the ring not drained", $time, want);

      // Take only upper pages that the model escalates, so every job reports
      for (int d = 0; submitted < want; d = (d + 1) % env.num_dies) begin
        ndb_job jobs  [$];
        string  order;
        env.add_page_jobs(d, 3'b100, jobs);
        jobs[0].rebuild_en = 0;
        if (++tried > 10 * want) begin
          env.sb.error($sformatf("only %0d of %0d pages escalate in the model", submitted, tried));
          env.finish();
        end
        if (dry_run(jobs[0], order).kind != O_ESCALATE) continue;
        env.submit(jobs[0]);
        submitted++;
      end

      // Wait for every entry of the ring to hold a report
      start_cycle = env.clock.now;
      do begin
        env.wait_cycles(200);
        env.fw.read(R_ESC_TAIL, tail);
        if (env.clock.now - start_cycle > 400000) begin
          env.sb.error($sformatf("escalation ring not full: ESC_TAIL %0d", tail));
          env.finish();
        end
      end while (((tail[4:0] - env.fw.esc_head) % (2 * env.num_esc)) != env.num_esc);
      $display("[%0t] esc_full: ring full at ESC_TAIL %0d, %0d jobs live", $time, tail[4:0],
               env.sb.live_jobs());
      if (env.sb.live_jobs() != want)
        env.sb.error(
            $sformatf(
            "%0d jobs live before any report was read, expected %0d", env.sb.live_jobs(), want));

      // Hold the ring full, then drain it and let the waiting jobs report
      env.wait_cycles(RING_HOLD_CYCLES);
      env.fw.read(R_ESC_TAIL, tail);
      if (((tail[4:0] - env.fw.esc_head) % (2 * env.num_esc)) != env.num_esc)
        env.sb.error($sformatf("ESC_TAIL moved to %0d with the ring full", tail[4:0]));
      fork
        env.fw.service();
      join_none
      finish_test(2000000);
    endtask

    // R10 at the top: at a cap of 1 no decode can stop on its 13 clean layers after a
    // correction, so a corrected codeword converges only in the check pass
    task cap_converged();
      int unsigned submitted = 0;
      int unsigned tried = 0;
      start(1, 9, 32'h0004_0000, 16);
      for (int d = 0; d < env.num_dies; d++) set_profile(d, NOISY_SIGMA, 0.0);
      $display("[%0t] cap_converged: %0d hard jobs at an iteration cap of 1", $time, CAP_JOBS);

      // Take only pages that the model corrects on the first read through the check pass
      for (int d = 0; submitted < CAP_JOBS; d = (d + 1) % env.num_dies) begin
        ndb_job jobs[$];
        ndb_outcome o;
        string order;
        env.add_page_jobs(d, 1 << env.rng.range(0, 2), jobs);
        jobs[0].rebuild_en = 0;
        if (++tried > CAP_TRIES * CAP_JOBS) begin
          env.sb.error($sformatf(
                       "only %0d of %0d pages converge in the model's check pass", submitted, tried
                       ));
          env.finish();
        end
        o = dry_run(jobs[0], order);
        if (o.kind != O_OUTPUT || order != " 00000000/1" || !env.ref_model.dec.check_pass_ran)
          continue;
        $display("[%0t] %s: model ladder%s -> %s, %0d iteration, check pass converged", $time,
                 jobs[0].describe(), order, o.kind.name(), o.iterations);
        env.submit(jobs[0]);
        submitted++;
      end
      $display("[%0t] cap_converged: %0d of %0d pages taken", $time, submitted, tried);
      finish_test(1000000);
    endtask

    task run_test(string name);
      env.test_name = name;
      case (name)
        "soft_corrected": soft_corrected();
        "esc_full": esc_full();
        "cap_converged": cap_converged();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
