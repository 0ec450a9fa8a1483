// Top-level random soft-path test

package ndb_top_random_tests_pkg;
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

  // CTRL fields
  localparam bit [31:0] CTRL_CORRECTED = 32'h1;
  localparam bit [31:0] CTRL_SOFT_ON = 32'h2;
  localparam bit [31:0] CTRL_REBUILD_ON = 32'h4;
  localparam bit [31:0] CTRL_FOUR_LEVEL = 32'h8;

  // Raw bit error rate of a page's hard bit at its best threshold, drawn per
  // job between multiples of the reference rate: most pages near it, the
  // rest where a hard decode succeeds
  localparam real REFERENCE_RATE = 0.0156;
  localparam real RATE_LOW = 0.5;
  localparam real RATE_HIGH = 1.1;
  localparam real HARD_RATE_LOW = 0.02;
  localparam real HARD_RATE_HIGH = 0.2;
  localparam int unsigned HARD_PAGES_PER_MILLE = 300;

  // Share of the cells of each page type next to one of its read thresholds,
  // by cell type; the erased state's narrow spread leaves boundary 1 out
  localparam real PAGE_WEIGHT[2][4] = '{'{0.25, 0.5, 0.875, 0.0}, '{0.4375, 0.5, 0.5, 0.375}};

  // Retention moves neighbouring states apart by the top state's drift over
  // this many state gaps
  localparam real STATE_GAPS[2] = '{7.0, 15.0};

  // Dies drawn QLC at each epoch, and the share of page type 3 among the
  // pages of a QLC die. A page type 3 job on a TLC die escalates with
  // reason 6 without a read.
  localparam int unsigned QLC_DIES_PER_MILLE = 400;
  localparam int unsigned TLC_TOP_PER_MILLE = 30;

  // Page slots of the table and busy bookkeeping: cell type, die and page type
  localparam int SLOT_PAGES = 4;
  localparam int SLOT_CELL = 64;

  // Largest retention drift of a die, in DAC steps
  localparam real RETENTION_MAX = 40.0;

  // Share of the drawn drift that a QLC die takes. QLC states sit twice as
  // close, and the hard retries of a short ladder reach entries 1 and 3 only,
  // whose top threshold moves 7.5 and 15 steps; a full drift left every QLC
  // page of a run to escalation.
  localparam real QLC_RETENTION_SHARE = 0.3;

  // Noise of the dies of a stripe, which read cleanly at every offset, by cell type
  localparam real STRIPE_SIGMA[2] = '{8.0, 4.0};

  // Jobs of one epoch, between two changes of the decode settings
  localparam int unsigned EPOCH_JOBS = 6;

  // Cycles between two firmware table changes
  localparam int unsigned TABLE_GAP_MIN = 1500;
  localparam int unsigned TABLE_GAP_MAX = 6000;

  // Iteration cap of an epoch with a stripe rebuild, whose lost codeword runs
  // every decode of its ladder to the cap
  localparam int unsigned REBUILD_CAP = 8;

  // Cycles that one epoch may take
  localparam longint EPOCH_CYCLES = 3_000_000;

  // Offsets searched for a page's best threshold, in DAC steps
  localparam int BEST_OFFSET_LOW = -40;
  localparam int BEST_OFFSET_HIGH = 12;

  // Pages tried for a placed job before the test gives up on it
  localparam int unsigned PLACE_TRIES = 24;

  // Raw rate of a placed four-level job's page, as multiples of the reference
  // rate, where a three-level decode mostly fails
  localparam real FOUR_RATE_LOW = 0.9;
  localparam real FOUR_RATE_HIGH = 1.6;

  // Round time-out, short enough that a lost plane holds up little of an epoch
  localparam bit [31:0] ROUND_TIMEOUT = 32'd20000;

  // Channel faults on unplaced jobs: the share of jobs hit, the split of the
  // kinds, the share hit on their next round rather than on a soft read, and
  // the share whose retry fails too. A lost plane ends its round by time-out.
  localparam int unsigned FAULT_JOBS_PER_MILLE = 350;
  localparam int unsigned CRC_FAULT_PER_MILLE = 550;
  localparam int unsigned NAND_FAULT_PER_MILLE = 300;
  localparam int unsigned NEXT_ROUND_PER_MILLE = 600;
  localparam int unsigned REPEAT_PER_MILLE = 250;

  typedef enum int {
    V_DEFAULT,
    V_JITTER,
    V_SCALED,
    V_BLUNT,
    V_KINDS
  } variant_e;

  // Jobs and commits that every run holds at drawn points of its traffic
  typedef enum int {
    PLACE_HARD,
    PLACE_SOFT,
    PLACE_FOUR_LEVEL,
    PLACE_QLC_TOP,
    PLACE_TLC_TOP,
    PLACE_SHORT_COMMIT,
    PLACE_WIDE_COMMIT,
    PLACE_KINDS
  } place_e;

  // Faults asked for on one job, and the command that counts the rounds hit
  class ndb_job_fault;
    ndb_job       job;
    ndb_fault_cmd cmd;
    fault_e       kind;
    int           sense;  // sense count of the rounds hit, 0 for the next round
    int           asked;
  endclass

  // Gaussian tail Q(x) for x at or above 0, with erfc as Abramowitz and Stegun 7.1.26
  function automatic real gauss_tail(real x);
    real z = x / $sqrt(2.0);
    real t = 1.0 / (1.0 + 0.3275911 * z);
    real poly = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 +
        t * (-1.453152027 + t * 1.061405429))));
    return 0.5 * poly * $exp(-z * z);
  endfunction

  // Inverse of the Gaussian tail by bisection
  function automatic real gauss_tail_inverse(real q);
    real low = 0.0;
    real high = 10.0;
    repeat (60) begin
      real middle = 0.5 * (low + high);
      if (gauss_tail(middle) > q) low = middle;
      else high = middle;
    end
    return 0.5 * (low + high);
  endfunction

  class ndb_top_random_tests extends ndb_top_tests;
    ndb_top_rebuild_tests        stripes;

    // Firmware table process, stopped through these members
    bit                          table_traffic;
    bit                          table_running;

    // Dies whose tables firmware leaves alone while a stripe of theirs is read
    bit                   [15:0] reserved_dies;

    // Page whose tables firmware is changing, which gets no new job meanwhile,
    // or -1
    int                          changing_page;

    // Firmware may change the tables of a page with a job in flight
    bit                          busy_tables;

    // Page slots whose soft tables are blunt this epoch
    int                          blunt_pages         [          $];

    // Cell types of the dies this epoch, as CELL_TYPE holds them
    bit                   [15:0] qlc_dies;

    // Epoch and feed position of each placed job and commit, and the placed
    // jobs, whose tables firmware leaves alone until they end
    int                          place_epoch         [PLACE_KINDS];
    int unsigned                 place_at            [PLACE_KINDS];
    bit                          placed              [PLACE_KINDS];
    ndb_job                      placed_jobs         [          $];

    // One table change at a time, from the table process or a placed commit
    semaphore                    table_lock;

    // Epoch settings
    bit                   [31:0] epoch_ctrl;
    int unsigned                 epoch_cap;
    real                         retention           [         16];

    // What the run did
    int unsigned                 short_commits;
    int unsigned                 wide_commits;
    int unsigned                 shadow_writes;
    int unsigned                 uncommitted_writes;
    int unsigned                 blunted;
    int unsigned                 stripe_jobs;
    int unsigned                 rebuilds_wanted;
    int unsigned                 ended_by_sense      [          2] [5];
    int unsigned                 soft_by_sense       [          2] [5];
    int unsigned                 four_level_reads;
    int unsigned                 escalated;
    int unsigned                 rebuilt;
    int unsigned                 qlc_rebuilt;
    bit                          qlc_stripe_started;
    real                         rate_sum;
    real                         rate_min;
    real                         rate_max;
    int unsigned                 rate_count;
    int unsigned                 variant_count       [    V_KINDS];
    int unsigned                 qlc_outputs;
    int unsigned                 qlc_top_outputs;
    int unsigned                 qlc_soft_outputs;
    int unsigned                 tlc_top_escalations;
    int unsigned                 cell_changes;
    int unsigned                 qlc_commits;
    int unsigned                 ring_entries;
    int unsigned                 reset_live_jobs;

    // Channel faults asked for this epoch, and what they hit over the run.
    // Faults draw from a generator of their own, so that the jobs of a run
    // stay those that it draws without faults.
    ndb_rng                      fault_rng;
    ndb_job_fault                job_faults          [          $];
    bit                          faulted_cell        [          2];
    int unsigned                 fault_rounds        [    F_KINDS];
    int unsigned                 cell_fault_rounds   [          2];
    int unsigned                 qlc_fault_retries;
    int unsigned                 faulted_jobs;
    int unsigned                 faulted_outputs;

    function new(ndb_top_env environment);
      super.new(environment);
      stripes = new(environment);
      table_traffic = 0;
      table_running = 0;
      reserved_dies = 0;
      changing_page = -1;
      busy_tables = $test$plusargs("busy_tables");
      short_commits = 0;
      wide_commits = 0;
      shadow_writes = 0;
      uncommitted_writes = 0;
      blunted = 0;
      stripe_jobs = 0;
      rebuilds_wanted = 0;
      four_level_reads = 0;
      escalated = 0;
      rebuilt = 0;
      qlc_rebuilt = 0;
      qlc_stripe_started = 0;
      rate_sum = 0.0;
      rate_min = 1.0;
      rate_max = 0.0;
      rate_count = 0;
      foreach (ended_by_sense[m, s]) begin
        ended_by_sense[m][s] = 0;
        soft_by_sense[m][s]  = 0;
      end
      foreach (variant_count[v]) variant_count[v] = 0;
      qlc_dies = 0;
      qlc_outputs = 0;
      qlc_top_outputs = 0;
      qlc_soft_outputs = 0;
      tlc_top_escalations = 0;
      cell_changes = 0;
      qlc_commits = 0;
      reset_live_jobs = 0;
      fault_rng = new(environment.seed ^ 32'h4641_554C);
      foreach (faulted_cell[c]) begin
        faulted_cell[c] = 0;
        cell_fault_rounds[c] = 0;
      end
      foreach (fault_rounds[k]) fault_rounds[k] = 0;
      qlc_fault_retries = 0;
      faulted_jobs = 0;
      faulted_outputs = 0;
      foreach (retention[d]) retention[d] = 0.0;
      foreach (placed[k]) begin
        place_epoch[k] = -1;
        place_at[k] = 0;
        placed[k] = 0;
      end
      table_lock = new(1);
    endfunction

    static function bit handles(string name);
      return name == "soft_random";
    endfunction

    // Noise

    // Noise deviation that puts a page's hard bit at a raw rate, where the
    // die's drift narrows the gap between two neighbouring states
    function real sigma_for(bit qlc, int page, real rate, real drift);
      real amplitude = qlc ? real'(QLC_AMPLITUDE_STEPS) : real'(AMPLITUDE_STEPS);
      real half_gap = amplitude - drift / (2.0 * STATE_GAPS[qlc]);
      return half_gap / gauss_tail_inverse(rate / PAGE_WEIGHT[qlc][page]);
    endfunction

    // Hard-bit errors of a stored page at an offset, from its cells and
    // without a read, so the die model's read count stays as the block sees it.
    // The die model gives the thresholds and the drift of the line's cell type.
    function int unsigned page_errors(ndb_wordline wl, int page, int offset);
      int levels[$];
      int shift[MAX_STATES];
      int unsigned errors = 0;
      bit [19:0] block_key = {wl.die, wl.row[23:8]};
      for (int k = 0; k < env.flash.thresholds_of_cell(wl.qlc, page); k++)
      levels.push_back(env.flash.boundary_level(wl.qlc, env.flash.boundary_of_cell(wl.qlc, page, k)
                       ));
      for (int s = 0; s < env.flash.states_of(wl.qlc); s++)
      shift[s] = env.flash.drift(s, wl.die, block_key, wl.qlc);
      for (int n = 0; n < CW_BITS; n++) begin
        int v = wl.vt[n] + shift[int'(wl.state[n])];
        bit h = 1;
        foreach (levels[k]) if (v >= (levels[k] + offset) * VT_SCALE) h = !h;
        if (h != wl.codeword[page][n/Z][n%Z]) errors++;
      end
      return errors;
    endfunction

    // Raw rate of a page at its best offset
    function real best_rate(ndb_job job, output int best_offset);
      ndb_wordline wl = env.flash.line(job.die, job.row, job.cw_index);
      int unsigned fewest = CW_BITS;
      best_offset = 0;
      for (int offset = BEST_OFFSET_LOW; offset <= BEST_OFFSET_HIGH; offset += 2) begin
        int unsigned errors = page_errors(wl, int'(job.page_type), offset);
        if (errors < fewest) begin
          fewest = errors;
          best_offset = offset;
        end
      end
      return real'(fewest) / real'(CW_BITS);
    endfunction

    // Raw rate of a random job's page, drawn around the reference
    function real draw_rate();
      if (env.rng.chance(HARD_PAGES_PER_MILLE))
        return REFERENCE_RATE * (HARD_RATE_LOW + (HARD_RATE_HIGH - HARD_RATE_LOW) * env.rng.uniform());
      return REFERENCE_RATE * (RATE_LOW + (RATE_HIGH - RATE_LOW) * env.rng.uniform());
    endfunction

    // Retention drift of a die's next lines, by its cell type
    function real drift_of(int die);
      return qlc_dies[die] ? QLC_RETENTION_SHARE * retention[die] : retention[die];
    endfunction

    // A die's noise profile, with the die's cell type for the lines written next
    virtual function void set_die_profile(int die, real sigma, real drift);
      env.flash.profile[die] = new(sigma, drift, 0.0);
      env.flash.profile[die].qlc = qlc_dies[die];
    endfunction

    // Program a fresh codeword position of the die's cell type with the job's
    // page at a raw rate, and make the job
    function ndb_job noisy_job(int die, int page, real rate, output real measured);
      ndb_job job;
      bit qlc = qlc_dies[die];
      bit [23:0] row = env.new_row(die);
      int cw_index = env.rng.range(0, 3);
      bit [63:0] lba[4];
      bit [15:0] app_tag[4];
      int best_offset;
      for (int t = 0; t < 4; t++) begin
        lba[t] = {env.rng.u32(), env.rng.u32()};
        app_tag[t] = 16'(env.rng.u32());
      end
      set_die_profile(die, sigma_for(qlc, page, rate, drift_of(die)), drift_of(die));
      if (qlc) begin
        env.program_cell4(die, row, cw_index, lba, app_tag);
      end else begin
        bit [63:0] tlc_lba[3];
        bit [15:0] tlc_tag[3];
        foreach (tlc_lba[t]) begin
          tlc_lba[t] = lba[t];
          tlc_tag[t] = app_tag[t];
        end
        env.program_cell(die, row, cw_index, tlc_lba, tlc_tag);
      end
      job = env.make_job(die, row, cw_index, page, lba[page], app_tag[page], 16'hFFFF);
      job.rebuild_en = 0;
      measured = best_rate(job, best_offset);
      $display("[%0t] %s: %s, drawn rate %.4f, sigma %.1f, drift %.1f, measured %.4f at offset %0d",
               $time, job.describe(), qlc ? "QLC" : "TLC", rate, env.flash.profile[die].sigma,
               drift_of(die), measured, best_offset);
      return job;
    endfunction

    // A page type 3 job on a TLC die, at a programmed position, which the
    // block ends with reason 6 and no read
    function ndb_job tlc_top_job(int die);
      bit [23:0] row = env.new_row(die);
      int cw_index = env.rng.range(0, 3);
      bit [63:0] lba[3];
      bit [15:0] app_tag[3];
      ndb_job job;
      foreach (lba[t]) begin
        lba[t] = {env.rng.u32(), env.rng.u32()};
        app_tag[t] = 16'(env.rng.u32());
      end
      set_die_profile(die, STRIPE_SIGMA[0], retention[die]);
      env.program_cell(die, row, cw_index, lba, app_tag);
      job = env.make_job(die, row, cw_index, 3, {env.rng.u32(), env.rng.u32()}, 16'(env.rng.u32()),
                         16'hFFFF);
      job.rebuild_en = 0;
      $display("[%0t] %s: page type 3 on a TLC die", $time, job.describe());
      return job;
    endfunction

    function void add_rate(real measured);
      rate_sum += measured;
      rate_count++;
      if (measured < rate_min) rate_min = measured;
      if (measured > rate_max) rate_max = measured;
    endfunction

    // Jobs

    // Page slot of a cell type, die and page type, and the page types of a die now
    static function int slot_of(bit qlc, int die, int page);
      return SLOT_CELL * int'(qlc) + SLOT_PAGES * die + page;
    endfunction

    function int pages_of(int die);
      return qlc_dies[die] ? 4 : 3;
    endfunction

    // A page with a job live, offered or waiting at the port
    function bit page_busy(int die, int page);
      if (changing_page == slot_of(qlc_dies[die], die, page)) return 1;
      foreach (env.pending[i])
      if (env.pending[i].die == 4'(die) && env.pending[i].page_type == 2'(page)) return 1;
      if (env.offering != null && env.offering.die == 4'(die) && env.offering.page_type == 2'(page))
        return 1;
      foreach (env.sb.jobs[i]) begin
        ndb_job_pred p = env.sb.jobs[i];
        if (p.state != J_DONE && p.job.die == 4'(die) && p.job.page_type == 2'(page)) return 1;
      end
      return 0;
    endfunction

    // Draw one blunt page, and take it if it is free and its tables settled
    function bit draw_blunt_page(output int die, output int page);
      int pick = blunt_pages[env.rng.range(0, blunt_pages.size()-1)];
      die  = (pick % SLOT_CELL) / SLOT_PAGES;
      page = pick % SLOT_PAGES;
      return pick / SLOT_CELL == int'(qlc_dies[die]) && !page_busy(
          die, page
      ) && tables_settled(
          die, page
      );
    endfunction

    // Draw up to 32 random pages for a free one
    function bit draw_random_page(bit settled, output int die, output int page);
      for (int tries = 0; tries < 32; tries++) begin
        die  = env.rng.range(0, env.num_dies - 1);
        page = env.rng.range(0, pages_of(die) - 1);
        if (!page_busy(die, page) && (!settled || tables_settled(die, page))) return 1;
      end
      return 0;
    endfunction

    // One live job for each die and page type, so that its tables see at most
    // one refit at a time
    function bit free_page(output int die, output int page);
      // Half the jobs of a four-level epoch go to blunt pages when one is free
      if ((epoch_ctrl & CTRL_FOUR_LEVEL) != 0 && blunt_pages.size() != 0 && env.rng.chance(
              500
          )) begin
        if (draw_blunt_page(die, page)) return 1;
      end
      return draw_random_page(1'b0, die, page);
    endfunction

    function string place_name(place_e kind);
      case (kind)
        PLACE_HARD: return "hard job";
        PLACE_SOFT: return "soft job";
        PLACE_FOUR_LEVEL: return "four-level job";
        PLACE_QLC_TOP: return "QLC page type 3 job";
        PLACE_TLC_TOP: return "TLC page type 3 job";
        PLACE_SHORT_COMMIT: return "short commit";
        default: return "wide commit";
      endcase
    endfunction

    // Placed kind whose turn has come in this epoch, or PLACE_KINDS
    function place_e place_due(int epoch, int unsigned fed, bit jobs);
      for (int k = 0; k < PLACE_KINDS; k++) begin
        bit job_kind = k < PLACE_SHORT_COMMIT;
        if (!placed[k] && place_epoch[k] == epoch && place_at[k] <= fed && job_kind == jobs)
          return place_e'(k);
      end
      return PLACE_KINDS;
    endfunction

    function bit placed_left(int epoch);
      for (int k = 0; k < PLACE_KINDS; k++) if (!placed[k] && place_epoch[k] == epoch) return 1;
      return 0;
    endfunction

    // Jobs that a derived test places, each at its own point of an epoch.
    // Returns 1 with a job to submit now, and 0 while none is due or free.
    virtual function bit extra_placed_job(int epoch, int unsigned fed, output ndb_job job);
      job = null;
      return 0;
    endfunction

    virtual function bit extra_placed_left(int epoch);
      return 0;
    endfunction

    // Feed an epoch's jobs a few at a time, with the placed jobs and commits
    // of the epoch at their positions
    task feed(int unsigned count, int epoch);
      int unsigned fed = 0;
      longint start_time = env.clock.now;
      while (fed < count || placed_left(epoch) || extra_placed_left(epoch)) begin
        int die;
        int page;
        place_e kind = place_due(epoch, fed, 0);
        ndb_job job;
        real measured;
        if (kind != PLACE_KINDS) begin
          placed_commit(kind == PLACE_WIDE_COMMIT);
          placed[kind] = 1;
          continue;
        end
        kind = place_due(epoch, fed, 1);
        if (env.pending.size() < 3 && kind != PLACE_KINDS) begin
          if (placed_job(kind, job, measured)) begin
            placed[kind] = 1;
            if (job != null) begin
              placed_jobs.push_back(job);
              if (kind != PLACE_TLC_TOP) add_rate(measured);
              env.submit(job);
              fed++;
            end
          end else begin
            env.wait_cycles(env.rng.range(20, 200));
          end
        end else if (env.pending.size() < 3 && extra_placed_job(epoch, fed, job)) begin
          placed_jobs.push_back(job);
          env.submit(job);
          fed++;
        end else if (env.pending.size() < 3 && fed < count && free_page(die, page)) begin
          if (!qlc_dies[die] && !page_busy(die, 3) && env.rng.chance(TLC_TOP_PER_MILLE)) begin
            job = tlc_top_job(die);
          end else begin
            job = noisy_job(die, page, draw_rate(), measured);
            add_rate(measured);
            channel_faults(job);
          end
          env.submit(job);
          fed++;
        end else begin
          env.wait_cycles(env.rng.range(20, 200));
        end
        if (env.clock.now - start_time > EPOCH_CYCLES) begin
          env.sb.error($sformatf("only %0d of %0d jobs fed in %0d cycles", fed, count, EPOCH_CYCLES
                       ));
          return;
        end
      end
    endtask

    // Channel faults

    function string fault_name(fault_e kind);
      case (kind)
        F_CORRUPT_CRC: return "transfer CRC error";
        F_NAND_ERR: return "NAND error status";
        default: return "lost plane";
      endcase
    endfunction

    // Faults on some rounds of an unplaced job, asked for before it is
    // submitted. The first such job of each cell type in a run always takes
    // one on its first round.
    function void channel_faults(ndb_job job);
      bit qlc = qlc_dies[job.die];
      bit first = !faulted_cell[qlc];
      int deepest = ((epoch_ctrl & CTRL_FOUR_LEVEL) != 0) ? 4 : 3;
      int pick;
      int level = 0;
      string rounds;
      ndb_job_fault f;
      if (!first && !fault_rng.chance(FAULT_JOBS_PER_MILLE)) return;
      f = new();
      f.job = job;
      pick = fault_rng.range(0, 999);
      if (pick < CRC_FAULT_PER_MILLE) f.kind = F_CORRUPT_CRC;
      else if (pick < CRC_FAULT_PER_MILLE + NAND_FAULT_PER_MILLE) f.kind = F_NAND_ERR;
      else f.kind = F_DROP_PLANE;
      f.sense = (first || fault_rng.chance(NEXT_ROUND_PER_MILLE)) ? 0 : fault_rng.range(2, deepest);
      f.asked = (f.kind != F_DROP_PLANE && fault_rng.chance(REPEAT_PER_MILLE)) ? 2 : 1;
      if (f.kind == F_CORRUPT_CRC && f.sense != 0) level = fault_rng.range(0, f.sense - 1);

      // Ask and keep the command
      env.chan.add_fault(f.kind, job.die, job.row, job.cw_index, job.page_type, f.asked, 0, f.sense,
                         level);
      f.cmd = env.chan.commands[$];
      faulted_cell[qlc] = 1;
      job_faults.push_back(f);
      if (f.sense == 0) rounds = "the next round";
      else rounds = $sformatf("the first round of sense count %0d", f.sense);
      if (f.asked > 1) rounds = {rounds, " and its retry"};
      $display("[%0t] soft_random: %s, %s die, %s on %s", $time, job.describe(),
               qlc ? "QLC" : "TLC", fault_name(f.kind), rounds);
    endfunction

    // Count the rounds that the epoch's faults hit, and the QLC rounds sent
    // again right after a hit. Commands that hit nothing are withdrawn.
    function void tally_faults();
      foreach (job_faults[i]) begin
        ndb_job_fault f = job_faults[i];
        ndb_job_pred p = env.sb.pred_of(f.job);
        int hits = f.asked - f.cmd.count;
        int first_hit = -1;
        string suffix = $sformatf("/%0d", f.sense);
        foreach (env.chan.commands[k]) begin
          if (env.chan.commands[k] == f.cmd) begin
            env.chan.commands.delete(k);
            break;
          end
        end
        if (p == null || hits == 0) continue;
        fault_rounds[f.kind] += hits;
        cell_fault_rounds[p.qlc] += hits;
        faulted_jobs++;
        if (p.final_outcome != null && p.final_outcome.kind == O_OUTPUT) faulted_outputs++;

        // First round hit, and the request after it
        foreach (p.order[k]) begin
          string item = p.order[k];
          if (f.sense == 0 || item.substr(item.len() - 2, item.len() - 1) == suffix) begin
            first_hit = k;
            break;
          end
        end
        if (p.qlc && first_hit >= 0 && first_hit + 1 < p.order.size() &&
            p.order[first_hit+1] == p.order[first_hit])
          qlc_fault_retries++;
      end
      job_faults.delete();
    endfunction

    // Placed jobs

    // A placed job that has not ended
    function bit placed_live(int die, int page);
      foreach (placed_jobs[i]) begin
        ndb_job_pred p = env.sb.pred_of(placed_jobs[i]);
        if (placed_jobs[i].die == 4'(die) && placed_jobs[i].page_type == 2'(page) &&
            (p == null || p.state != J_DONE))
          return 1;
      end
      return 0;
    endfunction

    // A free page for a placed job. Late tries for a hard job take the lower
    // page of the die that drifted least, whose one threshold keeps the most
    // margin at offset 0, late tries for a QLC page type 3 job the QLC die
    // that drifted least, and half the tries for a four-level job take a
    // blunt page.
    function bit place_page(place_e kind, int attempt, output int die, output int page);
      if (kind == PLACE_HARD && attempt >= PLACE_TRIES / 3) begin
        die  = -1;
        page = 0;
        for (int d = 0; d < env.num_dies; d++)
        if (!page_busy(d, 0) && tables_settled(d, 0) && (die < 0 || retention[d] < retention[die]))
          die = d;
        return die >= 0;
      end
      if (kind == PLACE_FOUR_LEVEL && attempt % 2 == 0 && blunt_pages.size() != 0) begin
        if (draw_blunt_page(die, page)) return 1;
      end
      if (kind == PLACE_QLC_TOP && attempt >= PLACE_TRIES / 3) begin
        die  = -1;
        page = 3;
        for (int d = 0; d < env.num_dies; d++)
        if (qlc_dies[d] && !page_busy(
                d, page
            ) && tables_settled(
                d, page
            ) && (die < 0 || retention[d] < retention[die]))
          die = d;
        return die >= 0;
      end
      if (kind == PLACE_QLC_TOP || kind == PLACE_TLC_TOP) begin
        page = 3;
        for (int tries = 0; tries < 32; tries++) begin
          die = env.rng.range(0, env.num_dies - 1);
          if (qlc_dies[die] == (kind == PLACE_QLC_TOP) && !page_busy(
                  die, page
              ) && tables_settled(
                  die, page
              ))
            return 1;
        end
        return 0;
      end
      return draw_random_page(1'b1, die, page);
    endfunction

    // No table of the page waits on a held refit or on the race of a refit
    // and a commit, either of which would leave the model's dry run unsure
    function bit tables_settled(int die, int page);
      if (page >= pages_of(die)) return 1;
      for (int sense = 1; sense <= 4; sense++) begin
        int unsigned t = env.regs.table_index(die, page, sense, qlc_dies[die]);
        if (env.regs.refit_open[t] || env.regs.alternate_valid[t]) return 0;
      end
      return 1;
    endfunction

    function real place_rate(place_e kind, bit blunt);
      case (kind)
        PLACE_HARD: return REFERENCE_RATE * HARD_RATE_LOW * (0.5 + 0.5 * env.rng.uniform());
        PLACE_FOUR_LEVEL:
        if (!blunt)
          return REFERENCE_RATE * (FOUR_RATE_LOW + (FOUR_RATE_HIGH - FOUR_RATE_LOW) * env.rng.uniform());
        PLACE_QLC_TOP:
        return REFERENCE_RATE * (HARD_RATE_HIGH + (RATE_LOW - HARD_RATE_HIGH) * env.rng.uniform());
        default: ;
      endcase
      return REFERENCE_RATE * (RATE_LOW + (RATE_HIGH - RATE_LOW) * env.rng.uniform());
    endfunction

    function bit blunt_page(int die, int page);
      foreach (blunt_pages[k]) if (blunt_pages[k] == slot_of(qlc_dies[die], die, page)) return 1;
      return 0;
    endfunction

    // Program pages until the model's ladder with the tables now active ends
    // as the kind needs. Returns 0 when no page is free now, and a null job
    // after failing the test when no page gave the kind.
    function bit placed_job(place_e kind, output ndb_job job, output real measured);
      for (int attempt = 0; attempt < PLACE_TRIES; attempt++) begin
        int die;
        int page;
        ndb_outcome o;
        string order;
        bit fits;
        if (!place_page(kind, attempt, die, page)) begin
          job = null;
          return 0;
        end

        // The block reads nothing of a page type 3 job on a TLC die
        if (kind == PLACE_TLC_TOP) begin
          job = tlc_top_job(die);
          measured = 0.0;
          return 1;
        end
        job = noisy_job(die, page, place_rate(kind, blunt_page(die, page)), measured);
        o   = dry_run(job, order);
        case (kind)
          PLACE_HARD: fits = o.kind == O_OUTPUT && o.sense == 1;
          PLACE_SOFT: fits = o.kind == O_OUTPUT && o.soft_decode;
          PLACE_QLC_TOP: fits = o.kind == O_OUTPUT;
          default: fits = has_four_level(order);
        endcase
        order = {order, " -> ", o.kind.name()};
        if (o.soft_decode) order = {order, " soft"};
        if (!fits) order = {order, ", not taken"};
        $display("[%0t] soft_random: %s, try %0d, %s: model ladder%s", $time, place_name(kind),
                 attempt, job.describe(), order);
        if (fits) return 1;
      end
      env.sb.error($sformatf(
                   "no page gave the %s its ladder in %0d tries", place_name(kind), PLACE_TRIES));
      job = null;
      return 1;
    endfunction

    function bit has_four_level(string order);
      for (int i = 0; i + 1 < order.len(); i++) if (order.substr(i, i + 1) == "/4") return 1;
      return 0;
    endfunction

    // One table written and committed once, on a page that the table process
    // could pick now
    task placed_commit(bit wide);
      longint start_time = env.clock.now;
      forever begin
        for (int tries = 0; tries < 16; tries++) begin
          int die = env.rng.range(0, env.num_dies - 1);
          int page = env.rng.range(0, pages_of(die) - 1);
          int sense = wide ? 4 : env.rng.range(1, 3);
          variant_e variant = variant_e'(env.rng.range(0, V_KINDS - 1));
          if (reserved_dies[die] || placed_live(die, page)) continue;
          if (!busy_tables && page_busy(die, page)) continue;
          if (sense == 1 && variant == V_BLUNT) variant = V_JITTER;
          $display("[%0t] soft_random: %s, %s die %0d page %0d sense %0d", $time, place_name(
                   wide ? PLACE_WIDE_COMMIT : PLACE_SHORT_COMMIT), qlc_dies[die] ? "QLC" : "TLC",
                   die, page, sense);
          change_table(qlc_dies[die], die, page, sense, variant, 1);
          return;
        end
        if (env.clock.now - start_time > EPOCH_CYCLES) begin
          env.sb.error($sformatf(
                       "no page free for the %s in %0d cycles",
                       place_name(
                           wide ? PLACE_WIDE_COMMIT : PLACE_SHORT_COMMIT
                       ),
                       EPOCH_CYCLES
                       ));
          return;
        end
        env.wait_cycles(env.rng.range(20, 200));
      end
    endtask

    // A lost codeword of a stripe whose other dies read cleanly. Every die of
    // the stripe takes one cell type, drawn unless the caller gives it, and
    // written with no job in flight.
    task stripe_job_start(int cell_type = -1);
      ndb_stripe s;
      bit [15:0] dies;
      bit qlc = (cell_type >= 0) ? cell_type[0] : env.rng.chance(QLC_DIES_PER_MILLE);
      int own;
      int page;
      int size = env.rng.range(3, (env.num_dies > 6) ? 6 : env.num_dies);
      ndb_job job;
      dies = stripes.random_dies(size);
      for (int d = 0; d < env.num_dies; d++) if (dies[d]) qlc_dies[d] = qlc;

      // Keep a die of the other type outside the stripe for the placed jobs
      if ((qlc_dies & all_dies()) == (qlc ? all_dies() : 16'h0)) begin
        int other;
        do other = env.rng.range(0, env.num_dies - 1); while (dies[other]);
        qlc_dies[other] = !qlc;
      end
      write_cell_types();
      for (int d = 0; d < env.num_dies; d++) begin
        if (!dies[d]) continue;
        retention[d] = 0.0;
        set_die_profile(d, STRIPE_SIGMA[qlc], 0.0);
      end
      if (qlc) begin
        job = qlc_stripe_job(dies);
      end else begin
        s = stripes.make_stripe(dies);
        own = s.data_die(env.rng);
        page = env.rng.range(0, 2);
        job = stripes.stripe_job(s, own, page, 1);
      end
      reserved_dies |= dies & ~(16'(1) << job.die);
      stripe_jobs++;
      if (qlc) qlc_stripe_started = 1;
      if ((epoch_ctrl & CTRL_REBUILD_ON) != 0) rebuilds_wanted++;
      $display("[%0t] soft_random: %0d-die %s stripe %04h, die %0d lost, page %0d", $time, size,
               qlc ? "QLC" : "TLC", dies, job.die, job.page_type);
      env.submit(job);
    endtask

    // A QLC stripe with fresh payloads, and the job of its lost data die
    function ndb_job qlc_stripe_job(bit [15:0] dies);
      payload_t data[16][4];
      bit [63:0] lba[16][4];
      bit [15:0] app_tag[16][4];
      bit [31:0] words[PAYLOAD_BYTES/4];
      bit [23:0] row = stripes.next_stripe_row;
      int cw_index = env.rng.range(0, 3);
      int parity;
      int own;
      int page = env.rng.range(0, 3);
      ndb_job job;
      stripes.next_stripe_row += 24'(env.rng.range(1, 40));
      do parity = env.rng.range(0, env.num_dies - 1); while (!dies[parity]);
      do own = env.rng.range(0, env.num_dies - 1); while (!dies[own] || own == parity);
      for (int d = 0; d < 16; d++) begin
        for (int t = 0; t < 4; t++) begin
          lba[d][t] = {env.rng.u32(), env.rng.u32()};
          app_tag[d][t] = 16'(env.rng.u32());
          env.rng.fill_words(words);
          payload_fill(words, data[d][t], lba[d][t], app_tag[d][t]);
        end
      end
      env.flash.write_stripe4(dies, 4'(parity), row, 2'(cw_index), data);
      job = env.make_job(own, row, cw_index, page, lba[own][page], app_tag[own][page], 16'hFFFF);
      job.stripe_mask = dies;
      job.parity_die = 4'(parity);
      job.rebuild_en = 1;
      env.flash.scramble(4'(own), row, 2'(cw_index));
      return job;
    endfunction

    // Tables

    function int clamp_entry(int value);
      return (value > 15) ? 15 : (value < -16) ? -16 : value;
    endfunction

    // Entries of a table that firmware writes
    function void make_entries(int sense, variant_e variant, output int entries[WIDE_ENTRIES]);
      int count = (sense == 4) ? WIDE_ENTRIES : SHORT_ENTRIES;
      int scale = env.rng.range(2, 6);
      foreach (entries[b]) entries[b] = 0;
      for (int b = 0; b < count; b++) begin
        int base = ndb_reg_mirror::default_llr(sense, b);
        case (variant)
          V_JITTER: entries[b] = clamp_entry(base + env.rng.range(-2, 2));
          V_SCALED: entries[b] = clamp_entry(base * scale / 4);
          V_BLUNT: begin
            // The hard table leaves a two-level or three-level read no soft
            // information, and a four-level read keeps only its first two soft bits
            if (sense == 4) entries[b] = ndb_reg_mirror::default_llr(3, b % 8);
            else entries[b] = ndb_reg_mirror::default_llr(1, b);
          end
          default:  entries[b] = base;
        endcase
      end
    endfunction

    // Write one shadow table of a cell type, then commit it none, once or twice
    task change_table(bit qlc, int die, int page, int sense, variant_e variant, int commits);
      int entries[WIDE_ENTRIES];
      int unsigned t = env.regs.table_index(die, page, sense, qlc);
      table_lock.get(1);
      changing_page = slot_of(qlc, die, page);
      make_entries(sense, variant, entries);
      variant_count[variant]++;
      shadow_writes++;
      env.fw.write_table(t, entries);
      if (env.rng.chance(300)) begin
        for (int k = 0; k < ((sense == 4) ? 16 : 8); k += 4)
        env.fw.check_reg(env.regs.table_addr(t, k));
      end
      if (commits == 0) uncommitted_writes++;
      for (int c = 0; c < commits; c++) begin
        env.fw.commit_table(t);
        if (sense == 4) wide_commits++;
        else short_commits++;
        if (qlc) qlc_commits++;
      end
      changing_page = -1;
      table_lock.put(1);
      env.sb.note($sformatf(
                  "table %0d (%s die %0d page %0d sense %0d) %s, %0d commits",
                  t,
                  qlc ? "QLC" : "TLC",
                  die,
                  page,
                  sense,
                  variant.name(),
                  commits
                  ));
    endtask

    // Random table writes and commits while codewords flow
    task table_process();
      table_running = 1;
      while (table_traffic) begin
        bit qlc;
        int die;
        int page;
        int sense;
        int commits;
        variant_e variant;
        env.wait_cycles(env.rng.range(TABLE_GAP_MIN, TABLE_GAP_MAX));
        if (!table_traffic) break;
        if (!table_page(qlc, die, page, sense)) continue;
        if (sense == 0) sense = env.rng.range(1, 4);
        variant = variant_e'(env.rng.range(0, V_KINDS - 1));
        if (sense == 1 && variant == V_BLUNT) variant = V_JITTER;
        commits = env.rng.chance(100) ? 0 : env.rng.chance(150) ? 2 : 1;
        change_table(qlc, die, page, sense, variant, commits);
      end
      table_running = 0;
    endtask

    // A page whose tables firmware may change now. The scoreboard takes the
    // first table candidate whose next request matches what the block sent, so
    // a commit that changes only the syndrome weight of a round in flight
    // would leave it on the wrong history, and pages with a job in flight are
    // left alone unless +busy_tables asks for them. The pages of placed jobs
    // are always left alone, so that their ladders end as the model found.
    function bit table_page(output bit qlc, output int die, output int page, output int sense);
      sense = 0;

      // With +busy_tables, half the changes go to the table of the round that
      // a job in flight has sent
      if (busy_tables && env.rng.chance(500)) begin
        ndb_job_pred live[$];
        foreach (env.sb.jobs[i]) begin
          ndb_job_pred p = env.sb.jobs[i];
          if (p.state != J_DONE && !reserved_dies[p.job.die] && !placed_live(
                  int'(p.job.die), int'(p.job.page_type)
              ) && (p.qlc || p.job.page_type != 3))
            live.push_back(p);
        end
        if (live.size() != 0) begin
          ndb_job_pred p = live[env.rng.range(0, live.size()-1)];
          qlc   = p.qlc;
          die   = int'(p.job.die);
          page  = int'(p.job.page_type);
          sense = p.next_sense;
          return 1;
        end
      end
      for (int tries = 0; tries < 16; tries++) begin
        die  = env.rng.range(0, env.num_dies - 1);
        qlc  = qlc_dies[die];
        page = env.rng.range(0, pages_of(die) - 1);
        if (reserved_dies[die] || placed_live(die, page)) continue;
        if (busy_tables || !page_busy(die, page)) return 1;
      end
      return 0;
    endfunction

    // With +verbose, every set of table candidates that a round holds at once
    task watch_candidates();
      int unsigned shown[int unsigned];
      forever begin
        foreach (env.sb.jobs[i]) begin
          ndb_job_pred p = env.sb.jobs[i];
          int unsigned key = p.rounds_used * 16 + p.candidates.size();
          if (p.state != J_DECIDE || p.candidates.size() < 2) continue;
          if (shown.exists(p.job.uid) && shown[p.job.uid] == key) continue;
          shown[p.job.uid] = key;
          $display("[%0t] %s round %0d candidates:%s", $time, p.job.describe(), p.rounds_used,
                   env.sb.describe_candidates(p));
        end
        env.wait_cycles(1);
      end
    endtask

    task stop_tables();
      table_traffic = 0;
      while (table_running) env.wait_cycles(1);
    endtask

    // Soft tables of a few pages made blunt, so that their jobs reach deeper
    // reads, after the last epoch's blunt pages get their default tables back
    task blunt_some(int pages);
      int deepest = ((epoch_ctrl & CTRL_FOUR_LEVEL) != 0) ? 3 : 2;
      foreach (blunt_pages[k]) begin
        int slot = blunt_pages[k];
        for (int sense = 2; sense <= 3; sense++)
        change_table(slot / SLOT_CELL, (slot % SLOT_CELL) / SLOT_PAGES, slot % SLOT_PAGES, sense,
                     V_DEFAULT, 1);
      end
      blunt_pages.delete();
      for (int k = 0; k < pages; k++) begin
        int die = env.rng.range(0, env.num_dies - 1);
        int page = env.rng.range(0, pages_of(die) - 1);
        for (int sense = 2; sense <= deepest; sense++)
        change_table(qlc_dies[die], die, page, sense, V_BLUNT, 1);
        blunt_pages.push_back(slot_of(qlc_dies[die], die, page));
        blunted++;
      end
    endtask

    // Epochs

    function bit [15:0] all_dies();
      return 16'((32'(1) << env.num_dies) - 1);
    endfunction

    // CELL_TYPE and the die model take the cell types of the dies
    task write_cell_types();
      env.fw.write(R_CELL_TYPE, 32'(qlc_dies));
      env.fw.check_reg(R_CELL_TYPE);
      for (int d = 0; d < env.num_dies; d++) env.flash.profile[d].qlc = qlc_dies[d];
    endtask

    // Cell types of an epoch: some dies of each, and from the second epoch on
    // at least one die of another type than in the epoch before
    task draw_cell_types(int epoch);
      bit [15:0] previous = qlc_dies;
      bit [15:0] all = all_dies();
      for (int d = 0; d < env.num_dies; d++) qlc_dies[d] = env.rng.chance(QLC_DIES_PER_MILLE);
      while (qlc_dies == 0 || qlc_dies == all || (epoch != 0 && qlc_dies == previous))
        qlc_dies[env.rng.range(0, env.num_dies-1)] ^= 1'b1;
      if (epoch != 0) cell_changes += $countones(qlc_dies ^ previous);
      write_cell_types();
    endtask

    // Decode and ladder settings, written while nothing is in flight
    virtual task set_epoch(int epoch, bit corrected, bit four_level, bit rebuild_on, bit soft_on);
      int retries = env.rng.range(0, 2);
      int margin = env.rng.chance(300) ? env.rng.range(0, 1500) : 0;
      int beta = env.rng.chance(800) ? 1 : 2;
      int beta_corrected = env.rng.chance(850) ? 0 : 1;
      string mode_name;
      if (corrected) mode_name = "corrected";
      else mode_name = "offset min-sum";
      epoch_ctrl = (corrected ? CTRL_CORRECTED : 0) | (soft_on ? CTRL_SOFT_ON : 0) |
          (rebuild_on ? CTRL_REBUILD_ON : 0) | (four_level ? CTRL_FOUR_LEVEL : 0);
      epoch_cap = rebuild_on ? REBUILD_CAP : env.rng.range(8, 16);
      env.fw.write(R_CTRL, epoch_ctrl);
      env.fw.write(R_ITER_CAP, epoch_cap - 1);
      env.fw.write(R_RETRY_CTRL, (32'(margin) << 16) | 32'(retries));
      env.fw.write(R_OFFSETS, (32'(beta_corrected) << 8) | 32'(beta));
      env.fw.check_reg(R_CTRL);
      env.fw.check_reg(R_ITER_CAP);
      env.fw.check_reg(R_RETRY_CTRL);
      env.fw.check_reg(R_OFFSETS);
      for (int d = 0; d < env.num_dies; d++)
        retention[d] = env.rng.chance(300) ? 0.0 : RETENTION_MAX * env.rng.uniform();
      reserved_dies = 0;
      draw_cell_types(epoch);

      // Busy ports
      env.chan.stall_per_mille = env.rng.range(0, 300);
      env.chan.rsp_stall_per_mille = env.rng.range(0, 200);
      env.chan.credit_per_mille = env.rng.range(200, 900);
      for (int level = 0; level < MAX_PLANES; level++)
        env.chan.level_stall_per_mille[level] = env.rng.range(0, 200);
      env.chan.fault_per_mille[F_DELAY_RSP] = env.rng.range(0, 40);
      env.axi.aw_stall_per_mille = env.rng.range(0, 500);
      env.axi.w_stall_per_mille = env.rng.range(0, 500);
      env.axi.b_stall_per_mille = env.rng.range(0, 400);
      env.axi.b_delay_max = env.rng.range(0, 60);
      env.job_per_mille = env.rng.range(300, 1000);
      $display(
          "[%0t] soft_random: epoch %0d, CTRL %h (%s, deepest read %0d, rebuild %0d, soft steps %0d), cap %0d, %0d retries, margin %0d, beta %0d, beta_c %0d, QLC dies %04h",
          $time, epoch, epoch_ctrl, mode_name, four_level ? 4 : 3, rebuild_on, soft_on, epoch_cap,
          retries, margin, beta, beta_corrected, qlc_dies);
    endtask

    // Reset with jobs of both cell types in flight, before the first epoch's
    // own traffic, so that every count of the run starts after it. Firmware
    // then programs the block again.
    task reset_in_traffic();
      int unsigned count = env.rng.range(3, 6);
      longint start_time = env.clock.now;
      for (int n = 0; n < count; n++) begin
        int  die;
        int  page;
        real measured;
        if (draw_random_page(1'b0, die, page))
          env.submit(noisy_job(die, page, draw_rate(), measured));
      end
      while (env.chan.rounds.size() == 0 && env.clock.now - start_time < EPOCH_CYCLES)
        env.wait_cycles(10);
      env.wait_cycles(env.rng.range(0, 4000));
      reset_live_jobs = env.sb.live_jobs();
      $display("[%0t] soft_random: reset with %0d jobs live and %0d reads in service", $time,
               reset_live_jobs, env.chan.rounds.size());
      env.fw.stop_service();
      env.assert_reset(env.rng.range(2, 6));
      env.release_reset();
      env.wait_cycles(2);
      env.fw.configure(CTRL_SOFT_ON, 16, 2, ROUND_TIMEOUT, ring_base, ring_entries);
      fork
        env.fw.service();
      join_none
    endtask

    // Sort the ended jobs of an epoch by how they ended
    function void tally(bit corrected, int first_job);
      for (int i = first_job; i < env.sb.jobs.size(); i++) begin
        ndb_job_pred p = env.sb.jobs[i];
        ndb_outcome  o = p.final_outcome;
        foreach (p.order[k]) begin
          string item = p.order[k];
          if (item.substr(item.len() - 2, item.len() - 1) == "/4") four_level_reads++;
        end
        if (env.sb.rebuild.rebuilt(p)) begin
          rebuilt++;
          if (p.qlc) qlc_rebuilt++;
        end else if (o != null && o.kind == O_OUTPUT) begin
          ended_by_sense[corrected][o.sense]++;
          if (o.soft_decode) soft_by_sense[corrected][o.sense]++;
          if (p.qlc) qlc_outputs++;
          if (p.qlc && p.job.page_type == 3) qlc_top_outputs++;
          if (p.qlc && o.soft_decode) qlc_soft_outputs++;
        end else if (p.reason != 0) escalated++;
        if (!p.qlc && p.job.page_type == 3 && p.reason == ESC_PAGE_TYPE && p.rounds_used == 0)
          tlc_top_escalations++;
      end
    endfunction

    // End of the run

    // Every shadow table of both cell types reads back as firmware wrote it
    task check_all_tables();
      for (int t = 0; t < env.regs.table_count(); t++) begin
        for (int k = 0; k < int'(env.regs.entries_of(t)); k += 4)
        env.fw.check_reg(env.regs.table_addr(t, k));
      end
    endtask

    // Ring indexes against the records and reports seen
    task check_rings();
      bit [31:0] value;
      env.fw.read(R_CPL_TAIL, value);
      if (value[15:0] != 16'(env.sb.cpl_tail) || value[16] != !env.sb.cpl_phase)
        env.sb.error($sformatf(
                     "CPL_TAIL reads %h, expected index %0d and wrap parity %0d",
                     value,
                     env.sb.cpl_tail,
                     !env.sb.cpl_phase
                     ));
      env.fw.read(R_ESC_TAIL, value);
      if (value[4:0] != 5'(env.fw.esc_head))
        env.sb.error(
            $sformatf(
            "ESC_TAIL reads %0d after firmware freed up to %0d", value[4:0], env.fw.esc_head));
      for (int kind = 0; kind < PAGE_KINDS; kind++)
        for (int e = 0; e < RETRY_ENTRIES; e++)
          env.fw.check_reg(ndb_reg_mirror::retry_addr(kind, e));
      env.fw.check_reg(R_CTRL);
      env.fw.check_reg(R_ITER_CAP);
      env.fw.check_reg(R_OFFSETS);
      env.fw.check_reg(R_RETRY_CTRL);
      env.fw.check_reg(R_CPL_HEAD);
      env.fw.check_reg(R_ESC_HEAD);
    endtask

    function int unsigned sum_modes(int unsigned counts[2][5], int sense);
      return counts[0][sense] + counts[1][sense];
    endfunction

    // The run reached each part of the mix it is meant to have
    virtual function void check_mix();
      int unsigned soft_outputs = 0;
      for (int s = 2; s <= 4; s++) soft_outputs += sum_modes(soft_by_sense, s);
      $display(
          "[%0t] soft_random: completions by sense count 1 to 4, offset min-sum %0d %0d %0d %0d, corrected %0d %0d %0d %0d",
          $time, ended_by_sense[0][1], ended_by_sense[0][2], ended_by_sense[0][3],
          ended_by_sense[0][4], ended_by_sense[1][1], ended_by_sense[1][2], ended_by_sense[1][3],
          ended_by_sense[1][4]);
      $display(
          "[%0t] soft_random: %0d four-level reads, %0d escalated, %0d rebuilt of %0d stripe jobs, %0d refits applied, %0d skipped",
          $time, four_level_reads, escalated, rebuilt, stripe_jobs, env.sb.refits_applied,
          env.sb.refits_skipped);
      $display(
          "[%0t] soft_random: %0d shadow writes, %0d short and %0d wide commits, %0d left uncommitted, %0d pages blunted",
          $time, shadow_writes, short_commits, wide_commits, uncommitted_writes, blunted);
      $display("[%0t] soft_random: tables written as default %0d, moved %0d, scaled %0d, blunt %0d",
               $time, variant_count[V_DEFAULT], variant_count[V_JITTER], variant_count[V_SCALED],
               variant_count[V_BLUNT]);
      if (rate_count != 0)
        $display(
            "[%0t] soft_random: raw rate at the best offset %.4f to %.4f, mean %.4f over %0d pages",
            $time,
            rate_min,
            rate_max,
            rate_sum / rate_count,
            rate_count
        );
      if (ended_by_sense[0][1] + ended_by_sense[1][1] == 0)
        env.sb.error("no job completed on a hard decode");
      if (soft_outputs == 0) env.sb.error("no job completed on a soft decode");
      if (short_commits == 0 || wide_commits == 0)
        env.sb.error(
            $sformatf(
            "%0d short and %0d wide commits, expected both kinds", short_commits, wide_commits));
      if (four_level_reads == 0) env.sb.error("no four-level read was sent");

      // Cover points of the cell types
      cover_point("qlc_outputs", qlc_outputs, "QLC jobs completed");
      cover_point("qlc_top_outputs", qlc_top_outputs, "QLC page type 3 jobs completed");
      cover_point("tlc_top_reason6", tlc_top_escalations,
                  "page type 3 jobs on TLC dies escalated with reason 6 and no round");
      cover_point("cell_type_changes", cell_changes,
                  "dies of another cell type than the epoch before");
      cover_point("qlc_commits", qlc_commits, "QLC table commits");
      cover_point("qlc_stripe_rebuilt", qlc_rebuilt, "QLC stripe jobs rebuilt");
      cover_point("reset_in_traffic", reset_live_jobs, "jobs live at the reset in mid-traffic");
      $display("[%0t] soft_random: %0d QLC soft completions", $time, qlc_soft_outputs);

      // Cover points of the channel faults
      $display(
          "[%0t] soft_random: faults hit %0d rounds of %0d jobs, %0d transfer CRC errors, %0d NAND error statuses, %0d lost planes, %0d of the jobs completed",
          $time,
          fault_rounds[F_CORRUPT_CRC] + fault_rounds[F_NAND_ERR] + fault_rounds[F_DROP_PLANE],
          faulted_jobs, fault_rounds[F_CORRUPT_CRC], fault_rounds[F_NAND_ERR],
          fault_rounds[F_DROP_PLANE], faulted_outputs);
      cover_point("qlc_faults", cell_fault_rounds[1], "rounds of QLC jobs hit by a channel fault");
      cover_point("tlc_faults", cell_fault_rounds[0], "rounds of TLC jobs hit by a channel fault");
      cover_point("qlc_fault_retries", qlc_fault_retries,
                  "QLC rounds sent again with the same request after a fault");
    endfunction

    // A cover point of the run: a line for it, and an error when not hit
    function void cover_point(string name, int unsigned hits, string what);
      $display("[%0t] soft_random: cover %s: %0d, %s", $time, name, hits, what);
      if (hits == 0) env.sb.error($sformatf("cover %s not hit: %s", name, what));
    endfunction

    function int unsigned epoch_jobs(int unsigned count, int epochs, int epoch);
      return count / epochs + ((epoch < count % epochs) ? 1 : 0);
    endfunction

    // Draw the epoch and feed position of each placed job and commit. The
    // four-level job goes to an epoch of depth 4, and positions run up to the
    // epoch's job count, so a commit may come after the epoch's last job.
    function void plan_places(int unsigned count, int epochs, bit four_level_first);
      int deep[$];
      for (int e = 0; e < epochs; e++) if (four_level_first ^ e[0] ^ e[1]) deep.push_back(e);
      for (int k = 0; k < PLACE_KINDS; k++) begin
        place_e kind = place_e'(k);
        int epoch = env.rng.range(0, epochs - 1);
        if (kind == PLACE_FOUR_LEVEL) epoch = deep[env.rng.range(0, deep.size()-1)];
        place_epoch[k] = epoch;
        place_at[k] = env.rng.range(0, epoch_jobs(count, epochs, epoch));
        placed[k] = 0;
        $display("[%0t] soft_random: %s placed in epoch %0d at job %0d", $time, place_name(kind),
                 epoch, place_at[k]);
      end
    endfunction

    // Mixed hard and soft jobs over epochs of random decode settings, with
    // firmware table traffic and busy ports throughout
    task soft_random(int unsigned count);
      int epochs = (count <= EPOCH_JOBS) ? 2 : (count + EPOCH_JOBS - 1) / EPOCH_JOBS;
      bit corrected_first = env.rng.chance(500);
      bit four_level_first = env.rng.chance(500);
      int rebuild_epoch = env.rng.range(0, epochs - 1);
      ring_entries = env.rng.range(4, 32);
      start(16, 2, ROUND_TIMEOUT, ring_entries, CTRL_SOFT_ON);
      env.fw.poll_min = 100;
      env.fw.poll_max = 1200;
      if (env.sb.verbose) begin
        fork
          watch_candidates();
        join_none
      end
      $display("[%0t] soft_random: %0d jobs in %0d epochs, table changes on %s", $time, count,
               epochs, busy_tables ? "every page" : "pages with no job in flight");
      plan_places(count, epochs, four_level_first);
      for (int epoch = 0; epoch < epochs; epoch++) begin
        int first_job = env.sb.jobs.size();
        int unsigned jobs_now = epoch_jobs(count, epochs, epoch);
        bit corrected = corrected_first ^ epoch[0];
        bit four_level = four_level_first ^ epoch[0] ^ epoch[1];
        bit rebuild_on = epoch == rebuild_epoch;
        bit soft_on = epoch == 0 || epoch == place_epoch[PLACE_SOFT] ||
            epoch == place_epoch[PLACE_FOUR_LEVEL] || !env.rng.chance(
            100
        );
        set_epoch(epoch, corrected, four_level, rebuild_on, soft_on);
        if (epoch == 0) begin
          reset_in_traffic();
          set_epoch(epoch, corrected, four_level, rebuild_on, soft_on);
        end
        blunt_some(env.rng.range(2, 4));
        table_traffic = 1;
        fork
          table_process();
        join_none
        if (rebuild_on) stripe_job_start();
        feed(jobs_now, epoch);
        env.wait_done(EPOCH_CYCLES, env.test_name);
        stop_tables();
        env.wait_done(EPOCH_CYCLES, env.test_name);

        // Rebuild a QLC stripe in every run: add one after a drawn TLC stripe, on
        // its own once the epoch's jobs have ended so that its cell types can change
        if (rebuild_on && !qlc_stripe_started) begin
          stripe_job_start(1);
          env.wait_done(EPOCH_CYCLES, env.test_name);
        end
        tally(corrected, first_job);
        tally_faults();
        $display("[%0t] soft_random: epoch %0d done, %0d jobs so far, %0d completed, %0d escalated",
                 $time, epoch, env.sb.jobs.size(), env.sb.expected[CNT_COMPLETED],
                 env.sb.expected[CNT_ESCALATED]);
        if (env.sb.error_count != 0) break;
      end
      print_orders();
      env.fw.stop_service();
      env.fw.drain_completions();
      env.fw.drain_escalations();
      check_all_tables();
      check_rings();
      check_mix();
      env.check_counters();
      env.check_irq();
      stripes.check_rebuilds(rebuilds_wanted, 0);
      env.finish();
    endtask

    task run_test(string name);
      env.test_name = name;
      case (name)
        "soft_random": soft_random(job_count(env.num_jobs == 64 ? 48 : 24));
        default: begin
          env.sb.error($sformatf("unknown test '%s'", name));
          env.finish();
        end
      endcase
    endtask

  endclass

endpackage
