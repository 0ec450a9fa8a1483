// Top-level four-level read tests

package ndb_top_soft4_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_ref_rebuild_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;
  import ndb_top_rebuild_tests_pkg::ndb_top_rebuild_tests;
  import ndb_top_rebuild_tests_pkg::ndb_stripe;

  // CTRL bit 3: the deepest soft read is four-level
  localparam bit [31:0] CTRL_DEEP4 = 32'h8;
  localparam bit [31:0] CTRL_SOFT4 = CTRL_SOFT | CTRL_DEEP4;
  localparam bit [31:0] CTRL_SOFT4_REBUILD = CTRL_SOFT4 | 32'h4;

  // Lower-page profile whose hard reads fail and whose four-level read with the
  // default wide table decodes, from the model calibration (tb_models +ladder4)
  localparam real SOFT4_SIGMA = 18.0;
  localparam real SOFT4_RETENTION = 40.0;

  // Pages tried for a wanted ladder before a test gives up
  localparam int unsigned PAGE_TRIES = 24;

  typedef enum int {
    W_SOFT4_PASS,  // output on the four-level read, both shallower reads failed
    W_DEPTH_SPLIT  // fails at depth 3, passes on the four-level read at depth 4
  } want_e;

  class ndb_top_soft4_tests extends ndb_top_tests;

    function new(ndb_top_env environment);
      super.new(environment);
    endfunction

    static function bit handles(string name);
      case (name)
        "soft4_recover", "soft4_exhausted", "soft4_xfer_retry", "soft4_depth_change",
        "soft4_bound12", "soft4_member":
        return 1;
        default: return 0;
      endcase
    endfunction

    // Give the two-level and three-level tables of a die's lower page the hard
    // table, so those reads carry no soft information and fail to decode where
    // the four-level read, with its default table, decodes
    task blunt_soft_tables(int die);
      int entries[8];
      foreach (entries[b]) entries[b] = ndb_reg_mirror::default_llr(1, b);
      for (int sense = 2; sense <= 3; sense++) begin
        int unsigned t = env.regs.table_index(die, 0, sense);
        env.fw.write_llr_table(t, entries);
        env.fw.write(R_LLR_COMMIT, t);
      end
    endtask

    // Busy ports around the soft rounds
    function void backpressure();
      env.chan.stall_per_mille = 100;
      env.chan.rsp_stall_per_mille = 100;
      env.chan.credit_per_mille = 400;
      for (int level = 1; level < MAX_PLANES; level++)
      env.chan.level_stall_per_mille[level] = 100 * level;
      env.axi.aw_stall_per_mille = 200;
      env.axi.w_stall_per_mille = 200;
      env.axi.b_stall_per_mille = 200;
      env.job_per_mille = 600;
    endfunction

    function bit ends_with_sense(string order, int sense);
      return order.len() >= 2 &&
          order.substr(order.len() - 2, order.len() - 1) == $sformatf("/%0d", sense);
    endfunction

    // Does a model ladder show what a test wants?
    function bit ladder_fits(ndb_job job, want_e want);
      string order;
      string order3;
      ndb_outcome o = dry_run(job, order, 4);
      ndb_outcome o3;
      bit fits;
      case (want)
        W_SOFT4_PASS: fits = o.kind == O_OUTPUT && o.sense == 4;
        default: begin
          o3 = dry_run(job, order3, 3);
          fits = o.kind == O_OUTPUT && o.sense == 4 && o3.kind != O_OUTPUT &&
              ends_with_sense(order3, 3);
        end
      endcase
      $display("[%0t] %s: model ladder at depth 4%s -> %s%s", $time, job.describe(), order,
               o.kind.name(), fits ? ", taken" : "");
      return fits;
    endfunction

    // A job on a fresh lower page of a die whose model ladder is the one wanted
    task find_job(int die, want_e want, output ndb_job job);
      for (int attempt = 0; attempt < PAGE_TRIES; attempt++) begin
        ndb_job jobs[$];
        ndb_wordline line;
        env.add_page_jobs(die, 3'b001, jobs);
        job = jobs[0];
        line = env.flash.line(job.die, job.row, job.cw_index);
        job.app_mask = 16'hFFFF;
        job.app_tag = payload_app_tag(line.payload[0]);
        job.rebuild_en = 0;
        if (ladder_fits(job, want)) return;
      end
      env.sb.error($sformatf(
                   "no page on die %0d gives ladder %s in %0d tries", die, want.name(), PAGE_TRIES
                   ));
      env.finish();
    endtask

    // A page whose cells read as noise at every offset and sense count
    task noise_job(int die, output ndb_job job);
      ndb_job jobs[$];
      env.add_page_jobs(die, 3'b001, jobs);
      job = jobs[0];
      job.rebuild_en = 0;
      env.flash.scramble(job.die, job.row, job.cw_index);
    endtask

    function string order_of(ndb_job job);
      ndb_job_pred p = pred(job);
      string text = "";
      if (p == null) return "";
      foreach (p.order[k]) text = {text, " ", p.order[k]};
      return text;
    endfunction

    function int unsigned reads_of(ndb_job job, int sense);
      ndb_job_pred p = pred(job);
      int unsigned count = 0;
      if (p == null) return 0;
      foreach (p.order[k]) begin
        string item = p.order[k];
        if (item.substr(item.len() - 2, item.len() - 1) == $sformatf("/%0d", sense)) count++;
      end
      return count;
    endfunction

    // Jobs that ended on a four-level soft decode
    function int unsigned soft4_outputs();
      int unsigned count = 0;
      foreach (env.sb.jobs[i]) begin
        ndb_outcome o = env.sb.jobs[i].final_outcome;
        if (o != null && o.kind == O_OUTPUT && o.soft_decode && o.sense == 4) count++;
      end
      return count;
    endfunction

    // The shadow wide table reads back as firmware wrote it
    task check_shadow4(int die, int page);
      int unsigned t = env.regs.table_index(die, page, 4);
      for (int k = 0; k < 4; k++) env.fw.check_reg(env.regs.table_addr(t, 4 * k));
    endtask

    // A wide table that no job here maps: write, read back, commit, read back
    task wide_register_check();
      int entries[WIDE_ENTRIES];
      int die = env.num_dies - 1;
      int page = env.rng.range(0, 2);
      foreach (entries[b]) entries[b] = env.rng.range(-16, 15);
      entries[env.rng.range(0, WIDE_ENTRIES-1)] = -16;
      check_shadow4(die, page);
      env.fw.write_llr_table4(3 * die + page, entries);
      check_shadow4(die, page);
      env.fw.commit_wide(3 * die + page);
      env.fw.write(R_LLR_COMMIT, (32'(1) << COMMIT_WIDE_BIT) | 32'(3 * env.num_dies));
      check_shadow4(die, page);
      env.fw.check_reg(R_CTRL);
      $display("[%0t] %s: wide table %0d written, read back and committed", $time, env.test_name,
               3 * die + page);
    endtask

    // 1: two-level and three-level reads fail, the four-level read decodes,
    // in the corrected mode with +corrected
    task soft4_recover();
      int dies = (env.num_dies > 6) ? 6 : env.num_dies;
      bit [31:0] mode = $test$plusargs("corrected") ? 32'h1 : 32'h0;
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT4 | mode);
      backpressure();
      wide_register_check();
      for (int d = 0; d < dies; d++) begin
        set_profile(d, SOFT4_SIGMA, SOFT4_RETENTION);
        blunt_soft_tables(d);
      end
      $display("[%0t] soft4_recover: one job on each of %0d drifted dies", $time, dies);

      // One live job per table, so that no two refits race for it
      for (int d = 0; d < dies; d++) begin
        ndb_job job;
        find_job(d, W_SOFT4_PASS, job);
        env.submit(job);
      end
      env.wait_done(4000000, env.test_name);
      print_orders();
      for (int d = 3; d < dies; d++) check_shadow4(d, 0);
      $display("[%0t] soft4_recover: %0d four-level completions, %0d refits", $time,
               soft4_outputs(), env.sb.refits_applied);
      if (soft4_outputs() != dies)
        env.sb.error($sformatf(
                     "%0d of %0d jobs completed on the four-level read", soft4_outputs(), dies));
      finish_test(100000);
    endtask

    // 2: every soft read fails; one job escalates, a stripe job goes on to rebuild
    task soft4_exhausted();
      ndb_top_rebuild_tests stripes = new(env);
      ndb_stripe s;
      ndb_job escalating;
      ndb_job rebuilt;
      int own;
      int page;
      ndb_job_pred p;
      start(8, 2, 32'h0004_0000, 16, CTRL_SOFT4_REBUILD);
      backpressure();
      for (int d = 0; d < env.num_dies; d++) set_profile(d, CLEAN_SIGMA, 0.0);
      noise_job(0, escalating);
      env.submit(escalating);
      s = stripes.make_stripe(stripes.random_dies(5));
      own = s.data_die(env.rng);
      page = env.rng.range(0, 2);
      rebuilt = stripes.stripe_job(s, own, page, 1);
      env.submit(rebuilt);
      $display("[%0t] soft4_exhausted: noise on die 0 with rebuild off, die %0d of a stripe lost",
               $time, own);
      env.wait_done(4000000, env.test_name);
      print_orders();
      p = pred(escalating);
      if (p == null || p.final_outcome == null || p.final_outcome.kind != O_ESCALATE ||
          !ends_with_sense(
              order_of(escalating), 4
          ))
        env.sb.error($sformatf(
                     "%s did not escalate after a four-level read:%s",
                     escalating.describe(),
                     order_of(
                         escalating
                     )
                     ));
      if (!env.sb.rebuild.rebuilt(pred(rebuilt)) || !ends_with_sense(order_of(rebuilt), 4))
        env.sb.error(
            $sformatf(
            "%s was not rebuilt after a four-level read:%s", rebuilt.describe(), order_of(rebuilt)
            ));
      env.wait_done(100000, env.test_name);
      env.fw.stop_service();
      env.fw.drain_completions();
      env.fw.drain_escalations();
      env.check_counters();
      env.check_irq();
      stripes.check_rebuilds(1, 0);
      env.finish();
    endtask

    // 3: a CRC error on one soft plane and a truncated plane of the four-level
    // read, and a level-3 plane in the three-level read, each retried in place
    task soft4_xfer_retry();
      ndb_job job;
      int crc_level = env.rng.range(1, 3);
      int short_level = env.rng.range(0, 3);
      int wrong_level = env.rng.range(0, 2);
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT4);
      backpressure();
      set_profile(2, SOFT4_SIGMA, SOFT4_RETENTION);
      blunt_soft_tables(2);
      find_job(2, W_SOFT4_PASS, job);
      env.chan.add_fault(F_WRONG_LEVEL, job.die, job.row, job.cw_index, job.page_type, 1, 0, 3,
                         wrong_level, 3);
      env.chan.add_fault(F_CORRUPT_CRC, job.die, job.row, job.cw_index, job.page_type, 1, 0, 4,
                         crc_level);
      env.chan.add_fault(F_TRUNCATE, job.die, job.row, job.cw_index, job.page_type, 1, 0, 4,
                         short_level);
      $display(
          "[%0t] soft4_xfer_retry: level 3 on plane %0d of the three-level read, bad CRC on plane %0d and truncated plane %0d of the four-level read",
          $time, wrong_level, crc_level, short_level);
      env.submit(job);
      env.wait_done(3000000, env.test_name);
      print_orders();
      if (reads_of(job, 4) != 3 || reads_of(job, 3) != 2)
        env.sb.error($sformatf(
                     "%s: ladder%s, expected two three-level and three four-level reads",
                     job.describe(),
                     order_of(
                         job
                     )
                     ));
      if (env.chan.faults_applied[F_WRONG_LEVEL] != 1 || env.chan.faults_applied[F_CORRUPT_CRC] != 1 ||
          env.chan.faults_applied[F_TRUNCATE] != 1)
        env.sb.error("the three transfer faults were not all applied");
      if (soft4_outputs() != 1) env.sb.error("the job did not complete on the four-level read");
      finish_test(100000);
    endtask

    // 4: CTRL bit 3 changes while jobs are in flight; each job keeps its own depth
    task soft4_depth_change();
      ndb_job jobs[3];
      bit [31:0] ctrl_of[3] = '{CTRL_SOFT, CTRL_SOFT4, CTRL_SOFT};
      start(32, 2, 32'h0004_0000, 16, CTRL_SOFT);
      backpressure();
      for (int n = 0; n < 3; n++) begin
        set_profile(n, SOFT4_SIGMA, SOFT4_RETENTION);
        blunt_soft_tables(n);
        find_job(n, W_DEPTH_SPLIT, jobs[n]);
      end

      // Write the bit only while no job is offered, so every acceptance sees one value
      for (int n = 0; n < 3; n++) begin
        if (n > 0) begin
          env.fw.write(R_CTRL, ctrl_of[n]);
          env.fw.check_reg(R_CTRL);
          if (pred(jobs[n-1]) == null || pred(jobs[n-1]).state == J_DONE)
            env.sb.error($sformatf("%s ended before CTRL was written", jobs[n-1].describe()));
        end
        $display("[%0t] soft4_depth_change: job %0d offered with CTRL %h", $time, n, ctrl_of[n]);
        env.submit(jobs[n]);
        while (env.pending.size() != 0 || env.offering != null) env.wait_cycles(1);
        if (pred(jobs[n]).deepest != ((ctrl_of[n] & CTRL_DEEP4) != 0 ? 4 : 3))
          env.sb.error($sformatf(
                       "%s accepted with depth %0d", jobs[n].describe(), pred(jobs[n]).deepest));
        env.wait_cycles(20);
      end
      env.wait_done(4000000, env.test_name);
      print_orders();
      for (int n = 0; n < 3; n++) begin
        bit deep = (ctrl_of[n] & CTRL_DEEP4) != 0;
        if (reads_of(jobs[n], 4) != (deep ? 1 : 0))
          env.sb.error(
              $sformatf(
              "%s: ladder%s at depth %0d", jobs[n].describe(), order_of(jobs[n]), deep ? 4 : 3));
      end
      finish_test(100000);
    endtask

    // 5: hard retries at their largest count with depth 4 stay within 12 rounds
    task soft4_bound12();
      ndb_job plain;
      ndb_job failing;
      start(8, 9, 32'h0004_0000, 16, CTRL_SOFT4);
      backpressure();
      for (int d = 0; d < env.num_dies; d++) set_profile(d, CLEAN_SIGMA, 0.0);
      noise_job(1, plain);
      noise_job(2, failing);

      // A failed two-level transfer takes a kept round, so the four-level read never runs
      env.chan.add_fault(F_NAND_ERR, failing.die, failing.row, failing.cw_index, failing.page_type,
                         1, 0, 2);
      env.submit(plain);
      env.submit(failing);
      $display(
          "[%0t] soft4_bound12: two noise pages, RETRY_CTRL 9, the second with a failed two-level transfer",
          $time);
      env.wait_done(4000000, env.test_name);
      print_orders();
      if (pred(
              plain
          ).rounds_used != MAX_ROUNDS || reads_of(
              plain, 1
          ) != 9 || reads_of(
              plain, 2
          ) != 1 || reads_of(
              plain, 3
          ) != 1 || reads_of(
              plain, 4
          ) != 1)
        env.sb.error($sformatf(
                     "%s: ladder%s, expected 9 hard reads and one of each soft read",
                     plain.describe(),
                     order_of(
                         plain
                     )
                     ));
      if (pred(
              failing
          ).rounds_used != MAX_ROUNDS || reads_of(
              failing, 4
          ) != 0 || reads_of(
              failing, 2
          ) != 2)
        env.sb.error($sformatf(
                     "%s: ladder%s, expected a retried two-level read and no four-level one",
                     failing.describe(),
                     order_of(
                         failing
                     )
                     ));
      finish_test(100000);
    endtask

    // 6: a stripe member whose hard read fails is read again at sense count 4
    task soft4_member();
      ndb_top_rebuild_tests stripes = new(env);
      ndb_stripe s;
      int own;
      int page;
      int member;
      start(8, 1, 32'h0004_0000, 16, CTRL_SOFT4_REBUILD);
      backpressure();
      for (int d = 0; d < env.num_dies; d++) set_profile(d, CLEAN_SIGMA, 0.0);
      s = stripes.make_stripe(stripes.random_dies(env.num_dies > 8 ? 7 : 5));
      own = s.data_die(env.rng);
      page = env.rng.range(0, 2);
      member = s.other_member(env.rng, own, 1);
      stripes.member_fault(s, member, page, F_NAND_ERR, 1);
      env.submit(stripes.stripe_job(s, own, page, 1));
      $display("[%0t] soft4_member: die %0d lost, member %0d fails its hard read", $time, own,
               member);
      env.wait_done(3000000, env.test_name);
      print_orders();
      if (env.sb.rebuild.wide_member_reads != 1)
        env.sb.error(
            $sformatf(
            "%0d member reads at sense count 4, expected 1", env.sb.rebuild.wide_member_reads));
      env.fw.stop_service();
      env.fw.drain_completions();
      env.fw.drain_escalations();
      env.check_counters();
      env.check_irq();
      stripes.check_rebuilds(1, 0);
      env.finish();
    endtask

    task run_test(string name);
      env.test_name = name;
      case (name)
        "soft4_recover": soft4_recover();
        "soft4_exhausted": soft4_exhausted();
        "soft4_xfer_retry": soft4_xfer_retry();
        "soft4_depth_change": soft4_depth_change();
        "soft4_bound12": soft4_bound12();
        "soft4_member": soft4_member();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
