// Recovery sequencer test cases, included by tb_seq

// Scripted rounds for the directed cases
function automatic void set_round(int i, int k, xfer_kind_e xfer, bit converge,
                                  check_result_e check);
  inst_scen[i][k].xfer = xfer;
  inst_scen[i][k].converge = converge;
  inst_scen[i][k].check = check;
  inst_scen[i][k].map_dp = 1'b0;
  inst_scen[i][k].dec_dp = 1'b0;
endfunction

task automatic submit_mixed(int count);
  for (int n = 0; n < count; n++) finish_job(new_job(1'b1));
endtask

task automatic submit_clean(int count);
  for (int n = 0; n < count; n++) finish_job(new_job(1'b0));
endtask

// Fill every slot and hold ready low
task automatic test_full();
  credits_on = 1'b0;
  submit_clean(NumJobs + 3);
  repeat (2000) @(negedge clk);
  $display("tb_seq: %0d jobs live, job_ready low for %0d cycles with a job offered", live_jobs(),
           ready_low_full);
  if (live_jobs() != int'(NumJobs))
    harness.fail($sformatf("%0d jobs live, expected %0d", live_jobs(), NumJobs));
  if (ready_low_full < 1000) harness.fail("job_ready was not held low on a full table");
  credits_on = 1'b1;
  wait_all_done(200_000);
endtask

// Answer with no delay so events of one job meet in the pipeline
task automatic test_b2b();
  delay_max = 0;
  ready_pct = 100;
  submit_clean(24);
  submit_mixed(16);
  wait_all_done(200_000);
  $display("tb_seq: %0d events took a forwarded control word", forward_hits);
  if (forward_hits == 0) harness.fail("no back-to-back events of one job");
endtask

// One credit at a time
task automatic test_credits();
  credit_limit = 1;
  submit_mixed(24);
  wait_all_done(300_000);
endtask

// Lost plane after an OK response, lost response, NAND error: three of each, and three jobs with
// a lost plane and then a lost response, so 12 time-outs and 3 NAND errors
task automatic test_timeout();
  for (int n = 0; n < 12; n++) begin
    int i;
    i = new_job(1'b0);
    case (n % 4)
      0: set_round(i, 0, X_LOST_PLANE, 1'b1, CHK_PASS);
      1: set_round(i, 0, X_LOST_RSP, 1'b1, CHK_PASS);
      2: set_round(i, 0, X_NAND, 1'b1, CHK_PASS);
      default: begin
        set_round(i, 0, X_LOST_PLANE, 1'b1, CHK_PASS);
        set_round(i, 1, X_LOST_RSP, 1'b1, CHK_PASS);
      end
    endcase
    finish_job(i);
  end
  wait_all_done(300_000);
  drain_channel();
  $display("tb_seq: %0d time-outs (%0d judged), %0d NAND errors (%0d judged)", timeouts_seen,
           timeouts_expected, nand_seen, nand_expected);
  if (timeouts_seen != 12 || timeouts_expected != 12) harness.fail("time-out count");
  if (nand_seen != 3 || nand_expected != 3) harness.fail("NAND error count");
endtask

// Early failure with late planes and response while the context is reused
task automatic test_r6();
  unfiltered = 1'b1;
  for (int n = 0; n < 24; n++) begin
    int i;
    i = new_job(1'b0);
    if (n % 3 == 0) set_round(i, 0, X_CRC, 1'b1, CHK_PASS);
    finish_job(i);
  end
  wait_all_done(300_000);
  drain_channel();
  $display("tb_seq: %0d stale responses counted, %0d judged stale, %0d of them after their context was reused",
           stale_seen, stale_expected, stale_reused);
  if (stale_reused == 0) harness.fail("no late response arrived after its context was reused");
  if (stale_seen != stale_expected) harness.fail("stale response count");
endtask

// A three-plane request waits in age order behind held buffers
task automatic test_r4();
  int holders[NumBufs];
  int wide;
  int younger[3];
  int wide_pos;
  for (int b = 0; b < NumBufs; b++) begin
    holders[b] = new_job(1'b0);
    map_hold[holders[b]] = 1'b1;
    finish_job(holders[b]);
  end
  wait (issue_order.size() == NumBufs);
  repeat (100) @(negedge clk);

  // The sense count is forced while only this job queues its request
  wide = new_job(1'b0);
  inst_forced_sense[wide] = 3;
  force dut.u_grant.push_sense = SENSE_SOFT3;
  finish_job(wide);
  wait (inst_accepted[wide]);
  repeat (30) @(negedge clk);
  release dut.u_grant.push_sense;
  // Every slot left after the holders and the wide request
  for (int n = 0; n < int'(NumJobs - NumBufs - 1); n++) begin
    younger[n] = new_job(1'b0);
    finish_job(younger[n]);
    wait (inst_accepted[younger[n]]);
    repeat (30) @(negedge clk);
  end

  // Free buffers one at a time
  for (int b = 0; b < 3; b++) begin
    map_hold[holders[b]] = 1'b0;
    repeat (200) @(negedge clk);
    if (b < 2 && issue_order.size() != NumBufs)
      harness.fail("a younger one-plane read passed the three-plane read");
  end
  for (int b = 3; b < NumBufs; b++) map_hold[holders[b]] = 1'b0;
  wait_all_done(200_000);
  wide_pos = -1;
  foreach (issue_order[n]) if (issue_order[n] == wide && wide_pos < 0) wide_pos = n;
  $display("tb_seq: three-plane read issued at position %0d", wide_pos);
  if (wide_pos != int'(NumBufs)) harness.fail("three-plane read not granted first");
endtask

// Twelve rounds at the limit
task automatic test_bound12();
  int i;
  cfg.retry_count = 9;
  i = new_job(1'b0);
  set_round(i, 0, X_CRC, 1'b1, CHK_PASS);
  set_round(i, 1, X_NAND, 1'b1, CHK_PASS);
  for (int k = 2; k < MAX_ROUNDS; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
  finish_job(i);
  i = new_job(1'b0);
  for (int k = 0; k < 9; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
  for (int k = 9; k < MAX_ROUNDS; k++) set_round(i, k, X_LOST_PLANE, 1'b1, CHK_PASS);
  finish_job(i);
  i = new_job(1'b0);
  for (int k = 0; k < 9; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
  set_round(i, 9, X_CRC, 1'b1, CHK_PASS);
  inst_scen[i][10].map_dp = 1'b1;
  set_round(i, 11, X_OK, 1'b1, CHK_PASS);
  finish_job(i);
  i = new_job(1'b0);
  for (int k = 0; k < MAX_ROUNDS; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
  finish_job(i);
  for (int n = 0; n < num_inst; n++)
    $display("tb_seq: job %0d expects %0d rounds", n, exp_rounds[n]);
  submit_mixed(12);
  wait_all_done(300_000);
endtask

task automatic test_erased();
  for (int n = 0; n < 10; n++) begin
    int i;
    i = new_job(1'b0);
    if (n % 2 == 1) set_round(i, 0, X_NAND, 1'b1, CHK_PASS);
    set_round(i, n % 2, X_ERASED, 1'b1, CHK_PASS);
    finish_job(i);
  end
  wait_all_done(200_000);
endtask

// Run out of hard steps, by failed decodes and by miscorrections
task automatic test_ladder();
  for (int n = 0; n < 16; n++) begin
    int i;
    cfg.retry_count = RETRY_INDEX_W'(n % 10);
    i = new_job(1'b0);
    for (int k = 0; k < MAX_ROUNDS; k++) begin
      set_round(i, k, X_OK, (n % 2 == 1), (n % 2 == 1) ? CHK_REF_TAG_FAIL : CHK_NONE);
    end
    finish_job(i);
  end
  cfg.retry_count = 4;
  for (int n = 0; n < num_inst; n++) compute_expected(n);
  wait_all_done(300_000);
endtask

// Flip one descriptor bit in the job table after the first request
task automatic test_desc_err();
  int victims[$];
  delay_max = 40;
  for (int n = 0; n < 12; n++) begin
    int i;
    i = new_job(1'b0);
    for (int k = 0; k < 3; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
    finish_job(i);
    if (n % 3 == 0) victims.push_back(i);
  end
  foreach (victims[v]) begin
    int i;
    int bit_index;
    i = victims[v];
    wait (inst_reqs[i] > 0);
    @(negedge clk);
    bit_index = $urandom_range($bits(job_desc_t) - 1);
    $display("tb_seq: flipping descriptor bit %0d of slot %0d", bit_index, inst_slot[i]);
    dut.u_table.u_desc_ram.g_flop.mem[inst_slot[i]][bit_index] =
          ~dut.u_table.u_desc_ram.g_flop.mem[inst_slot[i]][bit_index];
    inst_desc_err[i] = 1'b1;
  end
  wait_all_done(300_000);
  // Each corrupted descriptor is read at least once, and each such read is a data-path error
  if (dp_seen < victims.size()) begin
    harness.fail($sformatf("%0d data-path error events for %0d corrupted descriptors", dp_seen,
                           victims.size()));
  end
endtask

// Reset with every slot full, then a job in the first cycle after it
task automatic test_reset();
  int i;
  int first_new;
  // Half the jobs hold every plane buffer, the others wait for one
  for (int n = 0; n < NumJobs; n++) begin
    i = new_job(1'b0);
    map_hold[i] = 1'b1;
    finish_job(i);
  end
  while (live_jobs() != int'(NumJobs)) @(negedge clk);
  repeat (300) @(negedge clk);
  $display("tb_seq: reset with %0d jobs live", live_jobs());
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  submit_queue.delete();
  model_reset();
  first_new = num_inst;
  i = new_job(1'b0);
  compute_expected(i);
  submit_queue.push_back(i);
  job_valid = 1'b1;
  job_desc = inst_desc[i];
  rst_n = 1'b1;
  @(negedge clk);
  if (!inst_accepted[i]) harness.fail("job not accepted in the first cycle after reset");
  submit_mixed(16);
  wait_all_done(300_000);
  check_ends(first_new);
endtask

// Reset values of the retry table from r = 0, -4, 4, -8, 8 and so on: r on every threshold of a
// TLC kind, and 2 r b / 15 rounded to the nearest on a QLC threshold at state boundary b
task automatic default_retry_table();
  for (int k = 0; k < PAGE_KINDS; k++) begin
    for (int e = 0; e < RETRY_ENTRIES; e++) begin
      int r;
      read_offsets_t entry;
      r = ((e % 2 == 1) ? -4 : 4) * ((e + 1) / 2);
      for (int t = 0; t < THRESHOLDS; t++) begin
        int scaled;
        scaled = 2 * r * boundary_of(k, t);
        if (k < 3) entry[t] = OFFSET_W'(r);
        else if (scaled >= 0) entry[t] = OFFSET_W'((scaled + 7) / 15);
        else entry[t] = OFFSET_W'(-((-scaled + 7) / 15));
      end
      write_entry(k, e, entry);
    end
  end

  // Compare a few entries with the reset table of the interface specification
  if (retry_entries[3][1] != 32'hFAFD_FEFF || retry_entries[4][4] != 32'h0E0A_0703
      || retry_entries[5][12] != 32'h3026_2010 || retry_entries[6][15] != 32'h00C4_DEF7
      || retry_entries[2][9] != 32'hECEC_ECEC || retry_entries[0][14] != 32'h0000_001C)
    harness.fail("reset retry entries differ from the specified table");
endtask

// Random entries, each threshold its own value
task automatic random_retry_table();
  for (int k = 0; k < PAGE_KINDS; k++) begin
    for (int e = 0; e < RETRY_ENTRIES; e++) write_entry(k, e, read_offsets_t'($urandom()));
  end
endtask

// One sent round against the entry worked out by hand, all four thresholds compared
task automatic expect_entry(int i, int k, int entry);
  read_offsets_t want;
  want = retry_entries[kind_of(i)][entry];
  if (sent_offsets[i][k] != want || exp_offsets[i][k] != want || exp_entry[i][k] != entry)
    harness.fail($sformatf(
                 "job %0d round %0d sent %h, reference entry %0d %h, worked out entry %0d %h",
                 i,
                 k,
                 sent_offsets[i][k],
                 exp_entry[i][k],
                 exp_offsets[i][k],
                 entry,
                 want
                 ));
endtask

// Sent entries and sense counts against a list worked out by hand
task automatic expect_rounds(int i, int entries[$], int senses[$]);
  string got;
  got = "";
  for (int k = 0; k < inst_reqs[i] && k < int'(MAX_ROUNDS); k++)
    got = {got, $sformatf(" %h/%0d", sent_offsets[i][k], sent_sense[i][k])};
  $display("tb_seq: job %0d page kind %0d offsets/sense per round:%s", i, kind_of(i), got);
  if (inst_reqs[i] != entries.size())
    harness.fail($sformatf(
                 "job %0d sent %0d rounds, worked out %0d", i, inst_reqs[i], entries.size()));
  if (exp_rounds[i] != entries.size())
    harness.fail($sformatf("job %0d reference has %0d rounds", i, exp_rounds[i]));
  foreach (entries[k]) begin
    if (k >= inst_reqs[i]) break;
    expect_entry(i, k, entries[k]);
    if (sent_sense[i][k] != senses[k] || exp_sense[i][k] != senses[k])
      harness.fail($sformatf(
                   "job %0d round %0d sense %0d, reference %0d, worked out %0d",
                   i,
                   k,
                   sent_sense[i][k],
                   exp_sense[i][k],
                   senses[k]
                   ));
  end
endtask

// Hard retries by the ones count, then both soft reads at the best offset
task automatic test_soft_ladder();
  int jobs[4];
  int last_synd[4] = '{200, 50, 120, 0};
  int ones[5] = '{30000, 30000, 5000, 18560, 18560};
  int synd[4] = '{300, 120, 500, 120};
  default_retry_table();
  cfg.ones_margin = 1000;
  cfg.retry_count = 4;
  for (int n = 0; n < 4; n++) begin
    int i;
    i = new_job(1'b0);
    inst_desc[i].page_type = page_type_e'(n % PAGE_TYPES);
    for (int k = 0; k < MAX_ROUNDS; k++) begin
      set_round(i, k, X_OK, 1'b0, CHK_NONE);
      inst_scen[i][k].ones = (k < 5) ? ones[k] : $urandom_range(65535);
      inst_scen[i][k].synd = (k < 4) ? synd[k] : 900;
    end
    inst_scen[i][4].synd = last_synd[n];
    // The last hard round of the fourth job is a miscorrection
    if (n == 3) set_round(i, 4, X_OK, 1'b1, CHK_REF_TAG_FAIL);
    jobs[n] = i;
    finish_job(i);
  end
  // Random tables and counts, against the reference ladder
  for (int n = 0; n < 12; n++) begin
    int i;
    i = new_job(1'b0);
    for (int k = 0; k < MAX_ROUNDS; k++) begin
      set_round(i, k, X_OK, 1'b0, CHK_NONE);
      inst_scen[i][k].ones = int'(HalfCells) + $urandom_range(6000) - 3000;
    end
    finish_job(i);
  end
  wait_all_done(300_000);

  // A lower page takes entries 1, 3, 2 and 4 by the ones counts, then the tie goes to the
  // earlier round
  expect_rounds(jobs[0], '{0, 1, 3, 2, 4, 1, 1}, '{1, 1, 1, 1, 1, 2, 3});
  // Middle reset entries all have key 0, so table order; the last hard decode is the best, so it
  // is compared in before the estimator has it
  expect_rounds(jobs[1], '{0, 1, 2, 3, 4, 4, 4}, '{1, 1, 1, 1, 1, 2, 3});
  // Upper page in table order, and an equal weight keeps the earlier round
  expect_rounds(jobs[2], '{0, 1, 2, 3, 4, 1, 1}, '{1, 1, 1, 1, 1, 2, 3});
  // A converged decode counts as weight 0
  expect_rounds(jobs[3], '{0, 1, 3, 2, 4, 4, 4}, '{1, 1, 1, 1, 1, 2, 3});

  soft_ladder_keys();
endtask

// Job of one page kind with scripted ones counts and weights
function automatic int keyed_job(int kind, int ones[$], int synd[$]);
  int i;
  i = new_job(1'b0);
  inst_desc[i].page_type = page_type_e'(kind);
  for (int k = 0; k < MAX_ROUNDS; k++) begin
    set_round(i, k, X_OK, 1'b0, CHK_NONE);
    inst_scen[i][k].ones = (k < ones.size()) ? ones[k] : int'(HalfCells);
    inst_scen[i][k].synd = (k < synd.size()) ? synd[k] : 900;
  end
  return i;
endfunction

// Entries with a different offset on every threshold, chosen by their keys. The table is
// written while the block is idle, so the first reads copy the new entry 0.
task automatic soft_ladder_keys();
  int lower;
  int middle;
  int upper;
  $display("tb_seq: second batch with entries that differ on every threshold");
  for (int e = 0; e < RETRY_ENTRIES; e++) begin
    read_offset_t r;
    r = OFFSET_W'(e);
    // Upper page keys: 24, -20, 2, 38, -29, then 6 e
    write_entry(2, e, {-OFFSET_W'(2) * r, OFFSET_W'(2) * r, -r, r});
    // Middle page keys: 8, -8, 13, 9, then -1
    write_entry(1, e, {OFFSET_W'(8'h55), OFFSET_W'(8'h66), r + OFFSET_W'(1), r});
    // Lower page keys: 5, -3, 9, -11, then 20 and up
    write_entry(0, e, {OFFSET_W'(8'h77), OFFSET_W'(8'h11), OFFSET_W'(8'h22), r + OFFSET_W'(16)});
  end
  write_entry(2, 0, {OFFSET_W'(-9), OFFSET_W'(7), OFFSET_W'(-5), OFFSET_W'(3)});
  write_entry(2, 1, {OFFSET_W'(40), OFFSET_W'(30), OFFSET_W'(20), OFFSET_W'(10)});
  write_entry(2, 2, {OFFSET_W'(-4), OFFSET_W'(-3), OFFSET_W'(-2), OFFSET_W'(-1)});
  write_entry(2, 3, {OFFSET_W'(3), OFFSET_W'(2), OFFSET_W'(1), OFFSET_W'(40)});
  write_entry(2, 4, {OFFSET_W'(-16), OFFSET_W'(11), OFFSET_W'(6), OFFSET_W'(-50)});
  write_entry(1, 0, {OFFSET_W'(0), OFFSET_W'(0), OFFSET_W'(-2), OFFSET_W'(6)});
  write_entry(1, 1, {OFFSET_W'(0), OFFSET_W'(0), OFFSET_W'(9), OFFSET_W'(1)});
  write_entry(1, 2, {OFFSET_W'(0), OFFSET_W'(0), OFFSET_W'(-20), OFFSET_W'(-7)});
  write_entry(1, 3, {OFFSET_W'(0), OFFSET_W'(0), OFFSET_W'(3), OFFSET_W'(12)});
  write_entry(0, 0, {OFFSET_W'(8'h7F), OFFSET_W'(8'h7F), OFFSET_W'(8'h7F), OFFSET_W'(5)});
  write_entry(0, 1, {OFFSET_W'(0), OFFSET_W'(0), OFFSET_W'(0), OFFSET_W'(-3)});
  write_entry(0, 2, {OFFSET_W'(0), OFFSET_W'(0), OFFSET_W'(0), OFFSET_W'(9)});
  write_entry(0, 3, {OFFSET_W'(0), OFFSET_W'(0), OFFSET_W'(0), OFFSET_W'(-11)});

  // Upper: key 24 with too many ones takes entry 1 (-20), too few then entry 2 (2), whose
  // transfer fails and is sent again, too many then entry 4 (-29), in range entry 3; the best
  // decode is that of round 1
  upper = keyed_job(2, '{30000, 5000, 0, 30000, 18560, 18560}, '{300, 90, 0, 500, 120, 200});
  set_round(upper, 2, X_CRC, 1'b1, CHK_PASS);
  finish_job(upper);

  // Middle: key 8 with too few ones takes entry 2 (13), too many entry 1 (-8), in range entry 3
  // (9), too many entry 4 (-1); the best decode is that of round 3, and the three-level read
  // passes
  middle = keyed_job(1, '{5000, 30000, 18560, 30000, 18560}, '{400, 100, 100, 50, 300});
  set_round(middle, 6, X_OK, 1'b1, CHK_PASS);
  finish_job(middle);

  // Lower: key 5 with too many ones takes entry 1 (-3), too many entry 3 (-11), in range entry 2
  // (9), too few entry 4 (20), whose decode is the best
  lower = keyed_job(0, '{30000, 30000, 18560, 5000, 18560}, '{300, 200, 100, 80, 10});
  finish_job(lower);
  wait_all_done(300_000);

  // Absent thresholds read 0
  if (retry_entries[0][0] != 32'h0000_0005 || retry_entries[1][1] != 32'h0000_0901)
    harness.fail("retry table model keeps absent thresholds");
  expect_rounds(upper, '{0, 1, 2, 2, 4, 3, 1, 1}, '{1, 1, 1, 1, 1, 1, 2, 3});
  expect_rounds(middle, '{0, 2, 1, 3, 4, 3, 3}, '{1, 1, 1, 1, 1, 2, 3});
  expect_rounds(lower, '{0, 1, 3, 2, 4, 4, 4}, '{1, 1, 1, 1, 1, 2, 3});
endtask

// Soft successes wait for their refit while other jobs read
task automatic test_soft_refit();
  int first;
  int second;
  refit_delay = 600;
  cfg.retry_count = 2;
  first = new_job(1'b0);
  for (int k = 0; k < 3; k++) set_round(first, k, X_OK, 1'b0, CHK_NONE);
  set_round(first, 3, X_OK, 1'b1, CHK_PASS);
  finish_job(first);
  wait (inst_refits[first] == 1);
  $display("tb_seq: job %0d in its refit, holding its two-plane buffers", first);
  second = new_job(1'b0);
  for (int k = 0; k < 3; k++) set_round(second, k, X_OK, 1'b0, CHK_NONE);
  set_round(second, 3, X_OK, 1'b1, CHK_GUARD_FAIL);
  set_round(second, 4, X_OK, 1'b1, CHK_PASS);
  finish_job(second);
  submit_clean(10);
  wait_all_done(300_000);
  $display("tb_seq: %0d reads granted while a refit held its buffers", reads_during_hold);
  if (reads_during_hold == 0) harness.fail("no read was granted during a refit");
  if (!inst_refit_done[first] || !inst_refit_done[second]) harness.fail("refit not done");
  refit_delay = 40;
  submit_mixed(30);
  wait_all_done(300_000);
endtask

// Soft reads disabled: the hard step ends in escalation
task automatic test_soft_off();
  cfg.soft_en = 1'b0;
  for (int n = 0; n < 10; n++) begin
    int i;
    i = new_job(1'b0);
    for (int k = 0; k < MAX_ROUNDS; k++)
    set_round(i, k, X_OK, (n % 2 == 1), (n % 2 == 1) ? CHK_APP_TAG_FAIL : CHK_NONE);
    finish_job(i);
  end
  submit_mixed(20);
  wait_all_done(300_000);
  if (refits_done != 0) harness.fail("refit with soft reads disabled");
endtask

// Failed soft transfers retried up to the twelfth round
task automatic test_soft_bound12();
  int i;
  cfg.retry_count = 9;
  i = new_job(1'b0);
  set_round(i, 0, X_CRC, 1'b1, CHK_PASS);
  for (int k = 1; k < 10; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
  set_round(i, 10, X_CRC, 1'b1, CHK_PASS);
  set_round(i, 11, X_OK, 1'b0, CHK_NONE);
  finish_job(i);
  i = new_job(1'b0);
  for (int k = 0; k < 11; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
  set_round(i, 11, X_NAND, 1'b1, CHK_PASS);
  finish_job(i);
  i = new_job(1'b0);
  for (int k = 0; k < 10; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
  set_round(i, 10, X_LOST_PLANE, 1'b1, CHK_PASS);
  set_round(i, 11, X_OK, 1'b1, CHK_PASS);
  finish_job(i);
  i = new_job(1'b0);
  for (int k = 0; k < 10; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
  set_round(i, 10, X_OK, 1'b1, CHK_PASS);
  inst_scen[i][10].map_dp = 1'b1;
  set_round(i, 11, X_OK, 1'b1, CHK_PASS);
  inst_scen[i][11].dec_dp = 1'b1;
  finish_job(i);
  i = new_job(1'b0);
  for (int k = 0; k < 10; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
  set_round(i, 10, X_OK, 1'b1, CHK_DP_ERR);
  set_round(i, 11, X_OK, 1'b1, CHK_PASS);
  finish_job(i);
  for (int n = 0; n < num_inst; n++) begin
    string senses;
    senses = "";
    for (int k = 0; k < exp_rounds[n]; k++) senses = {senses, $sformatf("%0d", exp_sense[n][k])};
    $display("tb_seq: job %0d expects %0d rounds, sense counts %s", n, exp_rounds[n], senses);
  end
  submit_mixed(12);
  wait_all_done(300_000);
endtask

// Reset, then a job offered in the first cycle after it
task automatic reset_with_job(output int first_new);
  int i;
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  submit_queue.delete();
  model_reset();
  first_new = num_inst;
  i = new_job(1'b0);
  compute_expected(i);
  submit_queue.push_back(i);
  job_valid = 1'b1;
  job_desc = inst_desc[i];
  soft4_drive = inst_soft4[i];
  nbr_drive = inst_nbr_en[i];
  rst_n = 1'b1;
  @(negedge clk);
  if (!inst_accepted[i]) harness.fail("job not accepted in the first cycle after reset");
endtask

// Reset during a soft round and during a refit
task automatic test_soft_reset();
  int i;
  int first_new;
  cfg.retry_count = 1;
  i = new_job(1'b0);
  for (int k = 0; k < 2; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
  set_round(i, 2, X_OK, 1'b1, CHK_PASS);
  finish_job(i);
  // Hold the soft round in its mapping pass, which lasts far longer than this wait
  wait (inst_reqs[i] == 3);
  map_hold[i] = 1'b1;
  submit_clean(3);
  repeat (100) @(negedge clk);
  $display("tb_seq: reset with job %0d in its soft round, %0d jobs live", i, live_jobs());
  reset_with_job(first_new);
  submit_clean(2);
  wait_all_done(300_000);
  check_ends(first_new);

  refit_delay = 2000;
  i = new_job(1'b0);
  for (int k = 0; k < 3; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
  set_round(i, 3, X_OK, 1'b1, CHK_PASS);
  finish_job(i);
  wait (inst_refits[i] == 1);
  submit_clean(3);
  repeat (100) @(negedge clk);
  $display("tb_seq: reset with job %0d in its refit, %0d jobs live", i, live_jobs());
  reset_with_job(first_new);
  refit_delay = 20;
  submit_mixed(16);
  wait_all_done(300_000);
  check_ends(first_new);
endtask

// Job whose ladder is used up, so that it goes on to the stripe rebuild
function automatic int new_rb_job(int members);
  int i;
  int mask;
  int list [$];
  i = new_job(1'b0);
  for (int k = 0; k < MAX_ROUNDS; k++) inst_scen[i][k].converge = 1'b0;
  inst_desc[i].rebuild_en = 1'b1;
  mask = 1 << int'(inst_desc[i].die);
  for (int d = 0; d < NumDies; d++) if (d != int'(inst_desc[i].die)) list.push_back(d);
  list.shuffle();
  for (int n = 0; n < members && n < list.size(); n++) mask |= 1 << list[n];
  // Bits of dies that the build does not have are ignored
  if ($urandom_range(1)) mask |= 1 << (NumDies + $urandom_range(STRIPE_W - NumDies - 1));
  inst_desc[i].stripe_mask = STRIPE_W'(mask);
  inst_desc[i].parity_die = (members > 0) ? DIE_W'(list[$urandom_range(members-1)]) :
      inst_desc[i].die;
  return i;
endfunction

// Make attempt a of member d fail in one of the ways a round can fail
function automatic void fail_member(int i, int d, int a);
  int kind;
  bit parity;
  parity = (d == int'(inst_desc[i].parity_die));
  kind   = $urandom_range(parity ? 4 : 6);
  case (kind)
    0: member_scen[i][d][a].xfer = X_CRC;
    1: member_scen[i][d][a].xfer = X_NAND;
    2: member_scen[i][d][a].map_dp = 1'b1;
    3: member_scen[i][d][a].dec_dp = 1'b1;
    4: member_scen[i][d][a].converge = 1'b0;
    5: member_scen[i][d][a].check = CHK_CRC_FAIL;
    default:
    member_scen[i][d][a].check = check_result_e'($urandom_range(CHK_DP_ERR, CHK_GUARD_FAIL));
  endcase
endfunction

function automatic int member_die(int i, int n);
  int m;
  int seen;
  m = rebuild_members(i);
  seen = 0;
  for (int d = 0; d < NumDies; d++) begin
    if (m[d]) begin
      if (seen == n) return d;
      seen++;
    end
  end
  return -1;
endfunction

task automatic rb_setup();
  cfg.rebuild_en = 1'b1;
  cfg.soft_en = 1'($urandom_range(1));
  cfg.retry_count = 2;
endtask

bit rewriting = 1'b0;

// Every own job has sent its first read, so its entry 0 copy is taken
function automatic bit all_started();
  for (int i = 0; i < num_inst; i++) begin
    if (!inst_is_member[i] && !inst_dead[i] && inst_end[i] == END_NONE && inst_reqs[i] == 0)
      return 1'b0;
  end
  return submit_queue.size() == 0;
endfunction

// Every member passes, results come back in any order. Entry 0 is rewritten while the
// rebuilds run, so member reads copy it when they start, and own rounds keep their copy.
task automatic test_rb_ok();
  rb_setup();
  delay_max = 40;
  for (int n = 0; n < 10; n++) finish_job(new_rb_job($urandom_range(2, NumDies - 1)));
  rewriting = 1'b1;
  fork
    begin
      while (!all_started()) @(negedge clk);
      while (rewriting) begin
        repeat ($urandom_range(20, 60)) @(negedge clk);
        if (!rewriting) break;
        for (int k = 0; k < PAGE_KINDS; k++) write_entry(k, 0, read_offsets_t'($urandom()));
        first_writes++;
      end
    end
  join_none
  wait_all_done(400_000);
  rewriting = 1'b0;
  if (first_writes == 0) harness.fail("entry 0 was never rewritten during the rebuilds");
  if (member_offsets_checked == 0) harness.fail("no member read was checked");
  if (rb_dones != 10) harness.fail($sformatf("%0d rebuilds ended, expected 10", rb_dones));
  if (rb_out_of_order == 0) harness.fail("no member result came back out of issue order");
endtask

// A member fails its hard read and passes its three-level read
task automatic test_rb_retry();
  rb_setup();
  for (int n = 0; n < 10; n++) begin
    int i;
    i = new_rb_job($urandom_range(2, NumDies - 1));
    for (int m = 0; m < 2; m++) fail_member(i, member_die(i, $urandom_range(1)), 0);
    finish_job(i);
  end
  wait_all_done(400_000);
  if (rb_retries_seen == 0) harness.fail("no member was read a second time");
endtask

// Failed rebuilds: a member fails both reads, no member, the rebuilt codeword fails its check
task automatic test_rb_fail();
  int i;
  rb_setup();
  for (int n = 0; n < 12; n++) begin
    case (n % 4)
      0: begin
        i = new_rb_job($urandom_range(1, NumDies - 1));
        fail_member(i, member_die(i, 0), 0);
        fail_member(i, member_die(i, 0), 1);
      end
      1: i = new_rb_job(0);
      2: begin
        i = new_rb_job($urandom_range(1, NumDies - 1));
        inst_rb_check[i] = check_result_e'($urandom_range(CHK_CRC_FAIL, CHK_APP_TAG_FAIL));
      end
      default: begin
        i = new_rb_job($urandom_range(1, NumDies - 1));
        inst_rb_check[i] = CHK_DP_ERR;
      end
    endcase
    finish_job(i);
  end
  wait_all_done(400_000);
endtask

// A member fails early while the others are still on the channel
task automatic test_rb_early();
  rb_setup();
  delay_max = 4;
  for (int n = 0; n < 6; n++) begin
    int i;
    i = new_rb_job(NumDies - 1);
    for (int m = 1; m < NumDies - 1; m++) member_scen[i][member_die(i, m)][0].xfer = X_LOST_RSP;
    member_scen[i][member_die(i, 0)][0].xfer = X_NAND;
    member_scen[i][member_die(i, 0)][1].xfer = X_NAND;
    finish_job(i);
    // Ordinary jobs take the slots that the rebuilt jobs leave
    submit_clean(2);
  end
  wait_all_done(400_000);
  if (rb_late_results == 0) harness.fail("no member result came back after an early end");
endtask

// Step 3 is passed over when CTRL bit 2 or the descriptor disables it
task automatic test_rb_off();
  cfg.rebuild_en = 1'b0;
  for (int n = 0; n < 8; n++) finish_job(new_rb_job(3));
  wait_all_done(300_000);
  cfg.rebuild_en = 1'b1;
  for (int n = 0; n < 8; n++) begin
    int i;
    i = new_rb_job(3);
    inst_desc[i].rebuild_en = 1'b0;
    finish_job(i);
  end
  wait_all_done(300_000);
  if (rb_mrd_count != 0) harness.fail("member read with rebuild disabled");
  for (int i = 0; i < num_inst; i++) begin
    if (!inst_is_member[i] && exp_reason[i] != ESC_LADDER_DONE)
      harness.fail($sformatf("job %0d reason", i));
  end
endtask

// Member reads and ordinary jobs share the contexts, buffers and credits
task automatic test_rb_mixed();
  longint worst;
  rb_setup();
  credit_limit = 4;
  for (int n = 0; n < 12; n++) begin
    int i;
    i = new_rb_job($urandom_range(1, NumDies - 1));
    if ($urandom_range(1)) fail_member(i, member_die(i, 0), 0);
    finish_job(i);
    submit_mixed(4);
  end
  wait_all_done(400_000);
  worst = 0;
  for (int i = 0; i < num_inst; i++) begin
    if (!inst_is_member[i] && inst_end_cycle[i] - inst_accept_cycle[i] > worst)
      worst = inst_end_cycle[i] - inst_accept_cycle[i];
  end
  $display("tb_seq: longest job %0d cycles from acceptance", worst);
  if (worst > 150_000) harness.fail("a job waited past the bound");
  if (rb_max_member_wait > 20_000) harness.fail("a member read waited past the bound");
endtask

// Reset in the middle of a rebuild, then a job in the first cycle after it
task automatic test_rb_reset();
  int i;
  int first_new;
  rb_setup();
  for (int n = 0; n < 4; n++) finish_job(new_rb_job(NumDies - 1));
  fork
    begin
      bit any;
      any = 1'b0;
      while (!any) begin
        @(negedge clk);
        for (int d = 0; d < NumDies; d++) if (rb_flight[d]) any = 1'b1;
      end
    end
    repeat (200_000) @(negedge clk);
  join_any
  disable fork;
  $display("tb_seq: reset with member reads in flight, %0d results so far", rb_mres_count);
  if (rb_mres_count == 0 && rb_mrd_count == 0) harness.fail("no member read before the reset");
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  submit_queue.delete();
  model_reset();
  first_new = num_inst;
  i = new_rb_job(2);
  compute_expected(i);
  submit_queue.push_back(i);
  job_valid = 1'b1;
  job_desc = inst_desc[i];
  rst_n = 1'b1;
  @(negedge clk);
  if (!inst_accepted[i]) harness.fail("job not accepted in the first cycle after reset");
  for (int n = 0; n < 4; n++) finish_job(new_rb_job($urandom_range(1, NumDies - 1)));
  submit_mixed(8);
  wait_all_done(300_000);
  check_ends(first_new);
endtask

// Job whose deepest soft read is four-level
function automatic int new_job4(bit mixed);
  int i;
  i = new_job(mixed);
  inst_soft4[i] = 1'b1;
  return i;
endfunction

// Sense counts, and entries when given, against a list worked out by hand
task automatic expect_list(int i, int entries[$], int senses[$]);
  string got;
  got = "";
  for (int k = 0; k < inst_reqs[i] && k < int'(MAX_ROUNDS); k++)
    got = {got, $sformatf(" %h/%0d", sent_offsets[i][k], sent_sense[i][k])};
  $display("tb_seq: job %0d (depth %0d) offset/sense per round:%s", i, inst_soft4[i] ? 4 : 3, got);
  if (inst_reqs[i] != senses.size() || exp_rounds[i] != senses.size())
    harness.fail($sformatf(
                 "job %0d sent %0d rounds, reference %0d, worked out %0d",
                 i,
                 inst_reqs[i],
                 exp_rounds[i],
                 senses.size()
                 ));
  foreach (senses[k]) begin
    if (k >= inst_reqs[i] || k >= int'(MAX_ROUNDS)) break;
    if (sent_sense[i][k] != senses[k] || exp_sense[i][k] != senses[k])
      harness.fail($sformatf(
                   "job %0d round %0d sense %0d, reference %0d, worked out %0d",
                   i,
                   k,
                   sent_sense[i][k],
                   exp_sense[i][k],
                   senses[k]
                   ));
    if (entries.size() > 0) expect_entry(i, k, entries[k]);
  end
endtask

// Check a job's end against the one worked out by hand
task automatic expect_end(int i, end_kind_e kind);
  if (inst_end[i] != kind || exp_end[i] != kind)
    harness.fail($sformatf(
                 "job %0d ended %0d, reference %0d, worked out %0d", i, inst_end[i], exp_end[i], kind
                 ));
endtask

// Depth 4: hard retries, then the two-, three- and four-level reads at one offset
task automatic test_soft4_ladder();
  int jobs[8];
  int ones[5] = '{30000, 30000, 5000, 18560, 18560};
  int synd[5] = '{300, 120, 500, 120, 200};
  default_retry_table();
  cfg.ones_margin = 1000;
  cfg.retry_count = 4;
  for (int n = 0; n < 8; n++) begin
    int i;
    i = new_job4(1'b0);
    inst_desc[i].page_type = page_type_e'(n % PAGE_TYPES);
    for (int k = 0; k < MAX_ROUNDS; k++) begin
      set_round(i, k, X_OK, 1'b0, CHK_NONE);
      inst_scen[i][k].ones = (k < 5) ? ones[k] : $urandom_range(65535);
      inst_scen[i][k].synd = (k < 5) ? synd[k] : 900;
    end
    case (n)
      // Success at each soft read
      1: set_round(i, 5, X_OK, 1'b1, CHK_PASS);
      2: set_round(i, 6, X_OK, 1'b1, CHK_PASS);
      3: set_round(i, 7, X_OK, 1'b1, CHK_PASS);
      // A miscorrection at the four-level read uses up the ladder
      4: set_round(i, 7, X_OK, 1'b1, CHK_GUARD_FAIL);
      // Failed four-level transfers are retried at the same step and offset
      5: begin
        set_round(i, 7, X_CRC, 1'b1, CHK_PASS);
        set_round(i, 8, X_LOST_PLANE, 1'b1, CHK_PASS);
        set_round(i, 9, X_OK, 1'b1, CHK_PASS);
      end
      // A data-path error in the four-level decode, then exhaustion
      6: inst_scen[i][7].dec_dp = 1'b1;
      // The last hard decode is the best
      7: inst_scen[i][4].synd = 50;
      default: ;
    endcase
    jobs[n] = i;
    finish_job(i);
  end
  // Random ones counts against the reference ladder
  for (int n = 0; n < 12; n++) begin
    int i;
    i = new_job4(1'b0);
    for (int k = 0; k < MAX_ROUNDS; k++) begin
      set_round(i, k, X_OK, 1'b0, CHK_NONE);
      inst_scen[i][k].ones = int'(HalfCells) + $urandom_range(6000) - 3000;
    end
    if (n % 3 == 1) set_round(i, 7, X_OK, 1'b1, CHK_PASS);
    finish_job(i);
  end
  wait_all_done(400_000);

  // Page kinds 0, 1, 2 in turn: lower pages take entries 1, 3, 2, 4 by the ones counts, middle
  // and upper reset entries have key 0 and go in table order
  expect_list(jobs[0], '{0, 1, 3, 2, 4, 1, 1, 1}, '{1, 1, 1, 1, 1, 2, 3, 4});
  expect_end(jobs[0], END_ESCALATE);
  expect_list(jobs[1], '{0, 1, 2, 3, 4, 1}, '{1, 1, 1, 1, 1, 2});
  expect_end(jobs[1], END_COMPLETE);
  expect_list(jobs[2], '{0, 1, 2, 3, 4, 1, 1}, '{1, 1, 1, 1, 1, 2, 3});
  expect_end(jobs[2], END_COMPLETE);
  expect_list(jobs[3], '{0, 1, 3, 2, 4, 1, 1, 1}, '{1, 1, 1, 1, 1, 2, 3, 4});
  expect_end(jobs[3], END_COMPLETE);
  expect_list(jobs[4], '{0, 1, 2, 3, 4, 1, 1, 1}, '{1, 1, 1, 1, 1, 2, 3, 4});
  expect_end(jobs[4], END_ESCALATE);
  expect_list(jobs[5], '{0, 1, 2, 3, 4, 1, 1, 1, 1, 1}, '{1, 1, 1, 1, 1, 2, 3, 4, 4, 4});
  expect_end(jobs[5], END_COMPLETE);
  expect_list(jobs[6], '{0, 1, 3, 2, 4, 1, 1, 1, 1}, '{1, 1, 1, 1, 1, 2, 3, 4, 4});
  expect_end(jobs[6], END_ESCALATE);
  expect_list(jobs[7], '{0, 1, 2, 3, 4, 4, 4, 4}, '{1, 1, 1, 1, 1, 2, 3, 4});
  expect_end(jobs[7], END_ESCALATE);
endtask

// Depth 4 with the largest retry count: three rounds kept, never a 13th
task automatic test_soft4_bound12();
  int jobs[7];
  int none[$];
  cfg.retry_count = 9;
  for (int n = 0; n < 7; n++) begin
    int i;
    i = (n == 1) ? new_job(1'b0) : new_job4(1'b0);
    for (int k = 0; k < MAX_ROUNDS; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
    case (n)
      // A failed two-level transfer takes a kept round, so the four-level read is left out
      2: set_round(i, 9, X_NAND, 1'b1, CHK_PASS);
      // A failed hard transfer takes a round from the hard retries
      3: set_round(i, 0, X_CRC, 1'b1, CHK_PASS);
      // The four-level read in the twelfth round fails on the channel with every round used
      4: set_round(i, 11, X_LOST_RSP, 1'b1, CHK_PASS);
      // The four-level read in the twelfth round passes
      5: set_round(i, 11, X_OK, 1'b1, CHK_PASS);
      // A failed three-level transfer leaves no round for the four-level read
      6: inst_scen[i][10].map_dp = 1'b1;
      default: ;
    endcase
    jobs[n] = i;
    finish_job(i);
  end
  submit_mixed(8);
  for (int n = 0; n < 8; n++) finish_job(new_job4(1'b1));
  wait_all_done(400_000);

  expect_list(jobs[0], none, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 3, 4});
  expect_end(jobs[0], END_ESCALATE);
  expect_list(jobs[1], none, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 3});
  expect_end(jobs[1], END_ESCALATE);
  expect_list(jobs[2], none, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 3});
  expect_end(jobs[2], END_ESCALATE);
  expect_list(jobs[3], none, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 3, 4});
  expect_end(jobs[3], END_ESCALATE);
  expect_list(jobs[4], none, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 3, 4});
  expect_end(jobs[4], END_ESCALATE);
  expect_list(jobs[5], none, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 3, 4});
  expect_end(jobs[5], END_COMPLETE);
  expect_list(jobs[6], none, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 3, 3});
  expect_end(jobs[6], END_ESCALATE);
endtask

// CTRL bit 3 changes while jobs of both depths are in flight
task automatic test_soft4_mixed();
  int placed;
  int deep_job;
  int deep_round;
  depth_toggle = 1'b1;
  delay_max = 30;
  ready_pct = 60;
  credit_limit = 4;
  placed = $urandom_range(59);
  deep_job = -1;
  deep_round = -1;
  for (int n = 0; n < 60; n++) begin
    int i;
    i = new_job(1'b1);
    inst_soft4[i] = 1'($urandom());
    if (n == placed) begin
      // Fail every decode cleanly at depth 4, so that the ladder reaches its four-level read
      inst_soft4[i] = 1'b1;
      for (int k = 0; k < MAX_ROUNDS; k++) set_round(i, k, X_OK, 1'b0, CHK_NONE);
      compute_expected(i);
      for (int k = exp_rounds[i] - 1; k >= 0; k--) if (exp_sense[i][k] == 4) deep_round = k;
      if (deep_round < 0) harness.fail($sformatf("job %0d has no four-level round", i));
      else if ($urandom_range(1) == 1) set_round(i, deep_round, X_OK, 1'b1, CHK_PASS);
      deep_job = i;
    end else if (n % 2 == 0) begin
      // Every other job fails its hard decodes, so that it reaches the soft reads
      for (int k = 0; k < 5; k++) inst_scen[i][k].converge = 1'b0;
    end
    finish_job(i);
  end
  $display("tb_seq: job %0d, number %0d of the run, expects a four-level read in round %0d",
           deep_job, placed, deep_round);
  wait_all_done(600_000);
  if (both_depths_cycles == 0) harness.fail("jobs of both depths were never in flight together");
  if (soft4_rounds_sent == 0) harness.fail("no four-level round was sent");
  if (deep_round >= 0 && (inst_reqs[deep_job] <= deep_round || sent_sense[deep_job][deep_round] != 4))
    harness.fail($sformatf("job %0d sent no four-level read in round %0d", deep_job, deep_round));
endtask

// Member soft reads at the job's deepest sense count
task automatic test_soft4_rb();
  rb_setup();
  depth_toggle = 1'b1;
  for (int n = 0; n < 12; n++) begin
    int i;
    i = new_rb_job($urandom_range(2, NumDies - 1));
    inst_soft4[i] = (n % 2 == 0);
    for (int m = 0; m < 2; m++) fail_member(i, member_die(i, m), 0);
    finish_job(i);
    submit_mixed(1);
  end
  wait_all_done(600_000);
  if (member_reads_by_sense[4] == 0) harness.fail("no member read at sense count 4");
  if (member_reads_by_sense[3] == 0) harness.fail("no member read at sense count 3");
endtask

// A four-plane request waits for every buffer and holds back younger requests
task automatic test_grant4();
  int holders[NumBufs];
  int wide;
  int younger[3];
  int wide_pos;
  for (int b = 0; b < NumBufs; b++) begin
    holders[b] = new_job(1'b0);
    map_hold[holders[b]] = 1'b1;
    finish_job(holders[b]);
  end
  wait (issue_order.size() == NumBufs);
  repeat (100) @(negedge clk);

  // The sense count is forced while only this job queues its request
  wide = new_job4(1'b0);
  inst_forced_sense[wide] = 4;
  force dut.u_grant.push_sense = SENSE_SOFT4;
  finish_job(wide);
  wait (inst_accepted[wide]);
  repeat (30) @(negedge clk);
  release dut.u_grant.push_sense;
  // Every slot left after the holders and the wide request
  for (int n = 0; n < int'(NumJobs - NumBufs - 1); n++) begin
    younger[n] = new_job(1'b0);
    finish_job(younger[n]);
    wait (inst_accepted[younger[n]]);
    repeat (30) @(negedge clk);
  end

  // Free buffers one at a time, the fourth one lets the four-plane read go
  for (int b = 0; b < NumBufs; b++) begin
    map_hold[holders[b]] = 1'b0;
    repeat (200) @(negedge clk);
    if (b < MAX_LEVELS - 1 && issue_order.size() != NumBufs)
      harness.fail("a younger read passed the four-plane read");
  end
  wait_all_done(200_000);
  wide_pos = -1;
  foreach (issue_order[n]) if (issue_order[n] == wide && wide_pos < 0) wide_pos = n;
  $display("tb_seq: four-plane read issued at position %0d", wide_pos);
  if (wide_pos != int'(NumBufs)) harness.fail("four-plane read not granted first");
  if (four_plane_waits == 0) harness.fail("no four-plane request waited with a younger one behind");
endtask

// Job on a QLC die, of any page type unless one is given
function automatic int new_qlc_job(bit mixed, int page = -1);
  int i;
  i = new_job(mixed);
  inst_cell[i] = CELL_QLC;
  inst_desc[i].page_type = page_type_e'((page < 0) ? $urandom_range(QLC_PAGE_TYPES - 1) : page);
  return i;
endfunction

// Top page on a TLC die, which is never read
function automatic int new_top_tlc_job();
  int i;
  i = new_job(1'b1);
  inst_desc[i].page_type = PAGE_TOP;
  inst_desc[i].rebuild_en = 1'b1;
  return i;
endfunction

// Rounds of QLC jobs that failed on the channel and were read again
function automatic int qlc_transfer_retries();
  int count;
  count = 0;
  for (int i = 0; i < num_inst; i++) begin
    if (inst_is_member[i] || inst_cell[i] != CELL_QLC) continue;
    for (int k = 0; k + 1 < inst_reqs[i] && k < int'(MAX_ROUNDS); k++) begin
      if (!(inst_scen[i][k].xfer inside {X_OK, X_ERASED})) count++;
    end
  end
  return count;
endfunction

// QLC jobs of every page type beside TLC jobs, with CELL_TYPE rewritten between acceptances
// and in the acceptance cycle, then retries by the QLC reset entries and a QLC stripe rebuild
task automatic test_qlc();
  int lower;
  int top;
  int upper;
  int lower_ones[5] = '{5000, 5000, 5000, 5000, 5000};
  int top_ones[5] = '{60000, 60000, 60000, 60000, 60000};
  int synd[5] = '{300, 120, 500, 600, 700};
  int retries;

  // Random entries of all seven kinds, each job's copies checked against its own kind
  cell_toggle = 1'b1;
  delay_max = 30;
  ready_pct = 60;
  credit_limit = 4;
  for (int n = 0; n < 48; n++) begin
    if (n % 2 == 0) finish_job(new_qlc_job(1'b1, (n / 2) % QLC_PAGE_TYPES));
    else finish_job(new_job(1'b1));
  end
  wait_all_done(600_000);
  retries = qlc_transfer_retries();
  $display("tb_seq: %0d QLC rounds read again after a failed transfer", retries);
  for (int p = 0; p < QLC_PAGE_TYPES; p++) begin
    if (qlc_reads_by_page[p] == 0) harness.fail($sformatf("no QLC read of page type %0d", p));
  end
  if (retries == 0) harness.fail("no QLC round was read again after a failed transfer");
  if (cell_writes_at_accept == 0) harness.fail("CELL_TYPE was never written at an acceptance");

  // Under retention a QLC lower page reads too few ones and a top page too many, and both walk
  // the odd entries, worked out from the reset keys
  cell_toggle = 1'b0;
  delay_max = 12;
  ready_pct = 75;
  credit_limit = 32;
  default_retry_table();
  cfg.ones_margin = 1000;
  cfg.retry_count = 4;
  lower = new_qlc_job(1'b0, 0);
  top = new_qlc_job(1'b0, 3);
  for (int k = 0; k < MAX_ROUNDS; k++) begin
    set_round(lower, k, X_OK, 1'b0, CHK_NONE);
    set_round(top, k, X_OK, 1'b0, CHK_NONE);
    inst_scen[lower][k].ones = (k < 5) ? lower_ones[k] : int'(HalfCells);
    inst_scen[top][k].ones = (k < 5) ? top_ones[k] : int'(HalfCells);
    inst_scen[lower][k].synd = (k < 5) ? synd[k] : 900;
    inst_scen[top][k].synd = (k < 5) ? synd[k] : 900;
  end
  finish_job(lower);
  finish_job(top);

  // A QLC upper page that succeeds at its first soft read is refitted as QLC
  upper = new_qlc_job(1'b0, 2);
  for (int k = 0; k < MAX_ROUNDS; k++) set_round(upper, k, X_OK, 1'b0, CHK_NONE);
  set_round(upper, 5, X_OK, 1'b1, CHK_PASS);
  finish_job(upper);
  wait_all_done(300_000);
  expect_rounds(lower, '{0, 1, 3, 5, 7, 1, 1}, '{1, 1, 1, 1, 1, 2, 3});
  expect_rounds(top, '{0, 1, 3, 5, 7, 1, 1}, '{1, 1, 1, 1, 1, 2, 3});
  if (qlc_refits == 0) harness.fail("no QLC refit");

  // Member reads of a QLC stripe take the job's cell type and kind. Reset entries 0 are all 0,
  // so random entries tell the kinds apart.
  random_retry_table();
  rb_setup();
  for (int n = 0; n < 6; n++) begin
    int i;
    i = new_rb_job($urandom_range(2, NumDies - 1));
    inst_cell[i] = CELL_QLC;
    inst_desc[i].page_type = page_type_e'(n % QLC_PAGE_TYPES);
    finish_job(i);
  end
  wait_all_done(400_000);
  if (qlc_member_reads == 0) harness.fail("no member read of a QLC stripe");
endtask

// Top pages on TLC dies end at once with reason 6, among jobs that are read, QLC top pages
// included, with the rebuild allowed by CTRL and by every top page job
task automatic test_page3_tlc();
  int tops;
  tops = 0;
  cfg.rebuild_en = 1'b1;
  cell_toggle = 1'b1;
  delay_max = 20;
  for (int n = 0; n < 40; n++) begin
    int i;
    case (n % 4)
      0: begin
        i = new_top_tlc_job();
        tops++;
      end
      1: i = new_qlc_job(1'b1, 3);
      2: i = new_qlc_job(1'b1);
      default: i = new_job(1'b1);
    endcase
    finish_job(i);
  end
  // A burst of top pages on one TLC die, accepted back to back
  for (int n = 0; n < 6; n++) begin
    int i;
    i = new_top_tlc_job();
    inst_desc[i].die = '0;
    tops++;
    finish_job(i);
  end
  wait_all_done(400_000);
  $display("tb_seq: %0d top pages on TLC dies, %0d escalated with reason 6", tops,
           page_type_escalations);
  if (page_type_escalations != tops)
    harness.fail($sformatf("%0d reason 6 escalations, expected %0d", page_type_escalations, tops));
  if (rb_dones != 0) harness.fail("a top page on a TLC die went to the rebuild");
endtask

task automatic test_random();
  delay_max = 30;
  ready_pct = 60;
  credit_limit = 4;
  submit_mixed(60);
  wait_all_done(400_000);
endtask

// Script round k of job i to be placed by port cycle, nothing sent until a case places it
function automatic void place_round(int i, int k, xfer_kind_e outcome, bit kept);
  inst_scen[i][k].timed = 1'b1;
  inst_scen[i][k].xfer = outcome;
  inst_scen[i][k].hard_kept = kept;
  inst_scen[i][k].nbr_kept = 1'b0;
  inst_scen[i][k].plane_port = '1;
  inst_scen[i][k].rsp_port = '1;
  inst_scen[i][k].rsp_status = RSP_OK;
  for (int l = 0; l < MAX_PLANES; l++) inst_scen[i][k].plane_status[l] = XFER_OK;
endfunction

// Run one job alone and compare the counter events it adds with the counts worked out by hand
task automatic run_alone(string label, int i, int stale, int nand_errors, int timeouts);
  int unsigned stale_from;
  int unsigned nand_from;
  int unsigned timeouts_from;
  int unsigned judged_stale_from;
  int unsigned judged_nand_from;
  int unsigned judged_timeouts_from;
  stale_from = stale_seen;
  nand_from = nand_seen;
  timeouts_from = timeouts_seen;
  judged_stale_from = stale_expected;
  judged_nand_from = nand_expected;
  judged_timeouts_from = timeouts_expected;
  finish_job(i);
  wait_all_done(100_000);
  drain_channel();
  $display("tb_seq: %s: job %0d ended %0d after %0d rounds, %0d stale responses, %0d NAND errors, %0d time-outs",
           label, i, inst_end[i], inst_reqs[i], stale_seen - stale_from, nand_seen - nand_from,
           timeouts_seen - timeouts_from);
  if (stale_seen - stale_from != stale || stale_expected - judged_stale_from != stale)
    harness.fail($sformatf("%s: %0d stale responses, judged %0d, worked out %0d", label,
                           stale_seen - stale_from, stale_expected - judged_stale_from, stale));
  if (nand_seen - nand_from != nand_errors || nand_expected - judged_nand_from != nand_errors)
    harness.fail($sformatf("%s: %0d NAND errors, judged %0d, worked out %0d", label,
                           nand_seen - nand_from, nand_expected - judged_nand_from, nand_errors));
  if (timeouts_seen - timeouts_from != timeouts || timeouts_expected - judged_timeouts_from != timeouts)
    harness.fail($sformatf("%s: %0d time-outs, judged %0d, worked out %0d", label,
                           timeouts_seen - timeouts_from, timeouts_expected - judged_timeouts_from,
                           timeouts));
  if (inst_end[i] != exp_end[i]) harness.fail($sformatf("%s: job %0d did not end as expected", label, i));
endtask

// A hard round with its plane event and response at the given port cycles from the request
task automatic judge_case(string label, int plane_at, xfer_status_e plane_status, int rsp_at,
                          rsp_status_e rsp_status, xfer_kind_e outcome, bit kept, int stale,
                          int nand_errors, int timeouts);
  int i;
  i = new_job(1'b0);
  place_round(i, 0, outcome, kept);
  inst_scen[i][0].plane_port[0] = 16'(plane_at);
  inst_scen[i][0].plane_status[0] = plane_status;
  inst_scen[i][0].rsp_port = 16'(rsp_at);
  inst_scen[i][0].rsp_status = rsp_status;
  run_alone(label, i, stale, nand_errors, timeouts);
endtask

// Items at the edges of round judgement, with ROUND_TIMEOUT at 40: the request in cycle R, an
// item in time up to port cycle R + 40, the time-out in R + 41
task automatic test_judge();
  int t;
  int i;
  t = 40;
  cfg.round_timeout = t;
  delay_max = 4;

  // Last plane and OK response in one judged port cycle, and one or two cycles apart
  judge_case("plane and response together", 20, XFER_OK, 20, RSP_OK, X_OK, 1, 0, 0, 0);
  judge_case("response a cycle after the plane", 20, XFER_OK, 21, RSP_OK, X_OK, 1, 0, 0, 0);
  judge_case("response two cycles after the plane", 20, XFER_OK, 22, RSP_OK, X_OK, 1, 0, 0, 0);
  judge_case("plane a cycle after the response", 21, XFER_OK, 20, RSP_OK, X_OK, 1, 0, 0, 0);
  judge_case("plane two cycles after the response", 22, XFER_OK, 20, RSP_OK, X_OK, 1, 0, 0, 0);

  // The last in-time port cycle and the first late one
  judge_case("plane in the last cycle in time", t, XFER_OK, 10, RSP_OK, X_OK, 1, 0, 0, 0);
  judge_case("plane in the first late cycle", t + 1, XFER_OK, 10, RSP_OK, X_LOST_PLANE, 0, 0, 0, 1);
  judge_case("response in the last cycle in time", 10, XFER_OK, t, RSP_OK, X_OK, 1, 0, 0, 0);
  judge_case("response in the first late cycle", 10, XFER_OK, t + 1, RSP_OK, X_LOST_RSP, 1, 1, 0,
             1);
  judge_case("both in the last cycle in time", t, XFER_OK, t, RSP_OK, X_OK, 1, 0, 0, 0);
  judge_case("both in the first late cycle", t + 1, XFER_OK, t + 1, RSP_OK, X_LOST_PLANE, 0, 1, 0,
             1);
  judge_case("NAND response in the last cycle in time", 10, XFER_OK, t, RSP_NAND_ERR, X_NAND, 1, 0,
             1, 0);
  judge_case("NAND response in the first late cycle", 10, XFER_OK, t + 1, RSP_NAND_ERR, X_LOST_RSP,
             1, 1, 0, 1);
  judge_case("plane error in the last cycle in time", t, XFER_CRC_ERR, 10, RSP_OK, X_CRC, 0, 0, 0,
             0);
  judge_case("plane error in the first late cycle", t + 1, XFER_CRC_ERR, 10, RSP_OK, X_LOST_PLANE,
             0, 0, 0, 1);

  // A plane error and a non-OK response in one judged port cycle, and a cycle apart
  judge_case("plane error and NAND response together", 20, XFER_CRC_ERR, 20, RSP_NAND_ERR, X_CRC,
             0, 0, 0, 0);
  judge_case("NAND response a cycle before the plane error", 21, XFER_CRC_ERR, 20, RSP_NAND_ERR,
             X_NAND, 0, 0, 1, 0);
  judge_case("intact plane and NAND response together", 20, XFER_OK, 20, RSP_NAND_ERR, X_NAND, 1, 0,
             1, 0);

  // Statuses 2 and 3 fail the round like status 1
  judge_case("aborted response", 10, XFER_OK, 20, RSP_ABORTED, X_NAND, 1, 0, 1, 0);
  judge_case("reserved response status", 10, XFER_OK, 20, RSP_RESERVED, X_NAND, 1, 0, 1, 0);

  // Responses for a round that has just ended, across the four cycles of the response delay
  for (int d = 1; d <= 5; d++)
    judge_case($sformatf("NAND response %0d cycles after the plane error", d), 20, XFER_CRC_ERR,
               20 + d, RSP_NAND_ERR, X_CRC, 0, 1, 0, 0);
  judge_case("OK response a cycle after the plane error", 20, XFER_CRC_ERR, 21, RSP_OK, X_CRC, 0, 1,
             0, 0);

  // A two-level round whose hard plane is its last plane, against the response
  cfg.retry_count = 0;
  i = new_job(1'b0);
  set_round(i, 0, X_OK, 1'b0, CHK_NONE);
  place_round(i, 1, X_OK, 1'b1);
  inst_scen[i][1].plane_port[0] = 16'd25;
  inst_scen[i][1].plane_port[1] = 16'd10;
  inst_scen[i][1].rsp_port = 16'd25;
  run_alone("two-level round, hard plane last with the response", i, 0, 0, 0);
  i = new_job(1'b0);
  set_round(i, 0, X_OK, 1'b0, CHK_NONE);
  place_round(i, 1, X_LOST_PLANE, 1'b0);
  inst_scen[i][1].plane_port[0] = 16'(t + 1);
  inst_scen[i][1].plane_port[1] = 16'd10;
  inst_scen[i][1].rsp_port = 16'd12;
  run_alone("two-level round, hard plane late", i, 0, 0, 1);
  if (live_errors != 0) harness.fail($sformatf("%0d cycles with live wrong", live_errors));
endtask

// ROUND_TIMEOUT at 0 fails every round, so each job runs twelve rounds and escalates, and every
// plane and response of those rounds is late
task automatic test_timeout0();
  cfg.round_timeout = 0;
  delay_max = 4;
  for (int n = 0; n < 3; n++) begin
    int i;
    i = new_job(1'b0);
    for (int k = 0; k < MAX_ROUNDS; k++) begin
      place_round(i, k, X_LOST_PLANE, 1'b0);
      inst_scen[i][k].plane_port[0] = 16'(1 + k % 3);
      inst_scen[i][k].rsp_port = 16'(1 + (k + n) % 4);
    end
    run_alone($sformatf("time-out 0, job %0d", n), i, MAX_ROUNDS, 0, MAX_ROUNDS);
    if (inst_reqs[i] != int'(MAX_ROUNDS) || exp_end[i] != END_ESCALATE)
      harness.fail($sformatf("job %0d sent %0d rounds with time-out 0", i, inst_reqs[i]));
  end
endtask

// Test names, each run by its own process
localparam string TestNames[41] = '{
  "full",
  "b2b",
  "credits",
  "timeout",
  "r6",
  "r4",
  "bound12",
  "erased",
  "ladder",
  "desc_err",
  "reset",
  "soft_ladder",
  "soft_refit",
  "soft_off",
  "soft_bound12",
  "soft_reset",
  "random",
  "soft4_ladder",
  "soft4_bound12",
  "soft4_mixed",
  "soft4_rb",
  "grant4",
  "rb_ok",
  "rb_retry",
  "rb_fail",
  "rb_early",
  "rb_off",
  "rb_mixed",
  "rb_reset",
  "qlc",
  "page3_tlc",
  "nbr_ladder",
  "nbr_last_row",
  "nbr_off",
  "nbr_erased",
  "nbr_retry",
  "nbr_bound12",
  "nbr_grant",
  "nbr_mixed",
  "judge",
  "timeout0"
};

bit setup_done = 1'b0;
bit test_done = 1'b0;
string setup_randstate;

// Start each test in a process of its own
// With every test in one process, Verilator wrote one C++ function of
// about 500,000 lines, which the compiler could not finish within the
// half-hour build limit on a loaded machine. Each test takes over the
// random state that the setup left, so its stimulus is the same as from one
// process.
int no_rounds[$];

// Job that may run the neighbor read, of depth 3 or 4
function automatic int new_nbr_job(bit deep, bit mixed);
  int i;
  i = deep ? new_job4(mixed) : new_job(mixed);
  inst_nbr_en[i] = 1'b1;
  return i;
endfunction

// Rounds that carried the neighbor flag against a list worked out by hand
task automatic expect_nbr(int i, int rounds[$]);
  for (int k = 0; k < inst_reqs[i] && k < int'(MAX_ROUNDS); k++) begin
    bit want;
    want = (k inside {rounds});
    if (sent_nbr[i][k] != want || exp_nbr[i][k] != want)
      harness.fail($sformatf(
                   "job %0d round %0d neighbor flag %0b, reference %0b, worked out %0b",
                   i,
                   k,
                   sent_nbr[i][k],
                   exp_nbr[i][k],
                   want
                   ));
  end
endtask

// Every decode fails up to round k, which ends the way given
function automatic int nbr_scripted(bit deep, int k, xfer_kind_e xfer, bit converge,
                                    check_result_e check);
  int i;
  i = new_nbr_job(deep, 1'b0);
  for (int r = 0; r < MAX_ROUNDS; r++) set_round(i, r, X_OK, 1'b0, CHK_NONE);
  if (k >= 0) set_round(i, k, xfer, converge, check);
  return i;
endfunction

// Step 3 after a failed step 2: success, failed decode, miscorrection, and no step 3 after a
// step 2 that succeeded
task automatic test_nbr_ladder();
  int jobs[8];
  cfg.retry_count = 2;
  jobs[0] = nbr_scripted(1'b0, 5, X_OK, 1'b1, CHK_PASS);
  jobs[1] = nbr_scripted(1'b1, 6, X_OK, 1'b1, CHK_PASS);
  jobs[2] = nbr_scripted(1'b0, -1, X_OK, 1'b0, CHK_NONE);
  jobs[3] = nbr_scripted(1'b1, 6, X_OK, 1'b1, CHK_GUARD_FAIL);
  jobs[4] = nbr_scripted(1'b0, 4, X_OK, 1'b1, CHK_PASS);
  jobs[5] = nbr_scripted(1'b1, 5, X_OK, 1'b1, CHK_PASS);
  // A QLC page and a TLC upper page
  jobs[6] = nbr_scripted(1'b1, 6, X_OK, 1'b1, CHK_PASS);
  inst_cell[jobs[6]] = CELL_QLC;
  inst_desc[jobs[6]].page_type = PAGE_TOP;
  jobs[7] = nbr_scripted(1'b0, 5, X_OK, 1'b1, CHK_PASS);
  inst_desc[jobs[7]].page_type = PAGE_UPPER;
  foreach (jobs[n]) finish_job(jobs[n]);
  wait_all_done(300_000);

  expect_list(jobs[0], no_rounds, '{1, 1, 1, 2, 3, 3});
  expect_nbr(jobs[0], '{5});
  expect_end(jobs[0], END_COMPLETE);
  expect_list(jobs[1], no_rounds, '{1, 1, 1, 2, 3, 4, 4});
  expect_nbr(jobs[1], '{6});
  expect_end(jobs[1], END_COMPLETE);
  expect_list(jobs[2], no_rounds, '{1, 1, 1, 2, 3, 3});
  expect_nbr(jobs[2], '{5});
  expect_end(jobs[2], END_ESCALATE);
  expect_list(jobs[3], no_rounds, '{1, 1, 1, 2, 3, 4, 4});
  expect_nbr(jobs[3], '{6});
  expect_end(jobs[3], END_ESCALATE);
  expect_list(jobs[4], no_rounds, '{1, 1, 1, 2, 3});
  expect_nbr(jobs[4], no_rounds);
  expect_end(jobs[4], END_COMPLETE);
  expect_list(jobs[5], no_rounds, '{1, 1, 1, 2, 3, 4});
  expect_nbr(jobs[5], no_rounds);
  expect_end(jobs[5], END_COMPLETE);
  expect_list(jobs[6], no_rounds, '{1, 1, 1, 2, 3, 4, 4});
  expect_nbr(jobs[6], '{6});
  expect_list(jobs[7], no_rounds, '{1, 1, 1, 2, 3, 3});
  expect_nbr(jobs[7], '{5});
  if (nbr_refits != 4) harness.fail($sformatf("%0d neighbor refits, expected 4", nbr_refits));

  // A failed step 3 goes on to the stripe rebuild when it is enabled
  cfg.rebuild_en = 1'b1;
  for (int n = 0; n < 4; n++) begin
    int i;
    i = new_rb_job($urandom_range(2, NumDies - 1));
    inst_nbr_en[i] = 1'b1;
    inst_soft4[i] = n[0];
    if (n >= 2) set_round(i, n[0] ? 6 : 5, X_OK, 1'b1, CHK_CRC_FAIL);
    jobs[n] = i;
    finish_job(i);
  end
  wait_all_done(400_000);
  for (int n = 0; n < 4; n++) begin
    expect_nbr(jobs[n], n[0] ? '{6} : '{5});
    if (!rb_done_seen[jobs[n]]) harness.fail($sformatf("job %0d did not rebuild", jobs[n]));
  end
endtask

// The last row of a block never runs step 3, by the block size sampled at acceptance
task automatic test_nbr_last_row();
  int jobs[$];
  int i;
  cfg.retry_count = 2;
  cfg.block_log2 = 2;
  for (int n = 0; n < 12; n++) begin
    i = nbr_scripted(n % 3 == 2, -1, X_OK, 1'b0, CHK_NONE);
    jobs.push_back(i);
    finish_job(i);
  end
  wait_all_done(300_000);
  foreach (jobs[n]) begin
    bit last;
    bit deep;
    i = jobs[n];
    deep = inst_soft4[i];
    last = (int'(inst_desc[i].row) % 4 == 3);
    if (last) begin
      expect_list(i, no_rounds, deep ? '{1, 1, 1, 2, 3, 4} : '{1, 1, 1, 2, 3});
      expect_nbr(i, no_rounds);
    end else begin
      expect_list(i, no_rounds, deep ? '{1, 1, 1, 2, 3, 4, 4} : '{1, 1, 1, 2, 3, 3});
      expect_nbr(i, deep ? '{6} : '{5});
    end
    expect_end(i, END_ESCALATE);
  end

  // With BLOCK_ROWS at 0 every row is the last of its block
  jobs.delete();
  cfg.block_log2 = 0;
  for (int n = 0; n < 4; n++) begin
    i = nbr_scripted(n[0], -1, X_OK, 1'b0, CHK_NONE);
    jobs.push_back(i);
    finish_job(i);
  end
  wait_all_done(300_000);
  foreach (jobs[n]) expect_nbr(jobs[n], no_rounds);
  // Rows 0x100000 to 0x10000B, of which 3, 7 and B end their blocks
  if (nbr_rounds_sent != 9)
    harness.fail($sformatf("%0d neighbor rounds, expected 9", nbr_rounds_sent));

  // The largest block size leaves every row of the bench inside its block
  cfg.block_log2 = BLOCK_LOG2_MAX;
  i = nbr_scripted(1'b0, -1, X_OK, 1'b0, CHK_NONE);
  finish_job(i);
  wait_all_done(300_000);
  expect_nbr(i, '{5});
endtask

// CTRL bit 4 at 0, or step 2 not run, leaves the ladder as without the neighbor read
task automatic test_nbr_off();
  int jobs[4];
  cfg.retry_count = 2;
  for (int n = 0; n < 4; n++) begin
    jobs[n] = nbr_scripted(n[0], -1, X_OK, 1'b0, CHK_NONE);
    inst_nbr_en[jobs[n]] = 1'b0;
    finish_job(jobs[n]);
  end
  wait_all_done(300_000);
  foreach (jobs[n]) begin
    expect_list(jobs[n], no_rounds, n[0] ? '{1, 1, 1, 2, 3, 4} : '{1, 1, 1, 2, 3});
    expect_nbr(jobs[n], no_rounds);
  end

  // Soft reads off: step 2 does not run, so neither does step 3
  cfg.soft_en = 1'b0;
  for (int n = 0; n < 4; n++) begin
    jobs[n] = nbr_scripted(n[0], -1, X_OK, 1'b0, CHK_NONE);
    finish_job(jobs[n]);
  end
  wait_all_done(300_000);
  foreach (jobs[n]) begin
    expect_list(jobs[n], no_rounds, '{1, 1, 1});
    expect_nbr(jobs[n], no_rounds);
  end
  if (nbr_rounds_sent != 0) harness.fail("neighbor read with the step off");

  // Jobs of both settings in flight, the bit changing between acceptances
  cfg.soft_en = 1'b1;
  depth_toggle = 1'b1;
  for (int n = 0; n < 24; n++) begin
    int i;
    i = new_job(1'b1);
    inst_soft4[i] = 1'($urandom());
    inst_nbr_en[i] = 1'($urandom());
    finish_job(i);
  end
  wait_all_done(400_000);
endtask

// A neighbor row read erased maps with the plain table and is not refitted
task automatic test_nbr_erased();
  int erased_rows[4];
  int programmed;
  int erased_page;
  cfg.retry_count = 2;
  // Two successes and two failed decodes, each with the neighbor row erased
  for (int n = 0; n < 4; n++) begin
    int k;
    k = n[0] ? 6 : 5;
    erased_rows[n] = nbr_scripted(n[0], k, X_OK, (n < 2), CHK_PASS);
    inst_scen[erased_rows[n]][k].nbr_erased = 1'b1;
    inst_scen[erased_rows[n]][k].nbr_zeros = $urandom_range(64);
    finish_job(erased_rows[n]);
  end
  // A programmed neighbor row, and an erased page found by the hard plane of step 3
  programmed = nbr_scripted(1'b0, 5, X_OK, 1'b1, CHK_PASS);
  inst_scen[programmed][5].nbr_zeros = 65;
  finish_job(programmed);
  erased_page = nbr_scripted(1'b1, 6, X_ERASED, 1'b1, CHK_PASS);
  finish_job(erased_page);
  submit_clean(4);
  wait_all_done(300_000);
  expect_end(erased_rows[0], END_COMPLETE);
  expect_end(erased_rows[1], END_COMPLETE);
  expect_end(erased_rows[2], END_ESCALATE);
  expect_end(erased_rows[3], END_ESCALATE);
  expect_end(programmed, END_COMPLETE);
  expect_end(erased_page, END_ERASED);
  foreach (erased_rows[n]) begin
    expect_nbr(erased_rows[n], n[0] ? '{6} : '{5});
    if (inst_refits[erased_rows[n]] != 0)
      harness.fail($sformatf("job %0d refitted after a neighbor read of an erased row",
                             erased_rows[n]));
  end
  if (inst_refits[programmed] != 1) harness.fail("no refit after a neighbor read");
  if (nbr_maps != 1) harness.fail($sformatf("%0d neighbor mapping passes, expected 1", nbr_maps));
endtask

// Failed transfers and data-path errors of step 3 are retried with the same copy
task automatic test_nbr_retry();
  int jobs[7];
  cfg.retry_count = 2;
  for (int n = 0; n < 7; n++) begin
    int k;
    jobs[n] = nbr_scripted(n[0], -1, X_OK, 1'b0, CHK_NONE);
    k = n[0] ? 6 : 5;
    case (n)
      0: set_round(jobs[n], k, X_CRC, 1'b1, CHK_PASS);
      1: set_round(jobs[n], k, X_NAND, 1'b1, CHK_PASS);
      2: set_round(jobs[n], k, X_LOST_PLANE, 1'b1, CHK_PASS);
      3: set_round(jobs[n], k, X_LOST_RSP, 1'b1, CHK_PASS);
      4: inst_scen[jobs[n]][k].map_dp = 1'b1;
      5: inst_scen[jobs[n]][k].dec_dp = 1'b1;
      default: set_round(jobs[n], k, X_OK, 1'b1, CHK_DP_ERR);
    endcase
    set_round(jobs[n], k + 1, X_OK, 1'b1, CHK_PASS);
    finish_job(jobs[n]);
  end
  wait_all_done(300_000);
  foreach (jobs[n]) begin
    int k;
    k = n[0] ? 6 : 5;
    expect_list(jobs[n], no_rounds, n[0] ? '{1, 1, 1, 2, 3, 4, 4, 4} : '{1, 1, 1, 2, 3, 3, 3});
    expect_nbr(jobs[n], '{k, k + 1});
    if (sent_offsets[jobs[n]][k] != sent_offsets[jobs[n]][k+1]
        || sent_offsets[jobs[n]][k] != sent_offsets[jobs[n]][3])
      harness.fail($sformatf("job %0d step 3 retry with another copy", jobs[n]));
    expect_end(jobs[n], END_COMPLETE);
  end
endtask

// The largest retry count with every step on: the kept rounds, and never a 13th
task automatic test_nbr_bound12();
  int jobs[7];
  cfg.retry_count = 9;
  cfg.rebuild_en = 1'b0;
  jobs[0] = nbr_scripted(1'b1, -1, X_OK, 1'b0, CHK_NONE);
  jobs[1] = nbr_scripted(1'b0, -1, X_OK, 1'b0, CHK_NONE);
  // A failed two-level transfer takes the round kept for step 3
  jobs[2] = nbr_scripted(1'b1, 8, X_NAND, 1'b1, CHK_PASS);
  // Step 3 in the twelfth round fails on the channel with every round used
  jobs[3] = nbr_scripted(1'b1, 11, X_LOST_RSP, 1'b1, CHK_PASS);
  // Step 3 in the twelfth round passes
  jobs[4] = nbr_scripted(1'b1, 11, X_OK, 1'b1, CHK_PASS);
  jobs[5] = nbr_scripted(1'b0, 11, X_OK, 1'b1, CHK_PASS);
  // A failed hard transfer takes a round from the hard retries
  jobs[6] = nbr_scripted(1'b0, 0, X_CRC, 1'b1, CHK_PASS);
  foreach (jobs[n]) begin
    inst_cell[jobs[n]] = n[0] ? CELL_TLC : CELL_QLC;
    finish_job(jobs[n]);
  end
  for (int n = 0; n < 8; n++) begin
    int i;
    i = new_nbr_job(n[0], 1'b1);
    finish_job(i);
  end
  wait_all_done(400_000);
  expect_list(jobs[0], no_rounds, '{1, 1, 1, 1, 1, 1, 1, 1, 2, 3, 4, 4});
  expect_nbr(jobs[0], '{11});
  expect_end(jobs[0], END_ESCALATE);
  expect_list(jobs[1], no_rounds, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 3, 3});
  expect_nbr(jobs[1], '{11});
  expect_end(jobs[1], END_ESCALATE);
  expect_list(jobs[2], no_rounds, '{1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 3, 4});
  expect_nbr(jobs[2], no_rounds);
  expect_end(jobs[2], END_ESCALATE);
  expect_list(jobs[3], no_rounds, '{1, 1, 1, 1, 1, 1, 1, 1, 2, 3, 4, 4});
  expect_nbr(jobs[3], '{11});
  expect_end(jobs[3], END_ESCALATE);
  expect_list(jobs[4], no_rounds, '{1, 1, 1, 1, 1, 1, 1, 1, 2, 3, 4, 4});
  expect_end(jobs[4], END_COMPLETE);
  expect_list(jobs[5], no_rounds, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 3, 3});
  expect_end(jobs[5], END_COMPLETE);
  expect_list(jobs[6], no_rounds, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 3, 3});
  expect_nbr(jobs[6], '{11});
  expect_end(jobs[6], END_ESCALATE);
endtask

// A six-plane request waits in age order for every buffer and holds back one-plane requests
task automatic test_nbr_grant();
  int holders[NumBufs];
  int wide;
  int younger[3];
  int wide_pos;
  for (int b = 0; b < NumBufs; b++) begin
    holders[b] = new_job(1'b0);
    map_hold[holders[b]] = 1'b1;
    finish_job(holders[b]);
  end
  wait (issue_order.size() == NumBufs);
  repeat (100) @(negedge clk);

  // The request is forced to a four-level neighbor round while only this job queues one
  wide = new_job4(1'b0);
  inst_forced_sense[wide] = 4;
  inst_forced_nbr[wide] = 1'b1;
  force dut.u_grant.push_sense = SENSE_SOFT4;
  force dut.u_grant.push_nbr = 1'b1;
  finish_job(wide);
  wait (inst_accepted[wide]);
  repeat (30) @(negedge clk);
  release dut.u_grant.push_sense;
  release dut.u_grant.push_nbr;
  // Every slot left after the holders and the wide request
  for (int n = 0; n < int'(NumJobs - NumBufs - 1); n++) begin
    younger[n] = new_job(1'b0);
    finish_job(younger[n]);
    wait (inst_accepted[younger[n]]);
    repeat (30) @(negedge clk);
  end

  // Free buffers one at a time, the last one lets the six-plane read go
  for (int b = 0; b < NumBufs; b++) begin
    map_hold[holders[b]] = 1'b0;
    repeat (200) @(negedge clk);
    if (b < NumBufs - 1 && issue_order.size() != NumBufs)
      harness.fail("a younger read passed the six-plane read");
  end
  wait_all_done(200_000);
  wide_pos = -1;
  foreach (issue_order[n]) if (issue_order[n] == wide && wide_pos < 0) wide_pos = n;
  $display("tb_seq: six-plane read issued at position %0d", wide_pos);
  if (wide_pos != int'(NumBufs)) harness.fail("six-plane read not granted first");
  if (six_plane_waits == 0) harness.fail("no six-plane request waited with a younger one behind");
  if (nbr_rounds_sent != 1) harness.fail("the forced neighbor round was not sent");

  // Neighbor rounds of both depths among hard and soft rounds, with few buffers left
  cfg.retry_count = 1;
  delay_max = 30;
  for (int n = 0; n < 16; n++) begin
    int i;
    i = nbr_scripted(n[0], (n % 4 < 2) ? (n[0] ? 5 : 4) : -1, X_OK, 1'b1, CHK_PASS);
    finish_job(i);
    submit_clean(1);
  end
  wait_all_done(400_000);
endtask

// Neighbor reads among jobs of every setting, with failures anywhere and the rebuild on
task automatic test_nbr_mixed();
  depth_toggle = 1'b1;
  delay_max = 30;
  ready_pct = 60;
  credit_limit = 4;
  cfg.block_log2 = 2;
  cfg.rebuild_en = 1'b1;
  for (int n = 0; n < 60; n++) begin
    int i;
    i = new_job(1'b1);
    inst_soft4[i] = 1'($urandom());
    inst_nbr_en[i] = ($urandom_range(3) != 0);
    inst_desc[i].rebuild_en = 1'($urandom());
    // Most jobs fail their early decodes, so that they reach the soft reads and step 3
    if (n % 4 != 0) for (int k = 0; k < 7; k++) inst_scen[i][k].converge = 1'b0;
    finish_job(i);
  end
  wait_all_done(600_000);
  if (nbr_rounds_sent == 0) harness.fail("no neighbor read among the mixed jobs");
endtask

`define NDB_SEQ_TEST(NAME, BODY) \
  initial begin \
    wait (setup_done); \
    if (test_name == NAME) begin \
      process::self().set_randstate(setup_randstate); \
      BODY(); \
      test_done = 1'b1; \
    end \
  end

`NDB_SEQ_TEST("full", test_full)
`NDB_SEQ_TEST("b2b", test_b2b)
`NDB_SEQ_TEST("credits", test_credits)
`NDB_SEQ_TEST("timeout", test_timeout)
`NDB_SEQ_TEST("r6", test_r6)
`NDB_SEQ_TEST("r4", test_r4)
`NDB_SEQ_TEST("bound12", test_bound12)
`NDB_SEQ_TEST("erased", test_erased)
`NDB_SEQ_TEST("ladder", test_ladder)
`NDB_SEQ_TEST("desc_err", test_desc_err)
`NDB_SEQ_TEST("reset", test_reset)
`NDB_SEQ_TEST("soft_ladder", test_soft_ladder)
`NDB_SEQ_TEST("soft_refit", test_soft_refit)
`NDB_SEQ_TEST("soft_off", test_soft_off)
`NDB_SEQ_TEST("soft_bound12", test_soft_bound12)
`NDB_SEQ_TEST("soft_reset", test_soft_reset)
`NDB_SEQ_TEST("random", test_random)
`NDB_SEQ_TEST("soft4_ladder", test_soft4_ladder)
`NDB_SEQ_TEST("soft4_bound12", test_soft4_bound12)
`NDB_SEQ_TEST("soft4_mixed", test_soft4_mixed)
`NDB_SEQ_TEST("soft4_rb", test_soft4_rb)
`NDB_SEQ_TEST("grant4", test_grant4)
`NDB_SEQ_TEST("rb_ok", test_rb_ok)
`NDB_SEQ_TEST("rb_retry", test_rb_retry)
`NDB_SEQ_TEST("rb_fail", test_rb_fail)
`NDB_SEQ_TEST("rb_early", test_rb_early)
`NDB_SEQ_TEST("rb_off", test_rb_off)
`NDB_SEQ_TEST("rb_mixed", test_rb_mixed)
`NDB_SEQ_TEST("rb_reset", test_rb_reset)
`NDB_SEQ_TEST("qlc", test_qlc)
`NDB_SEQ_TEST("page3_tlc", test_page3_tlc)
`NDB_SEQ_TEST("nbr_ladder", test_nbr_ladder)
`NDB_SEQ_TEST("nbr_last_row", test_nbr_last_row)
`NDB_SEQ_TEST("nbr_off", test_nbr_off)
`NDB_SEQ_TEST("nbr_erased", test_nbr_erased)
`NDB_SEQ_TEST("nbr_retry", test_nbr_retry)
`NDB_SEQ_TEST("nbr_bound12", test_nbr_bound12)
`NDB_SEQ_TEST("nbr_grant", test_nbr_grant)
`NDB_SEQ_TEST("nbr_mixed", test_nbr_mixed)
`NDB_SEQ_TEST("judge", test_judge)
`NDB_SEQ_TEST("timeout0", test_timeout0)

`undef NDB_SEQ_TEST

initial begin
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("test=%s", test_name)) test_name = "random";
  void'($urandom(seed));
  $display("tb_seq: test %s, seed %0d", test_name, seed);
  num_inst          = 0;
  delay_max         = 12;
  ready_pct         = 75;
  credit_limit      = 32;
  credits_on        = 1'b1;
  unfiltered        = 1'b0;
  stale_show_pct    = 25;
  depth_toggle      = 1'b0;
  cell_toggle       = 1'b0;
  soft4_drive       = 1'b0;
  nbr_drive         = 1'b0;
  cell_drive        = '0;
  cfg               = '0;
  cfg.round_timeout = Timeout;
  cfg.block_log2    = BLOCK_LOG2_RESET;
  cfg.retry_count   = 4;
  cfg.soft_en       = 1'b1;
  cfg.ones_margin   = 2000;
  refit_delay       = 0;
  refits_done       = 0;
  reads_during_hold = 0;
  foreach (refit_status_seen[n]) refit_status_seen[n] = 0;
  random_retry_table();
  job_valid = 1'b0;
  job_desc = '0;
  rst_n = 1'b0;
  model_reset();
  repeat (5) @(negedge clk);
  rst_n = 1'b1;

  if (!(test_name inside {TestNames})) harness.fail($sformatf("unknown test %s", test_name));
  setup_randstate = process::self().get_randstate();
  setup_done = 1'b1;
  wait (test_done);

  if (test_name != "reset" && test_name != "soft_reset" && test_name != "rb_reset") begin
    check_ends(0);
    check_round_counts();
  end
  $display("tb_seq: %0d cycles with live wrong", live_errors);
  if (test_name != "desc_err" && dp_seen != 0) begin
    harness.fail($sformatf("%0d data-path error events with no corrupted job table word", dp_seen));
  end
  report_summary();
  harness.finish("mismatches");
end
