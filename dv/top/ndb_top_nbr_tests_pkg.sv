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

  // CTRL bit 4: neighbor read enabled
  localparam bit [31:0] CTRL_NBR = 32'h10;
  localparam bit [31:0] CTRL_SOFT_NBR = CTRL_SOFT | CTRL_NBR;
  localparam bit [31:0] CTRL_ALL4 = CTRL_SOFT_NBR | 32'h8 | 32'h4;

  // Sense levels of the neighbor and parity planes
  localparam int NEIGHBOR_LEVEL = 4;
  localparam int PARITY_LEVEL = 5;

  // Pages tried for a wanted ladder before a test gives up
  localparam int unsigned NBR_PAGE_TRIES = 12;

  // Cycles allowed for a job to reach its neighbor round
  localparam longint NBR_ROUND_LIMIT = 1_500_000;

  // Round time-out of the fault test, short because its missing planes wait for it
  localparam bit [31:0] FAULT_TIMEOUT = 32'h0000_6000;

  // Iteration cap of the neighbor tests, which keeps their failing decodes short
  localparam int unsigned NBR_ITER_CAP = 16;

  // Coupling of every die of the neighbor tests, that of the neighbor gain
  localparam real COUPLING = 0.05;

  // Retention of the TLC dies. Its drift at boundary 4 cancels the mean rise
  // of the coupling, so entry 0 reads a lower page at the middle of its
  // coupled states and a middle page 8 steps off at each of its thresholds.
  localparam real TLC_NBR_RETENTION = 28.0;

  // Raw bit error rate of the first read of the searched pages, by page kind,
  // where the plain 3-level tables mostly fail and the neighbor tables pass.
  // Lower rates leave step 2 passing and higher ones fail both, at an
  // iteration cap of 16. TLC upper pages are not searched, so they have none.
  localparam real NBR_RATE[PAGE_KINDS] = '{0.015, 0.018, 0.0, 0.022, 0.022, 0.020, 0.020};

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

    // Model ladder of a job with or without step 3, and the outcome of its
    // last round before step 3
    function ndb_outcome nbr_dry_run(ndb_job job, bit may_neighbor, output string order,
                                     output ndb_outcome plain);
      ndb_job_pred p = new();
      ndb_outcome o;
      p.job = job;
      p.qlc = env.regs.cell_of(int'(job.die));
      p.deepest = env.regs.deepest_read();
      p.may_neighbor = may_neighbor;
      p.rounds_used = 0;
      env.ref_model.start_job(p);
      order = "";
      plain = null;
      forever begin
        bit neighbor;
        o = env.dry_round(p, order, neighbor);
        if (!neighbor) plain = o;
        if (o.kind != O_NEXT) return o;
      end
    endfunction

    function string decode_text(ndb_outcome o);
      if (o == null || !o.decoded) return "not decoded";
      if (!o.converged) return $sformatf("not converged, syndrome weight %0d", o.synd_weight);
      return $sformatf("converged in %0d iterations, check result %0d", o.iterations, o.check);
    endfunction

    // Mean rise of a cell on a coupled die, in DAC steps: the coupling times
    // the rise of the middle of the neighbor's states
    function int mean_rise(bit qlc);
      int spacing = 2 * (qlc ? QLC_AMPLITUDE_STEPS : AMPLITUDE_STEPS);
      return $rtoi(COUPLING * real'((env.flash.states_of(qlc) - 1) * spacing) / 2.0 + 0.5);
    endfunction

    // Offsets of entry 0 of a page kind on the dies of these tests: the reset
    // entry on TLC, and the mean rise on every threshold of a QLC page
    function offsets_t first_offsets(bit qlc, int page_type);
      offsets_t offsets;
      foreach (offsets[k])
        offsets[k] = (qlc && k < env.flash.thresholds_of_cell(1, page_type)) ? mean_rise(1) : 0;
      return offsets;
    endfunction

    // Noise of a die whose page reads at a raw bit error rate at entry 0,
    // with the row above programmed after it
    function real sigma_for_rate(int die, int page_type, real rate);
      return env.sigma_for_rate(
          die, page_type, first_offsets(env.flash.profile[die].qlc, page_type), rate
      );
    endfunction

    // Set one die's cell type and profile for pages of one type at the rate of its kind.
    // QLC reset entries move each threshold in proportion to its boundary, so
    // none follows the coupling's even rise, and entry 0 is written instead.
    task setup_die(int die, bit qlc, int page_type);
      bit [15:0] cells = env.regs.cell_type;
      int kind = ndb_reg_mirror::kind_of(qlc, page_type);
      real sigma;
      cells[die] = qlc;
      env.fw.write(R_CELL_TYPE, 32'(cells));
      set_profile(die, 1.0, qlc ? 0.0 : TLC_NBR_RETENTION);
      env.flash.profile[die].qlc = qlc;
      env.flash.profile[die].coupling = COUPLING;
      if (NBR_RATE[kind] == 0.0) begin
        env.sb.error($sformatf("no raw rate is set for pages of kind %0d", kind));
        env.finish();
      end
      sigma = sigma_for_rate(die, page_type, NBR_RATE[kind]);
      if (qlc) env.fw.write_retry_entry(kind, 0, first_offsets(1, page_type));
      $display("[%0t] die %0d: %s page type %0d, coupling %.2f, sigma %.2f steps for raw rate %.4f",
               $time, die, env.flash.cell_name(qlc), page_type, COUPLING, sigma, NBR_RATE[kind]);
    endtask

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
    // decodes, by the model, on a die that setup_die prepared
    task find_nbr_job(int die, int page_type, bit qlc, output ndb_job job);
      for (int attempt = 0; attempt < NBR_PAGE_TRIES; attempt++) begin
        string order;
        ndb_outcome o;
        ndb_outcome plain;
        job = program_page(die, page_type, qlc, middle_row(die));
        job.rebuild_en = 0;
        o = nbr_dry_run(job, 1, order, plain);
        $display("[%0t] %s: model ladder%s -> %s, last plain read %s%s", $time, job.describe(),
                 order, o.kind.name(), decode_text(plain),
                 (o.kind == O_OUTPUT && o.neighbor) ? ", neighbor read decoded, taken" : "");
        if (o.kind == O_OUTPUT && o.neighbor && !o.nbr_erased) return;
      end
      env.sb.error($sformatf("no page of type %0d on die %0d gives a neighbor success in %0d tries",
                             page_type, die, NBR_PAGE_TRIES));
      env.finish();
    endtask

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
      start(NBR_ITER_CAP, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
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
      start(NBR_ITER_CAP, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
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
      start(NBR_ITER_CAP, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
      setup_die(0, 0, 0);
      for (int attempt = 0; attempt < NBR_PAGE_TRIES; attempt++) begin
        string order;
        ndb_outcome o;
        ndb_outcome plain;
        row = env.new_row(0) | 24'hFF;
        env.next_row[0] = row + 24'd2;
        last = program_page(0, 0, 0, row);
        last.rebuild_en = 0;
        o = nbr_dry_run(last, 1, order, plain);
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
      ndb_outcome plain;
      start(NBR_ITER_CAP, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
      setup_die(1, 0, 0);

      // Find a page whose plain ladder fails, so that it reaches step 3
      for (int attempt = 0; attempt < NBR_PAGE_TRIES; attempt++) begin
        job = program_page(1, 0, 0, middle_row(1), 0);
        job.rebuild_en = 0;
        o = nbr_dry_run(job, 1, order, plain);
        if (o.neighbor) break;
      end
      if (!o.neighbor) begin
        env.sb.error($sformatf("no page on die 1 reaches step 3 in %0d tries", NBR_PAGE_TRIES));
        env.finish();
      end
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
      start(NBR_ITER_CAP, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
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
    // reset table, until stopped through the member below
    task table_feeder();
      while (table_feeding) begin
        int die = env.rng.range(0, table_dies - 1);
        int entries[NBR_ENTRIES];
        int unsigned n = env.regs.nbr_index(die, 0, 3);
        int entry = env.rng.range(0, NBR_SHORT_ENTRIES - 1);
        foreach (entries[b]) entries[b] = ndb_reg_mirror::nbr_default(3, b);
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
      start(NBR_ITER_CAP, 0, 32'h0004_0000, 16, CTRL_SOFT_NBR);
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

      // A commit of a step off the reset table can turn a neighbor decode
      // that the search saw pass, so each job must reach its neighbor round
      // and the scoreboard judges its outcome with the table in force
      foreach (jobs[i]) begin
        if (neighbor_rounds(jobs[i]) == 0)
          env.sb.error($sformatf("%s: ladder%s, expected a neighbor round", jobs[i].describe(),
                                 ladder_of(jobs[i])));
      end
      if (env.sb.neighbor_outputs == 0)
        env.sb.error("no neighbor round decoded, so no neighbor table was refitted");
      $display("[%0t] nbr_refit_traffic: %0d of %0d jobs ended on their neighbor round", $time,
               env.sb.neighbor_outputs, dies);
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

    // Plain rounds of a sense count in a job's ladder, whose text gives
    // neighbor rounds at the deepest sense count
    function int unsigned plain_rounds(ndb_job job, int sense);
      ndb_job_pred p = pred(job);
      int unsigned count = 0;
      if (p == null) return 0;
      foreach (p.order[k]) begin
        string item = p.order[k];
        if (item.substr(item.len() - 2, item.len() - 1) == $sformatf("/%0d", sense)) count++;
      end
      return (sense == p.deepest) ? count - neighbor_rounds(job) : count;
    endfunction

    // A job's ladder: plain rounds of sense counts 1 to 3 and neighbor rounds
    function void expect_rounds(ndb_job job, int hard, int soft2, int soft3, int neighbor);
      if (plain_rounds(job, 1) != hard || plain_rounds(job, 2) != soft2 ||
          plain_rounds(job, 3) != soft3 || neighbor_rounds(job) != neighbor)
        env.sb.error($sformatf("%s: ladder%s, expected %0d, %0d and %0d plain rounds of sense 1 to 3 and %0d neighbor rounds",
                               job.describe(), ladder_of(job), hard, soft2, soft3, neighbor));
    endfunction

    // Zeros of the neighbor plane of a page, as the channel senses it
    function int unsigned neighbor_zeros(ndb_job job);
      plane_t neighbor;
      plane_t parity;
      int unsigned ones = 0;
      void'(env.flash.read_neighbor(job.die, job.row, job.cw_index, job.page_type, neighbor,
                                    parity));
      foreach (neighbor[w]) ones += $countones(neighbor[w]);
      return CW_BITS - ones;
    endfunction

    // Check the transfer status and neighbor word of every round of a job's
    // escalation report against the faults that the test asked for
    task check_report(ndb_job job, int reason, int status[MAX_ROUNDS],
                      bit [31:0] nbr_words[MAX_ROUNDS]);
      int entry = -1;
      bit [31:0] word;
      for (int e = 0; e < int'(env.regs.num_esc) && entry < 0; e++) begin
        env.fw.read(R_ESC_RING + 16'(256 * e), word);
        if (word[15:0] == job.host_tag) entry = e;
      end
      if (entry < 0) begin
        env.sb.error($sformatf("%s: no escalation entry holds its tag", job.describe()));
        return;
      end
      if (word[27:24] != 4'(reason) || word[31:28] != 4'(MAX_ROUNDS))
        env.sb.error($sformatf("%s: report word 0 is %h, expected reason %0d and %0d rounds",
                               job.describe(), word, reason, MAX_ROUNDS));
      for (int r = 0; r < MAX_ROUNDS; r++) begin
        bit [31:0] record;
        env.fw.read(R_ESC_RING + 16'(256 * entry + 4 * (12 + 2 * r)), record);
        env.fw.read(R_ESC_RING + 16'(256 * entry + 4 * (REPORT_NEIGHBOR + r)), word);
        if (record[REC_STATUS_LSB+:4] != 4'(status[r]) || word != nbr_words[r])
          env.sb.error($sformatf("%s: round %0d has status %0d and neighbor word %h, expected %0d and %h",
                                 job.describe(), r, record[REC_STATUS_LSB+:4], word, status[r],
                                 nbr_words[r]));
      end
      $display("[%0t] nbr_faults: escalation entry %0d of %s checked", $time, entry,
               job.describe());
    endtask

    // 7: faults on the planes of neighbor rounds and unasked neighbor and
    // parity planes on other rounds, each round retried at its own step; a
    // job whose neighbor rounds all fail until its rounds run out; then a
    // reset in a neighbor round
    task nbr_faults();
      ndb_job jobs[3];
      ndb_job lost;
      ndb_job job;
      int dup_level = env.rng.chance(500) ? NEIGHBOR_LEVEL : PARITY_LEVEL;
      int lost_unasked = env.rng.chance(500) ? NEIGHBOR_LEVEL : PARITY_LEVEL;
      int status[MAX_ROUNDS];
      bit [31:0] nbr_words[MAX_ROUNDS];
      bit [31:0] nbr_round = 32'(1) << NBR_WORD_ROUND;
      start(NBR_ITER_CAP, 0, FAULT_TIMEOUT, 16, CTRL_SOFT_NBR);
      recovery_jobs(jobs);

      // Lower page: an unasked neighbor plane on its hard round, then a bad
      // CRC and a missing plane on its neighbor rounds
      env.chan.add_fault(F_EXTRA_PLANE, jobs[0].die, jobs[0].row, jobs[0].cw_index,
                         jobs[0].page_type, 1, 0, 1, 0, NEIGHBOR_LEVEL, 0);
      env.chan.add_fault(F_CORRUPT_CRC, jobs[0].die, jobs[0].row, jobs[0].cw_index,
                         jobs[0].page_type, 1, 0, 3, NEIGHBOR_LEVEL, -1, 1);
      env.chan.add_fault(F_DROP_PLANE, jobs[0].die, jobs[0].row, jobs[0].cw_index,
                         jobs[0].page_type, 1, 0, 3, NEIGHBOR_LEVEL, -1, 1);

      // Middle page: its 3-level read sends a parity plane in place of a
      // level, then its neighbor rounds lose the parity plane, cut short and whole
      env.chan.add_fault(F_WRONG_LEVEL, jobs[1].die, jobs[1].row, jobs[1].cw_index,
                         jobs[1].page_type, 1, 0, 3, 2, PARITY_LEVEL, 0);
      env.chan.add_fault(F_TRUNCATE, jobs[1].die, jobs[1].row, jobs[1].cw_index,
                         jobs[1].page_type, 1, 0, 3, PARITY_LEVEL, -1, 1);
      env.chan.add_fault(F_DROP_PLANE, jobs[1].die, jobs[1].row, jobs[1].cw_index,
                         jobs[1].page_type, 1, 0, 3, PARITY_LEVEL, -1, 1);

      // QLC page: a neighbor or parity plane sent twice
      env.chan.add_fault(F_DUP_PLANE, jobs[2].die, jobs[2].row, jobs[2].cw_index,
                         jobs[2].page_type, 1, 0, 3, dup_level, -1, 1);

      // A noise page whose neighbor rounds fail to the twelfth round
      set_profile(3, CLEAN_SIGMA, 0.0);
      env.flash.profile[3].coupling = COUPLING;
      lost = program_page(3, 0, 0, middle_row(3));
      lost.rebuild_en = 0;
      env.flash.scramble(lost.die, lost.row, lost.cw_index);
      env.chan.add_fault(F_EXTRA_PLANE, lost.die, lost.row, lost.cw_index, lost.page_type, 1, 0, 1,
                         0, lost_unasked, 0);
      env.chan.add_fault(F_DROP_PLANE, lost.die, lost.row, lost.cw_index, lost.page_type, 1, 0, 3,
                         NEIGHBOR_LEVEL, -1, 1);
      env.chan.add_fault(F_DROP_PLANE, lost.die, lost.row, lost.cw_index, lost.page_type, 1, 0, 3,
                         PARITY_LEVEL, -1, 1);
      env.chan.add_fault(F_CORRUPT_CRC, lost.die, lost.row, lost.cw_index, lost.page_type,
                         MAX_ROUNDS, 0, 3, NEIGHBOR_LEVEL, -1, 1);

      $display("[%0t] nbr_faults: faults on the rounds of %s, %s, %s and %s", $time,
               jobs[0].describe(), jobs[1].describe(), jobs[2].describe(), lost.describe());
      foreach (jobs[n]) env.submit(jobs[n]);
      env.submit(lost);
      env.wait_done(3000000, env.test_name);
      print_orders();
      foreach (jobs[n])
        expect_neighbor_end(jobs[n], 1, "expected output from the retried neighbor round");
      expect_rounds(jobs[0], 2, 1, 1, 3);
      expect_rounds(jobs[1], 1, 1, 2, 3);
      expect_rounds(jobs[2], 1, 1, 1, 2);
      expect_rounds(lost, 2, 1, 1, MAX_ROUNDS - 4);
      if (final_of(lost) == null || final_of(lost).kind != O_ESCALATE)
        env.sb.error($sformatf("%s: ladder%s, expected an escalation", lost.describe(),
                               ladder_of(lost)));

      // Level error, three clean rounds, two time-outs and CRC errors; the
      // neighbor plane of the second time-out arrived intact
      foreach (status[r]) begin
        status[r] = (r == 0) ? ST_LEVEL : (r < 4) ? ST_OK : (r < 6) ? ST_TIMEOUT : ST_CRC;
        nbr_words[r] = (r < 4) ? 0 : nbr_round;
      end
      nbr_words[5] |= neighbor_zeros(lost);
      env.wait_cycles(2000);
      check_report(lost, ESC_LADDER, status, nbr_words);

      // Reset in the neighbor round, then the same page again from the start
      find_nbr_job(0, 0, 0, job);
      env.submit(job);
      wait_neighbor(job);
      env.wait_cycles(env.rng.range(20, 2000));
      $display("[%0t] nbr_faults: reset in the neighbor round of %s", $time, job.describe());
      env.fw.stop_service();
      env.apply_reset(6);
      env.wait_cycles(2);
      env.fw.configure(CTRL_SOFT_NBR, NBR_ITER_CAP, 0, FAULT_TIMEOUT, ring_base, 16);
      fork
        env.fw.service();
      join_none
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

endpackage
