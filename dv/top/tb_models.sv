// Self-test of the top-level testbench models

module tb_models;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;
  import ndb_channel_model_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_scoreboard_pkg::*;

  int unsigned   seed;
  int            errors;
  ndb_rng        rng;
  ndb_nand_model flash;
  ndb_reg_mirror regs;
  ndb_ref_model  model;

  function automatic void fail(string text);
    errors++;
    $display("ERROR: %s", text);
  endfunction

  // A prediction for one job on a programmed page
  function automatic ndb_job_pred pred_for(int die, bit [23:0] row, int cw_index, int page,
                                           bit [63:0] lba, bit [15:0] app_tag, bit [15:0] app_mask);
    ndb_job_pred p = new();
    ndb_job j = new();
    j.die = 4'(die);
    j.row = row;
    j.cw_index = 2'(cw_index);
    j.page_type = 2'(page);
    j.lba = lba;
    j.app_tag = app_tag;
    j.app_mask = app_mask;
    p.job = j;
    p.rounds_used = 1;
    model.start_job(p);
    return p;
  endfunction

  function automatic ndb_round_log read_log(int die, bit [23:0] row, int cw_index, int page,
                                            int offset);
    ndb_round_log log = new();
    log.req = new();
    log.req.die = 4'(die);
    log.req.row = row;
    log.req.cw_index = 2'(cw_index);
    log.req.page_type = 2'(page);
    foreach (log.req.offsets[k])
    log.req.offsets[k] = (k < flash.thresholds_of(page)) ? byte'(offset) : 0;
    log.req.sense_count = 1;
    log.status = ST_OK;
    void'(flash.read(4'(die), row, 2'(cw_index), page, flash.uniform(offset), 1, log.planes));
    return log;
  endfunction

  // Ladder of a job on the model alone, as the order of offset/sense reads
  function automatic ndb_outcome dry_ladder(ndb_job_pred p, output string order);
    ndb_outcome o;
    order = "";
    forever begin
      ndb_round_log log = new();
      int offsets[THRESHOLDS];
      log.req = new();
      ndb_ref_model::fill_request(p, log.req);
      log.status = ST_OK;
      ndb_ref_model::offsets_of(p.next_word, offsets);
      void'(flash.read(
          p.job.die, p.job.row, p.job.cw_index, p.job.page_type, offsets, p.next_sense, log.planes
      ));
      order = {order, " ", ndb_ref_model::request_text(p.next_word, p.next_sense)};
      p.rounds_used++;
      model.settle(p, log, 64'd1_000_000_000);
      o = p.candidates[0];
      model.apply(p, o);
      if (o.kind != O_NEXT) return o;
    end
  endfunction

  // A soft output as a branch of a job may hold it, waiting to be counted
  function automatic ndb_outcome soft_output(int unsigned iterations, bit refit_skip);
    ndb_outcome o = new();
    o.kind = O_OUTPUT;
    o.decoded = 1;
    o.converged = 1;
    o.soft_decode = 1;
    o.refit_skip = refit_skip;
    o.iterations = iterations;
    o.sense = 2;
    return o;
  endfunction

  // A job with two branches, each holding one outcome
  function automatic ndb_job_pred branched_job(int unsigned uid, ndb_outcome first,
                                               ndb_outcome second);
    ndb_job_pred p = new();
    ndb_job_pred other;
    p.job = new();
    p.job.uid = uid;
    p.state = J_OUTPUT;
    p.deferred.push_back(first);
    other = new p;
    other.deferred.delete();
    other.deferred.push_back(second);
    p.branches.push_back(other);
    return p;
  endfunction

  // Counter totals of two jobs whose branches differ: every choice of one
  // branch for each job is accepted, and no other total
  task automatic check_branch_totals();
    ndb_scoreboard sb = new(model, flash, 16);
    ndb_job_pred jobs[3];
    // Decodes, iterations, refits, refit skips, and whether they are accepted
    longint cases[9][5] = '{
        '{3, 12, 3, 0, 1},
        '{3, 14, 3, 0, 1},
        '{3, 12, 2, 1, 1},
        '{3, 14, 2, 1, 1},
        '{3, 13, 3, 0, 0},
        '{3, 14, 3, 1, 0},
        '{3, 12, 3, 1, 0},
        '{3, 16, 3, 0, 0},
        '{4, 14, 3, 0, 0}
    };
    jobs[0] = branched_job(1, soft_output(5, 0), soft_output(7, 0));
    jobs[1] = branched_job(2, soft_output(3, 0), soft_output(3, 1));
    jobs[2] = branched_job(3, soft_output(4, 0), soft_output(4, 0));
    foreach (jobs[j]) begin
      ndb_job_pred kept[$];
      kept.push_back(jobs[j]);
      kept.push_back(jobs[j].branches[0]);
      sb.end_branches(jobs[j], kept, "a completion of the self-test");
    end
    if (sb.count_choices.size() != 2)
      fail($sformatf("%0d jobs hold a choice of totals, expected 2", sb.count_choices.size()));
    if (sb.decodes != 3 || sb.iterations != 12 || sb.expected[CNT_REFITS] != 3 ||
        sb.expected[CNT_REFIT_SKIPS] != 0)
      fail($sformatf("first branches counted as %s", sb.counted_totals().describe()));
    foreach (cases[c]) begin
      ndb_totals seen = new();
      ndb_totals chosen;
      bit accepted;
      string verdict;
      seen.value[TOTAL_DECODES] = cases[c][0];
      seen.value[TOTAL_ITERATIONS] = cases[c][1];
      seen.value[TOTAL_REFITS] = cases[c][2];
      seen.value[TOTAL_REFIT_SKIPS] = cases[c][3];
      accepted = sb.explain_counts(seen, chosen);
      if (accepted) verdict = "accepted";
      else verdict = "refused";
      $display("  %s: %s", seen.describe(), verdict);
      if (accepted != (cases[c][4] != 0)) fail($sformatf("totals %s %s", seen.describe(), verdict));
      if (accepted && !chosen.same(seen))
        fail($sformatf("totals %s explained as %s", seen.describe(), chosen.describe()));
    end
    if (sb.error_count != 0) fail($sformatf("scoreboard: %s", sb.first_error));
  endtask

  // Outcomes of four-level ladders on lower pages of drifted dies
  task automatic calibrate4(const ref payload_t pages[3], input bit [63:0] lba[3]);
    real sigmas[4] = '{18.0, 19.0, 20.0, 21.0};
    real retention[1] = '{40.0};
    regs.ctrl = 32'hA;
    regs.retry_ctrl = 32'h2;

    // Give the two-level and three-level reads the hard table, as a test does
    for (int sense = 2; sense <= 3; sense++) begin
      for (int b = 0; b < 8; b++)
      regs.llr_active[regs.table_index(6, 0, sense)][b] = ndb_reg_mirror::default_llr(1, b);
    end
    foreach (retention[r]) begin
      foreach (sigmas[s]) begin
        int unsigned tally[6] = '{0, 0, 0, 0, 0, 0};
        flash.profile[6] = new(sigmas[s], retention[r], 0.0);
        for (int n = 0; n < 6; n++) begin
          bit [23:0] row = 24'(5000 + 100 * n + 10 * s + 1000 * r);
          ndb_job_pred p = pred_for(6, row, 0, 0, lba[0], payload_app_tag(pages[0]), 16'hFFFF);
          ndb_outcome o;
          string order;
          p.rounds_used = 0;
          p.deepest = 4;
          flash.write_page(6, row, 0, pages[0], pages[1], pages[2]);
          o = dry_ladder(p, order);
          if (o.kind == O_OUTPUT) tally[o.sense]++;
          else tally[5]++;
          if (o.kind == O_OUTPUT && o.sense == 4) $display("    soft4 ladder:%s", order);
        end
        $display("sigma %4.1f retention %4.1f: hard %0d soft2 %0d soft3 %0d soft4 %0d failed %0d",
                 sigmas[s], retention[r], tally[1], tally[2], tally[3], tally[4], tally[5]);
      end
    end
  endtask

  // Page bit by state and state boundaries of each page type, from the page table
  string page_bits[3] = '{"11110000", "11000011", "10011001"};
  int page_thresholds[3] = '{1, 2, 4};
  int page_boundaries[3][4] = '{'{4, 0, 0, 0}, '{2, 6, 0, 0}, '{1, 3, 5, 7}};
  string qlc_page_bits[4] = '{
      "1000110000011111",
      "1110000110000111",
      "1111100000110001",
      "1100000011111100"
  };

  // TLC code as the NAND model held it before it had QLC dies, state by
  // {lower, middle, upper} bits, which the TLC tests were written against
  int tlc_state_of_bits[8] = '{5, 4, 6, 7, 2, 3, 1, 0};

  // Retention and sigma of the per-threshold figures, and the per-threshold
  // entry of a TLC upper page that follows the drift of boundaries 1, 3, 5, 7
  localparam real THRESHOLD_RETENTION = 64.0;
  localparam real THRESHOLD_SIGMA = 10.0;
  localparam int THRESHOLD_ENTRY[4] = '{-5, -23, -41, -59};

  // Hard decoder limit on the raw bit error rate
  localparam real HARD_LIMIT = 0.0036;

  function automatic string cell_bits(bit qlc, int page);
    return qlc ? qlc_page_bits[page] : page_bits[page];
  endfunction

  // Read thresholds of a page, at the states where its bit changes
  function automatic void bit_boundaries(bit qlc, int page, output int boundaries[$]);
    string bits = cell_bits(qlc, page);
    boundaries.delete();
    for (int s = 1; s < bits.len(); s++) if (bits[s] != bits[s-1]) boundaries.push_back(s);
  endfunction

  // Voltage of a state boundary at offset 0, in DAC steps
  function automatic int boundary_steps(bit qlc, int b);
    return qlc ? 40 * (b - 1) : 80 * (b - 1);
  endfunction

  // Threshold voltage of a cell after retention, in eighths of a step
  function automatic int drifted_vt(ndb_wordline wl, int n, real retention);
    real top_state = wl.qlc ? 15.0 : 7.0;
    int  s = wl.state[n];
    return wl.vt[n] + int'($floor(-retention * real'(s) * VT_SCALE / top_state + 0.5));
  endfunction

  // Read thresholds of a page at their offsets, in eighths of a step
  function automatic void page_edges(bit qlc, int page, int offsets[4], output int edges[$]);
    int boundaries[$];
    bit_boundaries(qlc, page, boundaries);
    edges.delete();
    foreach (boundaries[k])
    edges.push_back((boundary_steps(qlc, boundaries[k]) + offsets[k]) * VT_SCALE);
  endfunction

  // Ones count and raw bit errors of a hard read, computed from the programmed
  // states and the drift of the profile without the NAND model's read
  function automatic void expected_read(ndb_wordline wl, int page, int offsets[4], real retention,
                                        output int unsigned ones, output int unsigned errors);
    string bits = cell_bits(wl.qlc, page);
    int boundaries[$];
    int edges[$];
    ones   = 0;
    errors = 0;
    bit_boundaries(wl.qlc, page, boundaries);
    page_edges(wl.qlc, page, offsets, edges);
    for (int n = 0; n < CW_BITS; n++) begin
      int s = wl.state[n];
      int v = drifted_vt(wl, n, retention);
      int region = 0;
      int read_state;
      bit read_bit;
      foreach (edges[k]) if (v >= edges[k]) region++;
      read_state = (region == 0) ? 0 : boundaries[region-1];
      read_bit   = bits[read_state] == "1";
      ones += read_bit;
      errors += read_bit != (bits[s] == "1");
    end
  endfunction

  // Planes of a read computed from the cells: each soft bit is 0 inside its
  // window around the nearest read threshold, windows in eighths of a step
  function automatic void expected_planes(ndb_wordline wl, int page, int offsets[4], real retention,
                                          int sense_count, ref plane_t planes[MAX_PLANES]);
    int no_rise[CW_BITS];
    foreach (no_rise[n]) no_rise[n] = 0;
    expected_raised_planes(wl, page, offsets, retention, sense_count, no_rise, planes);
  endfunction

  // The same with each cell raised by the row above, in eighths of a step
  function automatic void expected_raised_planes(ndb_wordline wl, int page, int offsets[4],
                                                 real retention, int sense_count,
                                                 input int rise[CW_BITS],
                                                 output plane_t planes[MAX_PLANES]);
    int edges  [$];
    int windows[3];
    if (sense_count == 4) windows = wl.qlc ? '{26, 56, 102} : '{51, 112, 205};
    else windows = wl.qlc ? '{32, 64, 0} : '{64, 128, 0};
    page_edges(wl.qlc, page, offsets, edges);
    for (int n = 0; n < CW_BITS; n++) begin
      int v = drifted_vt(wl, n, retention) + rise[n];
      int region = 0;
      int nearest = 32'h7FFF_FFFF;
      foreach (edges[k]) begin
        int distance = (v >= edges[k]) ? v - edges[k] : edges[k] - v;
        if (v >= edges[k]) region++;
        if (distance < nearest) nearest = distance;
      end
      planes[0][n/Z][n%Z] = (region % 2) == 0;
      for (int l = 1; l < MAX_PLANES; l++)
      planes[l][n/Z][n%Z] = (l < sense_count) ? (nearest > windows[l-1]) : 1'b0;
    end
  endfunction

  // Hard read on the NAND model, checked against the independent counts
  function automatic int unsigned model_read(ndb_wordline wl, int page, int offsets[4],
                                             real retention, output int unsigned ones);
    plane_t planes[MAX_PLANES];
    int unsigned errors;
    int unsigned want_ones;
    int unsigned want_errors;
    void'(flash.read(wl.die, wl.row, wl.cw_index, page, offsets, 1, planes));
    ones   = plane_ones(planes[0]);
    errors = flash.hard_errors(wl.die, wl.row, wl.cw_index, page, planes[0]);
    expected_read(wl, page, offsets, retention, want_ones, want_errors);
    if (ones != want_ones || errors != want_errors)
      fail($sformatf(
           "page %0d offsets %0d %0d %0d %0d: %0d ones %0d errors, expected %0d and %0d",
           page,
           offsets[0],
           offsets[1],
           offsets[2],
           offsets[3],
           ones,
           errors,
           want_ones,
           want_errors
           ));
    return errors;
  endfunction

  // Best uniform offset of a page, by a search over every offset
  function automatic int unsigned best_uniform(ndb_wordline wl, int page, real retention,
                                               output int best_offset);
    int unsigned fewest = CW_BITS;
    int unsigned ones;
    best_offset = 0;
    for (int offset = -128; offset <= 127; offset++) begin
      int unsigned errors = model_read(wl, page, flash.uniform(offset), retention, ones);
      if (errors < fewest) begin
        fewest = errors;
        best_offset = offset;
      end
    end
    return fewest;
  endfunction

  // Offset of each read threshold of a page that follows the drift of its boundary
  function automatic offsets_t drift_entry(int page, real retention);
    offsets_t entry = flash.uniform(0);
    for (int k = 0; k < page_thresholds[page]; k++) begin
      int b = page_boundaries[page][k];
      entry[k] = int'($floor(-retention * real'(2 * b - 1) / 14.0 + 0.5));
    end
    return entry;
  endfunction

  function automatic real rate(int unsigned errors);
    return real'(errors) / real'(CW_BITS);
  endfunction

  // Gaussian distribution function, with erfc as Abramowitz and Stegun 7.1.26
  function automatic real gauss_cdf(real x);
    real z = ((x < 0.0) ? -x : x) / $sqrt(2.0);
    real t = 1.0 / (1.0 + 0.3275911 * z);
    real poly = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 +
        t * (-1.453152027 + t * 1.061405429))));
    real tail = 0.5 * poly * $exp(-z * z);
    return (x < 0.0) ? tail : 1.0 - tail;
  endfunction

  // Raw bit error rate of a QLC page from the state distributions, all
  // states equally likely
  function automatic real analytic_rate(int page, offsets_t offsets, real sigma, real erased_sigma,
                                        real retention);
    string bits = qlc_page_bits[page];
    int boundaries[$];
    real edges[$];
    real wrong = 0.0;
    bit_boundaries(1, page, boundaries);
    foreach (boundaries[k]) edges.push_back(real'(boundary_steps(1, boundaries[k]) + offsets[k]));
    for (int s = 0; s < 16; s++) begin
      real centre = ((s == 0) ? -60.0 : 40.0 * s - 20.0) - retention * s / 15.0;
      real spread = (s == 0) ? erased_sigma : sigma;
      for (int region = 0; region <= edges.size(); region++) begin
        real low = (region == 0) ? 0.0 : gauss_cdf((edges[region-1] - centre) / spread);
        real high = (region == edges.size()) ? 1.0 : gauss_cdf((edges[region] - centre) / spread);
        bit  read_bit = (region % 2) == 0;
        if (read_bit != (bits[s] == "1")) wrong += high - low;
      end
    end
    return wrong / 16.0;
  endfunction

  // Reset retry entry e of a QLC page: 2 r b / 15 on a threshold at boundary b
  function automatic offsets_t qlc_reset_entry(int page, int e);
    int r = (e % 2 == 1) ? -4 * ((e + 1) / 2) : 4 * (e / 2);
    offsets_t entry = flash.uniform(0);
    int boundaries[$];
    bit_boundaries(1, page, boundaries);
    foreach (boundaries[k]) entry[k] = int'($floor(2.0 * r * boundaries[k] / 15.0 + 0.5));
    return entry;
  endfunction

  // Reads with one offset per read threshold
  task automatic check_threshold_offsets(const ref payload_t pages[3]);
    bit [3:0] die = 7;
    bit [23:0] row = 24'h000700;
    ndb_wordline wl;
    int unsigned ones_fresh;
    int unsigned ones_zero;
    int unsigned ones;
    int unsigned fewest;
    int unsigned drift_errors;
    int best_offset;
    offsets_t drift;
    plane_t planes[MAX_PLANES];
    plane_t clean[MAX_PLANES];

    // Offsets of thresholds that a page lacks change nothing
    $display("checking that absent thresholds are ignored");
    flash.profile[die] = new(THRESHOLD_SIGMA, 0.0, 0.0);
    flash.write_page(die, row, 0, pages[0], pages[1], pages[2]);
    wl = flash.line(die, row, 0);
    for (int page = 0; page < 2; page++) begin
      offsets_t offsets = flash.uniform(0);
      void'(flash.read(die, row, 0, page, offsets, 3, clean));
      for (int k = flash.thresholds_of(page); k < 4; k++) offsets[k] = rng.range(-128, 127);
      void'(flash.read(die, row, 0, page, offsets, 3, planes));
      for (int l = 0; l < 3; l++)
      for (int w = 0; w < COLUMNS; w++)
      if (planes[l][w] != clean[l][w]) begin
        fail($sformatf("page %0d level %0d changed with the offsets of absent thresholds", page, l
             ));
        break;
      end
    end

    // Retention lowers the ones count of an upper page at offset 0
    $display("checking the upper page ones count under retention %0.1f", THRESHOLD_RETENTION);
    void'(model_read(wl, 2, flash.uniform(0), 0.0, ones_fresh));
    flash.profile[die].retention = THRESHOLD_RETENTION;
    void'(model_read(wl, 2, flash.uniform(0), THRESHOLD_RETENTION, ones_zero));
    $display("  ones at offset 0: %0d fresh, %0d under retention", ones_fresh, ones_zero);
    if (ones_zero >= ones_fresh) fail("retention did not lower the ones count of the upper page");

    // Raising thresholds 0 and 2 adds ones and raising 1 and 3 takes them away
    $display("checking the ones count against each raised threshold");
    for (int k = 0; k < 4; k++) begin
      offsets_t offsets = flash.uniform(0);
      bit adds = (k % 2) == 0;
      offsets[k] = 24;
      void'(model_read(wl, 2, offsets, THRESHOLD_RETENTION, ones));
      $display("  threshold %0d raised by 24: %0d ones against %0d", k, ones, ones_zero);
      if (adds ? (ones <= ones_zero) : (ones >= ones_zero))
        fail($sformatf(
             "raising threshold %0d moved the ones count from %0d to %0d", k, ones_zero, ones));
    end

    // Best uniform offset against the drift entry
    $display("checking uniform against per-threshold offsets");
    fewest = best_uniform(wl, 2, THRESHOLD_RETENTION, best_offset);
    drift = drift_entry(2, THRESHOLD_RETENTION);
    drift_errors = model_read(wl, 2, drift, THRESHOLD_RETENTION, ones);
    $display("  sigma %0.1f retention %0.1f, upper page raw bit error rates:", THRESHOLD_SIGMA,
             THRESHOLD_RETENTION);
    $display("    best uniform offset %0d: %0d errors, %0.5f", best_offset, fewest, rate(fewest));
    $display("    drift entry %0d %0d %0d %0d: %0d errors, %0.5f", drift[0], drift[1], drift[2],
             drift[3], drift_errors, rate(drift_errors));
    foreach (drift[k])
      if (drift[k] != THRESHOLD_ENTRY[k])
        fail($sformatf(
             "threshold %0d of the drift entry is %0d, listed as %0d",
             k,
             drift[k],
             THRESHOLD_ENTRY[k]
             ));
    if (drift_errors >= fewest)
      fail($sformatf(
           "the drift entry gave %0d errors, the best uniform offset %0d", drift_errors, fewest));
    if (rate(fewest) <= 1.5 * HARD_LIMIT)
      fail($sformatf(
           "the best uniform offset reads at %0.5f, not clearly above the hard limit", rate(fewest)
           ));
    if (rate(drift_errors) >= 0.1 * HARD_LIMIT)
      fail($sformatf(
           "the drift entry reads at %0.5f, not far below the hard limit", rate(drift_errors)));
  endtask

  // Best uniform offset and drift entry of an upper page over retention and sigma
  task automatic scan_threshold_offsets(const ref payload_t pages[3]);
    real sigmas[3] = '{6.0, 8.0, 10.0};
    for (int r = 40; r <= 96; r += 8) begin
      foreach (sigmas[s]) begin
        bit [23:0] row = 24'(20000 + 100 * r + s);
        ndb_wordline wl;
        int best_offset;
        int unsigned fewest;
        int unsigned ones;
        int unsigned drift_errors;
        offsets_t drift = drift_entry(2, real'(r));
        flash.profile[8] = new(sigmas[s], real'(r), 0.0);
        flash.write_page(8, row, 0, pages[0], pages[1], pages[2]);
        wl = flash.line(8, row, 0);
        fewest = best_uniform(wl, 2, real'(r), best_offset);
        drift_errors = model_read(wl, 2, drift, real'(r), ones);
        $display("sigma %4.1f retention %0d: uniform %0d at %0.5f, entry %0d %0d %0d %0d at %0.5f",
                 sigmas[s], r, best_offset, rate(fewest), drift[0], drift[1], drift[2], drift[3],
                 rate(drift_errors));
      end
    end
  endtask

  // Retention and sigma of the QLC figures, and the analytic raw bit error
  // rates of QLC pages there, each with the unit of its last digit: the best
  // offset applied to every threshold, and reset entry 9
  localparam real QLC_RETENTION = 44.0;
  localparam real QLC_SIGMA = 6.0;
  localparam real QLC_UNIFORM_RATE[4] = '{0.0111, 0.0331, 0.0336, 0.0549};
  localparam real QLC_UNIFORM_UNIT = 0.0001;
  localparam real QLC_ENTRY9_RATE[4] = '{0.00047, 0.00058, 0.00070, 0.00054};
  localparam real QLC_ENTRY9_UNIT = 0.00001;

  // Deviations of a sampled error count that the checks allow
  localparam real SAMPLE_DEVIATIONS = 4.0;

  // A cell's state follows its data and its noise is its own, so the raw
  // errors of a page are binomial over the codeword's cells at the analytic
  // rate. Four deviations leave a correct model about one failure in 16,000
  // checks: about ±81 errors around 412 at 0.0111, and ±17 around 17 at 0.00047.
  function automatic bit count_fits(int unsigned count, real expected_rate, output real low,
                                    output real high);
    real expected = expected_rate * CW_BITS;
    real spread = SAMPLE_DEVIATIONS * $sqrt(expected * (1.0 - expected_rate));
    low  = expected - spread;
    high = expected + spread;
    return real'(count) >= low && real'(count) <= high;
  endfunction

  function automatic real distance(real a, real b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic string offsets_text(offsets_t offsets);
    return $sformatf("%0d %0d %0d %0d", offsets[0], offsets[1], offsets[2], offsets[3]);
  endfunction

  // Compare payloads in a loop. A compare of whole arrays is unrolled into
  // thousands of terms, which made the self-test's C++ too large to compile.
  function automatic bit same_payload(const ref payload_t a, const ref payload_t b);
    foreach (a[k]) if (a[k] != b[k]) return 0;
    return 1;
  endfunction

  function automatic bit same_planes(const ref plane_t a[MAX_PLANES],
                                     const ref plane_t b[MAX_PLANES]);
    for (int l = 0; l < MAX_PLANES; l++)
    for (int w = 0; w < COLUMNS; w++) if (a[l][w] != b[l][w]) return 0;
    return 1;
  endfunction

  // NAND model errors raised since the last call, expected or not
  function automatic int unsigned take_flash_errors(int unsigned expected, string step);
    int unsigned count = flash.errors.size();
    foreach (flash.errors[k]) $display("  NAND model: %s", flash.errors[k]);
    flash.errors.delete();
    if (count != expected)
      fail($sformatf("%s raised %0d NAND model errors, expected %0d", step, count, expected));
    return count;
  endfunction

  // Page bits, thresholds and Gray property of both cell codes
  task automatic check_cell_codes();
    $display("checking the TLC and QLC cell codes");
    for (int c = 0; c < 2; c++) begin
      bit qlc = c[0];
      int states = qlc ? 16 : 8;
      int pages = qlc ? 4 : 3;
      for (int page = 0; page < 4; page++) begin
        int boundaries[$];
        int ones = 0;
        if (page == pages) begin
          if (flash.thresholds_of_cell(qlc, page) != 0)
            fail($sformatf("TLC page type 3 has %0d thresholds", flash.thresholds_of_cell(qlc, page)
                 ));
          continue;
        end
        bit_boundaries(qlc, page, boundaries);
        if (flash.thresholds_of_cell(qlc, page) != boundaries.size())
          fail($sformatf(
               "%s page type %0d has %0d thresholds in the model, %0d in the page table",
               flash.cell_name(
                   qlc
               ),
               page,
               flash.thresholds_of_cell(
                   qlc, page
               ),
               boundaries.size()
               ));
        foreach (boundaries[k])
        if (flash.boundary_of_cell(qlc, page, k) != boundaries[k])
          fail($sformatf(
               "%s page type %0d threshold %0d at boundary %0d, expected %0d",
               flash.cell_name(
                   qlc
               ),
               page,
               k,
               flash.boundary_of_cell(
                   qlc, page, k
               ),
               boundaries[k]
               ));
        for (int s = 0; s < states; s++) begin
          bit want = cell_bits(qlc, page) [s] == "1";
          ones += want;
          if (flash.page_bit_of_cell(qlc, s, page) != want)
            fail($sformatf(
                 "%s state %0d reads %0d on page type %0d",
                 flash.cell_name(
                     qlc
                 ),
                 s,
                 flash.page_bit_of_cell(
                     qlc, s, page
                 ),
                 page
                 ));
        end
        if (ones != states / 2)
          fail($sformatf("%s page type %0d is 1 in %0d states", flash.cell_name(qlc), page, ones));
        if (cell_bits(qlc, page) [0] != "1")
          fail($sformatf("%s page type %0d reads 0 when erased", flash.cell_name(qlc), page));
      end

      // Neighbouring states differ on one page, and the codes name each state once
      for (int s = 0; s < states; s++) begin
        bit [3:0] bits = flash.bits_of_state[c][s];
        if (flash.state_of_bits[c][bits] != s)
          fail($sformatf(
               "%s state %0d has bits %b, which name state %0d",
               flash.cell_name(
                   qlc
               ),
               s,
               bits,
               flash.state_of_bits[c][bits]
               ));
        if (s > 0 && $countones(bits ^ flash.bits_of_state[c][s-1]) != 1)
          fail($sformatf(
               "%s states %0d and %0d differ on %0d pages",
               flash.cell_name(
                   qlc
               ),
               s - 1,
               s,
               $countones(
                   bits ^ flash.bits_of_state[c][s-1]
               )
               ));
      end
    end
    for (int bits = 0; bits < 8; bits++)
      if (flash.state_of_bits[0][bits] != tlc_state_of_bits[bits])
        fail($sformatf(
             "TLC bits %03b name state %0d, the TLC tests' code has %0d",
             bits,
             flash.state_of_bits[0][bits],
             tlc_state_of_bits[bits]
             ));
    for (int page = 0; page < 3; page++) begin
      if (flash.thresholds_of(page) != page_thresholds[page])
        fail($sformatf("thresholds_of(%0d) is %0d", page, flash.thresholds_of(page)));
      for (int k = 0; k < page_thresholds[page]; k++)
      if (flash.boundary_of(page, k) != page_boundaries[page][k])
        fail($sformatf("boundary_of(%0d, %0d) is %0d", page, k, flash.boundary_of(page, k)));
    end
  endtask

  // Programming, reads and errors of QLC dies
  task automatic check_qlc(const ref payload_t pages[3]);
    payload_t qlc_pages[4];
    bit [31:0] words[PAYLOAD_BYTES/4];
    bit [23:0] row = 24'h000900;
    plane_t planes[MAX_PLANES];
    plane_t want[MAX_PLANES];
    ndb_wordline wl;
    ndb_channel_model chan;
    for (int t = 0; t < 3; t++) qlc_pages[t] = pages[t];
    rng.fill_words(words);
    payload_fill(words, qlc_pages[3], {rng.u32(), rng.u32()}, 16'(rng.u32()));

    check_cell_codes();

    // Cell type at write time
    $display("checking the cell type of QLC writes");
    flash.profile[9] = new(0.0, 0.0, 0.0);
    flash.profile[9].erased_sigma = 0.0;
    flash.write_page4(9, row, 0, qlc_pages[0], qlc_pages[1], qlc_pages[2], qlc_pages[3]);
    void'(take_flash_errors(1, "write_page4 on a TLC die"));
    if (flash.has_line(9, row, 0)) fail("write_page4 on a TLC die wrote a line");
    flash.profile[9].qlc = 1;
    flash.write_page4(9, row, 0, qlc_pages[0], qlc_pages[1], qlc_pages[2], qlc_pages[3]);
    void'(take_flash_errors(0, "write_page4 on a QLC die"));
    wl = flash.line(9, row, 0);
    if (wl == null || !wl.qlc || wl.pages() != 4) fail("write_page4 left no QLC line");
    flash.write_page(9, row, 0, pages[0], pages[1], pages[2]);
    void'(take_flash_errors(1, "write_page on a QLC die"));
    if (flash.line(9, row, 0) != wl) fail("write_page on a QLC die replaced the line");
    if (wl == null) return;
    foreach (qlc_pages[t])
      if (!same_payload(wl.payload[t], qlc_pages[t])) fail($sformatf("QLC payload %0d differs", t));

    // A noiseless QLC die reads every page exactly
    $display("checking noiseless QLC reads");
    for (int page = 0; page < 4; page++) begin
      int offsets[3] = '{0, -12, 12};
      plane_t expect_cw;
      payload_encode(qlc_pages[page], expect_cw);
      foreach (offsets[k]) begin
        void'(flash.read(9, row, 0, page, flash.uniform(offsets[k]), 4, planes));
        for (int w = 0; w < COLUMNS; w++) begin
          if (planes[0][w] != expect_cw[w]) begin
            fail($sformatf("QLC page %0d offset %0d column %0d differs", page, offsets[k], w));
            break;
          end
        end
        if (offsets[k] == 0 && plane_ones(planes[3]) != CW_BITS)
          fail($sformatf("a noiseless QLC cell of page %0d fell inside a four-level window", page));
        void'(flash.read(9, row, 0, page, flash.uniform(offsets[k]), 3, planes));
        if (offsets[k] == 0 && plane_ones(planes[2]) != CW_BITS)
          fail($sformatf("a noiseless QLC cell of page %0d fell inside the delta2 window", page));
      end
      if (flash.hard_errors(9, row, 0, page, expect_cw) != 0)
        fail($sformatf("hard errors of QLC page %0d against its own codeword", page));
    end

    // Reads of a line keep its cell type when the profile changes
    flash.profile[9].qlc = 0;
    if (!flash.read(9, row, 0, 3, flash.uniform(0), 1, planes))
      fail("a QLC line stopped reading page type 3 when its die's profile turned TLC");
    else if (flash.hard_errors(9, row, 0, 3, planes[0]) != 0)
      fail("a QLC line read as TLC after its die's profile turned TLC");
    void'(take_flash_errors(0, "a QLC line read under a TLC profile"));
    flash.profile[9].qlc = 1;

    // Page type 3 of a TLC line
    if (flash.read(7, 24'h000700, 0, 3, flash.uniform(0), 1, planes))
      fail("a TLC line returned page type 3");
    void'(flash.hard_errors(7, 24'h000700, 0, 3, planes[0]));
    void'(take_flash_errors(1, "hard errors of page type 3 of a TLC line"));

    // Ones count and planes of a fresh noisy die, against the cells
    $display("checking a fresh QLC die");
    flash.profile[10] = new();
    flash.profile[10].qlc = 1;
    flash.write_page4(10, row, 0, qlc_pages[0], qlc_pages[1], qlc_pages[2], qlc_pages[3]);
    wl = flash.line(10, row, 0);
    for (int page = 0; page < 4; page++) begin
      int unsigned ones;
      int unsigned errors_seen = model_read(wl, page, flash.uniform(0), 0.0, ones);
      real half = real'(CW_BITS) / 2.0;
      real spread = 5.0 * $sqrt(real'(CW_BITS)) / 2.0;

      // Random data gives each bit 1 at one half, so the ones count is binomial
      $display("  page %0d at offset 0: %0d ones, %0d errors", page, ones, errors_seen);
      if (real'(ones) < half - spread || real'(ones) > half + spread)
        fail($sformatf(
             "QLC page %0d reads %0d ones at offset 0, not within %0.0f of %0.0f",
             page,
             ones,
             spread,
             half
             ));
      for (int sense = 1; sense <= 4; sense++) begin
        offsets_t offsets;
        foreach (offsets[k]) offsets[k] = rng.range(-6, 6);
        void'(flash.read(10, row, 0, page, offsets, sense, planes));
        expected_planes(wl, page, offsets, 0.0, sense, want);
        if (!same_planes(planes, want))
          fail($sformatf(
               "QLC page %0d sense count %0d offsets %0d %0d %0d %0d: planes differ",
               page,
               sense,
               offsets[0],
               offsets[1],
               offsets[2],
               offsets[3]
               ));
      end
    end

    // Erased QLC lines with strays on each page type
    $display("checking erased QLC pages");
    for (int page = 0; page < 4; page++) begin
      bit [23:0] erased_row = 24'(row + 16 + page);
      int stray = 40 + page;
      flash.erase(9, erased_row, 0, page, stray);
      wl = flash.line(9, erased_row, 0);
      if (wl == null || !wl.qlc || !wl.erased) begin
        fail($sformatf("erase with strays on page type %0d left no erased QLC line", page));
        continue;
      end
      void'(flash.read(9, erased_row, 0, page, flash.uniform(rng.range(-12, 12)), 1, planes));
      if (CW_BITS - plane_ones(planes[0]) != stray)
        fail($sformatf(
             "erased QLC page %0d reads %0d zeros, %0d strays placed",
             page,
             CW_BITS - plane_ones(
                 planes[0]
             ),
             stray
             ));
      for (int k = 0; k < PAYLOAD_BYTES; k++)
      if (wl.payload[3][k] != 8'hFF) begin
        fail("an erased QLC line holds a top payload other than all ones");
        break;
      end
    end
    void'(take_flash_errors(0, "erase of QLC lines"));

    // QLC stripe: every page type of the members XORs to zero
    $display("checking a QLC stripe");
    begin
      payload_t data[16][4];
      payload_t sum;
      bit [15:0] dies = 16'hF000;
      bit [23:0] stripe_row = 24'h000A00;
      for (int d = 12; d < 15; d++) begin
        flash.profile[d] = new();
        flash.profile[d].qlc = 1;
        for (int t = 0; t < 4; t++)
        for (int k = 0; k < PAYLOAD_BYTES; k++) data[d][t][k] = 8'(rng.u32());
      end
      flash.profile[15] = new();
      flash.profile[15].qlc = 1;
      flash.write_stripe4(dies, 15, stripe_row, 1, data);
      void'(take_flash_errors(0, "a QLC stripe"));
      for (int t = 0; t < 4; t++) begin
        flash.stripe_xor(dies, stripe_row, 1, t, sum);
        foreach (sum[k])
        if (sum[k] != 0) begin
          fail($sformatf("QLC stripe page type %0d does not XOR to zero", t));
          break;
        end
        for (int d = 12; d < 15; d++) begin
          ndb_wordline member = flash.line(4'(d), stripe_row, 1);
          if (!same_payload(member.payload[t], data[d][t]))
            fail($sformatf("QLC stripe member %0d page type %0d differs", d, t));
        end
      end

      // A scrambled member spreads over all 16 states and keeps its payload
      flash.scramble(12, stripe_row, 1);
      wl = flash.line(12, stripe_row, 1);
      begin
        int unsigned seen[16] = '{default: 0};
        int distinct = 0;
        for (int n = 0; n < CW_BITS; n++) begin
          if (wl.state[n] < 0 || wl.state[n] > 15) begin
            fail($sformatf("scrambled QLC cell in state %0d", wl.state[n]));
            break;
          end
          seen[wl.state[n]]++;
        end
        foreach (seen[s]) distinct += seen[s] != 0;
        if (distinct != 16) fail($sformatf("a scrambled QLC line uses %0d states", distinct));
        if (!same_payload(wl.payload[3], data[12][3])) fail("scramble changed a QLC payload");
      end
    end

    // Raw bit error rates under retention against the analytic rates
    $display("checking QLC raw bit error rates at sigma %0.1f retention %0.1f", QLC_SIGMA,
             QLC_RETENTION);
    flash.profile[11] = new(QLC_SIGMA, QLC_RETENTION, 0.0);
    flash.profile[11].qlc = 1;
    flash.write_page4(11, row, 0, qlc_pages[0], qlc_pages[1], qlc_pages[2], qlc_pages[3]);
    wl = flash.line(11, row, 0);
    for (int page = 0; page < 4; page++) begin
      offsets_t entry = qlc_reset_entry(page, 9);
      real entry_rate = analytic_rate(page, entry, QLC_SIGMA, 4.0, QLC_RETENTION);
      real uniform_rate = 1.0;
      int uniform_offset = 0;
      int best_offset;
      int unsigned fewest;
      int unsigned entry_errors;
      int unsigned ones;
      real low;
      real high;

      // Analytic figures, from the state distributions alone
      for (int offset = -128; offset <= 127; offset++) begin
        real value = analytic_rate(page, flash.uniform(offset), QLC_SIGMA, 4.0, QLC_RETENTION);
        if (value < uniform_rate) begin
          uniform_rate   = value;
          uniform_offset = offset;
        end
      end
      $display("  page %0d analytic: best uniform offset %0d at %0.5f, entry 9 %s at %0.5f", page,
               uniform_offset, uniform_rate, offsets_text(entry), entry_rate);
      if (distance(uniform_rate, QLC_UNIFORM_RATE[page]) > 0.6 * QLC_UNIFORM_UNIT)
        fail($sformatf(
             "page %0d analytic best uniform rate %0.5f, listed as %0.4f",
             page,
             uniform_rate,
             QLC_UNIFORM_RATE[page]
             ));
      if (distance(entry_rate, QLC_ENTRY9_RATE[page]) > 0.6 * QLC_ENTRY9_UNIT)
        fail($sformatf(
             "page %0d analytic entry 9 rate %0.6f, listed as %0.5f",
             page,
             entry_rate,
             QLC_ENTRY9_RATE[page]
             ));

      // Sampled by the model's reads, each checked against the cells
      fewest = best_uniform(wl, page, QLC_RETENTION, best_offset);
      entry_errors = model_read(wl, page, entry, QLC_RETENTION, ones);
      $display(
          "  page %0d model: best uniform offset %0d, %0d errors at %0.5f; entry 9, %0d at %0.5f",
          page, best_offset, fewest, rate(fewest), entry_errors, rate(entry_errors));
      if (!count_fits(fewest, uniform_rate, low, high))
        fail($sformatf(
             "page %0d best uniform offset gave %0d errors, expected %0.0f to %0.0f",
             page,
             fewest,
             low,
             high
             ));
      if (!count_fits(entry_errors, entry_rate, low, high))
        fail($sformatf(
             "page %0d entry 9 gave %0d errors, expected %0.0f to %0.0f",
             page,
             entry_errors,
             low,
             high
             ));
      for (int sense = 2; sense <= 4; sense++) begin
        void'(flash.read(11, row, 0, page, entry, sense, planes));
        expected_planes(wl, page, entry, QLC_RETENTION, sense, want);
        if (!same_planes(planes, want))
          fail($sformatf(
               "QLC page %0d sense count %0d at entry 9 under retention: planes differ", page, sense
               ));
      end
    end

    // Channel model: cell type, page kind and offsets of requests
    $display("checking the channel model's QLC request checks");
    chan = new(null, flash, seed);
    begin
      // Die, row, cell type, page type, offsets of thresholds 0 to 3, and
      // whether the channel model must refuse the request
      int cases[9][9] = '{
          '{11, 'h900, 1, 3, -5, -21, -37, 0, 0},
          '{11, 'h900, 1, 3, -5, -21, -37, 2, 1},
          '{11, 'h900, 1, 0, -3, -11, -16, -29, 0},
          '{11, 'h900, 0, 0, -3, 0, 0, 0, 1},
          '{11, 'h900, 1, 1, 0, 0, 0, 0, 0},
          '{7, 'h700, 1, 2, 4, 4, 4, 4, 1},
          '{7, 'h700, 0, 3, 0, 0, 0, 0, 1},
          '{7, 'h700, 0, 0, 4, 1, 0, 0, 1},
          '{7, 'h700, 0, 2, 4, 4, 4, 4, 0}
      };
      foreach (cases[c]) begin
        ndb_read_req req = new();
        int unsigned errors_before = chan.errors.size();
        bit refused;
        req.tag = 8'(c);
        req.die = 4'(cases[c][0]);
        req.row = 24'(cases[c][1]);
        req.cw_index = 0;
        req.qlc = cases[c][2] != 0;
        req.page_type = 2'(cases[c][3]);
        foreach (req.offsets[k]) req.offsets[k] = byte'(cases[c][4+k]);
        req.sense_count = 1;
        chan.check_cell_fields(req);
        refused = chan.errors.size() != errors_before;
        $display("  die %0d %s page type %0d offsets %0d %0d %0d %0d: %s", req.die,
                 flash.cell_name(req.qlc), req.page_type, cases[c][4], cases[c][5], cases[c][6],
                 cases[c][7], refused ? chan.errors[$] : "accepted");
        if (refused != (cases[c][8] != 0))
          fail($sformatf("channel model %s request case %0d", refused ? "refused" : "accepted", c));
      end

      // A round reads with all four offsets of its request
      for (int page = 0; page < 4; page++) begin
        ndb_read_req req = new();
        offsets_t entry = qlc_reset_entry(page, 9);
        int unsigned errors_before = chan.errors.size();
        req.tag = 8'(16 + page);
        req.die = 11;
        req.row = row;
        req.cw_index = 0;
        req.qlc = 1;
        req.page_type = 2'(page);
        foreach (req.offsets[k]) req.offsets[k] = byte'(entry[k]);
        req.sense_count = 4;
        req.time_sent   = 0;
        chan.start_round(req, 1);
        expected_planes(flash.line(11, row, 0), page, entry, QLC_RETENTION, 4, want);
        if (!same_planes(chan.rounds[$].log.planes, want))
          fail($sformatf(
               "channel round of QLC page %0d read other planes than its offsets give", page));
        if (chan.errors.size() != errors_before)
          fail($sformatf("channel round of QLC page %0d: %s", page, chan.errors[$]));
      end
    end
    void'(take_flash_errors(0, "the QLC checks"));
  endtask

  // Neighbor read: spacing of two state means in DAC steps by cell type, the
  // middle boundary that sorts the row above into classes, and the parity
  // boundaries of page kinds 0 to 6, 0 ending a short list
  localparam int STATE_SPACING[2] = '{80, 40};
  localparam int MIDDLE_STATE[2] = '{4, 8};
  localparam int PARITY_BOUNDARIES[7][3] = '{
      '{0, 0, 0},
      '{4, 0, 0},
      '{2, 4, 6},
      '{3, 5, 9},
      '{5, 8, 11},
      '{8, 11, 14},
      '{5, 11, 0}
  };
  localparam real NEIGHBOR_COUPLING = 0.05;
  localparam real NEIGHBOR_RETENTION = 24.0;
  localparam int NEIGHBOR_TAG_BASE = 'h40;

  // TUSER of the neighbor and parity planes
  localparam int PLANE_NEIGHBOR_TUSER = 4;
  localparam int PLANE_PARITY_TUSER = 5;

  // Cell type, page, sense count, neighbor flag, fault, fault plane, TUSER
  // sent, and the outcome the block must see
  typedef struct {
    bit qlc;
    int page;
    int sense;
    bit neighbor;
    fault_e fault;
    int level;
    int tuser;
    int unsigned status;
  } port_case_t;

  // Cell type, page, sigma, offset, share of high neighbors in thousandths
  // (-1 for none), and the coupling
  typedef struct {
    bit qlc;
    int page;
    real sigma;
    int offset;
    int high;
    real coupling;
  } rate_case_t;

  // Rise of a cell whose neighbor sits in a state, in eighths of a step
  function automatic int neighbor_rise(bit qlc, int state, real coupling);
    return int'($floor(coupling * real'(state * STATE_SPACING[qlc] * VT_SCALE) + 0.5));
  endfunction

  // Rise of every cell of a line from the line above, or none
  function automatic void rise_from(ndb_wordline above, real coupling, output int rise[CW_BITS]);
    for (int n = 0; n < CW_BITS; n++)
    rise[n] = (above == null) ? 0 : neighbor_rise(above.qlc, above.state[n], coupling);
  endfunction

  function automatic int page_kind(bit qlc, int page);
    return qlc ? 3 + page : page;
  endfunction

  // Parity of a state from the parity boundaries: 1 with an even count at or below it
  function automatic bit parity_of_state(int kind, int state);
    int below = 0;
    foreach (PARITY_BOUNDARIES[kind][k])
    if (PARITY_BOUNDARIES[kind][k] != 0 && PARITY_BOUNDARIES[kind][k] <= state) below++;
    return (below % 2) == 0;
  endfunction

  // Parity of a state by its nearest read threshold, the centre of state s
  // lying at s + 1/2 in units of boundaries and a tie going to the lower one
  function automatic bit nearest_threshold_even(bit qlc, int page, int state);
    int boundaries[$];
    int best = 0;
    int best_distance = 32'h7FFF_FFFF;
    bit_boundaries(qlc, page, boundaries);
    foreach (boundaries[k]) begin
      int distance = (2 * state + 1 > 2 * boundaries[k]) ? 2 * state + 1 - 2 * boundaries[k] :
          2 * boundaries[k] - 2 * state - 1;
      if (distance < best_distance) begin
        best_distance = distance;
        best = k;
      end
    end
    return (best % 2) == 0;
  endfunction

  // Neighbor plane computed from the cells of the row above and its own rise
  function automatic void direct_neighbor(ndb_wordline above, int above_rise[CW_BITS],
                                          real retention, output plane_t plane);
    for (int n = 0; n < CW_BITS; n++) begin
      if (above == null) plane[n/Z][n%Z] = 1'b1;
      else
        plane[n/Z][n%Z] = drifted_vt(above, n, retention) + above_rise[n] <
            boundary_steps(above.qlc, MIDDLE_STATE[above.qlc]) * VT_SCALE;
    end
  endfunction

  // Parity plane computed from the cells of the page and their rise
  function automatic void direct_parity(ndb_wordline wl, int page, int rise[CW_BITS],
                                        real retention, output plane_t plane);
    int kind = page_kind(wl.qlc, page);
    for (int n = 0; n < CW_BITS; n++) begin
      int v = drifted_vt(wl, n, retention) + rise[n];
      int below = 0;
      foreach (PARITY_BOUNDARIES[kind][k])
      if (PARITY_BOUNDARIES[kind][k] != 0 &&
          v >= boundary_steps(wl.qlc, PARITY_BOUNDARIES[kind][k]) * VT_SCALE)
        below++;
      plane[n/Z][n%Z] = (below % 2) == 0;
    end
  endfunction

  function automatic int unsigned plane_differences(const ref plane_t a, const ref plane_t b);
    int unsigned count = 0;
    for (int w = 0; w < COLUMNS; w++) count += $countones(a[w] ^ b[w]);
    return count;
  endfunction

  function automatic int unsigned plane_zeros(const ref plane_t plane);
    return CW_BITS - plane_ones(plane);
  endfunction

  // Random payloads for the pages of a line of either cell type
  function automatic void random_pages(output payload_t pages[4]);
    bit [31:0] words[PAYLOAD_BYTES/4];
    for (int t = 0; t < 4; t++) begin
      rng.fill_words(words);
      payload_fill(words, pages[t], {rng.u32(), rng.u32()}, 16'(rng.u32()));
    end
  endfunction

  function automatic void write_line(bit [3:0] die, bit [23:0] row, payload_t pages[4]);
    if (flash.profile[die].qlc)
      flash.write_page4(die, row, 0, pages[0], pages[1], pages[2], pages[3]);
    else flash.write_page(die, row, 0, pages[0], pages[1], pages[2]);
  endfunction

  // The parity boundaries of the specification against its nearest-threshold
  // rule, and the model's boundaries against both
  task automatic check_parity_rule();
    $display("checking the parity boundaries of every page kind");
    for (int c = 0; c < 2; c++) begin
      bit qlc = c[0];
      for (int page = 0; page < (qlc ? 4 : 3); page++) begin
        int kind = page_kind(qlc, page);
        int model_boundaries[$];
        int listed = 0;
        flash.parity_boundaries(qlc, page, model_boundaries);
        foreach (PARITY_BOUNDARIES[kind][k]) if (PARITY_BOUNDARIES[kind][k] != 0) listed++;
        if (model_boundaries.size() != listed)
          fail($sformatf("page kind %0d has %0d parity boundaries in the model, %0d listed", kind,
                         model_boundaries.size(), listed));
        foreach (model_boundaries[k])
        if (k < listed && model_boundaries[k] != PARITY_BOUNDARIES[kind][k])
          fail($sformatf("page kind %0d parity boundary %0d at %0d, listed at %0d", kind, k,
                         model_boundaries[k], PARITY_BOUNDARIES[kind][k]));
        for (int s = 0; s < (qlc ? 16 : 8); s++)
        if (parity_of_state(kind, s) != nearest_threshold_even(qlc, page, s))
          fail($sformatf("page kind %0d state %0d: listed parity %0d, nearest threshold gives %0d",
                         kind, s, parity_of_state(kind, s), nearest_threshold_even(qlc, page, s)));
      end
    end
  endtask

  // Neighbor and parity planes and coupled reads of every page kind, against
  // the cells; rows n, n + 1 and n + 2 written in order, so that n + 1 is
  // raised by n + 2 as well
  task automatic check_neighbor_senses();
    for (int c = 0; c < 2; c++) begin
      bit qlc = c[0];
      bit [3:0] die = qlc ? 4'd13 : 4'd12;
      bit [23:0] row = 24'h00A010;
      payload_t lines[3][4];
      ndb_wordline wl[3];
      int rise[2][CW_BITS];
      plane_t neighbor;
      plane_t parity;
      plane_t want;
      plane_t planes[MAX_PLANES];
      plane_t want_planes[MAX_PLANES];
      int unsigned raised_cells = 0;
      $display("checking the neighbor and parity planes of %s pages, coupling %0.2f",
               flash.cell_name(qlc), NEIGHBOR_COUPLING);
      flash.profile[die] = new(qlc ? 6.0 : 12.0, NEIGHBOR_RETENTION, 0.0, NEIGHBOR_COUPLING);
      flash.profile[die].qlc = qlc;
      for (int r = 0; r < 3; r++) begin
        random_pages(lines[r]);
        write_line(die, row + 24'(r), lines[r]);
        wl[r] = flash.line(die, row + 24'(r), 0);
      end
      rise_from(wl[1], NEIGHBOR_COUPLING, rise[0]);
      rise_from(wl[2], NEIGHBOR_COUPLING, rise[1]);
      if (neighbor_rise(0, 1, NEIGHBOR_COUPLING) != 4 * VT_SCALE)
        fail($sformatf("coupling %0.2f raises a TLC cell by %0d eighths for each state",
                       NEIGHBOR_COUPLING, neighbor_rise(0, 1, NEIGHBOR_COUPLING)));
      foreach (rise[0][n]) raised_cells += rise[0][n] != 0;
      for (int page = 0; page < (qlc ? 4 : 3); page++) begin
        int kind = page_kind(qlc, page);
        int unsigned differ;
        offsets_t offsets = flash.uniform(rng.range(-12, 12));
        if (!flash.read_neighbor(die, row, 0, page, neighbor, parity))
          fail($sformatf("no neighbor planes of page kind %0d", kind));
        direct_neighbor(wl[1], rise[1], NEIGHBOR_RETENTION, want);
        differ = plane_differences(neighbor, want);
        $display("  page kind %0d: neighbor plane %0d zeros, %0d bits off the cells", kind,
                 plane_zeros(neighbor), differ);
        if (differ != 0)
          fail($sformatf("page kind %0d neighbor plane differs in %0d bits", kind, differ));
        direct_parity(wl[0], page, rise[0], NEIGHBOR_RETENTION, want);
        differ = plane_differences(parity, want);
        $display("  page kind %0d: parity plane %0d zeros, %0d bits off the cells", kind,
                 plane_zeros(parity), differ);
        if (differ != 0)
          fail($sformatf("page kind %0d parity plane differs in %0d bits", kind, differ));
        if (kind == 0 && plane_ones(parity) != CW_BITS)
          fail("the parity plane of a TLC lower page is not all ones");
        if (kind != 0 && (plane_zeros(parity) < CW_BITS / 8 || plane_ones(parity) < CW_BITS / 8))
          fail($sformatf("page kind %0d parity plane has %0d ones", kind, plane_ones(parity)));

        // Reads of the raised page at every sense count
        for (int sense = 1; sense <= 4; sense++) begin
          void'(flash.read(die, row, 0, page, offsets, sense, planes));
          expected_raised_planes(wl[0], page, offsets, NEIGHBOR_RETENTION, sense, rise[0],
                                 want_planes);
          if (!same_planes(planes, want_planes))
            fail($sformatf(
                 "page kind %0d sense count %0d: raised read differs from the cells", kind, sense));
        end
      end
      if (raised_cells < CW_BITS / 2)
        fail($sformatf(
             "only %0d cells of the %s page are raised", raised_cells, flash.cell_name(qlc)));

      // Noiseless cells: classes by state and parity by the nearest threshold.
      // Coupling stays off, because a raise of up to 0.75 of a QLC state
      // spacing moves a cell past the parity boundary above it.
      flash.profile[die] = new(0.0, 0.0, 0.0, 0.0);
      flash.profile[die].erased_sigma = 0.0;
      flash.profile[die].qlc = qlc;
      for (int r = 0; r < 2; r++) begin
        write_line(die, row + 24'h100 + 24'(r), lines[r]);
        wl[r] = flash.line(die, row + 24'h100 + 24'(r), 0);
      end
      for (int page = 0; page < (qlc ? 4 : 3); page++) begin
        int unsigned wrong_class = 0;
        int unsigned wrong_parity = 0;
        void'(flash.read_neighbor(die, row + 24'h100, 0, page, neighbor, parity));
        for (int n = 0; n < CW_BITS; n++) begin
          wrong_class += neighbor[n/Z][n%Z] != (wl[1].state[n] < MIDDLE_STATE[qlc]);
          wrong_parity += parity[n/Z][n%Z] != nearest_threshold_even(qlc, page, wl[0].state[n]);
        end
        if (wrong_class != 0 || wrong_parity != 0)
          fail($sformatf("noiseless page kind %0d: %0d classes and %0d parities wrong",
                         page_kind(qlc, page), wrong_class, wrong_parity));
      end
    end
  endtask

  // Erased and absent rows above, the program order, and coupling 0
  task automatic check_neighbor_cases();
    bit [3:0] die = 14;
    payload_t lines[2][4];
    plane_t neighbor;
    plane_t parity;
    plane_t earlier[MAX_PLANES];
    plane_t later[MAX_PLANES];
    plane_t want_planes[MAX_PLANES];
    ndb_wordline wl;
    bit [63:0] rng_state;
    ndb_rng saved_rng;
    random_pages(lines[0]);
    random_pages(lines[1]);
    for (int c = 0; c < 2; c++) begin
      bit qlc = c[0];
      bit [23:0] row = 24'h00B010 + 24'(c * 'h100);
      int page = qlc ? 3 : 1;
      offsets_t offsets = flash.uniform(0);
      $display("checking erased rows above, program order and coupling 0 on a %s die",
               flash.cell_name(qlc));

      // An absent row above reads all ones, and an erased one its strays
      flash.profile[die] = new(8.0, 0.0, 0.0, NEIGHBOR_COUPLING);
      flash.profile[die].qlc = qlc;
      write_line(die, row, lines[0]);
      rng_state = flash.rng.state;
      void'(flash.read_neighbor(die, row, 0, page, neighbor, parity));
      if (flash.rng.state != rng_state) fail("a neighbor sense drew from the NAND model's stream");
      if (plane_ones(neighbor) != CW_BITS)
        fail($sformatf("neighbor plane of an absent row has %0d zeros", plane_zeros(neighbor)));
      for (int strays = 0; strays <= 65; strays += 65) begin
        flash.erase_neighbor(die, row + 24'd1, 0, strays);
        void'(flash.read_neighbor(die, row, 0, page, neighbor, parity));
        if (plane_zeros(neighbor) != strays)
          fail($sformatf("neighbor plane of an erased row with %0d strays has %0d zeros", strays,
                         plane_zeros(neighbor)));
        void'(flash.read(die, row, 0, page, offsets, 4, later));
        expected_planes(flash.line(die, row, 0), page, offsets, 0.0, 4, want_planes);
        if (!same_planes(later, want_planes))
          fail($sformatf("an erased row above with %0d strays raised the page", strays));
      end

      // A row written above after the page raises it, one written earlier does not
      flash.program_neighbor(die, row, 0);
      void'(flash.read(die, row, 0, page, offsets, 4, later));
      if (same_planes(later, want_planes)) fail("a row programmed above left the page unraised");
      write_line(die, row, lines[0]);
      wl = flash.line(die, row, 0);
      void'(flash.read(die, row, 0, page, offsets, 4, later));
      expected_planes(wl, page, offsets, 0.0, 4, want_planes);
      if (!same_planes(later, want_planes))
        fail("a page programmed after the row above was raised by it");

      // Coupling 0 leaves every sense of the page as it was, and draws the same
      flash.profile[die].coupling = 0.0;
      write_line(die, row + 24'h10, lines[0]);
      for (int p = 0; p < (qlc ? 4 : 3); p++) begin
        plane_t parity_before;
        for (int sense = 1; sense <= 4; sense++) begin
          offsets = flash.uniform(rng.range(-10, 10));
          void'(flash.read(die, row + 24'h10, 0, p, offsets, sense, earlier));
          void'(flash.read_neighbor(die, row + 24'h10, 0, p, neighbor, parity_before));
          if (p == 0 && sense == 1) begin
            saved_rng = new flash.rng;
            write_line(die, row + 24'h11, lines[1]);
            wl = flash.line(die, row + 24'h11, 0);
          end
          void'(flash.read(die, row + 24'h10, 0, p, offsets, sense, later));
          void'(flash.read_neighbor(die, row + 24'h10, 0, p, neighbor, parity));
          if (!same_planes(earlier, later) || plane_differences(parity_before, parity) != 0)
            fail($sformatf("coupling 0: a row above changed page type %0d at sense count %0d", p,
                           sense));
        end
      end
      if (flash.profile[die].coupling != 0.0 || wl.rise[flash.states_of(qlc) - 1] != 0)
        fail("a row written at coupling 0 raises the row below");

      // The same line at coupling 0.05 draws exactly as much from the stream
      begin
        ndb_rng uncoupled = new flash.rng;
        ndb_wordline again;
        int unsigned moved = 0;
        flash.rng = new saved_rng;
        flash.profile[die].coupling = NEIGHBOR_COUPLING;
        write_line(die, row + 24'h11, lines[1]);
        if (flash.rng.state != uncoupled.state || flash.rng.have_spare != uncoupled.have_spare)
          fail("a coupled write drew another count from the NAND model's stream");
        again = flash.line(die, row + 24'h11, 0);
        foreach (again.vt[n]) moved += again.vt[n] != wl.vt[n];
        if (moved != 0) fail($sformatf("a coupled write placed %0d cells elsewhere", moved));
      end
    end
    void'(take_flash_errors(0, "the neighbor checks"));
  endtask

  // Block side of the channel port for the channel checks: it sends queued
  // requests on credits, takes every response and beat, and keeps each
  // transfer as the block would see it
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint now = 0;
  bit port_running = 0;
  ndb_channel_model port_chan;
  ndb_read_req port_queue[$];
  int unsigned port_credits = 0;
  bit [7:0] seen_tid[$];
  int seen_tuser[$];
  int seen_beats[$];
  bit seen_crc_ok[$];
  col_t seen_columns[$];  // every column of every transfer, in turn
  bit [7:0] seen_rsp_tag[$];
  int seen_rsp_status[$];
  bit in_transfer = 0;
  plane_t transfer_plane;
  int transfer_beats;
  bit [31:0] transfer_crc;

  ndb_tb_chan_if port (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always #5 clk = !clk;

  always @(posedge clk) begin
    if (port_running) begin
      now++;
      take_port();
      port_chan.step(now, 1'b1);
      drive_port();
    end
  end

  function automatic void take_port();
    if (port.credit) port_credits++;
    if (port.rsp_valid && port.rsp_ready) begin
      seen_rsp_tag.push_back(port.rsp_tag);
      seen_rsp_status.push_back(int'(port.rsp_status));
    end
    if (port.tvalid && port.tready) begin
      if (!in_transfer) begin
        in_transfer = 1;
        transfer_beats = 0;
        seen_tid.push_back(port.tid);
        seen_tuser.push_back(int'(port.tuser));
      end
      if (transfer_beats < XFER_DATA_BEATS)
        transfer_plane[transfer_beats/2][128*(transfer_beats%2)+:128] = port.tdata;
      else if (transfer_beats == XFER_DATA_BEATS) transfer_crc = port.tdata[31:0];
      transfer_beats++;
      if (port.tlast) begin
        in_transfer = 0;
        seen_beats.push_back(transfer_beats);
        seen_crc_ok.push_back(transfer_beats == XFER_BEATS &&
                              crc32c_plane(transfer_plane) == transfer_crc);
        for (int w = 0; w < COLUMNS; w++) seen_columns.push_back(transfer_plane[w]);
      end
    end
  endfunction

  task automatic drive_port();
    port.rsp_ready <= 1'b1;
    port.tready <= 1'b1;
    if (port_queue.size() != 0 && port_credits != 0) begin
      ndb_read_req req = port_queue.pop_front();
      port_credits--;
      port.req_valid <= 1'b1;
      port.req_tag <= req.tag;
      port.req_die <= req.die;
      port.req_row <= req.row;
      port.req_cw_index <= req.cw_index;
      port.req_page_type <= req.page_type;
      port.req_qlc <= req.qlc;
      foreach (req.offsets[k]) port.req_offsets[8*k+:8] <= req.offsets[k];
      port.req_sense_count <= 3'(req.sense_count);
      port.req_neighbor <= req.neighbor;
    end else begin
      port.req_valid <= 1'b0;
    end
  endtask

  function automatic bit asked_plane(ndb_read_req req, int plane);
    return plane < req.sense_count ||
        (req.neighbor && (plane == PLANE_NEIGHBOR_TUSER || plane == PLANE_PARITY_TUSER));
  endfunction

  // Outcome of a round by the transfer rules, from what the port carried:
  // a plane the round lacks, a repeated plane, a short or long transfer and a
  // bad CRC fail it, in the order they arrive. Order gives the planes taken,
  // and culprit the plane that failed the round or the first one missing.
  function automatic int unsigned judge_round(ndb_read_req req, output int order[$],
                                              output int culprit);
    bit taken[8] = '{default: 0};
    int unsigned count = 0;
    bit response_ok = 0;
    order.delete();
    culprit = -1;
    foreach (seen_tid[i]) begin
      if (seen_tid[i] != req.tag) continue;
      culprit = seen_tuser[i];
      if (!asked_plane(req, culprit)) return ST_LEVEL;
      if (taken[culprit]) return ST_DUP;
      if (seen_beats[i] != XFER_BEATS) return ST_FRAME;
      if (!seen_crc_ok[i]) return ST_CRC;
      taken[culprit] = 1;
      order.push_back(culprit);
      count++;
    end
    culprit = -1;
    foreach (seen_rsp_tag[i]) begin
      if (seen_rsp_tag[i] != req.tag) continue;
      if (seen_rsp_status[i] != 0) return ST_NAND;
      response_ok = 1;
    end
    if (response_ok && count == req.sense_count + (req.neighbor ? 2 : 0)) return ST_OK;
    for (int plane = 7; plane >= 0; plane--)
    if (asked_plane(req, plane) && !taken[plane]) culprit = plane;
    return ST_TIMEOUT;
  endfunction

  // Plane of a tag and TUSER as the port carried it, the first one intact
  function automatic bit seen_plane_of(bit [7:0] tag, int plane, output plane_t data);
    foreach (seen_tid[i])
    if (seen_tid[i] == tag && seen_tuser[i] == plane && seen_crc_ok[i]) begin
      for (int w = 0; w < COLUMNS; w++) data[w] = seen_columns[i*COLUMNS+w];
      return 1;
    end
    return 0;
  endfunction

  // Send one request through the port and wait until the channel model is idle
  task automatic run_round(ndb_read_req req, output ndb_round_log log);
    int unsigned asked = port_chan.requests_seen;
    longint limit = now + 60000;
    port_queue.push_back(req);
    do @(posedge clk); while (now < limit &&
                              (port_queue.size() != 0 || port_chan.requests_seen == asked ||
                               !port_chan.idle()));
    log = null;
    if (now >= limit) fail($sformatf("round of tag %02h still busy after 60,000 cycles", req.tag));
    foreach (port_chan.settled[i])
    if (port_chan.settled[i].req.tag == req.tag) log = port_chan.settled[i];
  endtask

  function automatic ndb_read_req port_request(bit [7:0] tag, bit [3:0] die, bit [23:0] row,
                                               int page, int sense_count, bit neighbor);
    ndb_read_req req = new();
    req.tag = tag;
    req.die = die;
    req.row = row;
    req.cw_index = 0;
    req.page_type = 2'(page);
    req.qlc = flash.profile[die].qlc;
    foreach (req.offsets[k]) req.offsets[k] = 0;
    req.sense_count = sense_count;
    req.neighbor = neighbor;
    return req;
  endfunction

  // Neighbor rounds through the channel model: the planes they carry, the
  // logged flag, the plane order, and every fault on the new planes
  task automatic check_neighbor_channel();
    port_case_t cases[] = '{
        '{0, 1, 3, 1, F_NONE, 0, -1, ST_OK},
        '{1, 2, 4, 1, F_NONE, 0, -1, ST_OK},
        '{0, 0, 1, 0, F_NONE, 0, -1, ST_OK},
        '{0, 2, 3, 1, F_DROP_PLANE, 4, -1, ST_TIMEOUT},
        '{1, 0, 4, 1, F_DROP_PLANE, 5, -1, ST_TIMEOUT},
        '{0, 1, 3, 1, F_DUP_PLANE, 4, -1, ST_DUP},
        '{1, 3, 4, 1, F_DUP_PLANE, 5, -1, ST_DUP},
        '{0, 2, 4, 1, F_CORRUPT_CRC, 4, -1, ST_CRC},
        '{1, 1, 3, 1, F_CORRUPT_CRC, 5, -1, ST_CRC},
        '{0, 1, 3, 0, F_WRONG_LEVEL, 0, 4, ST_LEVEL},
        '{1, 1, 4, 0, F_WRONG_LEVEL, 2, 5, ST_LEVEL},
        '{0, 2, 2, 0, F_EXTRA_PLANE, 0, 4, ST_LEVEL},
        '{1, 3, 4, 0, F_EXTRA_PLANE, 0, 5, ST_LEVEL},
        '{0, 1, 3, 1, F_EXTRA_PLANE, 0, 6, ST_LEVEL},
        '{1, 0, 4, 1, F_WRONG_LEVEL, 4, 7, ST_LEVEL},
        '{0, 2, 4, 1, F_EXTRA_PLANE, 1, -1, ST_LEVEL},
        '{1, 2, 3, 1, F_WRONG_LEVEL, 5, -1, ST_LEVEL}
    };
    bit [23:0] row = 24'h00C010;
    payload_t lines[2][4];
    $display("checking neighbor rounds through the channel model");
    random_pages(lines[0]);
    random_pages(lines[1]);
    for (int c = 0; c < 2; c++) begin
      bit [3:0] die = (c != 0) ? 4'd13 : 4'd12;
      flash.profile[die] = new((c != 0) ? 6.0 : 12.0, 0.0, 0.0, NEIGHBOR_COUPLING);
      flash.profile[die].qlc = c[0];
      write_line(die, row, lines[0]);
      flash.program_neighbor(die, row, 0);
    end
    port_chan = new(port, flash, seed);
    port_chan.round_timeout = 12000;
    port.req_valid = 0;
    port.credit = 0;
    port.rsp_valid = 0;
    port.tvalid = 0;
    port_running = 1;

    foreach (cases[k]) begin
      port_case_t t = cases[k];
      bit [3:0] die = t.qlc ? 13 : 12;
      ndb_read_req req = port_request(8'(NEIGHBOR_TAG_BASE + k), die, row, t.page, t.sense,
                                      t.neighbor);
      ndb_round_log log;
      int order[$];
      int culprit;
      int unsigned seen;
      string round_kind;
      int unsigned errors_before = port_chan.errors.size();
      if (t.fault != F_NONE)
        port_chan.add_fault(t.fault, die, row, 0, 2'(t.page), 1, 0, t.sense, t.level, t.tuser);
      run_round(req, log);
      seen = judge_round(req, order, culprit);
      round_kind = t.neighbor ? "neighbor round" : "round";
      $display("  %s page %0d %s of sense count %0d, %s on plane %0d: %0d on plane %0d, logged %0d",
               flash.cell_name(t.qlc), t.page, round_kind, t.sense, t.fault.name(), t.level, seen,
               culprit, (log == null) ? -1 : int'(log.status));
      if (seen != t.status)
        fail($sformatf(
             "case %0d: the port gives round status %0d, expected %0d", k, seen, t.status));
      if (t.status != ST_OK && culprit != ((t.status == ST_LEVEL) ? t.tuser : t.level) &&
          !(t.status == ST_LEVEL && t.tuser < 0))
        fail($sformatf("case %0d: plane %0d failed the round, expected plane %0d", k, culprit,
                       (t.status == ST_LEVEL) ? t.tuser : t.level));
      if (log == null || log.status != t.status)
        fail($sformatf("case %0d: the channel model logged no round or another status", k));
      if (port_chan.requests.size() == 0 || port_chan.requests[$].neighbor != t.neighbor)
        fail($sformatf("case %0d: the logged request lost its neighbor flag", k));
      if (port_chan.errors.size() != errors_before)
        fail($sformatf("case %0d: channel model error %s", k, port_chan.errors[$]));

      // Planes of a clean round against the cells and the log
      if (t.status == ST_OK) begin
        plane_t data;
        plane_t want;
        plane_t parity;
        ndb_wordline wl = flash.line(die, row, 0);
        ndb_wordline above = flash.line(die, row + 24'd1, 0);
        int rise[CW_BITS];
        int no_rise[CW_BITS];
        foreach (no_rise[n]) no_rise[n] = 0;
        for (int plane = 0; plane < t.sense; plane++)
        if (!seen_plane_of(req.tag, plane, data) || plane_differences(data, log.planes[plane]) != 0)
          fail($sformatf("case %0d: plane %0d on the port is not the logged one", k, plane));
        if (t.neighbor) begin
          rise_from(above, NEIGHBOR_COUPLING, rise);
          direct_neighbor(above, no_rise, 0.0, want);
          if (!seen_plane_of(req.tag, PLANE_NEIGHBOR_TUSER, data) ||
              plane_differences(data, want) != 0)
            fail($sformatf("case %0d: the neighbor plane on the port differs from the cells", k));
          direct_parity(wl, t.page, rise, 0.0, parity);
          if (!seen_plane_of(req.tag, PLANE_PARITY_TUSER, data) ||
              plane_differences(data, parity) != 0)
            fail($sformatf("case %0d: the parity plane on the port differs from the cells", k));
          if (plane_differences(log.neighbor_plane, want) != 0 ||
              plane_differences(log.parity_plane, parity) != 0)
            fail($sformatf("case %0d: the logged neighbor or parity plane differs", k));
        end
      end
    end

    // Plane orders of clean neighbor rounds
    begin
      plane_order_e orders[3] = '{ORDER_ASCENDING, ORDER_DESCENDING, ORDER_SHUFFLED};
      int unsigned unsorted = 0;
      foreach (orders[o]) begin
        port_chan.plane_order = orders[o];
        for (int r = 0; r < 4; r++) begin
          ndb_read_req req = port_request(
              8'(NEIGHBOR_TAG_BASE + 32 + 4 * o + r), 12, row, 2, 3 + r % 2, 1);
          ndb_round_log log;
          int order[$];
          int sorted[$];
          int culprit;
          run_round(req, log);
          if (judge_round(req, order, culprit) != ST_OK)
            fail($sformatf("%s round %0d did not end clean", orders[o].name(), r));
          sorted = order;
          sorted.sort();
          if (orders[o] == ORDER_DESCENDING) sorted.reverse();
          if (orders[o] == ORDER_SHUFFLED) unsorted += order != sorted;
          else if (order != sorted)
            fail($sformatf("%s round %0d came in another order", orders[o].name(), r));
          if (r == 0) begin
            string text = "";
            foreach (order[i]) text = {text, $sformatf(" %0d", order[i])};
            $display("  %s: planes%s", orders[o].name(), text);
          end
        end
      end
      if (unsorted == 0) fail("no shuffled round came out of order");
      port_chan.plane_order = ORDER_READY;
    end

    // A neighbor request of sense count 2 is refused
    begin
      ndb_read_req req = port_request(8'(NEIGHBOR_TAG_BASE + 63), 12, row, 1, 2, 1);
      int unsigned errors_before = port_chan.errors.size();
      port_queue.push_back(req);
      repeat (40) @(posedge clk);
      if (port_chan.errors.size() != errors_before + 1)
        fail("a neighbor request of sense count 2 was not refused");
      else $display("  refused: %s", port_chan.errors[$]);
    end
    port_running = 0;
    void'(take_flash_errors(0, "the neighbor channel checks"));
  endtask

  // Raw bit errors of raised pages against the model's expected rate, which
  // a test uses to choose a die's sigma
  task automatic check_neighbor_rates();
    rate_case_t cases[] = '{
        '{0, 0, 18.0, 14, 500, NEIGHBOR_COUPLING},
        '{0, 0, 18.0, 14, -1, NEIGHBOR_COUPLING},
        '{0, 2, 10.0, 0, 900, NEIGHBOR_COUPLING},
        '{1, 1, 6.0, 6, 500, NEIGHBOR_COUPLING},
        '{1, 3, 6.0, 0, 100, 0.1}
    };
    bit [3:0] die = 15;
    payload_t lines[4];
    $display("checking raw error rates of raised pages against the expected rate");
    random_pages(lines);
    foreach (cases[k]) begin
      rate_case_t c = cases[k];
      bit [23:0] row = 24'h00D010 + 24'(4 * k);
      offsets_t offsets = flash.uniform(c.offset);
      plane_t planes[MAX_PLANES];
      int unsigned errors;
      real expected;
      real low;
      real high;
      flash.profile[die] = new(c.sigma, 0.0, 0.0, c.coupling);
      flash.profile[die].qlc = c.qlc;
      write_line(die, row, lines);
      if (c.high >= 0) flash.program_neighbor(die, row, 0, c.high);
      void'(flash.read(die, row, 0, c.page, offsets, 1, planes));
      errors = flash.hard_errors(die, row, 0, c.page, planes[0]);
      expected = flash.expected_raw_rate(die, c.page, offsets, c.high);
      $display("  %s page %0d sigma %0.1f offset %0d high %0d coupling %0.2f: %0d errors, %0.5f",
               flash.cell_name(c.qlc), c.page, c.sigma, c.offset, c.high, c.coupling, errors,
               expected);
      if (!count_fits(errors, expected, low, high))
        fail($sformatf("case %0d: %0d raw errors, expected %0.0f to %0.0f", k, errors, low, high));
    end
  endtask

  // Neighbor read models
  task automatic check_neighbor();
    check_parity_rule();
    check_neighbor_senses();
    check_neighbor_cases();
    check_neighbor_rates();
    check_neighbor_channel();
  endtask

  task automatic run_all();
    payload_t pages[3];
    bit [63:0] lba[3];
    plane_t planes[MAX_PLANES];
    bit [31:0] words[PAYLOAD_BYTES/4];
    errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_models: seed %0d", seed);
    rng   = new(seed);
    flash = new(seed);
    regs  = new(2, 64, 16, 16);
    model = new(regs);

    // Decoder model tables
    $display("checking the decoder model tables");
    if (model.self_check() != 0) fail("decoder model self-check");
    if (ndb_ref_rebuild_pkg::self_check(flash, model, seed) != 0) fail("rebuild model self-check");
    if (ndb_scoreboard_pkg::retry_branch_self_check(model, flash) != 0)
      fail("retry rewrite branch self-check");

    // Scoreboard counter totals with branches
    $display("checking the counter totals of jobs with branches");
    check_branch_totals();

    // Encoded payloads are codewords
    $display("checking the encoder and payload fields");
    for (int t = 0; t < 3; t++) begin
      lba[t] = {rng.u32(), rng.u32()};
      rng.fill_words(words);
      payload_fill(words, pages[t], lba[t], 16'(rng.u32()));
      if (payload_check(pages[t], lba[t], payload_app_tag(pages[t]), 16'hFFFF) != CHK_PASS)
        fail("payload check");
    end
    begin
      plane_t cw;
      payload_encode(pages[0], cw);
      if (codeword_syndrome(cw) != 0) fail("encoded payload is not a codeword");
      cw[7][3] = !cw[7][3];
      if (codeword_syndrome(cw) == 0) fail("a flipped bit left the syndrome at zero");
    end

    // A noiseless die reads back every page exactly at offset 0 and within the margins
    $display("checking noiseless reads at several offsets");
    flash.profile[0] = new(0.0, 0.0, 0.0);
    flash.profile[0].erased_sigma = 0.0;
    flash.write_page(0, 24'h000100, 1, pages[0], pages[1], pages[2]);
    for (int page = 0; page < 3; page++) begin
      int offsets[3] = '{0, -24, 24};
      for (int k = 0; k < 3; k++) begin
        plane_t expect_cw;
        void'(flash.read(0, 24'h000100, 1, page, flash.uniform(offsets[k]), 3, planes));
        payload_encode(pages[page], expect_cw);
        for (int w = 0; w < COLUMNS; w++) begin
          if (planes[0][w] != expect_cw[w]) begin
            fail($sformatf("page %0d offset %0d column %0d differs", page, offsets[k], w));
            break;
          end
        end
        if (offsets[k] == 0 && plane_ones(planes[2]) != CW_BITS)
          fail("a noiseless cell fell inside the delta2 window");
      end
    end

    // Four-level reads: nested windows, exact on a noiseless die, and the same
    // hard plane as a hard read
    $display("checking four-level reads");
    begin
      plane_t hard_planes[MAX_PLANES];
      int unsigned bin_count[16];
      for (int k = 1; k <= 3; k++) begin
        if (flash.delta4[k] <= 0 || (k > 1 && flash.delta4[k] <= flash.delta4[k-1]))
          fail($sformatf("four-level window %0d of %0d eighths is out of order", k, flash.delta4[k]
               ));
        if (flash.delta4[k] >= AMPLITUDE_STEPS * VT_SCALE)
          fail($sformatf("four-level window %0d reaches a state mean", k));
      end
      void'(flash.read(0, 24'h000100, 1, 1, flash.uniform(0), 4, planes));
      if (plane_ones(planes[3]) != CW_BITS)
        fail("a noiseless cell fell inside a four-level window");
      flash.profile[2] = new(14.0, 8.0, 0.0);
      flash.write_page(2, 24'h000300, 0, pages[0], pages[1], pages[2]);
      void'(flash.read(2, 24'h000300, 0, 1, flash.uniform(-4), 4, planes));
      void'(flash.read(2, 24'h000300, 0, 1, flash.uniform(-4), 1, hard_planes));
      foreach (bin_count[b]) bin_count[b] = 0;
      for (int w = 0; w < COLUMNS; w++) begin
        if (planes[0][w] != hard_planes[0][w]) begin
          fail($sformatf("four-level hard plane differs from a hard read in column %0d", w));
          break;
        end
        if (hard_planes[1][w] != 0 || hard_planes[3][w] != 0)
          fail("a hard read left a soft plane set");
        for (int i = 0; i < Z; i++) bin_count[bin_of(planes, 4, w, i)]++;
      end

      // A wider window flags more cells, so s3 implies s2 and s2 implies s1
      foreach (bin_count[b]) begin
        bit [3:0] code = 4'(b);
        bit nested = (!code[3] || code[2]) && (!code[2] || code[1]);
        if (!nested && bin_count[b] != 0)
          fail($sformatf("%0d cells in bin %0d of nested windows", bin_count[b], b));
      end
      $display(
          "  four-level bins, hard 0 then 1 by soft level 0 to 3: %0d %0d, %0d %0d, %0d %0d, %0d %0d",
          bin_count[0], bin_count[1], bin_count[2], bin_count[3], bin_count[6], bin_count[7],
          bin_count[14], bin_count[15]);
      if (bin_count[14] == 0 || bin_count[15] == 0 || bin_count[0] == 0 || bin_count[6] == 0)
        fail("a noisy four-level read left a level of bin_count empty");
    end

    // Wide reset tables hold the listed four-level defaults
    $display("checking the wide reset tables");
    for (int b = 0; b < 16; b++) begin
      int t = regs.table_index(5, 2, 4);
      int magnitudes[8] = '{1, 4, 13, 7, 13, 13, 13, 13};
      int expected = (b % 2 == 1) ? -magnitudes[b/2] : magnitudes[b/2];
      if (regs.llr_active[t][b] != expected)
        fail($sformatf("wide default entry %0d is %0d", b, regs.llr_active[t][b]));
    end

    // The transfer CRC over the plane bytes matches a plain byte CRC
    $display("checking the transfer CRC");
    begin
      byte unsigned bytes[] = new[XFER_BYTES];
      for (int k = 0; k < XFER_BYTES; k++) bytes[k] = planes[0][k/32][8*(k%32)+:8];
      if (ndb_tb_crc_pkg::crc32c_bytes(bytes) != crc32c_plane(planes[0])) fail("transfer CRC");
    end

    // Reference model: a clean page passes in one iteration with the default llr_table
    $display("checking the reference model on a clean page");
    begin
      ndb_job_pred p = pred_for(0, 24'h000100, 1, 1, lba[1], payload_app_tag(pages[1]), 16'hFFFF);
      ndb_round_log log = read_log(0, 24'h000100, 1, 1, 0);
      ndb_outcome o;
      int llr_table[WIDE_ENTRIES];
      llr_table = regs.llr_active[regs.table_index(0, 1, 1)];
      o = model.decode_round(p, log, llr_table, "active");
      $display("  clean page: %s, iterations %0d, check %0d", o.kind.name(), o.iterations, o.check);
      if (o.kind != O_OUTPUT || o.iterations != 1 || o.check != CHK_PASS)
        fail("clean page prediction");
    end

    // A valid codeword with another reference tag is a miscorrection
    $display("checking the reference-tag miscorrection");
    begin
      payload_t other = pages[2];
      bit [31:0] crc;
      bit [63:0] wrong = lba[2] ^ 64'h0000_0000_0001_0000;
      ndb_job_pred p;
      ndb_round_log log;
      ndb_outcome o;
      int llr_table[WIDE_ENTRIES];
      for (int k = 0; k < 4; k++) other[REF_TAG_OFFSET+k] = wrong[8*(3-k)+:8];
      crc = crc32c_payload(other, CRC_OFFSET);
      for (int k = 0; k < 4; k++) other[CRC_OFFSET+k] = crc[8*k+:8];
      flash.write_page(0, 24'h000200, 2, pages[0], pages[1], other);
      p = pred_for(0, 24'h000200, 2, 2, lba[2], payload_app_tag(other), 16'hFFFF);
      log = read_log(0, 24'h000200, 2, 2, 0);
      llr_table = regs.llr_active[regs.table_index(0, 2, 1)];
      o = model.decode_round(p, log, llr_table, "active");
      $display("  wrong tag: %s, converged %0d, check %0d", o.kind.name(), o.converged, o.check);
      if (o.kind != O_NEXT || !o.converged || o.check != CHK_REF || !o.miscorrection)
        fail("miscorrection prediction");
    end

    // Erased page at and past the threshold
    $display("checking erased pages");
    for (int stray = 63; stray <= 65; stray++) begin
      ndb_job_pred p;
      ndb_round_log log;
      ndb_outcome o;
      int llr_table[WIDE_ENTRIES];
      flash.erase(3, 24'(stray), 0, 1, stray);
      p = pred_for(3, 24'(stray), 0, 1, 0, 0, 0);
      log = read_log(3, 24'(stray), 0, 1, rng.range(-24, 24));
      llr_table = regs.llr_active[regs.table_index(3, 1, 1)];
      if (CW_BITS - plane_ones(log.planes[0]) != stray)
        fail($sformatf("erased page with %0d strays", stray));
      regs.iter_cap = 1;
      o = model.decode_round(p, log, llr_table, "active");
      regs.iter_cap = 31;
      if ((o.kind == O_ERASED) != (stray <= 64))
        fail($sformatf("erased verdict with %0d zeros", stray));
    end

    // Raw error rate and hard decode against the noise of a die
    if ($test$plusargs("calibrate")) begin
      real sigmas[6] = '{8.0, 9.0, 10.0, 11.0, 12.0, 13.0};
      real retention[3] = '{0.0, 16.0, 28.0};
      foreach (retention[r]) begin
        foreach (sigmas[s]) begin
          flash.profile[5] = new(sigmas[s], retention[r], 0.0);
          for (int page = 0; page < 3; page++) begin
            int offsets[4] = '{0, -4, -8, -12};
            string line = $sformatf(
                "sigma %4.1f retention %4.1f page %0d:", sigmas[s], retention[r], page
            );
            bit [23:0] row = 24'(1000 + 10 * s + 100 * r);
            flash.write_page(5, row, 0, pages[0], pages[1], pages[2]);
            foreach (offsets[k]) begin
              ndb_job_pred p = pred_for(
                  5, row, 0, page, lba[page], payload_app_tag(pages[page]), 16'hFFFF
              );
              ndb_round_log log = read_log(5, row, 0, page, offsets[k]);
              ndb_outcome o;
              int llr_table[WIDE_ENTRIES];
              llr_table = regs.llr_active[regs.table_index(5, page, 1)];
              o = model.decode_round(p, log, llr_table, "active");
              line = {
                line,
                $sformatf(
                    "  off %0d: %0d err %s it %0d",
                    offsets[k],
                    flash.hard_errors(
                        5, row, 0, page, log.planes[0]
                    ),
                    o.kind == O_OUTPUT ? "ok" : "fail",
                    o.iterations
                )
              };
            end
            $display("%s", line);
          end
        end
      end
    end

    // Per-threshold reads of an upper page under retention
    check_threshold_offsets(pages);

    check_qlc(pages);

    check_neighbor();

    if ($test$plusargs("ladder4")) calibrate4(pages, lba);
    if ($test$plusargs("thresholds")) scan_threshold_offsets(pages);

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d model errors", errors);
      $fatal(1, "model self-test failed");
    end
  endtask

  initial run_all();

endmodule
