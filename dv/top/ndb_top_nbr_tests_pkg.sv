// Top-level neighbor read tests

package ndb_top_nbr_tests_pkg;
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
  import ndb_top_random_tests_pkg::ndb_top_random_tests;

  // CTRL bit 4: neighbor read enabled
  localparam bit [31:0] CTRL_NBR = 32'h10;
  localparam bit [31:0] CTRL_SOFT_NBR = CTRL_SOFT | CTRL_NBR;
  localparam bit [31:0] CTRL_ALL4 = CTRL_SOFT_NBR | 32'h8 | 32'h4;

  // Noise of the pages searched: soft input helps, hard input alone does not
  localparam real TLC_NBR_SIGMA[3] = '{15.5, 16.5, 12.0};
  localparam real TLC_NBR_RETENTION[3] = '{40.0, 0.0, 0.0};
  localparam real QLC_NBR_SIGMA = 8.5;
  localparam real NOISE_UP = 1.08;
  localparam real NOISE_DOWN = 0.94;

  // Sense levels of the neighbor and parity planes
  localparam int NEIGHBOR_LEVEL = 4;
  localparam int PARITY_LEVEL = 5;

  // Pages tried for a wanted ladder before a test gives up
  localparam int unsigned NBR_PAGE_TRIES = 20;

  // Cycles allowed for a job to reach its neighbor round
  localparam longint NBR_ROUND_LIMIT = 1_500_000;

  // Coupling of the dies of the neighbor tests: the neighbor gain reference
  // on TLC, less on QLC, where the even table cannot absorb the reference rise
  localparam real COUPLING = 0.05;
  localparam real QLC_COUPLING = 0.02;

  class ndb_top_nbr_tests extends ndb_top_tests;
    bit table_feeding;
    int table_dies;

    function new(ndb_top_env environment);
      super.new(environment);
      env.regs.neighbor_read = 1;
    endfunction

    static function bit handles(string name);
      case (name)
        "nbr_recover", "nbr_off", "nbr_last_row", "nbr_erased", "nbr_table_reset",
        "nbr_refit_traffic", "nbr_faults", "nbr_bound12":
        return 1;
        default: return 0;
      endcase
    endfunction

    // Plain tables of sense counts 2 and 3 of a page kind take the hard
    // table, so that step 2 carries no soft information
    task blunt_plain(int die, int page_type, bit qlc);
      int entries[8];
      foreach (entries[b]) entries[b] = ndb_reg_mirror::default_llr(1, b);
      for (int sense = 2; sense <= 3; sense++) begin
        int unsigned t = env.regs.table_index(die, page_type, sense, qlc);
        env.fw.write_llr_table(t, entries);
        env.fw.write(R_LLR_COMMIT, env.regs.commit_value(t));
      end
    endtask

    // Neighbor table whose halves both hold the plain soft default, so that
    // its decode does not depend on the class and parity planes
    function void even_table(int sense, output int entries[NBR_ENTRIES]);
      int stride = (sense == 4) ? WIDE_ENTRIES : SHORT_ENTRIES;
      foreach (entries[b]) entries[b] = 0;
      for (int b = 0; b < 2 * stride; b++)
        entries[b] = ndb_reg_mirror::default_llr(sense, b % stride);
    endfunction

    task write_nbr(int unsigned n, int entries[NBR_ENTRIES]);
      for (int k = 0; k < int'(env.regs.nbr_entries_of(n)) / 4; k++) begin
        bit [31:0] value = 0;
        for (int e = 0; e < 4; e++) value[8*e+:5] = 5'(entries[4*k+e]);
        env.fw.write(env.regs.nbr_addr(n, 4 * k), value);
      end
    endtask

    task check_nbr(int unsigned n);
      for (int k = 0; k < int'(env.regs.nbr_entries_of(n)) / 4; k++)
        env.fw.check_reg(env.regs.nbr_addr(n, 4 * k));
    endtask

    task commit_nbr(int unsigned n);
      env.fw.write(R_LLR_COMMIT, env.regs.nbr_commit_value(n));
    endtask

    // Give the neighbor table of a page kind the even table and commit it
    task even_nbr(int die, int kind, int sense);
      int entries[NBR_ENTRIES];
      int unsigned n = env.regs.nbr_index(die, kind, sense);
      even_table(sense, entries);
      write_nbr(n, entries);
      check_nbr(n);
      commit_nbr(n);
    endtask

    // Model ladder of a job with or without step 3
    function ndb_outcome nbr_dry_run(ndb_job job, bit may_neighbor, output string order);
      ndb_job_pred p = new();
      ndb_outcome o;
      p.job = job;
      p.qlc = env.regs.cell_of(int'(job.die));
      p.deepest = env.regs.deepest_read();
      p.may_neighbor = may_neighbor;
      p.rounds_used = 0;
      env.ref_model.start_job(p);
      order = "";
      forever begin
        ndb_round_log log = new();
        int offsets[THRESHOLDS];
        log.req = new();
        ndb_ref_model::fill_request(p, log.req);
        ndb_ref_model::offsets_of(p.next_word, offsets);
        log.status = ST_OK;
        log.planes_done = env.clock.now + 64'd1_000_000_000;
        log.time_settled = log.planes_done;
        void'(env.flash.read(
            job.die, job.row, job.cw_index, job.page_type, offsets, p.next_sense, log.planes
        ));
        if (log.req.neighbor) begin
          void'(env.flash.read_neighbor(
              job.die, job.row, job.cw_index, job.page_type, log.neighbor_plane, log.parity_plane
          ));
          log.neighbor_done = log.planes_done;
        end
        order = {
          order, " ", ndb_ref_model::request_text(p.next_word, p.next_sense), log.req.neighbor ?
              "n" : ""
        };
        p.rounds_used++;
        env.ref_model.settle(p, log, log.time_settled);
        o = p.candidates[0];
        env.ref_model.apply(p, o);
        if (o.kind != O_NEXT) return o;
      end
    endfunction

    // Program a codeword position and, unless asked not to, the same position of the next row
    function ndb_job program_page(int die, int page_type, bit qlc, bit [23:0] row,
                                  bit neighbor = 1);
      int cw_index = env.rng.range(0, 3);
      bit [63:0] lba[4];
      bit [15:0] app_tag[4];
      foreach (lba[t]) begin
        lba[t] = {env.rng.u32(), env.rng.u32()};
        app_tag[t] = 16'(env.rng.u32());
      end
      if (qlc) begin
        env.program_cell4(die, row, cw_index, lba, app_tag);
        if (neighbor) env.program_cell4(die, row + 24'd1, cw_index, lba, app_tag);
      end else begin
        bit [63:0] lba3[3] = '{lba[0], lba[1], lba[2]};
        bit [15:0] tag3[3] = '{app_tag[0], app_tag[1], app_tag[2]};
        env.program_cell(die, row, cw_index, lba3, tag3);
        if (neighbor) env.program_cell(die, row + 24'd1, cw_index, lba3, tag3);
      end
      return env.make_job(die, row, cw_index, page_type, lba[page_type], app_tag[page_type],
                          16'hFFFF);
    endfunction

    // A fresh row of a die that is not the last of its block, nor the row before it
    function bit [23:0] middle_row(int die);
      bit [23:0] row;
      do row = env.new_row(die); while (row[7:0] >= 8'hFD);
      env.next_row[die] += 24'd2;
      return row;
    endfunction

    // A job whose plain ladder fails through step 2 and whose neighbor round
    // decodes, by the model
    // A page that decodes early moves the noise up for the next try, and one
    // that fails even the neighbor round moves it down.
    task find_nbr_job(int die, int page_type, bit qlc, output ndb_job job);
      real sigma = qlc ? QLC_NBR_SIGMA : TLC_NBR_SIGMA[page_type];
      for (int attempt = 0; attempt < NBR_PAGE_TRIES; attempt++) begin
        string order;
        ndb_outcome o;
        die_profile(die, qlc, page_type, sigma);
        job = program_page(die, page_type, qlc, middle_row(die));
        job.rebuild_en = 0;
        o = nbr_dry_run(job, 1, order);
        $display("[%0t] %s: sigma %.2f, model ladder with step 3%s -> %s%s", $time,
                 job.describe(), sigma, order, o.kind.name(),
                 (o.kind == O_OUTPUT && o.neighbor) ? ", taken" : "");
        if (o.kind == O_OUTPUT && o.neighbor && !o.nbr_erased) return;
        sigma = (o.kind == O_OUTPUT) ? sigma * NOISE_UP : sigma * NOISE_DOWN;
      end
      env.sb.error($sformatf("no page of type %0d on die %0d gives a neighbor success in %0d tries",
                             page_type, die, NBR_PAGE_TRIES));
      env.finish();
    endtask

    // Set one die's cell type and the profile of the pages to come
    task setup_die(int die, bit qlc, int page_type);
      bit [15:0] cells = env.regs.cell_type;
      cells[die] = qlc;
      env.fw.write(R_CELL_TYPE, 32'(cells));
      die_profile(die, qlc, page_type, qlc ? QLC_NBR_SIGMA : TLC_NBR_SIGMA[page_type]);
      blunt_plain(die, page_type, qlc);
      even_nbr(die, ndb_reg_mirror::kind_of(qlc, page_type), 3);
    endtask

    function void die_profile(int die, bit qlc, int page_type, real sigma);
      set_profile(die, sigma, qlc ? 0.0 : TLC_NBR_RETENTION[page_type]);
      env.flash.profile[die].qlc = qlc;
      env.flash.profile[die].coupling = qlc ? QLC_COUPLING : COUPLING;
    endfunction

    // The three jobs of the recovery tests: TLC lower, TLC middle, QLC
    task recovery_jobs(output ndb_job jobs[3]);
      int page_of[3] = '{0, 1, env.rng.range(0, 3)};
      bit qlc_of[3] = '{0, 0, 1};
      for (int n = 0; n < 3; n++) begin
        setup_die(n, qlc_of[n], page_of[n]);
        find_nbr_job(n, page_of[n], qlc_of[n], jobs[n]);
      end
    endtask

    function ndb_outcome final_of(ndb_job job);
      ndb_job_pred p = pred(job);
      return (p == null) ? null : p.final_outcome;
    endfunction

    function int unsigned neighbor_rounds(ndb_job job);
      ndb_job_pred p = pred(job);
      int unsigned count = 0;
      if (p == null) return 0;
      foreach (p.nbr_word[r]) count += p.nbr_word[r][NBR_WORD_ROUND];
      return count;
    endfunction

    function string ladder_of(ndb_job job);
      ndb_job_pred p = pred(job);
      string text = "";
      if (p == null) return " (not accepted)";
      foreach (p.order[k]) text = {text, " ", p.order[k]};
      return text;
    endfunction

    // A job ended on its neighbor round, or did not reach one
    function void expect_neighbor_end(ndb_job job, bit want_output, string what);
      ndb_outcome o = final_of(job);
      bit fits;
      if (want_output) fits = o != null && o.kind == O_OUTPUT && o.neighbor;
      else fits = o != null && o.kind != O_OUTPUT && neighbor_rounds(job) == 0;
      if (!fits)
        env.sb.error($sformatf("%s: %s, ladder%s ended %s", job.describe(), what, ladder_of(job),
                               (o == null) ? "nowhere" : o.kind.name()));
    endfunction

    // 1: lower, middle and QLC pages recovered by the neighbor round
    task nbr_recover();
      ndb_job jobs[3];
      start(32, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
      recovery_jobs(jobs);
      $display("[%0t] nbr_recover: TLC lower, TLC middle and QLC page %0d", $time,
               jobs[2].page_type);
      foreach (jobs[n]) env.submit(jobs[n]);
      env.wait_done(3000000, env.test_name);
      print_orders();
      foreach (jobs[n]) expect_neighbor_end(jobs[n], 1, "expected output from the neighbor round");
      $display("[%0t] nbr_recover: %0d neighbor completions, %0d refits", $time,
               env.sb.neighbor_outputs, env.sb.refits_applied);
      finish_test(100000);
    endtask

    // 2: the same jobs with the step off escalate after step 2
    task nbr_off();
      ndb_job jobs[3];
      start(32, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
      recovery_jobs(jobs);
      env.fw.write(R_CTRL, CTRL_SOFT);
      $display("[%0t] nbr_off: the recovery jobs with CTRL bit 4 clear", $time);
      foreach (jobs[n]) env.submit(jobs[n]);
      env.wait_done(3000000, env.test_name);
      print_orders();
      foreach (jobs[n]) expect_neighbor_end(jobs[n], 0, "expected no neighbor round");
      finish_test(100000);
    endtask

    // 3: the last row of its block skips step 3, its predecessor runs it
    task nbr_last_row();
      ndb_job last;
      ndb_job inner;
      bit [23:0] row;
      start(32, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
      setup_die(0, 0, 0);
      for (int attempt = 0; attempt < NBR_PAGE_TRIES; attempt++) begin
        string order;
        ndb_outcome o;
        row = env.new_row(0) | 24'hFF;
        env.next_row[0] = row + 24'd2;
        last = program_page(0, 0, 0, row);
        last.rebuild_en = 0;
        o = nbr_dry_run(last, 1, order);
        if (o.kind == O_OUTPUT && o.neighbor) break;
      end
      find_nbr_job(0, 0, 0, inner);
      $display("[%0t] nbr_last_row: row %06h with BLOCK_ROWS 8, and row %06h", $time, last.row,
               inner.row);
      env.submit(last);
      env.submit(inner);
      env.wait_done(3000000, env.test_name);
      print_orders();
      expect_neighbor_end(last, 0, "last row of its block ran step 3");
      expect_neighbor_end(inner, 1, "expected output from the neighbor round");
      finish_test(100000);
    endtask

    // 4: an erased neighbor row maps with the plain table and leaves the neighbor table
    task nbr_erased();
      ndb_job job;
      ndb_job_pred p;
      int unsigned n;
      int entries_before[NBR_ENTRIES];
      string order;
      ndb_outcome o;
      start(32, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
      setup_die(1, 0, 0);
      job = program_page(1, 0, 0, middle_row(1), 0);
      job.rebuild_en = 0;
      o = nbr_dry_run(job, 1, order);
      n = env.regs.nbr_index(1, 0, 3);
      entries_before = env.regs.nbr_active[n];
      $display("[%0t] nbr_erased: %s with no row after it, model ladder%s -> %s", $time,
               job.describe(), order, o.kind.name());
      env.submit(job);
      env.wait_done(3000000, env.test_name);
      print_orders();
      p = pred(job);
      if (p == null || neighbor_rounds(job) != 1 || p.final_outcome == null ||
          !p.final_outcome.nbr_erased || p.final_outcome.refit_nbr)
        env.sb.error($sformatf("%s: ladder%s, expected one neighbor round on an erased row",
                               job.describe(), ladder_of(job)));
      if (env.regs.nbr_active[n] != entries_before)
        env.sb.error("the neighbor table changed after an erased neighbor row");
      check_nbr(n);
      finish_test(100000);
    endtask

    // 5: a neighbor table written in the first cycle after reset, read back and committed
    task nbr_table_reset();
      bit [31:0] value;
      bit [31:0] unused;
      bit slverr;
      int unsigned n;
      int entries[NBR_ENTRIES];
      start(32, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
      env.fw.stop_service();
      env.assert_reset(4);
      n = env.regs.nbr_index(env.rng.range(0, env.num_dies - 1), env.rng.range(0, PAGE_KINDS - 1),
                             3);
      value = env.rng.u32() & 32'h1F1F_1F1F;
      env.release_reset();

      // First cycle after reset: the write waits for the table walk
      env.fw.bus.get(1);
      env.fw.access_now(1, env.regs.nbr_addr(n, 0), value, unused, slverr);
      env.fw.bus.put(1);
      if (slverr) env.sb.error("neighbor table write in the first cycle after reset failed");
      env.fw.took(1, env.regs.nbr_addr(n, 0), value, slverr);
      $display("[%0t] nbr_table_reset: neighbor table %0d entries 0 to 3 written first", $time, n);
      env.fw.configure(CTRL_SOFT_NBR, 32, 0, 32'h0004_0000, ring_base, 16);
      fork
        env.fw.service();
      join_none
      check_nbr(n);
      check_nbr(env.regs.nbr_set_count() + n);
      check_nbr(env.regs.nbr_set_count() - 1);
      env.fw.check_reg(R_CTRL);
      env.fw.check_reg(R_BLOCK_ROWS);
      env.fw.write(R_BLOCK_ROWS, 32'd31);
      env.fw.check_reg(R_BLOCK_ROWS);
      env.fw.write(R_BLOCK_ROWS, 32'd8);
      commit_nbr(n);
      foreach (entries[b]) entries[b] = env.rng.range(-15, 15);
      write_nbr(env.regs.nbr_set_count() + n, entries);
      commit_nbr(env.regs.nbr_set_count() + n);
      env.fw.write(R_LLR_COMMIT, (32'(1) << COMMIT_NBR_BIT) | 32'(env.regs.nbr_set_count()));
      check_nbr(n);
      check_nbr(env.regs.nbr_set_count() + n);
      finish_test(100000);
    endtask

    // Commit lower-page neighbor tables of the first dies, each a step off the
    // even table, until stopped through the member below
    task table_feeder();
      while (table_feeding) begin
        int die = env.rng.range(0, table_dies - 1);
        int entries[NBR_ENTRIES];
        int unsigned n = env.regs.nbr_index(die, 0, 3);
        int entry = env.rng.range(0, NBR_SHORT_ENTRIES - 1);
        even_table(3, entries);
        entries[entry] = entries[entry] + (env.rng.chance(500) ? 1 : -1);
        write_nbr(n, entries);
        commit_nbr(n);
        env.wait_cycles(env.rng.range(500, 6000));
      end
    endtask

    // 6: neighbor tables committed while neighbor rounds map and refit them
    task nbr_refit_traffic();
      ndb_job jobs[$];
      int dies = (env.num_dies > 4) ? 4 : env.num_dies;
      start(32, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
      for (int d = 0; d < dies; d++) setup_die(d, 0, 0);
      for (int d = 0; d < dies; d++) begin
        ndb_job job;
        find_nbr_job(d, 0, 0, job);
        jobs.push_back(job);
      end
      $display("[%0t] nbr_refit_traffic: %0d neighbor jobs with commits of their tables", $time,
               dies);
      table_dies = dies;
      table_feeding = 1;
      fork
        table_feeder();
      join_none
      foreach (jobs[i]) env.submit(jobs[i]);
      env.wait_done(3000000, env.test_name);
      table_feeding = 0;
      env.wait_cycles(7000);
      print_orders();
      foreach (jobs[i]) expect_neighbor_end(jobs[i], 1, "expected output from the neighbor round");
      for (int d = 0; d < dies; d++) check_nbr(env.regs.nbr_index(d, 0, 3));
      finish_test(100000);
    endtask

    // Wait until a job has sent its neighbor request
    task wait_neighbor(ndb_job job);
      longint start_at = env.clock.now;
      while (pred(job) == null || neighbor_rounds(job) == 0 && !(pred(job).next_neighbor &&
                                                                 pred(job).state == J_WAIT)) begin
        env.wait_cycles(1);
        if (env.clock.now - start_at > NBR_ROUND_LIMIT) begin
          env.sb.error($sformatf("%s: no neighbor request after %0d cycles, ladder%s",
                                 job.describe(), NBR_ROUND_LIMIT, ladder_of(job)));
          env.finish();
        end
      end
    endtask

    // Wait until a job's last step 2 read has settled, so that its next
    // request on the page is the neighbor round
    task wait_step2_settled(ndb_job job);
      longint start_at = env.clock.now;
      forever begin
        ndb_job_pred p = pred(job);
        if (p != null && p.state == J_DECIDE && p.last_log != null && !p.last_log.req.neighbor &&
            p.last_log.req.sense_count == p.deepest && p.last_log.status == ST_OK)
          return;
        env.wait_cycles(1);
        if (env.clock.now - start_at > NBR_ROUND_LIMIT) begin
          env.sb.error($sformatf("%s: step 2 did not end in %0d cycles, ladder%s", job.describe(),
                                 NBR_ROUND_LIMIT, ladder_of(job)));
          env.finish();
        end
      end
    endtask

    // 7: a fault on each new plane retried at step 3, then reset in a neighbor round
    task nbr_faults();
      ndb_job jobs[3];
      ndb_job job;
      fault_e kinds[3] = '{F_CORRUPT_CRC, F_TRUNCATE, F_DUP_PLANE};
      int levels[3] = '{NEIGHBOR_LEVEL, PARITY_LEVEL, env.rng.chance(500) ? NEIGHBOR_LEVEL :
                        PARITY_LEVEL};
      start(32, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
      recovery_jobs(jobs);
      foreach (jobs[n]) begin
        env.submit(jobs[n]);
        wait_step2_settled(jobs[n]);
        env.chan.add_fault(kinds[n], jobs[n].die, jobs[n].row, jobs[n].cw_index,
                           jobs[n].page_type, 1, 0, 3, levels[n]);
        $display("[%0t] nbr_faults: %s on plane %0d of the neighbor round of %s", $time,
                 kinds[n].name(), levels[n], jobs[n].describe());
        env.wait_done(3000000, env.test_name);
      end
      print_orders();
      foreach (jobs[n]) begin
        expect_neighbor_end(jobs[n], 1, "expected output from the retried neighbor round");
        if (neighbor_rounds(jobs[n]) != 2)
          env.sb.error($sformatf("%s: %0d neighbor rounds, expected 2", jobs[n].describe(),
                                 neighbor_rounds(jobs[n])));
      end

      // Reset in the neighbor round, then the same page again from the start
      find_nbr_job(0, 0, 0, job);
      env.submit(job);
      wait_neighbor(job);
      env.wait_cycles(env.rng.range(20, 2000));
      $display("[%0t] nbr_faults: reset in the neighbor round of %s", $time, job.describe());
      env.fw.stop_service();
      env.apply_reset(6);
      env.wait_cycles(2);
      env.fw.configure(CTRL_SOFT_NBR, 32, 0, 32'h0004_0000, ring_base, 16);
      fork
        env.fw.service();
      join_none
      blunt_plain(0, 0, 0);
      even_nbr(0, 0, 3);
      job = env.make_job(0, job.row, job.cw_index, 0, job.lba, job.app_tag, job.app_mask);
      job.rebuild_en = 0;
      env.submit(job);
      env.wait_done(3000000, env.test_name);
      print_orders();
      expect_neighbor_end(job, 1, "expected output from the neighbor round after reset");
      finish_test(100000);
    endtask

    // 8: every step enabled with four-level input stays within 12 rounds
    task nbr_bound12();
      ndb_top_rebuild_tests stripes = new(env);
      ndb_stripe s;
      ndb_job plain;
      ndb_job rebuilt;
      int own;
      int counts[5];
      ndb_job_pred p;
      start(8, 9, 32'h0004_0000, 16, CTRL_ALL4);
      for (int d = 0; d < env.num_dies; d++) set_profile(d, CLEAN_SIGMA, 0.0);
      plain = program_page(1, 0, 0, middle_row(1));
      plain.rebuild_en = 0;
      env.flash.scramble(plain.die, plain.row, plain.cw_index);
      s = stripes.make_stripe(stripes.random_dies(5));
      own = s.data_die(env.rng);
      rebuilt = stripes.stripe_job(s, own, 0, 1);
      $display("[%0t] nbr_bound12: noise page with RETRY_CTRL 9, and die %0d of a stripe lost",
               $time, own);
      env.submit(plain);
      env.submit(rebuilt);
      env.wait_done(4000000, env.test_name);
      print_orders();

      // 8 hard reads, one of each soft depth and the neighbor round
      foreach (counts[k]) counts[k] = 0;
      p = pred(plain);
      foreach (p.order[k]) begin
        string item = p.order[k];
        counts[item.substr(item.len() - 1, item.len() - 1).atoi()]++;
      end
      if (p.rounds_used != MAX_ROUNDS || counts[1] != 8 || counts[2] != 1 ||
          counts[3] != 1 || counts[4] != 2 || neighbor_rounds(plain) != 1)
        env.sb.error($sformatf("%s: ladder%s, expected 8 hard reads, depths 2 to 4 and a neighbor round",
                               plain.describe(), ladder_of(plain)));
      if (neighbor_rounds(rebuilt) > 1 || !env.sb.rebuild.rebuilt(pred(rebuilt)))
        env.sb.error($sformatf("%s was not rebuilt:%s", rebuilt.describe(), ladder_of(rebuilt)));
      env.wait_done(100000, env.test_name);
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
        "nbr_recover": nbr_recover();
        "nbr_off": nbr_off();
        "nbr_last_row": nbr_last_row();
        "nbr_erased": nbr_erased();
        "nbr_table_reset": nbr_table_reset();
        "nbr_refit_traffic": nbr_refit_traffic();
        "nbr_faults": nbr_faults();
        "nbr_bound12": nbr_bound12();
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

  // The random soft test with the neighbor read drawn on in each epoch
  class ndb_top_nbr_random_tests extends ndb_top_random_tests;

    function new(ndb_top_env environment);
      super.new(environment);
      env.regs.neighbor_read = 1;
    endfunction

    static function bit handles(string name);
      return name == "nbr_random";
    endfunction

    task set_epoch(int epoch, bit corrected, bit four_level, bit rebuild_on, bit soft_on);
      bit neighbor_on = epoch == 0 || env.rng.chance(700);
      int unsigned block_rows = env.rng.chance(200) ? env.rng.range(0, 2) : env.rng.range(3, 12);
      super.set_epoch(epoch, corrected, four_level, rebuild_on, soft_on);
      if (neighbor_on) epoch_ctrl |= CTRL_NBR;
      env.fw.write(R_CTRL, epoch_ctrl);
      env.fw.write(R_BLOCK_ROWS, block_rows);
      env.fw.check_reg(R_CTRL);
      env.fw.check_reg(R_BLOCK_ROWS);
      $display("[%0t] nbr_random: epoch %0d neighbor read %s, BLOCK_ROWS %0d, %0d neighbor completions so far",
               $time, epoch, neighbor_on ? "on" : "off", block_rows, env.sb.neighbor_outputs);
    endtask

    task run_test(string name);
      env.test_name = name;
      soft_random(job_count(env.num_jobs == 64 ? 48 : 24));
    endtask

  endclass

endpackage
