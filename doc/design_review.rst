Design review
=============

The architecture was reviewed before design work against the requirements
alone, by working concrete cases through it: operations that meet on the same
state, full queues, errors and resets in mid-operation, and the budgets. A
second review of the architecture added the cases S1 to S6, a review of the LLR
unit and the corrected mode added A1 to A7, and the review of the unit layout
constraints and of four-level soft input added R14, R15 and A8, a review
of the four-level register-transfer logic added R16, and the top-level
counter and data-path error tests added R17 and R18. The review of
QLC pages with per-level offsets added R19 to R23, and the review of the
neighbor read added R24 to R27. Each finding below was
shown with its failing case, and the design or the specification carries its
fix. The last column names the test or run that covers it, or says that it is
not covered yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Finding
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A 43-edge layer followed by a 42-edge layer finalizes the second while the first still writes, and two write phases want one write port.
     - Serious
     - Two sets of held check-node state, and a write phase starts only after the previous one ends.
     - ``dec_core`` checks every layer bit-exactly and fails unless every pair of consecutive layers ran. The core checker asserts that write phases never overlap.
   * - R2
     - Lanes with old posteriors +3 and −7 can have equal v2c and new message, yet only one flips, and no read port is free to fetch the old sign.
     - Serious
     - The v2c FIFO entry carries the old hard decision beside the 7-bit message.
     - ``dec_core`` seed 13: the zero-syndrome run ends at layer 24 because of a flip, and the stop comes at layer 30 as the model predicts.
   * - R3
     - The rebuild buffer is XORed into before it is ever written, so a rebuild after reset or after another rebuild fails.
     - Serious
     - The first passing member is written, not XORed.
     - ``rebuild``: two rebuilds in a row from a buffer filled with random words. ``top_rb_back_to_back``: rebuilds after reset, after another rebuild and after a reset that follows one, from random initial state in Verilator.
   * - R4
     - Plane buffers freed one at a time are taken at once by one-plane retries, and a three-plane read never starts.
     - Serious
     - Read contexts and plane buffers are granted in strict request age order.
     - ``seq_r4``
   * - R5
     - Hard decisions cannot be written in natural order, because the shifter is busy every cycle.
     - Minor
     - A 1-bit 256-lane rotator on the hard-decision write path.
     - The host data compare in every ``top_*`` test.
   * - R6
     - A round that fails early leaves its tag live, and its late planes land in the next round of the context.
     - Serious
     - The generation advances whenever a round ends.
     - ``ingress``, ``seq_r6`` and ``top_late_items_*``
   * - R7
     - The time-out watches only the response, so a plane lost after an OK response hangs the round.
     - Serious
     - The time-out runs from the request until every plane and the response are in.
     - ``seq_timeout`` and ``top_lost_plane_*``
   * - R8
     - A rebuild that ends early leaves member reads in flight, which reach the next owner of the buffer or of the slot.
     - Serious
     - The buffer is kept until every member read has returned or timed out, and a slot is freed only when nothing of its job is in flight.
     - Slot rule: ``seq_*`` checker assertion. Rebuild part: ``rebuild`` (a member failing both reads with others in flight, then a clean next owner), ``top_rb_early_end`` (late member results decoded and discarded, nothing reaches the next owner or a reused slot) and the unbounded proof of the buffer owner (``make formal``).
   * - R9
     - A dead member die retries for ever and holds the only rebuild buffer.
     - Serious
     - A member gets two reads at most.
     - ``rebuild``: a member failing both reads ends the rebuild with no third read. ``top_rb_dead_member``: a member die that times out every read gets two reads and the job escalates. ``top_rb_erased_member``: a member whose every read looks erased gets two decoded reads and the rebuild ends with end 2.
   * - R10
     - Convergence needs 13 flip-free layers after the last correction, so a cap of 1 never converges.
     - Serious
     - At the cap, a check pass over every circulant reports convergence when every layer syndrome is zero.
     - ``dec_core`` seed 3 at cap 1, ``dec_core_smoke``, and ``top_cap_converged`` in each build
   * - R11
     - Information columns two layers apart stall the read phase by up to 78 cycles an iteration.
     - Serious
     - Information columns are at least three layers apart, and a layer's last read and first write are fewer than 40 cycles apart.
     - ``code_table`` checks the spacing, and ``dec_core`` measures every iteration against 640 cycles.
   * - R12
     - 555 circulants over 13 layers cannot give 42 to 44 a layer.
     - Minor
     - Nine layers of 43 and four of 42.
     - ``code_table`` and the generator's own checks
   * - R13
     - At the reference rate the core corrected 3.4% of the codewords in offset min-sum and 6.4% in the corrected mode, against 98% (``make accuracy``). The LLR unit of 0.25 nat clamps the strongest 3-level bin, near 7.45 nat, to 3.75 nat, barely above the middle bin, and caps every message at 3.75 nat, and the corrected mode combined only min1 and min2 on checks of about 43 edges.
     - Serious
     - The unit, the default tables, β and βc are chosen by the accuracy study on training seeds (one unit was 0.5 nat after the first study and is 0.625 nat since R15), and the corrected mode combines every edge of a check with the Jacobian table in two running box-plus sums.
     - ``make accuracy`` and ``make soft-gain`` on seed 1. ``dec_core_sat``: messages, posteriors and both running sums at their limits, and offsets above the magnitudes, bit-exact with the model. ``dec_core*`` check the new arithmetic bit-exactly on every layer.
   * - S1
     - A refit after a soft read of a block of zeros inverts the weak-bin LLRs, and no later success repairs the table.
     - Serious
     - The refit subtracts the log ratio of decoded zeros and ones, and is skipped when either total is small.
     - ``est_refit`` (an all-zero block is skipped, and the totals term is checked on every refit against the testbench's formula) and ``top_refit_zeros`` (the next ordinary codeword on that die and page type still decodes).
   * - S2
     - A flipped host address bit in the job table sends verified data to the wrong buffer with a good completion.
     - Serious
     - A CRC-32C on every stored word of the job table, history, LLR tables and escalation ring, and a corrupted descriptor escalates by slot with no host write.
     - ``seq_desc_err``
   * - S3
     - The check pass rotates each column by its shift relative to the previous layer, which is wrong when nothing was written back.
     - Serious
     - A schedule ROM field with the shift relative to the column's last layer, used in the check pass.
     - ``dec_core`` seeds 13 and 18 at cap 2, which converge only through the check pass
   * - S4
     - Layer 12 and the next iteration's layer 0 have the same parity and share one held state set.
     - Serious
     - The held set is chosen by a bit that toggles after every layer.
     - ``dec_core`` checks the layer 12 to layer 0 pair bit-exactly.
   * - S5
     - Plane buffers freed when mapping ends are refilled by another job before the refit reads them.
     - Serious
     - A soft round keeps its buffers until its refit ends or its decode or check fails.
     - ``seq_soft_refit`` (a read granted a held buffer before the refit ends fails the test, and the sequencer checker asserts the hold) and ``top_refit_buffers`` in each build.
   * - S6
     - A data-path error halfway through a member's XOR makes the retry cancel the words already combined.
     - Serious
     - The failing word index is kept and the retry resumes there. A failed first write restarts from word 0.
     - ``rebuild``: a bank word CRC error at word 70 resumes there on the second read, and a failed first write at word 60 restarts from word 0, both with the rebuilt data compared. ``top_rebuild_resume``: a CRC bit of one word of a member's bank, flipped by the testbench halfway through its XOR, and the host data still correct. ``top_rb_buffer_error``: a CRC bit of a word read back from the rebuild buffer itself halfway through the second member's XOR ends the rebuild with end 3 instead.
   * - A1
     - Sections other than *LLR convention and quantization* still fixed the unit at 0.25 nat: the accuracy reference converted its table to units of 0.25, and the refit used 710 "because one LLR unit is 0.25". With a unit of 0.5 nat the core would read the listed 13 and 15 as 6.5 and 7.5 nat, and the refit would write tables at twice the scale.
     - Serious
     - Every section that uses the unit states its numbers in the chosen unit, 0.5 nat at the time and 0.625 nat since R15: the refit constant is round(256 ln 2 / *u*), 355 then and 284 now, and the reset tables of *Interface specification* are the exact LLRs in that unit.
     - ``est_refit`` and ``est_refit_seed7`` check every refit against the testbench's formula, which takes the constant from the design's package. The top-level reference model holds 284 of its own, and ``llr_mapper`` checks the reset tables.
   * - A2
     - The reset defaults (12; 4 and 14; 2, 7 and 15) matched the rule "exact channel LLRs in units of *u*" at no single *u*, and the rule gave no value for bins that a read cannot produce.
     - Serious
     - The defaults are the exact LLRs at the reference rate in the chosen unit (8; 2 and 11; 2, 7 and 15 at 0.5 nat, and 7; 2 and 9; 2, 5 and 12 at 0.625 nat since R15), and *Decoding and recovery specification, Accuracy reference* lists every entry, including the bins that a read cannot produce.
     - ``llr_mapper`` (reset tables against the testbench's rule) and the ``top_*`` tests, whose reference model holds the same defaults.
   * - A3
     - β and βc were to be chosen by the study and also fixed by the targets at the ``OFFSETS`` reset value.
     - Serious
     - The study's choice, β = 1 and βc = 0, is the ``OFFSETS`` reset value 0x0000_0001, and the targets are measured at the reset value.
     - ``regs`` (reset value) and ``make accuracy``.
   * - A4
     - The study's grid, ranges, codeword counts, rates, objective and tie-break were open, so it could be run again after a seed-1 measurement until seed 1 passed.
     - Serious
     - The study fixes its grid (*u* from 0.25 to 1.0 in six steps, β and βc from 0 to 3, F from 0 to 2), trains on seeds 2 and 3 only, takes one *u* for both modes from the weaker mode and, in each mode, the candidate that corrects the most training codewords at the reference rate (ties broken at 0.0162), and is run once before any seed-1 measurement. The second study (R15) fixed its own grid and rule in the same way, as *Decoding and recovery specification, Accuracy study* gives them.
     - ``make accuracy-study`` on seeds 2 and 3.
   * - A5
     - The order in which the corrected mode folds the edges was undefined, and ⊞ depends on it: with *u* = 0.5 and F = 0, magnitudes 2, 2, 1 give *T* = 1 but 1, 2, 2 give *T* = 0.
     - Serious
     - *Layered decoding* takes the edges in schedule order as *Code table* defines it under *Conventions*, and the model folds in that order.
     - ``dec_core*`` bit-exact with the model, whose schedule is built from the documented order and checked against the schedule ROM, and ``make accuracy-crosscheck`` against the study's fixed-point model.
   * - A6
     - The draft said that an edge's own magnitude can only lower the message of the edges other than *idx*, but the rounding of J makes ⊞ non-monotone: 2 ⊞ 1 = 0 while 1 ⊞ 1 = 1 (*u* = 0.5, F = 0).
     - Minor
     - The claim is dropped. Only x ⊞ y ≤ min(x, y) is stated, and no assertion relies on an order between R(T) and R(U).
     - None needed, since no behaviour depends on the claim.
   * - A7
     - The widths of *T* and *U* and the empty state of *U* were unstated, and encoding empty as the largest value is wrong, because 60 ⊞ 60 is not 60.
     - Minor
     - *Layered decoding* states the range of both sums and that empty is a flag of its own, and each check-node lane holds such a flag. Since A8 the sums take magnitudes up to 31, so they stay within 31 · 2\ :sup:`F` (124, 7 bits at F = 2).
     - ``dec_core_sat`` (both sums at their limit), the core checker's assertion that neither sum passes its limit when a layer is finalized, and the ``dec_model`` hand cases.
   * - R14
     - Port delays referred to each unit's own clock latency hide skew between units. A setting launched from the register block's tree of about 80 ps passes the core's hold check at its tree of about 350 ps yet fails by about 200 ps in the chip, and a core output loses about 270 ps of setup that no run checks.
     - Serious
     - Every unit's ports refer to one fixed clock latency per corner, written once in the layout constraints, and each unit's own tree is propagated, so the difference is timed on every port path, setup and hold.
     - ``make pnr`` of each unit under that constraint (see *Nouadhibou-LDPC*, section *Layout*, for the units run).
   * - R15
     - A fourth plane that only splits the outer bin of the three-level read adds no reliability at 0.5 nat: that bin's exact LLR, about 7.45 nat, already sits at the 5-bit ceiling, so a four-level read only weakens some cells and both acceptance comparisons rest on a few codewords.
     - Serious
     - The four-level read has three windows of its own, chosen together from the channel, and the unit, fine bits, β, βc and the rounding of J are chosen again on the training seeds with three-level and four-level input judged together (now 0.625 nat).
     - ``make ber-reference`` (the windows), ``make accuracy-study`` (the choice), ``make accuracy`` and ``make soft-gain`` on seed 1 with both inputs.
   * - A8
     - The corrected mode with 2 fine bits failed 5 of 1,000 training codewords at a raw bit error rate of 0.0120, each with two wrong bits in adjacent dual-diagonal parity columns: the running sums took magnitudes clamped at 15, so a check whose other edges were all confident returned only 10, and a wrong channel LLR of +15 stayed ahead.
     - Serious
     - The running sums take the variable-to-check magnitude up to 31, and βc is taken off before the clamp at 15. The accuracy study rejects any candidate that fails a training codeword at 0.0120 or 0.0100.
     - ``make accuracy-floor`` on 1,000 codewords of seed 5 at 0.0120 and 0.0100 with both soft inputs, and ``dec_core*`` bit-exact with the decoder model.
   * - R16
     - Firmware commits 24 wide tables with back-to-back ``LLR_COMMIT`` writes. The register block passes one commit every two cycles, the table store installs one every three cycles once every commit checks its shadow's CRC-32C, and its four-place queue drops every third commit from the twelfth on, with no error. A refit offered next then waits for ever on the dropped commit's count.
     - Serious
     - The table store tells the register block when its queue has two free places, and an ``LLR_COMMIT`` write is held with ``PREADY`` low until it has. Only commits that enter the queue are counted ahead of a refit. A bound checker asserts that no commit meets a full queue.
     - ``llr_mapper`` (24 wide, 24 short and 32 mixed back-to-back commits, then a refit) and ``regs`` (48 back-to-back commits against a queue that fills), both failing on the logic before the fix.
   * - R17
     - Firmware writes ``CNT_CLEAR`` and its write completes (``PREADY`` high) in the same cycle as a job handshake on an idle block. The interface specification says that the counter is cleared and the event lost, but ``JOBS_ACCEPTED`` reads 1, and a job taken one cycle before the clear is lost instead. The clear acted in the cycle of ``PREADY``, while an event taken at the ports reaches its counter a cycle later.
     - Minor
     - The register block clears the counters a cycle after the write completes.
     - ``top_counters_clear`` in both builds, failing on the logic before the fix, and ``top_counters`` (a clear one and two cycles either side of a job handshake).
   * - R18
     - Bit 0 of a job descriptor is flipped in the job table right after its write. The job ends in an escalation with reason 5 and no host write, as specified, but ``DP_ERRORS`` does not move and ``IRQ_STATUS.DP_ERROR`` stays clear, because the sequencer raised no data-path error event for a job table word that fails its CRC-32C.
     - Serious
     - The sequencer raises a data-path error event for every event whose descriptor, or whose job control word after acceptance, fails its check. The unused ingress source of the data-path error events is now the sequencer's.
     - ``top_dp_job_table`` in both builds, failing on the logic before the fix, and ``seq_desc_err``, which counts the sequencer's data-path error events (mutant row 51).
   * - R19
     - Retry entries ranked by the plain sum of their offsets steer against the ones count. A page's read thresholds alternate between 1-to-0 and 0-to-1, so raising threshold 0 adds ones and raising threshold 1 takes them away. Entries {+8, 0, 0, 0} and {0, +8, 0, 0} have the same sum and opposite effects, and under retention the ones count of an upper page falls, so the plain-sum rule looks among entries that move the page the wrong way.
     - Serious
     - Entries are ranked by a key that adds the offsets of thresholds 0 and 2 and subtracts those of 1 and 3. An entry whose key equals the last key lies on neither side. On a page with one threshold the key is the offset, so the choice is the one-offset rule exactly.
     - ``est_stats``, ``est_stats_seed6`` and ``est_stats_seed11`` (every choice of all seven page kinds against an independent model of the rule, ties included, the one-offset rule on TLC lower pages, and the walk over each kind's reset entries), ``top_tlc_per_threshold`` in both builds (a TLC upper page under retention recovered at a per-threshold entry that the rule reaches, and a uniform table that does not recover it), and ``top_qlc_retention_hard`` and ``top_qlc_retention_uniform`` in both builds (every QLC page type under retention recovered by hard retries that the rule reaches over the reset table, and a uniform table that goes on to soft reads or escalates).
   * - R20
     - LLR tables shared by a die's two cell types are refitted across them. A TLC middle-page job fails its hard reads, firmware sets the die to QLC and commits QLC tables, and the job's soft read is then mapped with the QLC table while its refit later writes a TLC-fitted table over firmware's QLC one, at a time that firmware cannot see.
     - Serious
     - Tables are kept per die, page kind and sense count, and a job samples its die's cell type when it is accepted, so each job maps and refits only the tables of its own cell type. The TLC tables keep their registers, and the QLC tables have register windows of their own and a cell-type bit in ``LLR_COMMIT``.
     - ``llr_mapper_qlc`` (TLC and QLC tables of one die, page type and sense count written with different values, committed and refitted, and each mapped with its own cell type), ``seq_qlc`` (the cell type sampled at acceptance and carried on decodes and refits) and ``top_cell_type_change`` in both builds (a die set to QLC while a TLC job on it is in soft reads, with a refit on each side).
   * - R21
     - One read port on the retry table forces a search: the choice needs the keys of up to 16 entries, and reading them one at a time is a 16-cycle walk, while the entries and keys of all page kinds held as one array would pass the size limit for flops.
     - Minor
     - Entries stay register flops, and each entry's key is computed when the entry is written and kept in a flop array of its own, which presents a page kind's 16 keys at once. The estimator compares them in one stage and reads only the chosen entry in the next.
     - ``regs`` (keys on the port after every write), ``est_stats`` (choices against the model, an entry rewritten between the key stage and the entry read) and ``make synth`` for the timing.
   * - R22
     - "Level" named both a sense level of a soft read and a threshold of a page, so a four-level read of an upper page has a level 3 and a threshold 3 that are different things.
     - Minor
     - A page's thresholds are read thresholds 0 to 3, counted upward, and "level" names only sense levels.
     - None needed beyond the specification's wording (*Decoding and recovery specification*, section *Cells and pages*).
   * - R23
     - The claim that the reset values keep the behaviour of a block with one offset per read was too wide. A read now carries four offsets and a cell-type flag, and a round record carries its entry index in place of its offset, so firmware and channel models written for one offset read other fields.
     - Minor
     - The claim is limited to the offsets and order of reads on a lower page, and the interface specification gives the new request, record and report layouts.
     - Every earlier top-level test passes against the new layouts, and ``top_offsets_report`` checks every word of a report with per-threshold entries.
   * - R24
     - One table per neighbor class cancels on pages with more than one read threshold. A raised cell that reads 0 in the inner window is more likely a 1 near a 1-to-0 threshold and more likely a 0 near a 0-to-1 threshold, and the bin does not say which, so with uniform states the class tables of a TLC middle or upper page and of QLC pages come out equal to the plain table.
     - Serious
     - The neighbor round also senses the parity plane, at the parity boundaries midway between the page's read thresholds, and the table is indexed by the class XOR the parity.
     - ``top_nbr_recover`` in both builds (a TLC lower page, a TLC middle page and a QLC page recovered by the neighbor read, with the model predicting the failed plain decode and the neighbor decode), ``llr_mapper_nbr`` (the index of every cell against a model in the testbench) and the models' self-test ``top_models`` (the parity plane of every page kind against a direct computation).
   * - R25
     - An erased neighbor row wipes half of a neighbor table. Every cell falls in one class, so a refit after a converged decode finds no cells of the other class and writes 0 into half of the table, which every later job of that die and page kind then maps with.
     - Serious
     - A neighbor plane with no more zeros than ``ERASED_THRESHOLD`` makes the pass use the plain table and skip the refit, and a neighbor refit keeps the active entry of every index that fewer than 64 cells reached.
     - ``top_nbr_erased`` in both builds (a job whose neighbor row is erased, mapped with its plain table, with the neighbor table unchanged after it), ``top_nbr_commit_between`` in both builds (such a round that passes after a better plain table is committed, with no table refitted, and a commit between a neighbor pass and its refit, whose kept entries come from the committed table), ``est_nbr_refit`` (the keep rule on skewed pages against a model) and ``seq_nbr_erased``.
   * - R26
     - The neighbor-gain target depended on a channel that the plan left open. With the page's cells over all eight states the gain estimate is 1.10 to 1.16 against the 1.2 target, and with the cells in the two states beside the threshold it is 1.43 to 1.55, so a choice made after the runs would decide the result.
     - Serious
     - The channel is fixed before any decode: two states beside a TLC lower page's threshold, neighbors uniform over eight states, coupling 0.05, read at the best offset of the mixed distribution (*Decoding and recovery specification*, section *Neighbor gain*).
     - ``make neighbor-gain`` (outside CI).
   * - R27
     - A table write in the first cycle after reset could be overwritten by the reset walk. Neighbor tables are RAMs, restored by a walk of hundreds of cycles, so a shadow write accepted before the walk reaches its word would be lost.
     - Minor
     - The neighbor tables join the existing table walk, under its rule for accesses that arrive while it runs, and the walk still takes NUM_DIES × 28 + 1 cycles.
     - ``top_nbr_table_reset`` in both builds (a neighbor table write in the first cycle after reset, read back and committed) and ``llr_mapper_nbr`` (the walk's length and the reset values read back).
