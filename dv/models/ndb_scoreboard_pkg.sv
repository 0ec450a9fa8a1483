// Top-level scoreboard

package ndb_scoreboard_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;
  import ndb_axi_mem_pkg::*;
  import ndb_ref_model_pkg::*;
  import ndb_ref_rebuild_pkg::*;

  // Cycles of one full decoder iteration at one circulant a cycle
  localparam longint ITERATION_CYCLES = 555;
  localparam longint HELD = 64'sh3FFF_FFFF_FFFF_FFFF;

  // Distinct counter totals that the branch choices of a run may reach before
  // the end-of-test check gives up and fails
  localparam int unsigned MAX_CHOICE_TOTALS = 65536;

  // Counters that a job's decode outcomes add to
  typedef enum int {
    TOTAL_DECODES,
    TOTAL_ITERATIONS,
    TOTAL_MISCORRECTIONS,
    TOTAL_ERASED,
    TOTAL_DP_ERRORS,
    TOTAL_REFITS,
    TOTAL_REFIT_SKIPS,
    TOTAL_KINDS
  } total_e;

  // One value for each of those counters
  class ndb_totals;
    longint value[TOTAL_KINDS];

    function new();
      foreach (value[k]) value[k] = 0;
    endfunction

    function void add_outcome(ndb_outcome o);
      if (o.decoded) begin
        value[TOTAL_DECODES]++;
        value[TOTAL_ITERATIONS] += o.iterations;
      end
      if (o.miscorrection) value[TOTAL_MISCORRECTIONS]++;
      if (o.erased) value[TOTAL_ERASED]++;
      if (o.dp_error) value[TOTAL_DP_ERRORS]++;
      if (o.kind == O_OUTPUT && o.soft_decode && !o.refit_none) begin
        if (o.refit_skip) value[TOTAL_REFIT_SKIPS]++;
        else if (o.refit_crc) value[TOTAL_DP_ERRORS]++;
        else value[TOTAL_REFITS]++;
      end
    endfunction

    function ndb_totals plus(ndb_totals other, bit negate = 0);
      ndb_totals sum = new();
      foreach (value[k]) sum.value[k] = negate ? value[k] - other.value[k] : value[k] + other.value[k];
      return sum;
    endfunction

    // Counter of each total that the block counts in one register
    static function counter_e counter_of(total_e kind);
      case (kind)
        TOTAL_MISCORRECTIONS: return CNT_MISCORRECTIONS;
        TOTAL_ERASED:         return CNT_ERASED_PAGES;
        TOTAL_DP_ERRORS:      return CNT_DP_ERRORS;
        TOTAL_REFITS:         return CNT_REFITS;
        TOTAL_REFIT_SKIPS:    return CNT_REFIT_SKIPS;
        default:              return CNT_COUNT;
      endcase
    endfunction

    // Take the totals from the decode and iteration sums and the counters
    function void from_counters(longint decodes, longint iterations,
                                const ref longint counters[CNT_COUNT]);
      value[TOTAL_DECODES] = decodes;
      value[TOTAL_ITERATIONS] = iterations;
      for (int k = TOTAL_MISCORRECTIONS; k < TOTAL_KINDS; k++) begin
        value[k] = counters[counter_of(total_e'(k))];
      end
    endfunction

    // Add the totals to the counters they stand for
    function void add_to_counters(ref longint counters[CNT_COUNT]);
      for (int k = TOTAL_MISCORRECTIONS; k < TOTAL_KINDS; k++) begin
        counters[counter_of(total_e'(k))] += value[k];
      end
    endfunction

    function bit same(ndb_totals other);
      foreach (value[k]) if (value[k] != other.value[k]) return 0;
      return 1;
    endfunction

    function string key();
      string text = "";
      foreach (value[k]) text = {text, $sformatf("%0d,", value[k])};
      return text;
    endfunction

    function string describe();
      return $sformatf(
          "decodes %0d, iterations %0d, miscorrections %0d, erased %0d, data-path errors %0d, refits %0d, refit skips %0d",
          value[TOTAL_DECODES],
          value[TOTAL_ITERATIONS],
          value[TOTAL_MISCORRECTIONS],
          value[TOTAL_ERASED],
          value[TOTAL_DP_ERRORS],
          value[TOTAL_REFITS],
          value[TOTAL_REFIT_SKIPS]
      );
    endfunction
  endclass

  // Branches of one ended job that fit its output but add different totals,
  // kept as differences from the branch that was counted, which is the first
  class ndb_count_choice;
    string     job;
    ndb_totals options[$];
  endclass

  // Plane buffers and read context of one round, each held at least until the cycle given
  typedef struct {
    int     planes;
    bit     soft_round;
    bit     settled;
    longint buffers_until;
    longint context_until;
  } round_hold_t;

  // One read request as sent, with the job that owns it
  typedef struct {
    longint      time_sent;
    int unsigned job_uid;
    longint      accept_time;
    bit [7:0]    tag;
    int          sense_count;
  } sent_request_t;

  // Words 0 to 59 of one escalation report as firmware read them
  typedef bit [31:0] report_t[REPORT_WORDS];

  // What the block showed of a round's outcome
  typedef enum int {
    SHOWN_REQUEST,
    SHOWN_KIND,
    SHOWN_REPORT
  } shown_form_e;

  typedef struct {
    shown_form_e form;
    bit [31:0]   word;
    int          sense;
    bit          neighbor;
    outcome_e    kind;
    int          iterations;
    bit [63:0]   rec;
    string       what;
  } shown_t;

  class ndb_scoreboard;
    ndb_ref_model          ref_model;
    ndb_reg_mirror         regs;
    ndb_nand_model         flash;
    int unsigned           num_jobs;

    ndb_job_pred           jobs                       [        $];
    ndb_job_pred           req_owner[int unsigned];
    longint                expected                   [CNT_COUNT];
    longint                decodes;
    longint                iterations;
    int unsigned           jobs_completed_ok;
    int unsigned           jobs_erased;
    int unsigned           host_errors;
    int unsigned           miscorrections_seen;
    int unsigned           outcome_kinds              [        5];
    int unsigned           soft_outputs;
    int unsigned           refits_applied;
    int unsigned           refits_skipped;
    int unsigned           neighbor_outputs;
    int unsigned           erased_neighbor_outputs;
    int unsigned           ambiguous_resolved;

    // Jobs whose fitting branches differ in their totals
    ndb_count_choice       count_choices              [        $];

    // Completion ring as the block must write it
    int unsigned           cpl_tail;
    bit                    cpl_phase;
    bit            [127:0] ring_written[int unsigned];

    // Slot bookkeeping
    longint                last_end;

    // Cycle count, kept up to date by the environment
    longint                cycle;

    // Resource limits of the build, 0 to leave the check off
    int unsigned           num_pbufs;
    int unsigned           num_ctx;
    round_hold_t           holds[int unsigned];
    int unsigned           soft_hold_requests;
    int unsigned           full_requests;

    // Request history, kept only when a test asks for it
    bit                    keep_requests;
    sent_request_t         sent_log                   [        $];

    // Escalation reports by host tag, the last one of each, kept only when a test asks
    bit                    keep_reports;
    report_t               reports[bit [15:0]];

    int unsigned           error_count;
    string                 first_error;
    bit                    verbose;

    // Stripe rebuild part of the model
    ndb_rb_model           rebuild;

    function new(ndb_ref_model model, ndb_nand_model nand_model, int unsigned jobs_per_build);
      ref_model = model;
      regs = model.regs;
      flash = nand_model;
      num_jobs = jobs_per_build;
      error_count = 0;
      first_error = "";
      num_pbufs = 0;
      num_ctx = 0;
      soft_hold_requests = 0;
      full_requests = 0;
      keep_requests = 0;
      keep_reports = 0;
      soft_outputs = 0;
      refits_applied = 0;
      refits_skipped = 0;
      neighbor_outputs = 0;
      erased_neighbor_outputs = 0;
      verbose = 0;
      rebuild = new(model, nand_model);
      reset();
    endfunction

    // Forget everything in flight, as the block does at reset
    function void reset();
      foreach (jobs[i]) if (jobs[i].state != J_DONE) jobs[i].state = J_DONE;
      foreach (expected[k]) expected[k] = 0;
      req_owner.delete();
      holds.delete();
      decodes = 0;
      iterations = 0;
      cpl_tail = 0;
      cpl_phase = 1;
      ring_written.delete();
      last_end = -1000000;
      count_choices.delete();
      rebuild.reset();
    endfunction

    function void error(string text);
      error_count++;
      if (first_error == "") first_error = text;
      $display("[%0t] ERROR scoreboard: %s", $time, text);
    endfunction

    // Stripe rebuild model findings and counters
    function void drain_rebuild_errors();
      while (rebuild.errors.size() != 0) error({"rebuild: ", rebuild.errors.pop_front()});
      expected[CNT_REBUILDS] = rebuild.rebuilds_done;
      expected[CNT_REBUILD_FAILURES] = rebuild.rebuild_failures;
    endfunction

    function void note(string text);
      if (verbose) $display("[%0t] scoreboard: %s", $time, text);
    endfunction

    function int unsigned live_jobs();
      int unsigned count = 0;
      foreach (jobs[i]) if (jobs[i].state != J_DONE) count++;
      return count;
    endfunction

    // Job port
    function ndb_job_pred job_accepted(ndb_job job, longint now);
      ndb_job_pred p = new();
      ndb_wordline wl = flash.line(job.die, job.row, job.cw_index);
      p.job = job;
      p.qlc = regs.cell_at_accept(job.die, now);
      p.state = J_ROUND;
      p.rounds_used = 0;
      p.reason = 0;
      p.deepest = regs.deepest_read();
      p.may_neighbor = regs.neighbor_allowed(job.row);
      ref_model.start_job(p);
      p.host_error = 0;
      p.slot = (live_jobs() == 0 && now - last_end > 500) ? 0 : -1;
      p.last_activity = now;
      p.data_bursts_pending = 0;
      p.last_data_b = 0;
      foreach (p.rec[r]) begin
        p.rec[r] = 0;
        p.rec_mask[r] = '1;
      end
      if (p.page_illegal()) begin
        p.state  = J_ESCALATE;
        p.reason = ESC_PAGE_TYPE;
        p.has_page = 0;
      end else if (wl == null) begin
        error($sformatf("%s: no page programmed for it", job.describe()));
        p.has_page = 0;
      end else begin
        p.has_page = 1;
        p.stored_payload = wl.payload[job.page_type];
        p.stored_erased = wl.erased;
      end
      if (live_jobs() >= num_jobs)
        error($sformatf("%s accepted while %0d jobs are live", job.describe(), live_jobs()));
      foreach (jobs[i]) begin
        if (jobs[i].state != J_DONE && jobs[i].job.same_page(
                job.die, job.row, job.cw_index, job.page_type
            ))
          error($sformatf("testbench offered two live jobs on one page: %s", job.describe()));
      end
      jobs.push_back(p);
      expected[CNT_ACCEPTED]++;
      note($sformatf("accepted %s as %s", job.describe(), p.qlc ? "QLC" : "TLC"));
      return p;
    endfunction

    // Counter totals as counted so far
    function ndb_totals counted_totals();
      ndb_totals t = new();
      t.from_counters(decodes, iterations, expected);
      return t;
    endfunction

    function void add_totals(ndb_totals t);
      decodes += t.value[TOTAL_DECODES];
      iterations += t.value[TOTAL_ITERATIONS];
      t.add_to_counters(expected);
    endfunction

    // Add an outcome that the block has shown to the totals
    function void count(ndb_job_pred p, ndb_outcome o);
      ndb_totals t = new();
      t.add_outcome(o);
      add_totals(t);
      if (o.miscorrection) miscorrections_seen++;
      outcome_kinds[o.kind]++;
      if (o.kind == O_OUTPUT && o.soft_decode) begin
        soft_outputs++;
        if (o.refit_skip && !o.refit_none) refits_skipped++;
        else if (!o.refit_none && !o.refit_crc) refits_applied++;
      end
      if (o.kind == O_OUTPUT && o.neighbor) begin
        neighbor_outputs++;
        if (o.nbr_erased) erased_neighbor_outputs++;
      end
      if (o.kind == O_OUTPUT) begin
        for (int k = 0; k < CRC_OFFSET; k++) begin
          if (o.decoded_payload[k] != p.stored_payload[k]) begin
            error($sformatf(
                  "%s: decode passed its checks with a payload other than the stored one (byte %0d)",
                  p.job.describe(),
                  k
                  ));
            break;
          end
        end
      end
    endfunction

    // Count the outcomes that waited while a job had more than one branch
    function void count_deferred(ndb_job_pred p);
      foreach (p.deferred[i]) count(p, p.deferred[i]);
      p.deferred.delete();
    endfunction

    // Count and record an outcome that the block has shown
    function void take(ndb_job_pred p, ndb_outcome o);
      count_deferred(p);
      count(p, o);
      ref_model.release_refit(p, o, cycle);
      ref_model.settle_alternate(p, o);
      ref_model.apply(p, o);
      if (o.kind == O_REBUILD) rebuild_started(p, o);
      note_taken(p, o);
    endfunction

    function void note_taken(ndb_job_pred p, ndb_outcome o);
      if (verbose)
        $display(
            "[%0t] scoreboard: %s round %0d -> %s (iter %0d synd %0d check %0d, table %s)",
            $time,
            p.job.describe(),
            p.rounds_used,
            o.kind.name(),
            o.iterations,
            o.synd_weight,
            o.check,
            o.table_name
        );
    endfunction

    // Record one outcome in each branch that the block's output still allows.
    // Counts wait until one branch is left, and the race between a refit and a
    // commit stays open, because either branch can be the one the block took.
    function void take_open(ndb_job_pred p, ndb_job_pred kept[$], ndb_outcome chosen[$]);
      ref_model.release_refit(p, chosen[0], cycle);
      foreach (kept[k]) begin
        kept[k].refit_held = p.refit_held;
        kept[k].deferred.push_back(chosen[k]);
        kept[k].path = {
          kept[k].path, $sformatf(" round %0d %s", kept[k].rounds_used, chosen[k].table_name)
        };
        ref_model.apply(kept[k], chosen[k]);
        note_taken(kept[k], chosen[k]);
      end
      if (chosen[0].kind == O_REBUILD) rebuild_started(p, chosen[0]);
    endfunction

    function bit listed(ndb_job_pred branch, const ref ndb_job_pred list[$]);
      foreach (list[i]) if (list[i] == branch) return 1;
      return 0;
    endfunction

    // The job's own prediction first, then its other branches
    function void branches_of(ndb_job_pred p, ref ndb_job_pred all[$]);
      all.delete();
      all.push_back(p);
      foreach (p.branches[i]) all.push_back(p.branches[i]);
    endfunction

    // Note a branch that the block's output ruled out
    function void drop(ndb_job_pred p, ndb_job_pred branch, string shown);
      string text = $sformatf(
          "branch%s%s dropped by %s",
          branch.path == "" ? " (no earlier choice)" : branch.path,
          branch.candidates.size() == 0 ? "" : {" with", describe_one(branch)},
          shown
      );
      p.dropped.push_back(text);
      note($sformatf("%s: %s", p.job.describe(), text));
    endfunction

    // Keep the branches given, the first as the job's own prediction
    function void keep_branches(ndb_job_pred p, ndb_job_pred kept[$], bit with_state);
      if (kept[0] != p) p.adopt(kept[0], with_state);
      p.branches.delete();
      for (int k = 1; k < kept.size(); k++) p.branches.push_back(kept[k]);
      if (p.branches.size() == 0) count_deferred(p);
    endfunction

    // Settle a job's branches at its completion or report: keep the first
    // that fits, or the job's own prediction to report the mismatch
    function void end_branches(ndb_job_pred p, ndb_job_pred kept[$], string shown);
      ndb_job_pred all[$];
      branches_of(p, all);
      if (kept.size() == 0) kept.push_back(p);
      foreach (all[b]) if (!listed(all[b], kept)) drop(p, all[b], shown);
      if (kept.size() > 1) begin
        ndb_count_choice choice = branch_choice(p, kept);
        if (choice.options.size() > 1) begin
          count_choices.push_back(choice);
          $display(
              "[%0t] scoreboard: %s: %0d branches fit %s and add %0d different totals, all kept for the counter check",
              $time,
              p.job.describe(),
              kept.size(),
              shown,
              choice.options.size()
          );
        end else note($sformatf("%s: %0d branches fit %s", p.job.describe(), kept.size(), shown));
      end
      if (kept[0] != p) p.adopt(kept[0], 0);
      p.branches.delete();
      count_deferred(p);
    endfunction

    // What a branch's waiting outcomes add to the totals
    function ndb_totals branch_totals(ndb_job_pred branch);
      ndb_totals t = new();
      foreach (branch.deferred[i]) t.add_outcome(branch.deferred[i]);
      return t;
    endfunction

    // The distinct totals of the fitting branches, less those of the first,
    // which is the one counted
    function ndb_count_choice branch_choice(ndb_job_pred p, ndb_job_pred kept[$]);
      ndb_count_choice choice = new();
      ndb_totals first = branch_totals(kept[0]);
      choice.job = p.job.describe();
      foreach (kept[k]) begin
        ndb_totals difference = branch_totals(kept[k]).plus(first, 1);
        bit known = 0;
        foreach (choice.options[i]) known |= choice.options[i].same(difference);
        if (!known) choice.options.push_back(difference);
      end
      return choice;
    endfunction

    // Whether the counter totals seen are those of one choice of branch for
    // each job with a choice, and the totals of the choice that fits, or the
    // counted ones if none does
    function bit explain_counts(ndb_totals seen, output ndb_totals chosen);
      ndb_totals counted = counted_totals();
      ndb_totals sums[string];
      ndb_totals zero = new();
      string wanted = seen.plus(counted, 1).key();
      chosen = counted;
      sums[zero.key()] = zero;
      foreach (count_choices[c]) begin
        ndb_totals next[string];
        foreach (sums[k]) begin
          foreach (count_choices[c].options[i]) begin
            ndb_totals sum = sums[k].plus(count_choices[c].options[i]);
            if (!next.exists(sum.key())) next[sum.key()] = sum;
          end
        end
        if (next.num() > MAX_CHOICE_TOTALS) begin
          error($sformatf(
                "the branch choices of %0d jobs reach more than %0d totals, too many to check the counters",
                count_choices.size(),
                MAX_CHOICE_TOTALS
                ));
          return 0;
        end
        sums = next;
      end
      if (!sums.exists(wanted)) return 0;
      chosen = counted.plus(sums[wanted]);
      return 1;
    endfunction

    // The totals' choices, for a failure message
    function string describe_choices();
      string text = "";
      foreach (count_choices[c]) begin
        text = {text, $sformatf("; %s adds one of", count_choices[c].job)};
        foreach (count_choices[c].options[i])
          text = {text, $sformatf(" [%s]", count_choices[c].options[i].describe())};
      end
      return text;
    endfunction

    // Branches dropped so far, for a failure message
    function string drop_history(ndb_job_pred p);
      string text = "";
      foreach (p.dropped[i]) text = {text, "; ", p.dropped[i]};
      return text;
    endfunction

    // Step 3 is predicted by the stripe rebuild model
    function void rebuild_started(ndb_job_pred p, ndb_outcome o);
      rebuild.start(p, p.last_activity);
      drain_rebuild_errors();
    endfunction

    function string describe_candidates(ndb_job_pred p);
      string text;
      if (p.branches.size() == 0) return describe_one(p);
      text = $sformatf(" branch%s:%s", p.path, describe_one(p));
      foreach (p.branches[b])
        text = {text, $sformatf(" branch%s:%s", p.branches[b].path, describe_one(p.branches[b]))};
      return text;
    endfunction

    function string describe_one(ndb_job_pred p);
      string text = "";
      foreach (p.candidates[i]) begin
        text = {
          text,
          $sformatf(
              " [%s: %s iter %0d synd %0d check %0d next entry %0d offsets %08h sense %0d]",
              p.candidates[i].table_name,
              p.candidates[i].kind.name(),
              p.candidates[i].iterations,
              p.candidates[i].synd_weight,
              p.candidates[i].check,
              p.candidates[i].next_index,
              p.candidates[i].next_word,
              p.candidates[i].next_sense
          )
        };
      end
      return text;
    endfunction

    // Whether an outcome fits what the block showed
    function bit fits(ndb_outcome o, shown_t shown);
      case (shown.form)
        SHOWN_REQUEST:
        return o.kind == O_NEXT && o.next_word == shown.word && o.next_sense == shown.sense &&
            o.next_neighbor == shown.neighbor;
        SHOWN_KIND:
        return o.kind == shown.kind && (shown.iterations < 0 || o.iterations == shown.iterations);
        SHOWN_REPORT:
        return (o.kind == O_ESCALATE || o.kind == O_REBUILD) && ((shown.rec ^ o.rec) & o.rec_mask) == 0;
        default: return 0;
      endcase
    endfunction

    // Keep every branch and candidate that fits what the block showed, and
    // take the outcome in each. A branch with two fitting candidates splits in
    // two. Returns 0, with nothing changed, when no candidate of any branch fits.
    function bit resolve(ndb_job_pred p, shown_t shown);
      ndb_job_pred all[$];
      ndb_job_pred kept[$];
      ndb_outcome chosen[$];
      int unsigned offered = 0;
      branches_of(p, all);
      foreach (all[b]) begin
        ndb_job_pred branch = all[b];
        bit found = 0;
        offered += branch.candidates.size();
        foreach (branch.candidates[i]) begin
          if (!fits(branch.candidates[i], shown)) continue;
          if (!found) kept.push_back(branch);
          else begin
            ndb_job_pred split = new branch;
            split.branches.delete();
            split.dropped.delete();
            kept.push_back(split);
          end
          chosen.push_back(branch.candidates[i]);
          found = 1;
        end
      end
      if (kept.size() == 0) return 0;
      foreach (all[b]) if (!listed(all[b], kept)) drop(p, all[b], shown.what);
      if (offered > 1) ambiguous_resolved++;
      if (kept.size() == 1) begin
        keep_branches(p, kept, 1);
        take(p, chosen[0]);
      end else begin
        keep_branches(p, kept, 1);
        kept[0] = p;
        take_open(p, kept, chosen);
      end
      return 1;
    endfunction

    function shown_t shown_request(ndb_read_req req);
      shown_t shown;
      shown.form = SHOWN_REQUEST;
      shown.word = ndb_ref_model::word_of(req.offsets);
      shown.sense = req.sense_count;
      shown.neighbor = req.neighbor;
      shown.what = $sformatf("request at offsets %08h sense %0d%s", shown.word, req.sense_count,
                             req.neighbor ? " neighbor" : "");
      return shown;
    endfunction

    function shown_t shown_kind(outcome_e kind, int iterations_seen, string what);
      shown_t shown;
      shown.form = SHOWN_KIND;
      shown.kind = kind;
      shown.iterations = iterations_seen;
      shown.what = what;
      return shown;
    endfunction

    // A request must find its plane buffers and a read context free
    function void check_resources(ndb_read_req req);
      int unsigned planes = req.sense_count + (req.neighbor ? 2 : 0);
      int unsigned buffers = 0;
      int unsigned contexts = 0;
      bit soft_window = 0;
      int unsigned done[$];
      foreach (holds[uid]) begin
        if (holds[uid].buffers_until > req.time_sent + 2) begin
          buffers += holds[uid].planes;
          if (holds[uid].soft_round && holds[uid].settled) soft_window = 1;
        end
        if (holds[uid].context_until > req.time_sent + 2) contexts++;
        if (holds[uid].buffers_until < req.time_sent - 100 &&
            holds[uid].context_until < req.time_sent - 100)
          done.push_back(uid);
      end
      foreach (done[i]) holds.delete(done[i]);
      if (num_pbufs != 0 && buffers + planes > num_pbufs)
        error($sformatf(
              "read request with %0d planes while rounds still hold %0d of %0d plane buffers",
              planes,
              buffers,
              num_pbufs
              ));
      if (num_ctx != 0 && contexts + 1 > num_ctx)
        error($sformatf(
              "read request while %0d rounds still hold all %0d read contexts", contexts, num_ctx));
      if (soft_window) soft_hold_requests++;
      if (num_pbufs != 0 && buffers + planes == num_pbufs) full_requests++;
      holds[req.uid] = '{
          planes: planes,
          soft_round: req.sense_count > 1,
          settled: 0,
          buffers_until: HELD,
          context_until: HELD
      };
    endfunction

    // Lower bounds of a settled round's buffer and context release
    function void release_bounds(ndb_round_log log, ndb_job_pred p);
      longint release_at = log.time_settled;
      if (!holds.exists(log.req.uid)) return;
      if (log.status == ST_OK) begin
        release_at = log.planes_done;
        if (log.req.sense_count > 1 && p != null) begin
          // A soft round keeps its planes through its decode at least
          int least = -1;
          ndb_job_pred all[$];
          branches_of(p, all);
          foreach (all[b]) begin
            foreach (all[b].candidates[i]) begin
              ndb_outcome o = all[b].candidates[i];
              if (o.decoded && (least < 0 || o.iterations < least)) least = o.iterations;
            end
          end
          if (least > 0) release_at += ITERATION_CYCLES * (least - 1);
        end
      end
      holds[log.req.uid].settled = 1;
      holds[log.req.uid].buffers_until = release_at;
      holds[log.req.uid].context_until = log.time_settled;
    endfunction

    // Read request port
    function void on_request(ndb_read_req req, longint now);
      ndb_job_pred p = null;
      bit [31:0] word = ndb_ref_model::word_of(req.offsets);
      check_resources(req);

      // A page kind has only its own thresholds, and page type 3 only QLC
      if (!req.qlc && req.page_type == 3)
        error($sformatf("read request die %0d row %06h of page type 3 as TLC", req.die, req.row));
      else if ((word & ~ndb_reg_mirror::threshold_bytes(ndb_reg_mirror::kind_of(
                   req.qlc, req.page_type
               ))) != 0)
        error($sformatf(
              "read request die %0d row %06h page kind %0d sends offsets %08h on absent thresholds",
              req.die,
              req.row,
              ndb_reg_mirror::kind_of(req.qlc, req.page_type),
              word
              ));

      // Member reads of a stripe rebuild, the first of which ends the job's own ladder
      begin
        ndb_outcome  ending;
        ndb_job_pred starting;
        foreach (jobs[i]) if (jobs[i].branches.size() != 0) rebuild_first(jobs[i]);
        starting = rebuild.starting_job(jobs, req, ending);
        if (starting != null)
          void'(resolve(starting, shown_kind(O_REBUILD, -1, "a member read of a stripe rebuild")));
        if (rebuild.on_request(req, now)) begin
          if (req.neighbor)
            error($sformatf("member read die %0d row %06h sent with rd_req_neighbor", req.die,
                            req.row));
          expected[CNT_ROUNDS]++;
          drain_rebuild_errors();
          return;
        end
      end
      foreach (jobs[i]) begin
        if ((jobs[i].state == J_ROUND || jobs[i].state == J_DECIDE) && jobs[i].job.same_page(
                req.die, req.row, req.cw_index, req.page_type
            )) begin
          p = jobs[i];
        end
      end
      expected[CNT_ROUNDS]++;
      if (p == null) begin
        error($sformatf(
              "read request die %0d row %06h cw %0d page %0d offsets %08h matches no job waiting for a round",
              req.die,
              req.row,
              req.cw_index,
              req.page_type,
              word
              ));
        return;
      end
      p.last_activity = now;
      if (req.qlc != p.qlc)
        error($sformatf("%s: read request with rd_req_qlc %0d, the job sampled cell type %0d",
                        p.job.describe(), req.qlc, p.qlc));
      if (p.state == J_DECIDE && !resolve(p, shown_request(req))) begin
        error($sformatf(
              "%s: request at offsets %08h, expected%s%s",
              p.job.describe(),
              word,
              describe_candidates(
                  p
              ),
              drop_history(
                  p
              )
              ));
        p.candidates.delete();
        p.branches.delete();
        count_deferred(p);
        p.state = J_ROUND;
      end
      next_request_fits(p, req);
      if (word != p.next_word || req.sense_count != p.next_sense ||
          req.neighbor != p.next_neighbor) begin
        error($sformatf(
              "%s: round %0d at offsets %08h sense %0d neighbor %0d, expected offsets %08h sense %0d neighbor %0d (retry entry %0d)%s",
              p.job.describe(),
              p.rounds_used + 1,
              word,
              req.sense_count,
              req.neighbor,
              p.next_word,
              p.next_sense,
              p.next_neighbor,
              p.retry_index,
              drop_history(
                  p
              )
              ));
      end
      if (keep_requests)
        sent_log.push_back('{time_sent: req.time_sent, job_uid: p.job.uid,
                           accept_time: p.job.accept_time, tag: req.tag,
                           sense_count: req.sense_count});
      p.order.push_back(ndb_ref_model::request_text(word, req.sense_count));
      if (p.rounds_used >= MAX_ROUNDS) error($sformatf("%s: a 13th round", p.job.describe()));

      // The report's offset word of the round is the predicted copy
      if (p.rounds_used < MAX_ROUNDS) begin
        p.sent_word[p.rounds_used] = p.next_word;
        foreach (p.branches[b]) p.branches[b].sent_word[p.rounds_used] = p.branches[b].next_word;
      end
      p.rounds_used++;
      p.state = J_WAIT;
      foreach (p.branches[b]) begin
        p.branches[b].rounds_used = p.rounds_used;
        p.branches[b].state = J_WAIT;
      end
      req_owner[req.uid] = p;
    endfunction

    // Drop the branches whose next request is not the one sent, unless none is left
    function void next_request_fits(ndb_job_pred p, ndb_read_req req);
      ndb_job_pred all[$];
      ndb_job_pred kept[$];
      if (p.branches.size() == 0) return;
      branches_of(p, all);
      foreach (all[b])
      if (ndb_ref_model::word_of(req.offsets) == all[b].next_word &&
          req.sense_count == all[b].next_sense && req.neighbor == all[b].next_neighbor)
        kept.push_back(all[b]);
      if (kept.size() == 0) begin
        foreach (all[b]) if (b > 0) drop(p, all[b], shown_request(req).what);
        p.branches.delete();
        count_deferred(p);
        return;
      end
      foreach (all[b]) if (!listed(all[b], kept)) drop(p, all[b], shown_request(req).what);
      keep_branches(p, kept, 1);
    endfunction

    // Put a branch that can start a stripe rebuild first, where the job's own prediction cannot
    function void rebuild_first(ndb_job_pred p);
      if (p.state != J_DECIDE || rebuild.ladder_end(p) != null) return;
      foreach (p.branches[b]) begin
        if (rebuild.ladder_end(p.branches[b]) != null) begin
          ndb_job_pred former = new p;
          p.adopt(p.branches[b], 1);
          p.branches[b].adopt(former, 1);
          return;
        end
      end
    endfunction

    // A round settled on the channel side
    function void on_settle(ndb_round_log log, longint now);
      ndb_job_pred p;
      if (rebuild.owns(log.req.uid)) begin
        int unsigned member_decodes;
        int unsigned member_iterations;
        int unsigned member_miscorrections;
        int unsigned member_erased;
        case (log.status)
          ST_CRC, ST_FRAME, ST_LEVEL, ST_DUP: expected[CNT_XFER_ERRORS]++;
          ST_NAND: expected[CNT_NAND_ERRORS]++;
          ST_TIMEOUT: expected[CNT_TIMEOUTS]++;
          default: ;
        endcase

        // The rebuild model counts the erased hard planes of clean member reads only, and one
        // that arrived intact before its read failed counts as well
        if (log.status != ST_OK && log.hard_done >= 0 &&
            CW_BITS - plane_ones(log.planes[0]) <= regs.erased_threshold_for(log.hard_done))
          expected[CNT_ERASED_PAGES]++;
        release_bounds(log, null);
        rebuild.on_settle(log, now, member_decodes, member_iterations, member_miscorrections,
                          member_erased);
        decodes += member_decodes;
        iterations += member_iterations;
        expected[CNT_MISCORRECTIONS] += member_miscorrections;
        expected[CNT_ERASED_PAGES] += member_erased;
        drain_rebuild_errors();
        return;
      end
      if (!req_owner.exists(log.req.uid)) begin
        release_bounds(log, null);
        return;
      end
      p = req_owner[log.req.uid];
      req_owner.delete(log.req.uid);
      if (p.state != J_WAIT) begin
        release_bounds(log, null);
        return;
      end
      p.last_activity = now;
      case (log.status)
        ST_CRC, ST_FRAME, ST_LEVEL, ST_DUP: expected[CNT_XFER_ERRORS]++;
        ST_NAND: expected[CNT_NAND_ERRORS]++;
        ST_TIMEOUT: expected[CNT_TIMEOUTS]++;
        default: ;
      endcase
      ref_model.settle(p, log, now);
      foreach (p.branches[b]) ref_model.settle(p.branches[b], log, now);
      release_bounds(log, p);
      hold_refit(p, now);
      note($sformatf(
           "%s round %0d settled %0d (%s)%s",
           p.job.describe(),
           p.rounds_used,
           log.status,
           log.fault,
           describe_candidates(
               p
           )
           ));
    endfunction

    // A soft success puts its refit into the active table before its data leaves
    function void hold_refit(ndb_job_pred p, longint now);
      ndb_job_pred all[$];
      branches_of(p, all);
      foreach (all[b]) begin
        foreach (all[b].candidates[i]) begin
          ndb_outcome o = all[b].candidates[i];
          if (o.kind == O_OUTPUT && o.soft_decode && !o.refit_skip && !o.refit_none &&
              !o.refit_crc) begin
            ref_model.hold_refit(p, o, now);
            foreach (p.branches[k]) begin
              p.branches[k].refit_held = p.refit_held;
              p.branches[k].refit_held_table = p.refit_held_table;
              p.branches[k].refit_held_time = p.refit_held_time;
              p.branches[k].refit_saved = p.refit_saved;
              p.branches[k].refit_held_nbr = p.refit_held_nbr;
              p.branches[k].nbr_saved = p.nbr_saved;
            end
            if (!o.refit_nbr) on_commit(o.refit_table, p);
            return;
          end
        end
      end
    endfunction

    // A retry entry written: jobs that can still copy it may send the old or the new entry
    function void retry_written(int kind, int entry);
      foreach (jobs[i]) begin
        ndb_job_pred all[$];
        ndb_job_pred added[$];
        if (jobs[i].state == J_DONE) continue;
        branches_of(jobs[i], all);
        foreach (all[b]) ref_model.retry_written(all[b], kind, entry, added);

        // Repeated writes reach the same copies from several branches: keep one of each
        foreach (added[k]) begin
          bit known = 0;
          foreach (all[b]) known |= same_branch(all[b], added[k]);
          if (known) continue;
          jobs[i].branches.push_back(added[k]);
          all.push_back(added[k]);
          note($sformatf("%s: branch%s", jobs[i].job.describe(), added[k].path));
        end
      end
    endfunction

    // Whether two branches of a job send the same next request after the same rounds
    function bit same_branch(ndb_job_pred a, ndb_job_pred b);
      return a.state == b.state && a.retry_index == b.retry_index && a.next_word == b.next_word &&
          a.next_sense == b.next_sense && a.tried == b.tried && a.rec == b.rec &&
          a.best_index == b.best_index && a.best_word == b.best_word;
    endfunction

    // A table commit or refit landed
    function void on_commit(int unsigned table_index, ndb_job_pred except = null);
      foreach (jobs[i]) begin
        ndb_job_pred all[$];
        if (jobs[i] == except) continue;
        branches_of(jobs[i], all);
        foreach (all[b]) begin
          ndb_job_pred p = all[b];
          if (p.state == J_DECIDE && p.last_log != null && regs.table_index(
                  p.job.die, p.job.page_type, p.last_log.req.sense_count, p.qlc
              ) == table_index)
            ref_model.table_committed(p);
        end
      end
    endfunction

    function void finish_job(ndb_job_pred p, longint now, int slot);
      p.state = J_DONE;
      p.end_time = now;
      last_end = now;
      if (slot >= int'(num_jobs))
        error($sformatf("%s: slot %0d out of range", p.job.describe(), slot));
      if (p.slot >= 0 && slot != p.slot)
        error($sformatf(
              "%s: slot %0d, expected the lowest free slot %0d", p.job.describe(), slot, p.slot));
      p.slot = slot;
      // Two jobs never hold one slot at the same time
      foreach (jobs[i]) begin
        ndb_job_pred q = jobs[i];
        if (q != p && q.state == J_DONE && q.slot == slot && q.job.accept_time < p.job.accept_time &&
            q.last_activity > p.job.accept_time)
          error($sformatf("%s and %s both held slot %0d", q.job.describe(), p.job.describe(), slot
                ));
      end
    endfunction

    function ndb_job_pred job_of_address(bit [63:0] addr, output bit is_meta,
                                         output int unsigned offset);
      foreach (jobs[i]) begin
        ndb_job j = jobs[i].job;
        if (addr >= j.data_addr && addr < j.data_addr + USER_BYTES) begin
          is_meta = 0;
          offset  = int'(addr - j.data_addr);
          return jobs[i];
        end
        if (addr >= j.meta_addr && addr < j.meta_addr + 128) begin
          is_meta = 1;
          offset  = int'(addr - j.meta_addr);
          return jobs[i];
        end
      end
      return null;
    endfunction

    // A write burst with its response
    function void on_burst(ndb_axi_burst burst, longint now);
      bit [63:0] base = regs.cpl_base();
      bit [63:0] ring_end = base + 64'(16 * regs.cpl_size[15:0]);
      ndb_job_pred p;
      bit is_meta;
      int unsigned offset;
      if (burst.addr >= base && burst.addr < ring_end) begin
        on_record(burst, now);
        return;
      end
      p = job_of_address(burst.addr, is_meta, offset);
      if (p == null) begin
        error($sformatf("write burst at %h belongs to no job or ring", burst.addr));
        return;
      end
      p.last_activity = now;

      // Host data shows that the round passed; the iteration count waits for the record
      if (p.state == J_DECIDE) begin
        ndb_job_pred all[$];
        ndb_job_pred kept[$];
        branches_of(p, all);
        foreach (all[b]) begin
          bit passes = 0;
          foreach (all[b].candidates[i]) if (all[b].candidates[i].kind == O_OUTPUT) passes = 1;
          if (passes) kept.push_back(all[b]);
          else if (b > 0 || p.branches.size() != 0) drop(p, all[b], "host data");
          for (int i = all[b].candidates.size() - 1; i >= 0; i--)
          if (all[b].candidates[i].kind != O_OUTPUT) all[b].candidates.delete(i);
        end
        if (kept.size() == 0) begin
          error($sformatf(
                "%s: host write at %h, but the round did not pass its checks%s",
                p.job.describe(),
                burst.addr,
                drop_history(
                    p
                )
                ));
          p.branches.delete();
          count_deferred(p);
          p.state = J_ESCALATE;
          return;
        end
        keep_branches(p, kept, 1);
        if (p.branches.size() == 0 && p.candidates.size() == 1) take(p, p.candidates[0]);
      end
      if (!(p.state == J_OUTPUT || p.state == J_DECIDE || (p.state == J_ESCALATE && p.host_error))) begin
        error($sformatf(
              "%s: host write at %h in state %s, no verified data may leave",
              p.job.describe(),
              burst.addr,
              p.state.name()
              ));
        return;
      end

      // Compare every strobed byte with the stored payload
      foreach (burst.data[k]) begin
        int unsigned beat_offset = offset + 16 * k;
        int unsigned region = is_meta ? HOST_META_BYTES : USER_BYTES;
        bit [15:0] want_strb;
        for (int b = 0; b < 16; b++) want_strb[b] = (beat_offset + b) < region;
        if (burst.strb[k] != want_strb)
          error($sformatf(
                "%s: WSTRB %h at %h, expected %h",
                p.job.describe(),
                burst.strb[k],
                burst.addr + 64'(16 * k),
                want_strb
                ));
        for (int b = 0; b < 16; b++) begin
          int unsigned at = beat_offset + b;
          int unsigned payload_index = is_meta ? USER_BYTES + at : at;
          if (!burst.strb[k][b] || at >= region) continue;
          if (burst.data[k][8*b+:8] != p.stored_payload[payload_index]) begin
            error($sformatf(
                  "%s: host byte %0d is %h, expected %h",
                  p.job.describe(),
                  payload_index,
                  burst.data[k][8*b+:8],
                  p.stored_payload[payload_index]
                  ));
            return;
          end
          if (burst.resp <= RESP_EXOKAY) p.data_written[64'(payload_index)] = 1;
        end
      end
      if (burst.time_b > p.last_data_b) p.last_data_b = burst.time_b;
      if (p.first_data_aw < 0 || burst.time_aw < p.first_data_aw) p.first_data_aw = burst.time_aw;
      if (burst.resp > RESP_EXOKAY && (p.state == J_OUTPUT || p.state == J_DECIDE)) begin
        if (p.state == J_DECIDE) void'(resolve(p, shown_kind(O_OUTPUT, -1, "a host write error")));
        p.host_error = 1;
        p.state = J_ESCALATE;
        p.reason = ESC_HOST_WRITE;
        host_errors++;
      end
    endfunction

    // Sense count of the final decode of a job's own die, 0 for an erased page or a rebuilt codeword
    function int unsigned record_sense(ndb_job_pred p);
      if (p.state != J_OUTPUT || rebuild.rebuilt(p) || p.final_outcome == null) return 0;
      return p.final_outcome.sense;
    endfunction

    // A completion record written into the ring
    function void on_record(ndb_axi_burst burst, longint now);
      bit [127:0] rec = burst.data[0];
      bit [63:0] base = regs.cpl_base();
      int unsigned index = int'((burst.addr - base) >> 4);
      bit [15:0] tag = rec[15:0];
      int unsigned status = rec[23:16];
      int unsigned rounds = rec[31:24];
      int unsigned iter = rec[39:32];
      bit [7:0] flags = rec[47:40];
      int unsigned slot = rec[55:48];
      ndb_job_pred p = null;
      if (burst.len != 0 || burst.strb[0] != 16'hFFFF)
        error($sformatf(
              "completion record at %h written as %0d beats, strobe %h",
              burst.addr,
              burst.len + 1,
              burst.strb[0]
              ));
      if (index != cpl_tail)
        error($sformatf("completion record at index %0d, expected tail %0d", index, cpl_tail));
      if ((cpl_tail + 1) % regs.cpl_size[15:0] == regs.cpl_head[15:0])
        error($sformatf(
              "completion record written at %0d while the ring is full (head %0d)",
              index,
              regs.cpl_head[15:0]
              ));
      foreach (jobs[i]) begin
        if (jobs[i].job.host_tag == tag && jobs[i].state != J_DONE) p = jobs[i];
      end
      if (p == null) begin
        error($sformatf("completion record for tag %04h, which has no live job", tag));
        return;
      end
      p.last_activity = now;
      if (p.state == J_DECIDE) begin
        string shown = $sformatf("a completion with status %0d iter %0d", status, iter);
        if (!(status == 1 ? resolve(
                p, shown_kind(O_ERASED, -1, shown)
            ) : resolve(
                p, shown_kind(O_OUTPUT, int'(iter), shown)
            ))) begin
          error($sformatf(
                "%s: completion status %0d iter %0d, expected%s%s",
                p.job.describe(),
                status,
                iter,
                describe_candidates(
                    p
                ),
                drop_history(
                    p
                )
                ));
          p.candidates.delete();
          p.branches.delete();
          count_deferred(p);
          p.state = (status == 1) ? J_ERASED : J_OUTPUT;
        end
      end
      if (p.branches.size() != 0) begin
        ndb_job_pred all[$];
        ndb_job_pred kept[$];
        branches_of(p, all);
        foreach (all[b]) begin
          ndb_outcome o = all[b].final_outcome;
          if (p.state != J_OUTPUT || rebuild.rebuilt(p) ||
              (o != null && o.iterations == iter && o.soft_decode == flags[0] &&
               o.sense == int'(rec[63:56])))
            kept.push_back(all[b]);
        end
        end_branches(p, kept, $sformatf(
                     "a completion with iter %0d flags %h byte 7 %h", iter, flags, rec[63:56]));
      end
      if (p.state == J_OUTPUT) begin
        if (status != 0)
          error($sformatf("%s: completion status %0d, expected 0", p.job.describe(), status));
        rebuild.check_completion(p, iter);
        drain_rebuild_errors();
        if (iter != p.final_outcome.iterations && !rebuild.rebuilt(p))
          error($sformatf(
                "%s: completion iterations %0d, expected %0d%s",
                p.job.describe(),
                iter,
                p.final_outcome.iterations,
                drop_history(
                    p
                )
                ));
        if (p.data_written.num() != CRC_OFFSET)
          error($sformatf(
                "%s: completion after %0d of %0d host bytes",
                p.job.describe(),
                p.data_written.num(),
                CRC_OFFSET
                ));
        if (burst.time_aw <= p.last_data_b)
          error($sformatf(
                "%s: completion record issued before the last data response", p.job.describe()));
      end else if (p.state == J_ERASED) begin
        if (status != 1 || iter != 0)
          error($sformatf(
                "%s: erased completion with status %0d iter %0d", p.job.describe(), status, iter));
        if (p.data_written.num() != 0)
          error($sformatf("%s: erased page with host data", p.job.describe()));
      end else begin
        error($sformatf("%s: completion record in state %s", p.job.describe(), p.state.name()));
        return;
      end
      if (rounds != p.rounds_used)
        error($sformatf(
              "%s: completion rounds %0d, expected %0d", p.job.describe(), rounds, p.rounds_used));
      begin
        bit soft_flag = (p.state == J_OUTPUT) && p.final_outcome.soft_decode && !rebuild.rebuilt(p);
        if (flags != ({cpl_phase, 6'h00, soft_flag} | rebuild.flags_of(p)))
          error($sformatf(
                "%s: completion flags %h, expected %h",
                p.job.describe(),
                flags,
                {cpl_phase, 6'h00, soft_flag} | rebuild.flags_of(
                    p
                )
                ));
      end
      if (rec[63:56] != record_sense(p))
        error($sformatf(
              "%s: completion byte 7 is %h, expected sense count %0d",
              p.job.describe(),
              rec[63:56],
              record_sense(
                  p
              )
              ));
      if (rec[127:64] != p.job.lba)
        error($sformatf("%s: completion LBA %h", p.job.describe(), rec[127:64]));
      if (burst.resp > RESP_EXOKAY) begin
        p.host_error = 1;
        p.state = J_ESCALATE;
        p.reason = ESC_HOST_WRITE;
        host_errors++;
        return;
      end
      ring_written[index] = rec;
      cpl_tail = (cpl_tail + 1) % regs.cpl_size[15:0];
      if (cpl_tail == 0) cpl_phase = !cpl_phase;
      expected[CNT_COMPLETED]++;
      if (p.state == J_ERASED) jobs_erased++;
      else jobs_completed_ok++;
      finish_job(p, now, int'(slot));
    endfunction

    // Firmware consumed a record: it must be the one the block wrote there
    function void on_record_consumed(int unsigned index, bit [127:0] rec);
      if (!ring_written.exists(index)) begin
        error($sformatf("firmware found a record at index %0d that was never written", index));
        return;
      end
      if (ring_written[index] != rec)
        error($sformatf("ring entry %0d changed after it was written", index));
      ring_written.delete(index);
    endfunction

    // An escalation report read by firmware
    function void on_escalation(bit [31:0] words[REPORT_WORDS], longint now);
      bit [15:0] tag = words[0][15:0];
      int slot = words[0][21:16];
      int reason = words[0][27:24];
      ndb_job_pred p = null;
      bit [31:0] want[REPORT_WORDS];
      bit [31:0] mask[REPORT_WORDS];
      if (keep_reports) reports[tag] = words;
      foreach (jobs[i]) begin
        if (jobs[i].job.host_tag == tag && jobs[i].state != J_DONE) p = jobs[i];
      end
      if (p == null) begin
        error($sformatf("escalation report for tag %04h, which has no live job", tag));
        return;
      end
      if (p.state == J_DECIDE) begin
        shown_t shown;
        shown.form = SHOWN_REPORT;
        shown.rec = {words[13+2*(p.rounds_used-1)], words[12+2*(p.rounds_used-1)]};
        shown.what = $sformatf("an escalation report with last round %h", shown.rec);
        if (!resolve(p, shown)) begin
          error($sformatf(
                "%s: escalation report, expected%s%s",
                p.job.describe(),
                describe_candidates(
                    p
                ),
                drop_history(
                    p
                )
                ));
          p.candidates.delete();
          p.branches.delete();
          count_deferred(p);
          p.state  = J_ESCALATE;
          p.reason = reason;
        end
      end
      if (p.branches.size() != 0) begin
        ndb_job_pred all[$];
        ndb_job_pred kept[$];
        branches_of(p, all);
        foreach (all[b]) if (rounds_fit(all[b], words)) kept.push_back(all[b]);
        end_branches(p, kept, "the round records of an escalation report");
      end
      if (p.state != J_ESCALATE) begin
        error($sformatf(
              "%s: escalation report (reason %0d) in state %s",
              p.job.describe(),
              reason,
              p.state.name()
              ));
        finish_job(p, now, slot);
        expected[CNT_ESCALATED]++;
        return;
      end
      ref_model.report_words(p, slot, want, mask);
      rebuild.check_report(p, words, want, mask);
      drain_rebuild_errors();
      for (int w = 0; w < REPORT_WORDS; w++) begin
        if (((words[w] ^ want[w]) & mask[w]) != 0)
          error($sformatf(
                "%s: escalation word %0d is %h, expected %h (mask %h)%s",
                p.job.describe(),
                w,
                words[w],
                want[w],
                mask[w],
                drop_history(
                    p
                )
                ));
      end
      expected[CNT_ESCALATED]++;
      finish_job(p, now, slot);
    endfunction

    // Whether a branch's round records match those of a report
    function bit rounds_fit(ndb_job_pred p, const ref bit [31:0] words[REPORT_WORDS]);
      for (int r = 0; r < int'(p.rounds_used) && r < MAX_ROUNDS; r++) begin
        bit [63:0] seen = {words[13+2*r], words[12+2*r]};
        if (((seen ^ p.rec[r]) & p.rec_mask[r]) != 0) return 0;
        if (words[REPORT_OFFSETS+r] != p.sent_word[r]) return 0;
      end
      return 1;
    endfunction

    // Prediction of an accepted job, or null
    function ndb_job_pred pred_of(ndb_job job);
      foreach (jobs[i]) if (jobs[i].job == job) return jobs[i];
      return null;
    endfunction

    // Jobs that have not ended, for the end-of-test report
    function void report_open_jobs();
      foreach (jobs[i]) begin
        if (jobs[i].state != J_DONE)
          error($sformatf(
                "%s never ended (state %s, %0d rounds)",
                jobs[i].job.describe(),
                jobs[i].state.name(),
                jobs[i].rounds_used
                ));
      end
    endfunction

  endclass

  // A job of the retry self-check on its own page, its next request due
  function automatic ndb_job_pred retry_check_job(ndb_scoreboard sb, int unsigned uid, int page,
                                                  job_state_e state, bit qlc = 0);
    ndb_job_pred p = new();
    p.qlc = qlc;
    p.job = new();
    p.job.uid = uid;
    p.job.die = 4'd0;
    p.job.row = 24'(16'hE000 + uid);
    p.job.page_type = 2'(page);
    p.state = state;
    p.rounds_used = (state == J_ROUND) ? 0 : 1;
    p.deepest = 3;
    sb.ref_model.start_job(p);
    sb.jobs.push_back(p);
    return p;
  endfunction

  // A hard request of a self-check job with the offsets given
  function automatic ndb_read_req retry_check_req(ndb_job_pred p, bit [31:0] word, bit qlc = 0);
    ndb_read_req req = new();
    req.uid = p.job.uid;
    req.die = p.job.die;
    req.row = p.job.row;
    req.cw_index = p.job.cw_index;
    req.page_type = p.job.page_type;
    req.qlc = qlc;
    for (int k = 0; k < 4; k++) req.offsets[k] = byte'(word[8*k+:8]);
    req.sense_count = 1;
    return req;
  endfunction

  // Retry entries written while jobs can copy them: the old and the new
  // whole entry pass, a mix of the two fails, and so do bytes of absent
  // thresholds and a read of the other cell type. Returns the number of
  // failed checks.
  function automatic int retry_branch_self_check(ndb_ref_model model, ndb_nand_model flash);
    ndb_reg_mirror regs = model.regs;
    ndb_scoreboard sb = new(model, flash, 16);
    bit [31:0] saved_table[PAGE_KINDS][RETRY_ENTRIES] = regs.retry_table;
    bit [31:0] saved_before[PAGE_KINDS][RETRY_ENTRIES] = regs.retry_before;
    longint saved_time[PAGE_KINDS][RETRY_ENTRIES] = regs.retry_time;
    bit [31:0] saved_ctrl = regs.retry_ctrl;
    bit [15:0] saved_cells = regs.cell_type;
    int failures = 0;
    ndb_job_pred p;
    ndb_outcome o;
    int unsigned errors_before;
    bit [31:0] old_word;

    // Three first reads of middle pages, entry 0 written after they were accepted
    $display("  first reads across a write of entry 0");
    for (int k = 0; k < PAGE_KINDS; k++)
      for (int e = 0; e < RETRY_ENTRIES; e++)
        regs.retry_table[k][e] = ndb_reg_mirror::retry_reset_word(k, e);
    old_word = regs.retry_table[1][0];
    for (int uid = 1; uid <= 3; uid++) void'(retry_check_job(sb, uid, 1, J_ROUND));
    void'(regs.write(ndb_reg_mirror::retry_addr(1, 0), 32'h0000_0503, 0));
    sb.retry_written(1, 0);
    foreach (sb.jobs[j]) begin
      if (sb.jobs[j].branches.size() != 1) begin
        $display("ERROR: retry branch self-check: job %0d has %0d branches after the write",
                 sb.jobs[j].job.uid, sb.jobs[j].branches.size());
        failures++;
      end
    end
    errors_before = sb.error_count;
    sb.on_request(retry_check_req(sb.jobs[0], 32'h0000_0503), 10);
    sb.on_request(retry_check_req(sb.jobs[1], old_word), 10);
    if (sb.error_count != errors_before) begin
      $display("ERROR: retry branch self-check: the new or the old entry 0 was refused: %s",
               sb.first_error);
      failures++;
    end
    if (sb.jobs[0].sent_word[0] != 32'h0000_0503 || sb.jobs[1].sent_word[0] != old_word ||
        sb.jobs[0].branches.size() != 0 || sb.jobs[1].branches.size() != 0) begin
      $display("ERROR: retry branch self-check: the requests did not settle the branches");
      failures++;
    end
    $display("  a mix of the old and the new entry 0, which the scoreboard must refuse");
    errors_before = sb.error_count;
    sb.on_request(retry_check_req(sb.jobs[2], 32'h0000_0003), 10);
    if (sb.error_count == errors_before) begin
      $display("ERROR: retry branch self-check: a mix of the old and the new entry 0 passed");
      failures++;
    end

    // A hard retry deciding across a write: too many ones, every key 0, so entry 1 until
    // entry 3 gets key -10, and entry 1 may also be copied after it was rewritten
    $display("  hard retry choice across writes of entries 3 and 1");
    p = retry_check_job(sb, 4, 1, J_DECIDE);
    p.have_ones = 1;
    p.last_ones = HALF_CELLS + 1000;
    p.last_key = 0;
    regs.retry_ctrl = 32'h0010_0009;
    o = new();
    o.kind = O_NEXT;
    o.next_chosen = 1;
    o.next_index = 1;
    o.next_word = regs.retry_table[1][1];
    o.next_sense = 1;
    o.table_name = "active";
    o.rec_mask = '1;
    p.candidates.push_back(o);
    void'(regs.write(ndb_reg_mirror::retry_addr(1, 3), 32'h0000_0A00, 20));
    sb.retry_written(1, 3);
    void'(regs.write(ndb_reg_mirror::retry_addr(1, 1), 32'h0000_0202, 30));
    sb.retry_written(1, 1);
    if (p.candidates.size() != 3) begin
      $display("ERROR: retry branch self-check: %0d candidates after the writes, expected 3",
               p.candidates.size());
      failures++;
    end
    errors_before = sb.error_count;
    sb.on_request(retry_check_req(p, 32'h0000_0A00), 40);
    if (sb.error_count != errors_before || p.retry_index != 3 ||
        p.sent_word[1] != 32'h0000_0A00) begin
      $display("ERROR: retry branch self-check: the new choice, entry 3, gave entry %0d: %s",
               p.retry_index, sb.first_error);
      failures++;
    end

    // Bytes of an absent threshold and a read of the other cell type
    $display({"  an offset on an absent threshold and a read of the other cell type, ",
              "which the scoreboard must refuse"});
    p = retry_check_job(sb, 5, 0, J_ROUND);
    errors_before = sb.error_count;
    sb.on_request(retry_check_req(p, regs.retry_table[0][0] | 32'h0000_0100), 50);
    if (sb.error_count == errors_before) begin
      $display("ERROR: retry branch self-check: a lower-page read with threshold 1 passed");
      failures++;
    end
    p = retry_check_job(sb, 6, 2, J_ROUND);
    errors_before = sb.error_count;
    sb.on_request(retry_check_req(p, regs.retry_table[2][0], 1), 50);
    if (sb.error_count == errors_before) begin
      $display("ERROR: retry branch self-check: a TLC job's read with rd_req_qlc set passed");
      failures++;
    end
    p = retry_check_job(sb, 7, 3, J_ROUND, 1);
    errors_before = sb.error_count;
    sb.on_request(retry_check_req(p, regs.retry_table[6][0] | 32'h0100_0000, 1), 50);
    if (sb.error_count == errors_before) begin
      $display("ERROR: retry branch self-check: a QLC top-page read with threshold 3 passed");
      failures++;
    end
    p = retry_check_job(sb, 8, 1, J_ROUND, 1);
    errors_before = sb.error_count;
    sb.on_request(retry_check_req(p, regs.retry_table[4][0], 0), 50);
    if (sb.error_count == errors_before) begin
      $display("ERROR: retry branch self-check: a QLC job's read with rd_req_qlc clear passed");
      failures++;
    end

    // QLC reads of every page type at entry 0, then a chosen retry of the job's kind
    $display("  QLC reads of every page type at entry 0 of their kind, then a hard retry");
    for (int page = 0; page < QLC_PAGE_TYPES; page++) begin
      void'(regs.write(ndb_reg_mirror::retry_addr(TLC_PAGE_KINDS + page, 0), 32'h0403_0201, 60));
      p = retry_check_job(sb, 10 + page, page, J_ROUND, 1);
      errors_before = sb.error_count;
      sb.on_request(retry_check_req(p, regs.retry_table[TLC_PAGE_KINDS+page][0], 1), 70);
      if (sb.error_count != errors_before || p.sent_word[0] != regs.retry_table[p.kind()][0]) begin
        $display("ERROR: retry branch self-check: QLC page type %0d entry 0 refused: %s", page,
                 sb.first_error);
        failures++;
      end
    end
    p.state = J_ROUND;
    p.have_ones = 1;
    p.last_ones = HALF_CELLS + 1000;
    p.last_key = ndb_ref_model::key_of(regs.retry_table[6][0]);
    p.retry_index = model.choose_entry(p);
    p.tried[p.retry_index] = 1;
    p.next_word = model.entry_word(p, p.retry_index);
    p.next_chosen = 1;
    errors_before = sb.error_count;
    sb.on_request(retry_check_req(p, regs.retry_table[6][1], 1), 80);
    if (sb.error_count != errors_before || p.retry_index != 1) begin
      $display("ERROR: retry branch self-check: QLC top retry at entry %0d refused: %s",
               p.retry_index, sb.first_error);
      failures++;
    end

    // Page type 3 on a die sampled as TLC: reason 6 at once, no read, counted
    $display("  page type 3 on a TLC die and on a die written QLC in the acceptance cycle");
    regs.cell_type = 0;
    begin
      ndb_job j = new();
      bit [31:0] report[REPORT_WORDS];
      int unsigned escalated = sb.expected[CNT_ESCALATED];
      j.uid = 20;
      j.host_tag = 16'h7E57;
      j.die = 4'd2;
      j.row = 24'h00E100;
      j.page_type = 2'd3;
      j.stripe_mask = 16'h0006;
      j.rebuild_en = 1;
      p = sb.job_accepted(j, 90);
      if (p.state != J_ESCALATE || p.reason != ESC_PAGE_TYPE) begin
        $display("ERROR: retry branch self-check: page type 3 on TLC left state %s reason %0d",
                 p.state.name(), p.reason);
        failures++;
      end
      foreach (report[w]) report[w] = 0;
      report[0] = {4'd0, 4'(ESC_PAGE_TYPE), 2'b00, 6'd0, j.host_tag};
      report[1] = {j.stripe_mask, 4'd0, 2'b00, 1'b0, 1'b1, 2'd0, 2'd3, 4'd2};
      report[2] = 32'(j.row);
      errors_before = sb.error_count;
      sb.on_escalation(report, 95);
      if (sb.error_count != errors_before || sb.expected[CNT_ESCALATED] != escalated + 1) begin
        $display("ERROR: retry branch self-check: the reason 6 report was refused: %s",
                 sb.first_error);
        failures++;
      end

      // Written in the acceptance cycle: the job takes TLC, and reason 6
      void'(regs.write(R_CELL_TYPE, 32'h0000_0004, 100));
      j = new j;
      j.uid = 21;
      j.host_tag = 16'h7E58;
      p = sb.job_accepted(j, 100);
      if (p.qlc != 0 || p.state != J_ESCALATE) begin
        $display("ERROR: retry branch self-check: a job accepted with the CELL_TYPE write took %0d",
                 p.qlc);
        failures++;
      end
      p.state = J_DONE;
      regs.cell_sampled(100);
      if (regs.cell_at_accept(2, 101) != 1) begin
        $display("ERROR: retry branch self-check: a job accepted after the write takes TLC");
        failures++;
      end
    end

    regs.retry_table = saved_table;
    regs.retry_before = saved_before;
    regs.retry_time = saved_time;
    regs.retry_ctrl = saved_ctrl;
    regs.cell_type = saved_cells;
    regs.cell_before.delete();
    regs.cell_edge.delete();
    return failures;
  endfunction

endpackage
