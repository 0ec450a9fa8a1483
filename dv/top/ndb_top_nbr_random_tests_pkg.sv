// Top-level random neighbor read test

package ndb_top_nbr_random_tests_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;
  import ndb_top_env_pkg::*;
  import ndb_top_tests_pkg::*;
  import ndb_top_random_tests_pkg::*;

  // CTRL bit 4: neighbor read enabled
  localparam bit [31:0] CTRL_NBR = 32'h10;

  // Coupling of every die, as the specification gives it
  localparam real COUPLING = 0.05;

  // Retention of the die of a placed neighbor job. Its drift at boundary 4
  // cancels the mean rise of the coupling, so entry 0 reads the page at the
  // middle of its coupled states.
  localparam real NBR_RETENTION = 28.0;

  // Raw rate of the first read of a placed neighbor job's page, lower and
  // middle, where the plain tables mostly fail and the neighbor tables pass
  localparam real NBR_PAGE_RATE[2] = '{0.015, 0.018};

  // Pages tried for a placed neighbor job before the test gives up
  localparam int unsigned NBR_PLACE_TRIES = 24;

  // The random soft test with the neighbor read drawn on in each epoch, every
  // die coupled, and a neighbor job placed in every epoch of depth 3
  class ndb_top_nbr_random_tests extends ndb_top_random_tests;
    int unsigned run_jobs;
    int          run_epochs;

    // Feed position and die of the placed neighbor job of each epoch that has one
    int unsigned nbr_place_at[int];
    int          nbr_die[int];
    bit          nbr_placed[int];

    // Neighbor rounds seen over the run
    int unsigned nbr_outputs;
    int unsigned nbr_refits;
    int unsigned nbr_erased_outputs;
    int unsigned nbr_failed;

    function new(ndb_top_env environment);
      super.new(environment);
      env.regs.neighbor_read = 1;
      nbr_outputs = 0;
      nbr_refits = 0;
      nbr_erased_outputs = 0;
      nbr_failed = 0;
    endfunction

    static function bit handles(string name);
      return name == "nbr_random";
    endfunction

    // Every profile that the test sets couples the die's next lines
    virtual function void set_die_profile(int die, real sigma, real drift);
      super.set_die_profile(die, sigma, drift);
      env.flash.profile[die].coupling = COUPLING;
    endfunction

    virtual task set_epoch(int epoch, bit corrected, bit four_level, bit rebuild_on, bit soft_on);
      bit neighbor_on = epoch == 0 || env.rng.chance(700);
      int unsigned block_rows = env.rng.chance(200) ? env.rng.range(0, 2) : env.rng.range(3, 12);

      // Plan a neighbor job in each epoch of depth 3, once per epoch
      if (!four_level && !nbr_place_at.exists(epoch)) begin
        nbr_place_at[epoch] = env.rng.range(0, epoch_jobs(run_jobs, run_epochs, epoch) - 1);
        nbr_placed[epoch] = 0;
        $display("[%0t] nbr_random: neighbor job placed in epoch %0d at job %0d", $time, epoch,
                 nbr_place_at[epoch]);
      end
      if (nbr_place_at.exists(epoch)) begin
        neighbor_on = 1;
        soft_on = 1;
        if (block_rows < 3) block_rows = env.rng.range(3, 12);
      end

      super.set_epoch(epoch, corrected, four_level, rebuild_on, soft_on);
      if (neighbor_on) epoch_ctrl |= CTRL_NBR;

      // Give a TLC die the neighbor job's retention for the epoch
      if (nbr_place_at.exists(epoch)) begin
        int dies[$];
        for (int d = 0; d < env.num_dies; d++) if (!qlc_dies[d]) dies.push_back(d);
        nbr_die[epoch] = dies[env.rng.range(0, dies.size() - 1)];
        retention[nbr_die[epoch]] = NBR_RETENTION;
      end
      env.fw.write(R_CTRL, epoch_ctrl);
      env.fw.write(R_BLOCK_ROWS, block_rows);
      env.fw.check_reg(R_CTRL);
      env.fw.check_reg(R_BLOCK_ROWS);
      $display("[%0t] nbr_random: epoch %0d neighbor read %s, BLOCK_ROWS %0d, %0d neighbor completions so far",
               $time, epoch, neighbor_on ? "on" : "off", block_rows, env.sb.neighbor_outputs);
    endtask

    // Placed neighbor job

    // Model ladder of a job that may run step 3, its neighbor rounds sensing
    // the row above as the channel will
    function ndb_outcome nbr_dry_run(ndb_job job, output string order);
      ndb_job_pred p = new();
      ndb_outcome o;
      p.job = job;
      p.qlc = env.regs.cell_of(int'(job.die));
      p.deepest = env.regs.deepest_read();
      p.may_neighbor = env.regs.neighbor_allowed(job.row);
      p.rounds_used = 0;
      env.ref_model.start_job(p);
      order = "";
      forever begin
        bit neighbor;
        o = env.dry_round(p, order, neighbor);
        if (o.kind != O_NEXT) return o;
      end
    endfunction

    // Neighbor table of a page free of a held refit and of a refit racing a commit
    function bit nbr_tables_settled(int die, int page);
      int kind = ndb_reg_mirror::kind_of(0, page);
      for (int sense = 3; sense <= 4; sense++) begin
        int unsigned n = env.regs.nbr_index(die, kind, sense);
        if (env.regs.nbr_refit_open[n] || env.regs.nbr_alternate_valid[n]) return 0;
      end
      return 1;
    endfunction

    // A free lower or middle page with settled tables on a TLC die with the
    // neighbor job's retention
    function bit nbr_free_page(int die, output int page);
      int first = env.rng.range(0, 1);
      if (qlc_dies[die] || reserved_dies[die] || retention[die] != NBR_RETENTION) return 0;
      for (int k = 0; k < 2; k++) begin
        page = first ^ k;
        if (!page_busy(die, page) && tables_settled(die, page) && nbr_tables_settled(die, page))
          return 1;
      end
      return 0;
    endfunction

    // A page for the epoch's neighbor job: on the die chosen for it, or,
    // once a stripe has taken that die, on a TLC die with nothing in flight,
    // whose retention then changes for the rest of the epoch
    function bit nbr_page(int epoch, output int die, output int page);
      int dies[$];
      die = nbr_die[epoch];
      if (nbr_free_page(die, page)) return 1;
      if (!qlc_dies[die] && !reserved_dies[die] && retention[die] == NBR_RETENTION) return 0;
      for (int d = 0; d < env.num_dies; d++) begin
        bit idle = !qlc_dies[d] && !reserved_dies[d];
        for (int t = 0; t < 4; t++) idle &= !page_busy(d, t);
        for (int t = 0; t < 2; t++) idle &= tables_settled(d, t) && nbr_tables_settled(d, t);
        if (idle) dies.push_back(d);
      end
      if (dies.size() == 0) return 0;
      die  = dies[env.rng.range(0, dies.size() - 1)];
      page = env.rng.range(0, 1);
      return 1;
    endfunction

    // Noise of a coupled TLC die whose page reads at a raw rate at entry 0,
    // with the row above programmed after it
    function real nbr_sigma(int die, int page, real rate);
      return env.sigma_for_rate(die, page, env.flash.uniform(0), rate);
    endfunction

    // A fresh row that is not the last of its block. The next row is kept for
    // the job's neighbor, and the one above that stays unwritten, because a
    // later line there would raise the neighbor row after the model's ladder.
    function bit [23:0] nbr_row(int die);
      bit [23:0] row;
      do row = env.new_row(die); while (!env.regs.neighbor_allowed(row));
      env.next_row[die] = row + 24'd2;
      return row;
    endfunction

    // Program a page and the row above it on a coupled die, then run the
    // model's ladder with the tables now active, until it ends on a neighbor
    // round that decodes and refits its table
    virtual function bit extra_placed_job(int epoch, int unsigned fed, output ndb_job job);
      int die;
      int page;
      job = null;
      if (!nbr_place_at.exists(epoch) || nbr_placed[epoch] || fed < nbr_place_at[epoch]) return 0;
      if (!nbr_page(epoch, die, page)) return 0;
      retention[die] = NBR_RETENTION;
      nbr_die[epoch] = die;
      set_die_profile(die, 1.0, NBR_RETENTION);
      for (int attempt = 0; attempt < NBR_PLACE_TRIES; attempt++) begin
        bit [23:0] row = nbr_row(die);
        int cw_index = env.rng.range(0, 3);
        bit [63:0] lba[3];
        bit [15:0] app_tag[3];
        real sigma = nbr_sigma(die, page, NBR_PAGE_RATE[page]);
        ndb_outcome o;
        string order;
        bit fits;
        foreach (lba[t]) begin
          lba[t] = {env.rng.u32(), env.rng.u32()};
          app_tag[t] = 16'(env.rng.u32());
        end
        env.program_cell(die, row, cw_index, lba, app_tag);
        env.program_cell(die, row + 24'd1, cw_index, lba, app_tag);
        job = env.make_job(die, row, cw_index, page, lba[page], app_tag[page], 16'hFFFF);
        job.rebuild_en = 0;
        o = nbr_dry_run(job, order);
        fits = o.kind == O_OUTPUT && o.neighbor && !o.nbr_erased && o.refit_nbr &&
            !o.refit_skip && !o.refit_crc;
        $display("[%0t] nbr_random: neighbor job, try %0d, %s: coupling %.2f, sigma %.2f, model ladder%s -> %s%s%s",
                 $time, attempt, job.describe(), COUPLING, sigma, order, o.kind.name(),
                 o.neighbor ? " neighbor" : "", fits ? ", taken" : ", not taken");
        if (fits) begin
          nbr_placed[epoch] = 1;
          return 1;
        end
      end
      env.sb.error($sformatf("no page gave the neighbor job its ladder in %0d tries",
                             NBR_PLACE_TRIES));
      nbr_placed[epoch] = 1;
      job = null;
      return 0;
    endfunction

    virtual function bit extra_placed_left(int epoch);
      return nbr_place_at.exists(epoch) && !nbr_placed[epoch];
    endfunction

    // Neighbor rounds that ended jobs, from the outcomes that the scoreboard
    // matched to what the block sent
    virtual function void check_mix();
      super.check_mix();
      foreach (env.sb.jobs[i]) begin
        ndb_job_pred p = env.sb.jobs[i];
        ndb_outcome o = p.final_outcome;
        if (p.state != J_DONE || o == null || !o.neighbor) continue;
        if (o.kind != O_OUTPUT) nbr_failed++;
        else if (o.nbr_erased) nbr_erased_outputs++;
        else begin
          nbr_outputs++;
          if (o.refit_nbr && !o.refit_skip && !o.refit_crc) nbr_refits++;
        end
      end
      $display("[%0t] nbr_random: %0d neighbor completions, %0d neighbor refits, %0d completions on an erased neighbor row, %0d jobs ended after a neighbor round without output",
               $time, nbr_outputs, nbr_refits, nbr_erased_outputs, nbr_failed);
      if (nbr_outputs == 0) env.sb.error("no job completed on a neighbor round");
      if (nbr_refits == 0) env.sb.error("no neighbor table was refitted");
    endfunction

    task run_test(string name);
      env.test_name = name;
      for (int d = 0; d < env.num_dies; d++) env.flash.profile[d].coupling = COUPLING;
      run_jobs = job_count(env.num_jobs == 64 ? 48 : 24);
      run_epochs = (run_jobs <= EPOCH_JOBS) ? 2 : (run_jobs + EPOCH_JOBS - 1) / EPOCH_JOBS;
      soft_random(run_jobs);
    endtask

  endclass

endpackage
