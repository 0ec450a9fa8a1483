// Reference model of the stripe rebuild

package ndb_ref_rebuild_pkg;
  import ndb_tb_common_pkg::*;
  import ndb_nand_model_pkg::*;
  import ndb_ref_model_pkg::*;

  // How a rebuild ended, as in escalation word 11
  localparam int unsigned RB_NONE = 0;
  localparam int unsigned RB_COMBINED = 1;
  localparam int unsigned RB_MEMBER_FAILED = 2;
  localparam int unsigned RB_BUFFER_DP = 3;
  localparam int unsigned RB_CHECK_FAILED = 4;
  localparam int unsigned RB_NO_MEMBER = 5;

  localparam bit [15:0] R_REBUILDS = 16'h130;
  localparam bit [15:0] R_REBUILD_FAILURES = 16'h134;
  localparam bit [7:0] FLAG_REBUILT = 8'h02;

  // Cycles from a member read's arrival to the end of its XOR, decode queue
  // included, past which a passed member must have been combined
  localparam longint COMBINE_SPAN = 40000;

  typedef enum int {
    M_IDLE,     // no read yet
    M_READING,  // a read is out
    M_PASSED,   // decoded, checked and due for the buffer
    M_RETRY,    // first read failed, the soft read is due
    M_FAILED,   // both reads failed
    M_STOPPED   // passed, but its XOR stopped on a rebuild buffer error
  } member_state_e;

  // One member die of a rebuild
  class ndb_rb_member;
    int            die;
    bit            parity;
    member_state_e state;
    int unsigned   requests;
    ndb_read_req   req               [2];
    bit            settled           [2];
    longint        settle_time       [2];
    int unsigned   status            [2];
    bit            late              [2];
    bit            dp_error_next;
    bit            buffer_error_next;
    payload_t      payload;
  endclass

  // One rebuild, from the job's step 3 to its completion or report
  class ndb_rb_pred;
    ndb_job_pred         p;
    bit           [15:0] member_mask;
    ndb_rb_member        members          [16];
    longint              start_time;
    longint              first_request;
    longint              last_settle;
    int unsigned         in_flight;
    bit                  ended;
    int unsigned         end_code;
    longint              end_time;
    bit                  end_on_channel;
    bit                  rebuilt;
    bit                  check_dp_error;
    bit                  reported;
    int unsigned         in_flight_at_end;
  endclass

  class ndb_rb_model;
    ndb_ref_model         regs_model;
    ndb_reg_mirror        regs;
    ndb_nand_model        flash;
    ndb_rb_pred           rebuilds                            [$];
    ndb_rb_pred           owner_of_req[int unsigned];
    ndb_rb_pred           of_job[int unsigned];
    bit            [15:0] planned_dp_errors[int unsigned];
    bit            [15:0] planned_buffer_errors[int unsigned];
    bit                   planned_check_errors[int unsigned];
    string                errors                              [$];

    // Counters and statistics
    longint               rebuilds_done;
    longint               rebuild_failures;
    int unsigned          member_reads;
    int unsigned          second_reads;
    int unsigned          wide_member_reads;
    int unsigned          late_results;
    int unsigned          ended_with_reads_out;
    int unsigned          max_members;
    int unsigned          erased_planes;
    int unsigned          buffer_errors;

    function new(ndb_ref_model model, ndb_nand_model nand_model);
      regs_model = model;
      regs = model.regs;
      flash = nand_model;
      reset();
    endfunction

    function void reset();
      rebuilds.delete();
      owner_of_req.delete();
      of_job.delete();
      planned_dp_errors.delete();
      planned_buffer_errors.delete();
      planned_check_errors.delete();
      rebuilds_done = 0;
      rebuild_failures = 0;
      member_reads = 0;
      second_reads = 0;
      wide_member_reads = 0;
      late_results = 0;
      ended_with_reads_out = 0;
      max_members = 0;
      erased_planes = 0;
      buffer_errors = 0;
    endfunction

    function void error(string text);
      errors.push_back(text);
    endfunction

    // Step 3 applies to a job whose ladder is used up
    function bit wants(ndb_job_pred p);
      return p.job.rebuild_en && regs.ctrl[2];
    endfunction

    function ndb_rb_pred rebuild_of(ndb_job_pred p);
      if (!of_job.exists(p.job.uid)) return null;
      return of_job[p.job.uid];
    endfunction

    function bit rebuilt(ndb_job_pred p);
      ndb_rb_pred rb = rebuild_of(p);
      return rb != null && rb.rebuilt;
    endfunction

    function bit [7:0] flags_of(ndb_job_pred p);
      return rebuilt(p) ? FLAG_REBUILT : 8'h00;
    endfunction

    // The job leaves its own die for step 3
    function void start(ndb_job_pred p, longint now);
      ndb_rb_pred rb = new();
      rb.p = p;
      rb.member_mask = p.job.stripe_mask & ~(16'(1) << p.job.die);
      rb.start_time = now;
      rb.first_request = -1;
      rb.last_settle = -1;
      rb.in_flight = 0;
      rb.ended = 0;
      rb.end_code = RB_NONE;
      rb.rebuilt = 0;
      rb.check_dp_error = planned_check_errors.exists(p.job.uid);
      rb.reported = 0;
      rb.in_flight_at_end = 0;
      for (int d = 0; d < 16; d++) begin
        if (!rb.member_mask[d]) continue;
        rb.members[d] = new();
        rb.members[d].die = d;
        rb.members[d].parity = (d == int'(p.job.parity_die));
        rb.members[d].state = M_IDLE;
        rb.members[d].requests = 0;
        rb.members[d].dp_error_next = planned_dp_errors.exists(p.job.uid) &&
            planned_dp_errors[p.job.uid][d];
        rb.members[d].buffer_error_next = planned_buffer_errors.exists(p.job.uid) &&
            planned_buffer_errors[p.job.uid][d];
        for (int k = 0; k < 2; k++) begin
          rb.members[d].settled[k] = 0;
          rb.members[d].late[k] = 0;
        end
      end
      if ($countones(rb.member_mask) > max_members) max_members = $countones(rb.member_mask);
      p.state = J_REBUILD;
      rebuilds.push_back(rb);
      of_job[p.job.uid] = rb;
      if (rb.member_mask == 0) finish(rb, RB_NO_MEMBER, now, 1);
    endfunction

    // The step 3 outcome of a job deciding its last own round
    function ndb_outcome ladder_end(ndb_job_pred p);
      foreach (p.candidates[i]) if (p.candidates[i].kind == O_REBUILD) return p.candidates[i];
      return null;
    endfunction

    // A request on a member die at the job's page can only be a member read
    function bit is_member_req(ndb_job j, ndb_read_req req);
      bit [15:0] members = j.stripe_mask & ~(16'(1) << j.die);
      return members[req.die] && req.row == j.row && req.cw_index == j.cw_index &&
          req.page_type == j.page_type;
    endfunction

    // A job still deciding its last round whose step 3 this request shows
    function ndb_job_pred starting_job(const ref ndb_job_pred jobs[$], input ndb_read_req req,
                                       output ndb_outcome outcome);
      outcome = null;
      foreach (jobs[i]) begin
        ndb_job_pred p = jobs[i];
        if (p.state != J_DECIDE || !wants(p) || !is_member_req(p.job, req)) continue;
        outcome = ladder_end(p);
        if (outcome != null) return p;
      end
      return null;
    endfunction

    // Claim a read request as a member read; 0 when it belongs to no rebuild
    function bit on_request(ndb_read_req req, longint now);
      ndb_rb_pred rb = null;
      ndb_rb_member m;
      bit [31:0] sent;
      bit [31:0] want;
      foreach (rebuilds[i]) begin
        if (rebuilds[i].p.state == J_DONE && rebuilds[i].in_flight == 0 && rebuilds[i].reported)
          continue;
        if (is_member_req(rebuilds[i].p.job, req)) rb = rebuilds[i];
      end
      if (rb == null) return 0;
      m = rb.members[req.die];
      rb.p.last_activity = now;
      member_reads++;
      owner_of_req[req.uid] = rb;

      // One rebuild owns the buffer, and it keeps it until its reads are back
      foreach (rebuilds[i]) begin
        ndb_rb_pred other = rebuilds[i];
        if (other == rb || other.first_request < 0) continue;
        if (other.in_flight != 0 || (!other.ended && other.p.state != J_DONE))
          error($sformatf(
                "%s: member read on die %0d while the rebuild of %s still holds the buffer (%0d reads out)",
                rb.p.job.describe(),
                req.die,
                other.p.job.describe(),
                other.in_flight
                ));
      end
      if (rb.first_request < 0) rb.first_request = now;

      // The job's cell type, and entry 0 of its page kind, old or new when it
      // was written since the rebuild began
      sent = ndb_ref_model::word_of(req.offsets);
      want = regs.retry_table[rb.p.kind()][0];
      if (req.qlc != rb.p.qlc || !regs.retry_copy_fits(rb.p.kind(), 0, sent, rb.start_time))
        error($sformatf(
              "%s: member die %0d read with qlc %0d offsets %08h, expected entry 0 %08h",
              rb.p.job.describe(),
              req.die,
              req.qlc,
              sent,
              want
              ));

      // Two reads at most: hard first, then one at the job's deepest sense count
      if (rb.p.state == J_DONE && rb.reported)
        error($sformatf(
              "%s: member die %0d read after the job's report", rb.p.job.describe(), req.die));
      if (m.requests >= 2) begin
        error($sformatf("%s: member die %0d read a third time", rb.p.job.describe(), req.die));
        return 1;
      end
      if (m.requests == 1 && m.state != M_RETRY)
        error($sformatf(
              "%s: second read of member die %0d with its first %s",
              rb.p.job.describe(),
              req.die,
              m.state == M_READING ? "still out" : "passed"
              ));
      if (req.sense_count != (m.requests == 0 ? 1 : rb.p.deepest))
        error($sformatf(
              "%s: read %0d of member die %0d with sense count %0d, expected %0d",
              rb.p.job.describe(),
              m.requests + 1,
              req.die,
              req.sense_count,
              m.requests == 0 ? 1 : rb.p.deepest
              ));
      if (m.requests == 1) second_reads++;
      if (m.requests == 1 && req.sense_count == WIDE_SENSE) wide_member_reads++;
      m.req[m.requests] = req;
      m.requests++;
      m.state = M_READING;
      rb.in_flight++;
      return 1;
    endfunction

    function bit owns(int unsigned uid);
      return owner_of_req.exists(uid);
    endfunction

    // Decode a member read with its die's table; converged and checked
    function bit member_decode(ndb_rb_member m, ndb_rb_pred rb, ndb_round_log log,
                               output int unsigned iterations, output bit miscorrection);
      int unsigned t = regs.table_index(m.die, rb.p.job.page_type, log.req.sense_count, rb.p.qlc);
      int llr_table[WIDE_ENTRIES] = regs.llr_active[t];
      ndb_dec_model_pkg::ndb_dec_model dec = regs_model.dec;
      int unsigned check;
      for (int c = 0; c < COLUMNS; c++) begin
        for (int i = 0; i < Z; i++)
        dec.llr[c][i] = byte'(llr_table[bin_of(log.planes, log.req.sense_count, c, i)]);
      end
      dec.decode(regs.iter_cap[4:0] + 1, regs.ctrl[0], regs.offsets[3:0], regs.offsets[11:8]);
      regs_model.decodes_run++;
      iterations = dec.iterations;
      miscorrection = 0;
      if (!dec.converged) return 0;
      begin
        col_t words[INFO_COLUMNS];
        for (int c = 0; c < INFO_COLUMNS; c++) words[c] = dec.hd_final[c];
        words_to_payload(words, m.payload);
      end
      if (m.parity) return 1;

      // A data member passes on its CRC-32C and guard alone
      check = payload_check(m.payload, 64'h0, 16'h0, 16'h0);
      if (check == CHK_CRC || check == CHK_GUARD) begin
        miscorrection = 1;
        return 0;
      end
      return 1;
    endfunction

    // A member read settled on the channel side
    function void on_settle(ndb_round_log log, longint now, output int unsigned decodes,
                            output int unsigned iterations, output int unsigned miscorrections,
                            output int unsigned erased);
      ndb_rb_pred rb = owner_of_req[log.req.uid];
      ndb_rb_member m = rb.members[log.req.die];
      int k = (m.requests == 2 && m.req[1].uid == log.req.uid) ? 1 : 0;
      bit pass;
      decodes = 0;
      iterations = 0;
      miscorrections = 0;
      erased = 0;
      owner_of_req.delete(log.req.uid);
      rb.in_flight--;
      rb.last_settle = now;
      rb.p.last_activity = now;
      m.settled[k] = 1;
      m.settle_time[k] = now;
      m.status[k] = log.status;

      // Decode and check every read that arrived intact, late ones included. A
      // hard plane that looks erased is counted and decoded like any other.
      pass = 0;
      if (log.status == ST_OK && CW_BITS - plane_ones(log.planes[0]) <= regs.erased_threshold) begin
        erased = 1;
        erased_planes++;
      end
      if (log.status == ST_OK) begin
        int unsigned iter;
        bit miscorrect;
        pass = member_decode(m, rb, log, iter, miscorrect);
        decodes = 1;
        iterations = iter;
        miscorrections = miscorrect;
      end

      // Results after the end are counted and discarded
      if (rb.ended) begin
        m.late[k] = 1;
        late_results++;
        return;
      end
      if (pass && m.dp_error_next) begin
        m.dp_error_next = 0;
        pass = 0;
      end

      // A planned buffer error stops this member's XOR, which needs a member before it
      if (pass && m.buffer_error_next) begin
        m.buffer_error_next = 0;
        if (combined_count(rb) == 0)
          error($sformatf(
                "%s: member die %0d passed first, so its plain write reads no buffer word to corrupt",
                rb.p.job.describe(),
                m.die
                ));
        m.state = M_STOPPED;
        buffer_errors++;
        finish(rb, RB_BUFFER_DP, now, 1);
        return;
      end
      if (pass) begin
        m.state = M_PASSED;
        check_combined(rb, now);

        // Count a rebuilt codeword that fails its checks as a miscorrection. The
        // XOR of codewords is a codeword, and only a data-path error in that
        // check is set apart from the miscorrections.
        if (rb.ended && rb.end_code == RB_CHECK_FAILED) miscorrections++;
      end else if (k == 0) begin
        m.state = M_RETRY;
      end else begin
        m.state = M_FAILED;
        rb.end_on_channel = (log.status != ST_OK);
        finish(rb, RB_MEMBER_FAILED, now, rb.end_on_channel);
      end
    endfunction

    function int unsigned combined_count(ndb_rb_pred rb);
      int unsigned count = 0;
      for (int d = 0; d < 16; d++)
      if (rb.members[d] != null && rb.members[d].state == M_PASSED) count++;
      return count;
    endfunction

    // Every member combined: the buffer holds the missing member
    function void check_combined(ndb_rb_pred rb, longint now);
      payload_t sum;
      int unsigned check;
      for (int d = 0; d < 16; d++) begin
        if (rb.members[d] != null && rb.members[d].state != M_PASSED) return;
      end
      foreach (sum[k]) sum[k] = 8'h00;
      for (int d = 0; d < 16; d++) begin
        if (rb.members[d] == null) continue;
        foreach (sum[k]) sum[k] ^= rb.members[d].payload[k];
      end
      if (rb.p.has_page) begin
        for (int k = 0; k < PAYLOAD_BYTES; k++) begin
          if (sum[k] != rb.p.stored_payload[k]) begin
            error($sformatf(
                  "%s: model: the members XOR to a payload other than the stored one (byte %0d)",
                  rb.p.job.describe(),
                  k
                  ));
            break;
          end
        end
      end
      check = payload_check(sum, rb.p.job.lba, rb.p.job.app_tag, rb.p.job.app_mask);

      // A planned read error of the buffer while the rebuilt codeword is checked
      if (rb.check_dp_error) begin
        buffer_errors++;
        finish(rb, RB_BUFFER_DP, now, 1);
        return;
      end
      if (check == CHK_PASS) begin
        rb.rebuilt = 1;
        rb.p.state = J_OUTPUT;
        finish(rb, RB_COMBINED, now, 1);
      end else begin
        finish(rb, RB_CHECK_FAILED, now, 1);
      end
    endfunction

    function void finish(ndb_rb_pred rb, int unsigned code, longint now, bit exact);
      rb.ended = 1;
      rb.end_code = code;
      rb.end_time = now;
      rb.end_on_channel = exact;
      rb.in_flight_at_end = rb.in_flight;
      if (code != RB_COMBINED) begin
        rb.p.state  = J_ESCALATE;
        rb.p.reason = ESC_REBUILD;
      end
      if (rb.in_flight != 0) ended_with_reads_out++;

      // REBUILDS counts every rebuild that combined all members, whatever its check found
      if (code == RB_COMBINED || code == RB_CHECK_FAILED || (code == RB_BUFFER_DP && rb.check_dp_error))
        rebuilds_done++;
      else rebuild_failures++;
    endfunction

    // A data-path error planned in the XOR of a member's first read that passes
    function void plan_dp_error(ndb_job j, int die);
      bit [15:0] members = j.stripe_mask & ~(16'(1) << j.die);
      if (!members[die]) begin
        error($sformatf("%s: no rebuild member on die %0d to inject into", j.describe(), die));
        return;
      end
      if (!planned_dp_errors.exists(j.uid)) planned_dp_errors[j.uid] = 0;
      planned_dp_errors[j.uid][die] = 1;
    endfunction

    // A read error planned on the rebuild buffer: in the XOR of a member that
    // passes after another, or in the check of the rebuilt codeword
    function void plan_buffer_error(ndb_job j, int die);
      bit [15:0] members = j.stripe_mask & ~(16'(1) << j.die);
      if (!members[die]) begin
        error($sformatf("%s: no rebuild member on die %0d to inject into", j.describe(), die));
        return;
      end
      if (!planned_buffer_errors.exists(j.uid)) planned_buffer_errors[j.uid] = 0;
      planned_buffer_errors[j.uid][die] = 1;
    endfunction

    function void plan_check_error(ndb_job j);
      planned_check_errors[j.uid] = 1;
    endfunction

    // Escalation words 10 and 11 against the model; the rest of the report is
    // compared by the scoreboard, so these two are masked there after this check
    function void check_report(ndb_job_pred p, const ref bit [31:0] words[REPORT_WORDS],
                               ref bit [31:0] want[REPORT_WORDS],
                               ref bit [31:0] masks[REPORT_WORDS]);
      ndb_rb_pred rb = rebuild_of(p);
      bit [15:0] passed = words[10][15:0];
      bit [15:0] failed = words[10][31:16];
      int unsigned end_code = words[11][3:1];
      bit [15:0] twice = words[11][31:16];
      bit [15:0] want_twice = 0;
      if (rb == null) return;
      rb.reported = 1;
      want[10] = words[10];
      masks[10] = 0;
      want[11][31:1] = words[11][31:1];
      masks[11] = 32'h1;
      if (!rb.ended) begin
        error($sformatf(
              "%s: escalation with rebuild end %0d while the model still waits for members",
              p.job.describe(),
              end_code
              ));
        return;
      end
      if (end_code != rb.end_code)
        error($sformatf("%s: rebuild end %0d, expected %0d", p.job.describe(), end_code, rb.end_code
              ));
      if ((passed & failed) != 0)
        error($sformatf("%s: members %04h both passed and failed", p.job.describe(), passed & failed
              ));
      if (((passed | failed) & ~rb.member_mask) != 0)
        error($sformatf(
              "%s: passed %04h and failed %04h name dies outside the members %04h",
              p.job.describe(),
              passed,
              failed,
              rb.member_mask
              ));
      for (int d = 0; d < 16; d++) begin
        ndb_rb_member m = rb.members[d];
        string seen;
        if (m == null) continue;
        if (m.requests == 2) want_twice[d] = 1;
        seen = passed[d] ? "passed" : failed[d] ? "failed" : "neither";
        case (m.state)
          M_IDLE:
          if (passed[d] || failed[d])
            error($sformatf(
                  "%s: member die %0d never read but reported %s", p.job.describe(), d, seen));
          // A passed read may still be decoding or waiting for the buffer at an early end
          M_PASSED:
          if (!passed[d] && (rb.end_code == RB_CHECK_FAILED ||
                             (rb.end_code == RB_BUFFER_DP && rb.check_dp_error) ||
                             rb.end_time - m.settle_time[m.requests-1] > COMBINE_SPAN))
            error($sformatf(
                  "%s: member die %0d passed %0d cycles before the end but reported %s",
                  p.job.describe(),
                  d,
                  rb.end_time - m.settle_time[m.requests-1],
                  seen
                  ));
          // A member whose XOR stopped on the buffer was never combined
          M_STOPPED:
          if (passed[d] || failed[d])
            error($sformatf(
                  "%s: member die %0d whose XOR stopped on a buffer error reported %s",
                  p.job.describe(),
                  d,
                  seen
                  ));
          // A read that arrived while the fatal decode ran may have passed, and may
          // have been combined
          M_READING:
          if (!failed[d] && !(!rb.end_on_channel && m.settled[m.requests-1]))
            error($sformatf(
                  "%s: member die %0d whose last read was out at the end reported %s",
                  p.job.describe(),
                  d,
                  seen
                  ));
          default:
          if (!failed[d])
            error($sformatf(
                  "%s: member die %0d whose last read failed reported %s", p.job.describe(), d, seen
                  ));
        endcase
      end
      // A stopped XOR follows the plain write of an earlier member
      for (int d = 0; d < 16; d++) begin
        if (rb.members[d] != null && rb.members[d].state == M_STOPPED && passed == 0)
          error($sformatf(
                "%s: member die %0d stopped in its XOR, but no member is reported combined",
                p.job.describe(),
                d
                ));
      end
      if (twice != want_twice)
        error($sformatf(
              "%s: members read twice %04h, expected %04h", p.job.describe(), twice, want_twice));
    endfunction

    // A completion record of a job in step 3: a rebuilt codeword has no
    // iterations of its own die
    function void check_completion(ndb_job_pred p, int unsigned iter);
      ndb_rb_pred rb = rebuild_of(p);
      if (rb == null) return;
      rb.reported = 1;
      if (!rb.rebuilt)
        error($sformatf("%s: completion record for a rebuild that did not combine", p.job.describe()
              ));
      else if (iter != 0)
        error($sformatf(
              "%s: rebuilt completion with iterations %0d, expected 0", p.job.describe(), iter));
    endfunction

    function int unsigned open_rebuilds();
      int unsigned count = 0;
      foreach (rebuilds[i]) if (!rebuilds[i].ended) count++;
      return count;
    endfunction

    function string summary();
      return $sformatf(
          "%0d rebuilds, %0d combined, %0d ended early, %0d member reads (%0d second), %0d late results, %0d ended with reads out",
          rebuilds.size(),
          rebuilds_done,
          rebuild_failures,
          member_reads,
          second_reads,
          late_results,
          ended_with_reads_out
      );
    endfunction
  endclass

  // A QLC stripe: a top-page job's members are read as QLC at entry 0 of its
  // kind and combine, and a member read as TLC is refused
  function automatic int qlc_self_check(ndb_nand_model flash, ndb_ref_model model,
                                        ndb_rb_model rb, ndb_rng rng, bit [23:0] row);
    localparam bit [15:0] DIES = 16'h3C00;
    localparam int LOST = 11;
    localparam int PARITY = 13;
    payload_t data[16][4];
    bit [31:0] words[PAYLOAD_BYTES/4];
    ndb_die_profile saved[16];
    int failures = 0;
    int unsigned next_uid = 32'hF100_0000;
    ndb_rb_pred made;

    $display("rebuild model self-check: QLC stripe");
    for (int d = 0; d < 16; d++) begin
      saved[d] = flash.profile[d];
      if (!DIES[d]) continue;
      flash.profile[d] = new();
      flash.profile[d].qlc = 1;
      for (int t = 0; t < 4; t++) begin
        rng.fill_words(words);
        payload_fill(words, data[d][t], {rng.u32(), rng.u32()}, 16'(rng.u32()));
      end
    end
    flash.write_stripe4(DIES, 4'(PARITY), row, 2'd2, data);

    for (int page = 3; page >= 2; page--) begin
      ndb_job_pred p = new();
      ndb_job j = new();
      int kind = ndb_reg_mirror::kind_of(1, page);
      j.uid = 32'hF100_0000 + page;
      j.die = 4'(LOST);
      j.row = row;
      j.cw_index = 2'd2;
      j.page_type = 2'(page);
      j.lba = {
        data[LOST][page][4100],
        data[LOST][page][4101],
        data[LOST][page][4102],
        data[LOST][page][4103]
      };
      j.app_tag = payload_app_tag(data[LOST][page]);
      j.app_mask = 16'hFFFF;
      j.stripe_mask = DIES;
      j.parity_die = 4'(PARITY);
      j.rebuild_en = 1;
      p.job = j;
      p.qlc = 1;
      p.has_page = 1;
      p.stored_payload = data[LOST][page];
      rb.start(p, 1000);

      // The top page: every member read as QLC, settled in a random order
      if (page == 3) begin
        ndb_read_req reqs[$];
        for (int d = 0; d < 16; d++) begin
          ndb_read_req req;
          if (!DIES[d] || d == LOST) continue;
          req = new();
          req.uid = next_uid++;
          req.die = 4'(d);
          req.row = row;
          req.cw_index = 2'd2;
          req.page_type = 2'(page);
          req.qlc = 1;
          for (int k = 0; k < THRESHOLDS; k++)
            req.offsets[k] = byte'(model.regs.retry_table[kind][0][8*k+:8]);
          req.sense_count = 1;
          if (!rb.on_request(req, 1010)) begin
            failures++;
            $display("ERROR: QLC member read on die %0d not claimed", d);
          end
          reqs.push_back(req);
        end
        reqs.shuffle();
        foreach (reqs[i]) begin
          ndb_round_log log = new();
          int offsets[THRESHOLDS];
          int unsigned decodes;
          int unsigned iterations;
          int unsigned miscorrections;
          int unsigned erased;
          log.req = reqs[i];
          log.status = ST_OK;
          ndb_ref_model::offsets_of(ndb_ref_model::word_of(reqs[i].offsets), offsets);
          void'(flash.read(reqs[i].die, row, 2'd2, page, offsets, 1, log.planes));
          rb.on_settle(log, 1100, decodes, iterations, miscorrections, erased);
        end
        made = rb.rebuild_of(p);
        if (made.end_code != RB_COMBINED || rb.errors.size() != 0 || p.state != J_OUTPUT) begin
          failures++;
          $display("ERROR: QLC top page rebuild ended %0d in state %s, model errors: %p",
                   made.end_code, p.state.name(), rb.errors);
        end
        rb.errors.delete();
        continue;
      end

      // The upper page: a member read as TLC at the TLC entry 0 is refused
      begin
        ndb_read_req req = new();
        req.uid = next_uid++;
        req.die = 4'(10);
        req.row = row;
        req.cw_index = 2'd2;
        req.page_type = 2'(page);
        req.qlc = 0;
        for (int k = 0; k < THRESHOLDS; k++)
          req.offsets[k] = byte'(model.regs.retry_table[page][0][8*k+:8]);
        req.sense_count = 1;
        void'(rb.on_request(req, 1200));
        if (rb.errors.size() == 0) begin
          failures++;
          $display("ERROR: a TLC member read of a QLC job passed");
        end
        rb.errors.delete();
      end
    end
    foreach (saved[d]) flash.profile[d] = saved[d];
    return failures;
  endfunction

  // Self-check on a model-made stripe: every member order and failure below has
  // a known account
  function automatic int self_check(ndb_nand_model flash, ndb_ref_model model, int unsigned seed);
    ndb_rng rng = new(seed ^ 32'h5242_5342);
    ndb_rb_model rb = new(model, flash);
    payload_t data[16][3];
    payload_t sum;
    bit [31:0] words[PAYLOAD_BYTES/4];
    bit [23:0] row = 24'hF0_0000 | 24'(rng.range(0, 4095));
    int failures = 0;
    int unsigned late_decodes = 0;
    bit [31:0] saved_ctrl;
    ndb_wordline parity_line;
    int unsigned next_uid = 32'hF000_0000;
    for (int d = 0; d < 6; d++) begin
      for (int t = 0; t < 3; t++) begin
        rng.fill_words(words);
        payload_fill(words, data[d][t], {rng.u32(), rng.u32()}, 16'(rng.u32()));
      end
    end
    flash.write_stripe(16'h003F, 4'd5, row, 2'd1, data);

    // The stripe XORs to zero and the parity member is a codeword
    for (int t = 0; t < 3; t++) begin
      flash.stripe_xor(16'h003F, row, 2'd1, t, sum);
      foreach (sum[k])
      if (sum[k] != 0) begin
        failures++;
        $display("ERROR: stripe page %0d does not XOR to zero at byte %0d", t, k);
        break;
      end
      parity_line = flash.line(4'd5, row, 2'd1);
      if (codeword_syndrome(parity_line.codeword[t]) != 0) begin
        failures++;
        $display("ERROR: parity member of page %0d is not a codeword", t);
      end
    end
    saved_ctrl = model.regs.ctrl;
    model.regs.ctrl = 32'h4;

    for (int scenario = 0; scenario < 4; scenario++) begin
      ndb_job_pred p = new();
      ndb_job j = new();
      ndb_read_req reqs[$];
      int lost = scenario + 1;
      int page = scenario % 3;
      int unsigned want_end;
      ndb_rb_pred made;
      bit [31:0] report[REPORT_WORDS];
      bit [31:0] want[REPORT_WORDS];
      bit [31:0] masks[REPORT_WORDS];
      j.uid = 32'hF000_0000 + scenario;
      j.die = 4'(lost);
      j.row = row;
      j.cw_index = 2'd1;
      j.page_type = 2'(page);
      j.lba = {
        data[lost][page][4100],
        data[lost][page][4101],
        data[lost][page][4102],
        data[lost][page][4103]
      };
      j.app_tag = payload_app_tag(data[lost][page]);
      j.app_mask = 16'hFFFF;
      j.stripe_mask = (scenario == 3) ? (16'(1) << lost) : 16'h003F;
      j.parity_die = 4'd5;
      j.rebuild_en = 1;
      p.job = j;
      p.has_page = 1;
      p.stored_payload = data[lost][page];
      rb.start(p, 0);

      // Send every member's first read, then settle them in a random order
      for (int d = 0; d < 6; d++) begin
        ndb_read_req req;
        if (d == lost || scenario == 3) continue;
        req = new();
        req.uid = next_uid++;
        req.die = 4'(d);
        req.row = row;
        req.cw_index = 2'd1;
        req.page_type = 2'(page);
        for (int k = 0; k < THRESHOLDS; k++)
          req.offsets[k] = byte'(model.regs.retry_table[page][0][8*k+:8]);
        req.qlc = 0;
        req.sense_count = 1;
        if (!rb.on_request(req, 10)) begin
          failures++;
          $display("ERROR: scenario %0d: member read on die %0d not claimed", scenario, d);
        end
        reqs.push_back(req);
      end
      reqs.shuffle();
      if (scenario == 1) begin
        foreach (reqs[i])
        if (reqs[i].die == 0) begin
          ndb_read_req first = reqs[i];
          reqs.delete(i);
          reqs.push_front(first);
          break;
        end
      end
      while (reqs.size() != 0) begin
        ndb_read_req  req = reqs.pop_front();
        ndb_round_log log = new();
        int unsigned  decodes;
        int unsigned  iterations;
        int unsigned  miscorrections;
        int unsigned  erased;
        int unsigned  late_before;
        bit           erased_look;
        log.req = req;
        log.status = ST_OK;
        begin
          int offsets[THRESHOLDS];
          ndb_ref_model::offsets_of(ndb_ref_model::word_of(req.offsets), offsets);
          void'(flash.read(req.die, row, 2'd1, page, offsets, req.sense_count, log.planes));
        end

        // Scenario 0 gives die 0 an erased-looking first read, decoded and counted
        erased_look = (scenario == 0 && req.die == 0 && req.sense_count == 1);
        if (erased_look) for (int w = 0; w < COLUMNS; w++) log.planes[0][w] = '1;

        // Scenario 1 fails die 0 twice, and its last good member arrives after the end
        if (req.die == 0 && scenario != 0) log.status = ST_NAND;
        late_before = rb.late_results;
        rb.on_settle(log, 100, decodes, iterations, miscorrections, erased);
        if (erased != erased_look) begin
          failures++;
          $display("ERROR: scenario %0d: read of die %0d counted %0d erased planes, expected %0d",
                   scenario, req.die, erased, erased_look);
        end

        // Every intact read is decoded, a late one included
        if (decodes != (log.status == ST_OK)) begin
          failures++;
          $display("ERROR: scenario %0d: read of die %0d with status %0d gave %0d decodes",
                   scenario, req.die, log.status, decodes);
        end
        if (rb.late_results != late_before) late_decodes += decodes;
        if ((log.status != ST_OK || erased_look) && req.sense_count == 1) begin
          ndb_read_req again = new();
          again.uid = next_uid++;
          again.die = req.die;
          again.row = row;
          again.cw_index = 2'd1;
          again.page_type = 2'(page);
          again.offsets = req.offsets;
          again.qlc = 0;
          again.sense_count = 3;
          void'(rb.on_request(again, 200));
          if (scenario == 1) reqs.push_front(again);
          else reqs.push_back(again);
        end
      end
      if (scenario == 0) want_end = RB_COMBINED;
      else if (scenario == 3) want_end = RB_NO_MEMBER;
      else want_end = RB_MEMBER_FAILED;
      made = rb.rebuild_of(p);
      if (made.end_code != want_end || rb.errors.size() != 0) begin
        failures++;
        $display("ERROR: scenario %0d ended %0d, expected %0d, model errors: %p", scenario,
                 made.end_code, want_end, rb.errors);
      end
      rb.errors.delete();
      if (want_end == RB_COMBINED && (p.state != J_OUTPUT || rb.flags_of(p) != FLAG_REBUILT)) begin
        failures++;
        $display("ERROR: scenario %0d: a combined rebuild is not due for output", scenario);
      end
      if (want_end == RB_COMBINED) continue;

      // A true account passes, and one that calls the failed die passed does not
      foreach (report[w]) report[w] = 0;
      report[11][3:1] = 3'(want_end);
      if (scenario != 3) begin
        report[10][16] = 1;
        report[11][16] = 1;
        for (int d = 1; d < 6; d++)
        if (d != lost) report[10][d] = made.members[d].state == M_PASSED;
        for (int d = 1; d < 6; d++) if (d != lost && !report[10][d]) report[10][16+d] = 1;
      end
      rb.check_report(p, report, want, masks);
      if (rb.errors.size() != 0) begin
        failures++;
        $display("ERROR: scenario %0d: true report refused: %p", scenario, rb.errors);
      end
      rb.errors.delete();
      report[10][0]  = 1;
      report[10][16] = 0;
      rb.check_report(p, report, want, masks);
      if (rb.errors.size() == 0) begin
        failures++;
        $display("ERROR: scenario %0d: false report accepted", scenario);
      end
      rb.errors.delete();
    end
    failures += qlc_self_check(flash, model, rb, rng, row ^ 24'h00_0800);
    model.regs.ctrl = saved_ctrl;
    if (late_decodes == 0) begin
      failures++;
      $display("ERROR: no member read that arrived after its rebuild ended was decoded");
    end
    if (rb.late_results == 0) begin
      failures++;
      $display("ERROR: no late member result was seen");
    end
    $display("rebuild model self-check: %s", rb.summary());
    return failures;
  endfunction

endpackage
