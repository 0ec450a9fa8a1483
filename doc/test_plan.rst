Test plan
=========

The top-level tests drive ``ndb_top`` through its ports only, with
behavioral models of the devices around it, and compare everything that
leaves the block with a transaction-level reference model written from
*Interface specification* and *Decoding and recovery specification*. The
unit testbenches under ``dv/unit`` cover the arithmetic and the protocols of
single units. Each of them, except those of the decoder core, takes its clock,
cycle count, cycle watchdog, error count and verdict from the harness module
``ndb_tb_harness`` in ``dv/models``. This page covers the top level and lists, for every rule that
can be seen at the ports, the test that checks it.

Testbench
---------

The testbench top ``tb_top`` takes the build parameters, so one source serves
both builds. ``dv/top/top_large.f`` and ``dv/top/top_small.f`` select the
build, and ``+test=NAME`` selects the test. Every test runs from a fixed seed
(``+seed=N``), prints its progress and ends with ``TEST PASSED`` or
``TEST FAILED`` and a reason. A cycle watchdog ends a hung test as a failure.
Each test has one line per build in ``dv/tests.list``, named with the suffix
``_large`` or ``_small``. The random tests ``hard_random``, ``stress`` and
``soft_ladder`` take ``+jobs=N``, the number of jobs they submit, and run at
full length without it (160, 80 and 32 jobs in the large build, 60, 40 and 16
in the small one). ``make test-full`` runs ``hard_random``, ``stress``,
``soft_ladder``, ``soft_random`` and ``nbr_random`` at full length in both builds, on the
seed of each line of ``dv/tests.list`` and on three more, from
``dv/tests_full.list``. It is not part of CI.

The mixed soft-path test ``soft_random`` takes ``+jobs=N`` as well, and runs
48 jobs in the large build and 24 in the small one at full length.
``dv/tests.list`` runs it with 12 jobs in each build, which took 56.1 s of
CPU time in the large build and 53.7 s in the small one, in Verilator
(``make test``). It runs in epochs of about six jobs. Between two epochs,
with nothing in flight, firmware writes ``CTRL`` (check-node mode, deepest
soft read, soft steps and rebuild), ``ITER_CAP``, ``RETRY_CTRL`` and
``OFFSETS``, because the reference model applies a decode setting to every
round that it decodes after the write. The first two epochs differ in both
mode and depth, and every four epochs hold each pairing of the two. One
epoch, with rebuild enabled and an iteration cap of 8, also reads a lost
codeword of a stripe whose other dies read cleanly. The stripe's dies are
all TLC or, four times in ten, all QLC. After a TLC stripe the epoch waits
for its jobs to end and reads a lost codeword of a QLC stripe as well, so
every run rebuilds a QLC stripe, and the run fails unless the model and the
block both show it rebuilt. Every port is busy at rates drawn for each epoch.

Each epoch draws the cell type of every die, about four in ten QLC, with
at least one die of each type and at least one die changed from the
epoch before, and firmware writes ``CELL_TYPE`` with nothing in flight.
QLC dies take page types 0 to 3 and carry a third of the drawn retention.
Now and then a TLC die is given page type 3, and the job ends with reason
6. A stripe is of one cell type. Before the first epoch the block is reset
with jobs of both cell types in flight, and firmware sets it up again.
About a third of the jobs that the test does not place get channel faults
on their own page, drawn from a random source of their own: a transfer
CRC-32C error, a NAND error status or a lost plane, on the job's next
round or its first soft round, and now and then on the retry as well. The
first such job of each cell type always gets one. ``ROUND_TIMEOUT`` is
20,000 cycles, so that a lost plane ends its round within the run.

Each job's page is programmed with a noise that puts the raw bit error rate
of its hard bit, at its best threshold, between 0.5 and 1.1 times the
reference rate 0.0156, or for three jobs in ten between 0.02 and 0.2 times
it, where a hard decode succeeds. The rate found by counting the page's
cells at offsets from −40 to 12, in steps of 2, is printed with each job. At
most one job is in flight for each die and page type, so a table never holds
two refits at once. At the start of an epoch the soft tables of a few pages
are made blunt (the hard table in the two-level, and at depth 4 also the
three-level, table), and about half the jobs of a depth-4 epoch go to those
pages.

While jobs flow, firmware writes a random short or wide shadow table every
1,500 to 6,000 cycles, as the default, the default with each entry moved by
up to 2, the default scaled, or blunt, and commits it once, twice or not at
all. It never changes the tables of the dies of a stripe being read, whose
member reads the model decodes with the active table alone, and by default
it changes only the tables of pages with no job in flight. ``+busy_tables``
lifts that limit and sends half the changes to the table of a round that a
job in flight has sent, and ``top_soft_random_busy`` runs it. A commit that
lands between a round's last plane and its mapping pass gives the round two
table candidates. Where both lead to the same next request, the scoreboard
keeps both as branches of the job's prediction until a later request, host
write, completion record or escalation report rules one out.

Every run also places five items at points drawn when it starts: a job whose
model ladder ends on a hard decode, one that ends on a soft decode, one whose
ladder sends a four-level read (in an epoch of depth 4), and one short and
one wide table commit. Each item gets an epoch and a position among that
epoch's jobs, so it is fed among the random traffic, and an epoch that holds
the soft or the four-level job has its soft steps on. A placed job's page is
programmed, at 0.01 to 0.02 times the reference rate for the hard job and
0.9 to 1.6 times it or on a blunt page for the four-level job, and run
through the reference model's ladder with the tables then active, until the
ladder ends as its kind needs. The test fails if 24 pages do not give it.
Firmware leaves the tables of a placed job's page alone until the job ends,
and a placed commit goes to a page that the table process could pick at that
moment.

At the end the counters, ``IRQ_STATUS``, ``CPL_TAIL``, ``ESC_TAIL``, the
configuration registers and every shadow table are read and compared with
the models, and the test fails unless the scoreboard saw a hard and a soft
completion and a four-level read, and firmware sent short and wide commits,
which every run places but the block and the model must still produce.

The neighbor read test ``nbr_random`` is ``soft_random`` with the neighbor
read on coupled dies, and makes every check of it. Each epoch turns
``CTRL`` bit 4 on, in the first epoch always and seven times in ten after
it, and draws ``BLOCK_ROWS`` from 0 to 2 one time in five and from 3 to 12
otherwise. Every die is coupled at 0.05, so a line raises the row below it
when that row was programmed first. The row above a random job is left
unwritten, so a random job that reaches its neighbor round reads an erased
row there and maps it with the plain table.

Each epoch of depth 3 places one neighbor job at a drawn position among its
jobs, and has the neighbor read and soft steps on and ``BLOCK_ROWS`` of at
least 3. One TLC die of the epoch is given a retention of 28 steps, whose
drift at boundary 4 cancels the mean rise of the coupling. The job goes to a
free lower or middle page of that die, or, when a stripe has taken the die,
to a TLC die with nothing in flight. Its row, which is not the last of its
block, and the row above are programmed at a noise that puts the raw bit
error rate at entry 0 at 0.015 for a lower page and 0.018 for a middle page.
The page is run through the reference model's ladder with the tables then
active, its neighbor round sensing the row above, until the ladder ends on
a neighbor round that decodes and refits the neighbor table. The test fails
if 24 pages do not give it. Firmware leaves the tables of the job's page
alone until the job ends, and no channel fault is asked for on it.

At the end the test counts, among the outcomes that the scoreboard matched
at the ports, the jobs that completed on a neighbor round with a programmed
neighbor row and the neighbor refits among them, and fails if either count
is zero. ``dv/tests.list`` runs it with 12 jobs in each build, one epoch of
each depth, which took 45.2 s of CPU time in the large build and 47.1 s in
the small one, in Verilator (``make test``). At full length the large build
places four neighbor jobs and the small one two.

The models sit in ``dv/models``:

=====================  ======================================================================
Model                  What it does
=====================  ======================================================================
die array              TLC and QLC cells with Gaussian threshold voltages per state, retention
                       shift per die and read disturb per block. A TLC die has 8 states 80
                       steps apart and retention of R s / 7 on state s, a QLC die 16 states
                       40 steps apart and R s / 15. The Gray code of each cell type is held
                       as the state boundaries of each page's read thresholds, as the
                       specification gives them. Each codeword position holds three or four
                       pages of random payload (user data, guard, application tag, reference
                       tag, metadata, CRC-32C) through the systematic encoder, and keeps the
                       cell type that it was written with. It reads with one offset per
                       read threshold of the page, at any sense count, and returns the hard
                       plane and the soft planes of the windows around the nearest
                       threshold: δ1 and δ2 (8 and 16 steps, 4 and 8 on QLC dies), or for a
                       four-level read δ′1, δ′2 and δ′3 (0.16, 0.35 and 0.64 of the signal
                       amplitude of 40 steps, 20 on QLC dies). Positions can be left erased
                       with a chosen number of cells that read as 0.
channel controller     Grants credits (never more than 32 outstanding), reads the die array
                       for each request with its four offsets (a QLC flag that differs from
                       the cell type of the position, page type 3 on a TLC position, or a
                       nonzero offset on a threshold that the page kind lacks is an error),
                       and returns the planes as 291-beat transfers and one
                       response in random order. On command or at random it stalls, truncates,
                       drops ``TLAST``, corrupts a beat or the CRC, sends a wrong level or a
                       duplicate plane (each on any plane of the round, a level-3 plane in a
                       round of fewer than four planes included), drops or delays a plane or the response, or returns a
                       NAND error or abort. It keeps late items of a failed round at least
                       128 cycles behind the failure, so the stale counts are exact. A test
                       can place every item of one round at an exact port cycle, counted
                       from the request or from another item, send a plane again or as all
                       ones, and set the response status. It judges every item by its port
                       cycle, as *Read responses* specifies.
host memory            AXI4 write-only slave with random AW, W and B backpressure and error
                       responses on chosen addresses. It checks every burst against the
                       write rules and records every byte.
firmware               APB4 master that configures the block, services interrupts, consumes
                       completion records, drains the escalation ring and reads counters.
reference model        Predicts each job's read rounds in order, decodes every settled round
                       with the bit-exact decoder model on the LLRs of the active table, runs
                       the checks and predicts the completion record or the escalation
                       report with every round record. A neighbor word is predicted whole
                       for every neighbor round, a failed one included: the zeros count
                       and the erased flag come from a neighbor plane that arrived intact
                       before the round ended, and are 0 otherwise. A neighbor refit keeps,
                       at each index with fewer than 64 cells, the entry of the table that
                       is active when the refit is written. When firmware commits the
                       table between the pass and its refit, those entries are the
                       committed ones, and the table the pass mapped with does not matter.
scoreboard             Matches requests, transfers, host writes, records and reports to jobs
                       and checks the invariants below.
=====================  ======================================================================

Where the order between jobs is free, the scoreboard compares each job on its
own. A table commit that lands while a job's round is settling leaves two
possible outcomes for that round. The block's next action on the job
decides which table was used, and where both outcomes lead to the same
action, the scoreboard follows both until a later output of the job rules
one out. Where more than one branch still fits when the job ends and they add
different counts, the counter check at the end of the test accepts exactly
the totals of one choice of branch for each such job.

Five tests reach inside the block, each with a deliberate fault or state
injection: the rebuild resume test, the rebuild buffer error test, the table
CRC test, the counter tests and the data-path error tests. The resume test flips bit 0 of ``rsp_crc`` on the rebuild engine's bank read port
(``rb_hd_if`` in ``ndb_top``) for one response, word 66 of a chosen member's
pass (``dv/top/tb_rb_fault.sv``). It finds that pass by the member's first
word on ``rsp_data``. The buffer error test flips bit 0 of the CRC of one word
read from the rebuild buffer (``dv/top/tb_rb_buffer_fault.sv``): the 67th
read of the checker's buffer port (``chk_buf_if``), or the 67th read of the
XOR engine's buffer port (``xor_rd_crc`` of ``u_rebuild.u_buffer``) after the
chosen member's pass has started on ``rb_hd_if``. The table CRC test flips one
stored bit of a chosen short or wide shadow table (``dv/top/tb_tbl_fault.sv``),
which stays flipped until the table is written again. The counter tests
(``top_counters``, ``top_counters_clear``) preset the stored value of every
counter of the register block to a chosen value (``dv/top/tb_counter_fault.sv``),
so that saturation is reached within a test. The data-path error tests
(``top_dp_errors``, ``top_dp_job_table``) flip bit 0 of a stored word of the
job table's descriptor RAM, the job history, the escalation ring, the plane
buffers or the hard-decision banks (``dv/top/tb_dp_fault.sv``). The flip stays
until the block writes the word again.

Invariants checked in every test:

- Host data leaves only for a job whose decode converged and passed its
  checks, and every byte equals the stored payload of that job.
- Every accepted job ends in exactly one completion record or one escalation
  report, and nothing arrives for a job that has ended.
- No job issues a thirteenth round, and every request has a credit.
- The counters equal the events that the models saw, taking one branch for
  each job whose fitting branches differ.
- While reset is asserted every valid and ready output is low, and
  ``rd_rsp_ready`` and ``sense_tready`` are high out of reset.

Running the tests
-----------------

The tests are listed in ``dv/tests.list`` and run with ``make test``. You run
one test by hand from a build folder, for example::

    verilator --binary --timing --assert -Wno-fatal -F dv/top/top_large.f --top-module tb_top
    obj_dir/Vtb_top +test=hard_one +seed=1

Features and tests
------------------

Status *built* means that the test exists and targets a feature that the RTL
has. Status *planned* means that the feature is not built yet, and the test
will be written with it. Status *known issue* means that the test exists and
fails against the current RTL, and its lines in ``dv/tests.list`` carry
``known_issue``.

==============================================  ==============================  =======
Feature or rule                                 Test                            Status
==============================================  ==============================  =======
Models: CRCs, encoder, noiseless reads at       ``top_models``                  built
several offsets, per-threshold reads of an
upper page against counts of the programmed
states, transfer CRC, reference
model on clean, miscorrected and erased
pages, and the scoreboard's counter totals
for jobs with branches; QLC codes, reads at
every sense count and raw bit error rates
under retention against analytic figures, and
the estimator's ones count after a round that
failed after or before its hard plane, and the
entries that a neighbor refit keeps, over the
table that it is written into
Register reset values, read-back, PSLVERR on    ``top_regs``                    built
unmapped addresses and read-only writes
``FEATURES`` value and bits after reset and     ``top_regs``, ``regs``          built
after writes, each write ended with PSLVERR
and no register changed
Register header against the interface           ``make lint``                   built
specification: retry reset values, page
kinds, QLC table addresses and commits, and
``FEATURES`` address, value and bits, also
against the reference model's register map
One hard job end to end                         ``top_hard_one``                built
Random hard jobs on every die and page type,    ``top_hard_random``             built
many in flight, both cores busy (large build)
Hard retries at the estimator's entries,        ``top_hard_random``,            built
retry count                                     ``top_miscorrect``,
                                                ``top_soft_ladder``
Retry table of seven page kinds, one register   ``top_regs``, ``regs``,         built
an entry, absent threshold bytes read 0,        ``regs_small``
reset values of TLC and QLC kinds, keys,
unmapped tail
``CELL_TYPE`` reset, mask and write, sampled    ``regs``, ``seq_qlc``,          built
when a job is accepted, a write in the          ``top_cell_type_change``
acceptance cycle not seen
QLC jobs of every page type read and returned   ``top_qlc_pages``               built
at entry 0
QLC pages under retention recovered by hard     ``top_qlc_retention_hard``      built
retries that the key rule reaches over the
reset table, and at once when firmware writes
one per-threshold entry into a uniform table
(review R19)
QLC hard rounds that time out after their       ``top_qlc_failed_round``        built
hard plane arrived intact: the retry sends the
same offsets, and the entry chosen after it
follows the ones-count rule
QLC pages under retention with a uniform        ``top_qlc_retention_uniform``   built
table: every hard decode fails, the job goes
on to soft reads or escalates with reason 1
QLC soft reads at sense counts 2, 3 and 4, a    ``top_qlc_soft``                built
refit of a QLC table and the next codeword
mapped with it
Stripe rebuild of a QLC page, member reads      ``top_qlc_rebuild``,            built
with the job's cell type and QLC entry 0        ``seq_qlc``
Page type 3 on a TLC die: reason 6, no read,    ``top_qlc_page3_tlc``,          built
counted and raised; page type 3 on a QLC die    ``seq_page3_tlc``
read
Reason 6 jobs among TLC and QLC jobs, every     ``top_qlc_page3_counters``      built
counter then compared with the model, and
reason 6 jobs alone moving ``JOBS_ACCEPTED``
and ``JOBS_ESCALATED`` by one each and no
other counter
A die's cell type changed while a TLC job on    ``top_cell_type_change``        built
it is in soft reads, with a refit on each
side (review R20)
QLC table commit while a job maps with the      ``top_qlc_table_commit``,       built
old table                                       ``llr_mapper_qlc``
Report of a QLC job of 12 rounds: records,      ``top_qlc_escalation``,         built
offset words, entry indexes and the cell type   ``escalation``
bit of word 1
TLC and QLC tables of one die, page type and    ``llr_mapper_qlc`` (unit        built
sense count kept apart in mapping, commits      level)
and refits; commit ranges of the four sets
Random soft traffic on TLC and QLC dies, cell   ``top_soft_random``             built
types changed between epochs, page type 3 on
both, with backpressure, channel faults, a
reset in mid-traffic and a QLC stripe rebuilt
Upper page under retention: every uniform       ``top_tlc_per_threshold``       built
offset fails its hard decode, a per-threshold
entry reached by the key rule decodes, and a
uniform table goes on to the next step
Retry entries rewritten in bursts while jobs    ``top_retry_rewrite``           built
retry: every request sends one whole entry,
records and reports hold what was sent
Report of a job of 12 rounds with               ``top_offsets_report``          built
per-threshold entries: offset words, entry
indexes, every other word
End-to-end data compare (review R5)             every test with completions     built
Credits, request fields, sense count 1          every test                      built
Backpressure on the host bus, stream stalls,    ``top_stress``                  built
response stalls, slow credits, random initial
state
Truncated transfer, missing ``TLAST``, bad      ``top_stress``                  built
beat, bad CRC, wrong level, duplicate plane
NAND error and abort responses                  ``top_stress``,                 built
                                                ``top_ladder_end``
Lost plane, lost response and late plane end    ``top_lost_plane``              built
the round by time-out (review R7)
Late response and late plane of a failed round  ``top_late_items``              built
are dropped and counted (review R6)
A plane sent again 1 to 8 cycles after the      ``top_round_replay``            built
``TLAST`` that completed its round, or that
failed it by a bad CRC: every beat stale, and
only the bad CRC a transfer error
``TLAST`` and response at and past request +    ``top_round_timeout``,          built
``ROUND_TIMEOUT``, 0 failing every round        ``seq_judge``,
                                                ``seq_timeout0``
Intact neighbor plane of an erased or a         ``top_round_nbr_erased``,       built
programmed row, then a NAND response from one   ``top_round_nbr_programmed``
cycle before to four after its ``TLAST``: from
the ``TLAST``'s cycle on, the zeros count and
erased flag in the report's neighbor word
Intact all-ones or noisy hard plane, then a     ``top_round_hard_plane``        built
NAND response from one cycle before to three
or four after its ``TLAST``: from the
``TLAST``'s cycle on, ``ERASED_PAGES`` and the
ones count in the record, erased bit 0, retry
Every beat committed against the live tags      ``ingress``, ``seq_judge``      built
four cycles after its port cycle, in the
priority order of *Read responses*
One-cycle reset at 22 points across the         ``top_bank_reset``              built
checker's and output writer's bank reads,
with the bound checkers on, then a fresh job
A codeword mapped to a core that holds no       ``top_core_choice``             built
other codeword: rounds 3,000 and 60 cycles
apart, and a third that waits
Failed transfers retried with the same copy,    ``top_ladder_end``              built
up to round 12, then escalation
Escalation after the hard steps, report words   ``top_ladder_end``,             built
and every round record                          ``top_miscorrect``
Miscorrection caught by the reference tag, and  ``top_miscorrect``              built
by the application tag under its mask
Erased page at and past the threshold, with     ``top_erased``                  built
the default and a written threshold
Shadow write without commit changes nothing,    ``top_table_commit``            built
commit during traffic takes effect between
passes
Reset with every slot full, job, response,      ``top_reset_full``              built
beat, credit and register access in the first
cycle after reset
Host write errors on data, metadata and the     ``top_host_errors``             built
completion record
Completion ring full, phase bit, ``CPL_HEAD``   ``top_stress`` (ring of 8)      built
Escalation ring read through the window,        every test with escalations     built
``ESC_HEAD`` advance
Interrupt status, enable and ``irq``            every test                      built
Every counter after traffic, saturation from a  ``top_counters``                built
preset near the top, ``CNT_CLEAR`` one and two
cycles either side of a counted event
``CNT_CLEAR`` completing in the cycle of a job  ``top_counters_clear``          built
handshake: that job cleared from the counter
Escalation ring full, job waits holding its     ``top_esc_full``                built
slot
Settings written during traffic at exact        ``top_cfg_traffic``             built
cycles. Cap, offsets and check-node mode 200
cycles after a probe's round is complete, with
the probe alone in the block. Retry count and
soft steps before a capped round is complete,
inside the 555 N decision bound and after the
job's next request. Erased threshold with a
hard plane's ``TLAST`` three and two cycles
before ``PREADY``. Round time-out with
``PREADY`` in a request's cycle and in the
cycle before
Data-path errors injected in a plane buffer     ``top_dp_errors``               built
word, whose round is sent again, in the job
history, which sets report word 11 bit 0, in
the escalation ring, whose every read ends
with ``PSLVERR``, and in a hard-decision bank
word under the output writer, which escalates
with reason 3 before that word leaves, each
counted in ``DP_ERRORS`` with ``DP_ERROR`` set
Job table word failing its CRC-32C: reason 5,   ``top_dp_job_table``            built
no host write, ``DP_ERRORS`` and ``DP_ERROR``
Two-level and three-level soft reads with the   ``top_soft_ladder``             built
best entry, soft bins from the die array's δ1
and δ2 windows, ladder order to escalation
Soft step disabled by ``CTRL``                  ``top_soft_disabled``           built
Hard, two-level and three-level decodes in the  ``top_soft_corrected``          built
corrected check-node mode
Decode at an iteration cap of 1 that converges  ``top_cap_converged``           built
in the check pass (review R10)
Estimator: next retry entry by key from the     ``top_soft_ladder``,            built
ones count and margin, an equal key on neither  ``top_hard_random``,
side, best entry by syndrome weight             ``est_stats``
LLR refit after a soft success, skipped below   ``top_refit_zeros``,            built
1,024 cells                                     ``top_soft_ladder``
Firmware table write while jobs map with the    ``top_refit_commit``            built
old table, firmware commits around a refit of
the same table
Firmware commit and refit in one cycle, of one  ``llr_mapper`` (unit level,     built
table (the commit lands last) and of two        the ports cannot force the
tables, short or wide, also while the table     cycle)
store is busy with a register access
Firmware commit of a table while a refit of     ``llr_mapper_held_refit``       built
the same table waits behind queued commits or   (unit level, two seeds),
beside a mapping pass: a commit that lands      ``top_commit_held_refit``
after the refit or in its cycle is in force,
a commit ahead of the refit gives way to it,
and ``REFITS`` counts the refit
Mapping passes of sense count 4 with wide       ``llr_mapper``,                 built
tables, commits of a wide table while a pass    ``llr_mapper_seed5`` (unit
maps with the old one, refits of wide tables    level)
Shadow table failing its CRC-32C: register      ``llr_mapper``,                 built
read ends with ``PSLVERR`` and 0, a register    ``llr_mapper_seed5``,
write stores its entries over zeros with a      ``regs``, ``regs_small``
fresh CRC, a commit installs nothing; each      (unit level)
counts a data-path error
Back-to-back ``LLR_COMMIT`` writes, short and   ``llr_mapper``, ``regs``        built
wide, paced with wait states and every one      (unit level)
installed in order, with a refit offered right
after the last
Reset walk of every TLC and QLC table in        ``llr_mapper`` (unit level)     built
``NUM_DIES`` × 28 + 1 cycles
``CTRL`` bit 3, ``LLR_COMMIT`` bits 8 and 9     ``regs``, ``regs_small``        built
and their index checks, the TLC and QLC table   (unit level)
windows and ``PSLVERR`` past each
Reset in a soft round and in a refit, access    ``top_soft_reset``              built
in the first cycle after reset
Three-plane read whose first plane fails while  ``top_soft_late_items``         built
the context is reused (review R6, soft form)
Age-ordered grants with a soft job among hard   ``top_soft_starvation``         built
jobs (review R4)
Stripe rebuild of a lost codeword from a full   ``top_rb_recover``              built
and a narrow stripe, members in any order, and
after a failed transfer finds every round used
Rebuild ends 2 and 5 with a member failing      ``top_rb_two_fail``             built
both reads on the channel or in decode, report
words 10 and 11
Member passing its three-level second read      ``top_rb_member_retry``         built
Data-path error halfway through a member's      ``top_rebuild_resume``          built
XOR, retry resumes at that word (review S6)
Rebuild after reset, after another rebuild and  ``top_rb_back_to_back``         built
after a reset that follows one (review R3)
Rebuild ending with member reads in flight,     ``top_rb_early_end``            built
late results decoded and discarded (review R8)
Dead member die: two reads, no third (review    ``top_rb_dead_member``          built
R9)
Two jobs asking for the rebuild buffer among    ``top_rb_contention``           built
ordinary traffic on every die
Reset during a rebuild, access in the first     ``top_rb_reset``                built
cycle after
Rebuild end 3: a CRC error on a rebuild buffer  ``top_rb_buffer_error``         built
word read by the checker or by a member's XOR,
reason 4, one data-path error, no host data
Rebuild end 4: a rebuilt codeword that fails    ``top_rb_check_fail``           built
its reference tag, or its application tag
under a mask, reason 4, no host data
Member whose hard plane looks erased: decoded,  ``top_rb_erased_member``        built
counted in ``ERASED_PAGES`` and read again, or
read twice and the rebuild ends with end 2
Refit after a soft read of a block of zeros     ``top_refit_zeros``             built
keeps the weak-bin signs (review S1)
Soft round keeps its plane buffers until its    ``top_refit_buffers``           built
refit ends while other jobs wait for buffers
(review S5)
Four-level read after failed two-level and      ``top_soft4_recover``           built
three-level reads, wide table refit, wide
shadow write, read-back and commit
(``LLR_COMMIT`` bit 8), in each check-node
mode (``top_soft4_recover_corrected``)
Every soft read failing at depth 4, then        ``top_soft4_exhausted``         built
escalation with all round records, or stripe
rebuild
CRC error and truncation on any plane of a      ``top_soft4_xfer_retry``        built
four-level read, a level-3 plane in a
three-level read, each retried at the same
step
``CTRL`` bit 3 written with jobs in flight,     ``top_soft4_depth_change``      built
each job keeps the depth it was accepted with
Depth 4 with ``RETRY_CTRL`` 9: hard retries     ``top_soft4_bound12``           built
cut to 8, every soft read runs, no 13th round,
a failed transfer in step 2 leaves no round
for the four-level read
Rebuild member whose hard read fails, soft      ``top_soft4_member``            built
read at sense count 4
Level-3 plane in a hard, a two-level and a      ``top_level3_in_soft3``         built
three-level round: level error, one
``XFER_ERRORS`` count, the round sent again at
the same step, also for a job whose deepest
read is four-level
Four-level rounds holding every plane buffer    ``top_soft4_buffers``           built
while one-plane requests wait, requests sent
in the order in which they started waiting
Wide table committed while a four-level         ``top_soft4_table_commit``      built
codeword maps with the old one, which decodes
it, and the next codeword maps with the new
Refit of a wide table after a four-level        ``top_soft4_refit``             built
success, counted in ``REFITS`` and used by the
next four-level codeword, shadow unchanged
Short and wide shadow table failing its         ``top_tbl_crc_repair``          built
CRC-32C: reads end with ``PSLVERR``, the
commit is refused, a register write zeroes the
rest of the table, and a full rewrite and a
commit repair it
Hard, two-level, three-level and four-level     ``top_soft_random``             built
reads in both check-node modes in one run,
with a hard, a soft and a four-level job and
a short and a wide commit placed in every
run, firmware writes and commits of short and
wide tables for random dies and page types
while codewords flow, refits, a stripe
rebuild, page noise around the reference rate
and random backpressure
The same with table commits on pages that have  ``top_soft_random_busy``        built
a job in flight (``+busy_tables``)
A TLC lower, a TLC middle and a QLC page on a   ``top_nbr_recover``             built
coupled die, each failing its plain deepest
soft decode and recovered by the neighbor
read, with the model predicting both outcomes
The same jobs with ``CTRL`` bit 4 at 0, going   ``top_nbr_off``                 built
on to escalation
The last row of a block skipping the neighbor   ``top_nbr_last_row``            built
read, and an inner row running it
An erased neighbor row: the pass maps with the  ``top_nbr_erased``              built
plain table, nothing is refitted, and the
neighbor table is unchanged after it
A neighbor table write in the first cycle       ``top_nbr_table_reset``         built
after reset, read back and committed
Neighbor tables committed while neighbor        ``top_nbr_refit_traffic``       built
rounds map and refit them
A neighbor refit and a firmware commit of the   ``top_nbr_refit_commit``        built
same table landing a few cycles apart, moved
each way until both orders are seen, with the
next decode showing the table in force
A firmware commit of a neighbor table between   ``top_nbr_commit_between``      built
a neighbor pass and its refit: the page's row
above holds only neighbor-high states, so the
refit keeps the neighbor-low entries, which
come from the committed table and not from
the table the pass mapped with, as a decode of
another page shows and the shadow table reads
back. In the same run, a plain 3-level table
committed between a job's 3-level decode and
its neighbor round on an erased neighbor row:
the round maps with the committed table,
passes, is completed as a soft decode, and
refits nothing (``REFITS``, ``REFIT_SKIPS``
and the neighbor table unchanged)
A neighbor or parity plane with a bad CRC,      ``top_nbr_faults``              built
cut short, repeated or missing, and an unasked
neighbor or parity plane on a hard and a soft
round, each retried at its own step; a job
whose neighbor rounds fail until its twelfth
round, its report's statuses and neighbor
words checked; then reset in mid-step
The 12-round bound with hard retries, 2-, 3-    ``top_nbr_bound12``             built
and 4-level soft reads and the neighbor read
all enabled
The mixed soft-path test with ``CTRL`` bit 4    ``top_nbr_random``              built
and ``BLOCK_ROWS`` drawn each epoch, every
die coupled at 0.05, and a neighbor job placed
in each epoch of depth 3 that completes on its
neighbor round and refits its table
Neighbor tables against the plain 3-level       ``make neighbor-gain``          built
table on the coupled channel, on the decoder
core, after the coupled channel model's
self-test (coupling 0 against the Gaussian
channel, exact tables against a count)
==============================================  ==============================  =======

Proofs
------

``make formal`` runs the proof jobs of ``formal/`` with SymbiYosys, up to
``JOBS`` at a time, and fails on a counterexample, an undecided proof or a proof that passes
``FORMAL_TIMEOUT``. Each job proves the single-expression forms of the
properties below at a small size. The same properties are written as
concurrent assertions in the bound checkers, so every simulation test whose
file list holds the checker checks them too.

The sequencer's checker follows every job from the events and actions of the
ladder stage alone, and holds no copy of the ladder's event-to-phase table.
For each job slot it keeps the event that will end the job's activity in
flight, the requests sent, the sense count and offset of the last read, the
hard retries and entries tried, the best decode so far and the depth sampled
at acceptance. From these it asserts the rules of *Decoding and recovery
specification*, section *Recovery ladder*: which read follows a failed round
or a failed decode, the rounds kept for the soft reads, the 12-round bound,
the offsets of step 2, the turn of the rebuild and the escalation reasons.
Every ``seq_*`` and ``top_*`` test runs it. ``seq_soft4_mixed`` places one
job, at a random position among its 60, that is accepted at depth 4 and fails
every decode cleanly, so every seed sends a four-level read.

All three jobs are unbounded (PDR). The owner job takes the engine's side of
the owner's ports as free inputs, under three assumptions: member reads are
sent only during an active rebuild and never more than one per die, the end
is reported only once every member read has settled, and each member is
combined at most once. The rebuild engine job checks those three assumptions
on the engine itself, with its own member table, read slot, passed-member
queue and XOR engine driving the owner. It cuts the buffer RAM, the XOR
engine's CRC compare results, its word addresses and its pipeline valid flags
to free values, which keeps every behavior of the engine and adds more, so the
proof holds for any data and passes of any length. It runs at three dies,
because at four dies PDR did not decide within ten minutes. A copy of the
engine in which a member that passed cleanly is read again fails this job
with a member combined twice.

=======================================  ===============  ==========  ============================================  =========================
Property                                 Proof job        Depth       Concurrent assertion (message)                Tests that run it
=======================================  ===============  ==========  ============================================  =========================
No slot allocated twice                  job_tracker      unbounded   ``ndb_job_tracker_checker``                   ``job_tracker``, ``seq_*``
                                                                      (slot allocated twice)                        and ``top_*``
No free slot released, assumed of the    job_tracker      assumption  ``ndb_job_tracker_checker``                   same
requester                                                             (slot released while free)
Allocated set equals the handshakes      job_tracker      unbounded   ``ndb_job_tracker_checker``                   same
                                                                      (allocated set differs from handshakes)
Lowest free slot first                   job_tracker      unbounded   ``ndb_job_tracker_checker``                   same
                                                                      (slot is not the lowest free)
Ready exactly while a slot is free       job_tracker      unbounded   ``ndb_job_tracker_checker``                   same
                                                                      (ready with allocated set)
Slot within the build                    job_tracker      unbounded   ``ndb_job_tracker_checker``                   same
                                                                      (slot is past the build's slots)
Not ready in reset                       job_tracker      unbounded   ``ndb_job_tracker_checker``                   same
                                                                      (ready during reset)
Grant only while nobody owns the buffer  rebuild_owner    unbounded   ``ndb_rebuild_owner_checker``                 ``rebuild``,
                                                                      (grant while the buffer is owned)             ``rebuild_seed6``,
                                                                                                                    ``top_*``
Owner state is one of its three states   rebuild_owner    unbounded   ``ndb_rebuild_owner_checker``                 same
                                                                      (state is not a state)
Grant only to a waiting job              rebuild_owner    unbounded   ``ndb_rebuild_owner_checker``                 same
                                                                      (granted without waiting)
Grants in request order                  rebuild_owner    unbounded   ``ndb_rebuild_owner_checker``                 same
                                                                      (granted out of request order)
A free buffer is granted at once         rebuild_owner    unbounded   ``ndb_rebuild_owner_checker``                 same
                                                                      (free buffer not granted)
Owner changes only at a grant            rebuild_owner    unbounded   ``ndb_rebuild_owner_checker``                 same
                                                                      (owner changed without a grant)
State changes only at a grant, an end    rebuild_owner    unbounded   ``ndb_rebuild_owner_checker`` (owned without  same
or a free of the owner                                                a grant, active rebuild left without its
                                                                      end, buffer released without a free)
Member mask only grows in a rebuild      rebuild_owner    unbounded   ``ndb_rebuild_owner_checker``                 same
                                                                      (member mask shrank)
Member mask empty at a grant             rebuild_owner    unbounded   ``ndb_rebuild_owner_checker``                 same
                                                                      (member mask not empty)
Member mask is the members combined      rebuild_owner    unbounded   ``ndb_rebuild_owner_checker``                 same
                                                                      (member mask differs)
No result without a read in flight       rebuild_owner    unbounded   ``ndb_rebuild_owner_checker``                 same
                                                                      (member result with no read in flight)
Reads in flight never past the dies      rebuild_owner    unbounded   ``ndb_rebuild_owner_checker``                 same
                                                                      (member reads in flight)
No read of the last owner in flight at   rebuild_owner    unbounded   ``ndb_rebuild_owner_checker``                 same
a grant                                                               (reads of the last owner still in flight)
Each member combined at most once        rebuild_engine   unbounded   ``ndb_rebuild_owner_checker``                 same
                                                                      (member combined twice)
Member reads only in an active rebuild,  rebuild_engine   unbounded   ``ndb_rebuild_owner_checker`` (member read    same
fewer than the dies in flight                                         sent outside a rebuild)
End only with every member read settled  rebuild_engine   unbounded   ``ndb_rebuild_owner_checker`` (end reported   same
                                                                      with member reads not settled)
=======================================  ===============  ==========  ============================================  =========================

The job tracker job runs at four slots, the owner job at four slots and four
dies, and the engine job at two slots and three dies. In the owner job the last
three properties hold by assumption, and the engine job is what checks them.

Cover points
------------

The cover points are cover properties in cover modules bound beside the
assertion checkers (``ndb_seq_cover``, ``ndb_dec_sched_cover``,
``ndb_llr_mapper_cover``, ``ndb_escalation_cover``, ``ndb_rebuild_cover``,
``ndb_out_writer_cover``, ``ndb_ingress_cover``, ``ndb_estimator_cover`` and
``ndb_est_stats_cover``), listed in the units' assertion file lists. They
sample the design's own signals, so they count in the unit tests as well as
in the top-level tests. ``make coverage`` fails when a cover point has not
been hit by the Verilator runs of a build.

The mode and the input of a decode are sampled as the scheduler starts it,
with the sense count that the bank was mapped with. A decode stops early when
it converges before its iteration cap. The ladder steps are sampled as the
request of each step is sent. The depth of a job is its deepest soft read, as
``CTRL`` bit 3 set it when the job was accepted.

The last column names the tests that were seen to hit each point in a
Verilator run with the cover modules, at most three of them. A point with no
test there has not been seen hit. In ``dec_sched`` the decoder core is a
testbench model, so the decode results behind its hits come from that model.

======================================  ==========================================  =================================
Cover point                             What it covers                              Hit by
======================================  ==========================================  =================================
``cov_step_hard_read``                  request of a hard read at retry-table       ``top_esc_full``,
                                        entry 0                                     ``top_host_errors``,
                                                                                    ``top_ladder_end``
``cov_step_hard_retry``                 request of a hard retry at an estimator     ``top_esc_full``,
                                        offset                                      ``top_ladder_end``,
                                                                                    ``top_rb_recover``
``cov_step_soft2_read``                 request of a two-level soft read            ``top_refit_commit``,
                                                                                    ``top_refit_zeros``,
                                                                                    ``top_soft_corrected``
``cov_step_soft3_read``                 request of a three-level soft read          ``top_refit_commit``,
                                                                                    ``top_soft_corrected``,
                                                                                    ``top_soft_ladder``
``cov_step_soft4_read``                 request of a four-level soft read           ``seq_soft4_ladder``,
                                                                                    ``seq_soft4_bound12``,
                                                                                    ``seq_soft4_mixed``
``cov_step_nbr_read``                   request of the neighbor read                ``top_nbr_bound12``,
                                                                                    ``top_nbr_faults``,
                                                                                    ``top_nbr_random``
``cov_step_rebuild``                    job queued for the stripe rebuild           ``top_rb_recover``,
                                                                                    ``top_rb_two_fail``,
                                                                                    ``top_rebuild_resume``
``cov_step_escalation``                 job queued for escalation                   ``top_esc_full``,
                                                                                    ``top_host_errors``,
                                                                                    ``top_ladder_end``
``cov_ladder_soft4_success``            four-level decode of the job's own die      ``top_nbr_random``,
                                        converged and passed its checks             ``seq_soft4_ladder``,
                                                                                    ``seq_soft4_bound12``
``cov_ladder_soft4_exhausted``          four-level decode not converged or          ``seq_soft4_ladder``,
                                        miscorrected, job goes on to the rebuild    ``seq_soft4_bound12``
                                        or to escalation
``cov_soft4_xfer_retry``                failed four-level round retried at the      ``seq_soft4_ladder``
                                        same step
``cov_soft4_round_bound``               twelfth request of a job with four-level    ``top_nbr_bound12``,
                                        reads                                       ``seq_soft4_bound12``
``cov_member_soft4_read``               member read sent at sense count 4           ``seq_soft4_rb``
``cov_soft4_depth_mixed``               jobs of both depths in flight               ``seq_soft4_mixed``,
                                                                                    ``seq_soft4_rb``,
                                                                                    ``seq_soft4_bound12``
``cov_nbr_skipped_last_row``            soft step failed, neighbor read passed      ``top_nbr_last_row``,
                                        over on the last row of a block with CTRL   ``seq_nbr_last_row``
                                        bit 4 set
``cov_nbr_skipped_disabled``            soft step failed, neighbor read passed      ``top_nbr_off``,
                                        over with CTRL bit 4 at 0 when the job was  ``top_offsets_report``,
                                        accepted                                    ``top_qlc_escalation``
``cov_nbr_erased_neighbor``             neighbor round received intact with its     ``top_nbr_bound12``,
                                        neighbor row erased                         ``top_nbr_erased``,
                                                                                    ``top_nbr_random``
``cov_nbr_xfer_retry``                  failed neighbor round retried at the same   ``top_nbr_faults``,
                                        step                                        ``seq_nbr_mixed``,
                                                                                    ``seq_nbr_retry``
``cov_nbr_success_refit``               neighbor decode converged and passed its    ``top_nbr_faults``,
                                        checks, sent to the refit                   ``top_nbr_recover``,
                                                                                    ``top_nbr_refit_traffic``
``cov_nbr_success_erased_neighbor``     neighbor decode with an erased neighbor     ``seq_nbr_erased``,
                                        row passed its checks, data sent on         ``seq_nbr_mixed``
                                        without a refit
``cov_nbr_failed_rebuild``              neighbor decode not converged or            ``top_nbr_bound12``,
                                        miscorrected, job goes on to the rebuild    ``top_nbr_random``,
                                                                                    ``seq_nbr_ladder``
``cov_nbr_failed_escalation``           neighbor decode not converged or            ``top_nbr_bound12``,
                                        miscorrected, job escalated at the end of   ``top_nbr_erased``,
                                        the ladder                                  ``top_nbr_random``
``cov_nbr_round_bound``                 neighbor read sent as the twelfth request   ``top_nbr_bound12``,
                                        of its job                                  ``seq_nbr_bound12``,
                                                                                    ``seq_nbr_mixed``
``cov_esc_ladder_done``                 job escalated at the end of the ladder      ``top_esc_full``,
                                                                                    ``top_ladder_end``,
                                                                                    ``top_refit_commit``
``cov_esc_host_write_error``            job escalated on a host write error         ``top_host_errors``,
                                                                                    ``seq_credits``, ``seq_random``
``cov_esc_output_data_error``           job escalated on a data-path error in the   ``top_dp_errors``,
                                        output writer                               ``seq_credits``, ``seq_random``
``cov_esc_rebuild_failed``              job escalated after a failed rebuild        ``top_rb_two_fail``,
                                                                                    ``seq_rb_early``, ``seq_rb_fail``
``cov_esc_descriptor_error``            job escalated on a job table error          ``seq_desc_err``
``cov_rebuild_end_rebuilt``             rebuild end 1, codeword rebuilt and sent    ``top_rb_recover``,
                                        to its check                                ``top_rebuild_resume``,
                                                                                    ``seq_rb_fail``
``cov_rebuild_end_member_failed``       rebuild end 2, a member failed both reads   ``top_rb_two_fail``,
                                                                                    ``seq_rb_early``, ``seq_rb_fail``
``cov_rebuild_end_buffer_error``        rebuild end 3, data-path error in the       ``seq_rb_fail``
                                        rebuild buffer
``cov_rebuild_end_check_failed``        rebuild end 4, rebuilt codeword failed its  ``seq_rb_fail``
                                        checks
``cov_rebuild_end_no_members``          rebuild end 5, no member to combine         ``top_rb_two_fail``,
                                                                                    ``seq_rb_fail``
``cov_refit_applied``                   refit result written to the active table    ``top_refit_commit``,
                                                                                    ``top_refit_zeros``,
                                                                                    ``top_soft_corrected``
``cov_refit_skipped``                   refit skipped below 1,024 cells             ``top_qlc_table_commit``,
                                                                                    ``top_refit_zeros``,
                                                                                    ``seq_soft_reset``
``cov_refit_wide_applied``              sixteen-entry table of a four-level refit   ``est_refit``,
                                        sent to the mapper                          ``est_refit_seed7``
``cov_refit_wide_skipped``              four-level refit skipped below 1,024 cells  ``est_refit``,
                                                                                    ``est_refit_seed7``
``cov_nbr_refit_applied``               neighbor table of a refit sent to the       ``top_nbr_faults``,
                                        mapper                                      ``top_nbr_recover``,
                                                                                    ``top_nbr_refit_traffic``
``cov_nbr_refit_skipped``               neighbor refit skipped below 1,024 cells    ``est_nbr_refit``
``cov_nbr_keep_some``                   neighbor table sent to the mapper keeping   ``top_nbr_faults``,
                                        some active entries, but no whole half      ``top_nbr_recover``,
                                                                                    ``top_nbr_refit_traffic``
``cov_nbr_keep_half``                   neighbor table sent to the mapper keeping   ``est_nbr_refit``
                                        every active entry of one half
``cov_ingress_level3_plane``            level-3 plane of a four-level round         ``ingress``, ``ingress_seed5``
                                        received intact
``cov_ingress_level3_error``            level-3 transfer in a round of sense count  ``ingress``, ``ingress_seed5``
                                        1 to 3, failed with a level error
``cov_ingress_neighbor_unasked``        neighbor plane sent to a round without a    ``ingress``, ``ingress_seed5``
                                        neighbor read, failed with a level error
``cov_ingress_parity_unasked``          parity plane sent to a round without a      ``ingress``, ``ingress_seed5``
                                        neighbor read, failed with a level error
``cov_ingress_plane6_error``            transfer of plane 6, which belongs to no    ``ingress``, ``ingress_seed5``
                                        round, failed with a level error
``cov_ingress_plane7_error``            transfer of plane 7, which belongs to no    ``ingress``, ``ingress_seed5``
                                        round, failed with a level error
``cov_ingress_neighbor_dup``            neighbor plane sent twice in a round,       ``ingress``, ``ingress_seed5``
                                        failed as a duplicate plane
``cov_ingress_parity_dup``              parity plane sent twice in a round, failed  ``top_nbr_faults``, ``ingress``,
                                        as a duplicate plane                        ``ingress_seed5``
``cov_ingress_neighbor_crc``            neighbor plane failed its CRC               ``top_nbr_faults``, ``ingress``,
                                                                                    ``ingress_seed5``
``cov_ingress_parity_crc``              parity plane failed its CRC                 ``ingress``, ``ingress_seed5``
``cov_ingress_neighbor_erased``         neighbor plane of an erased row received    ``top_nbr_bound12``,
                                        intact                                      ``top_nbr_erased``,
                                                                                    ``top_nbr_random``
``cov_ingress_neighbor_before_hard``    neighbor or parity plane received intact    ``top_nbr_faults``,
                                        before the round's hard plane               ``top_nbr_random``,
                                                                                    ``top_nbr_recover``
``cov_ingress_parity_before_neighbor``  parity plane received intact before the     ``top_nbr_faults``,
                                        round's neighbor plane                      ``top_nbr_random``,
                                                                                    ``top_nbr_refit_traffic``
``cov_decode_hard_offset_min_sum``      decode start, hard input, offset min-sum    ``top_esc_full``,
                                                                                    ``top_host_errors``,
                                                                                    ``top_ladder_end``
``cov_decode_hard_corrected``           decode start, hard input, corrected mode    ``top_soft_corrected``
``cov_decode_soft2_offset_min_sum``     decode start, two-level input, offset       ``top_refit_commit``,
                                        min-sum                                     ``top_refit_zeros``,
                                                                                    ``top_soft_ladder``
``cov_decode_soft2_corrected``          decode start, two-level input, corrected    ``top_soft_corrected``
                                        mode
``cov_decode_soft3_offset_min_sum``     decode start, three-level input, offset     ``top_rb_two_fail``,
                                        min-sum                                     ``top_rebuild_resume``,
                                                                                    ``top_refit_commit``
``cov_decode_soft3_corrected``          decode start, three-level input, corrected  ``top_soft_corrected``
                                        mode
``cov_decode_soft4_offset_min_sum``     decode start, four-level input, offset      ``dec_sched``
                                        min-sum
``cov_decode_soft4_corrected``          decode start, four-level input, corrected   ``top_soft4_recover_corrected``
                                        mode
``cov_decode_stop_early``               decode converged before its cap             ``top_host_errors``,
                                                                                    ``top_ladder_end``,
                                                                                    ``top_rb_recover``
``cov_decode_stop_cap_converged``       decode converged at its cap by the check    ``top_cap_converged``,
                                        pass                                        ``top_hard_random``,
                                                                                    ``dec_sched``
``cov_decode_stop_cap_not_converged``   decode at its cap, not converged            ``top_esc_full``,
                                                                                    ``top_ladder_end``,
                                                                                    ``top_rb_recover``
``cov_dp_error_plane_buffer``           plane buffer word failed its CRC in the     ``llr_mapper``
                                        mapper
``cov_dp_error_llr_bank``               LLR bank word failed its CRC in the core    ``dec_sched``
``cov_dp_error_hd_bank_check``          hard-decision bank word failed its CRC in   ``seq_nbr_bound12``,
                                        the checker                                 ``seq_nbr_mixed``,
                                                                                    ``seq_soft4_rb``
``cov_dp_error_rebuild_hd_bank``        hard-decision bank word failed its CRC in   ``top_rebuild_resume``,
                                        the rebuild engine                          ``rebuild``
``cov_dp_error_rebuild_buffer``         rebuild buffer word failed its CRC in the   ``rebuild``
                                        rebuild engine
``cov_dp_error_rebuild_buffer_check``   rebuild buffer word failed its CRC in the   ``seq_rb_fail``
                                        checker
``cov_dp_error_job_table``              job table word failed its CRC in the        ``seq_desc_err``
                                        sequencer
``cov_dp_error_history``                history word failed its CRC                 ``escalation``
``cov_dp_error_llr_table_fetch``        LLR table failed its CRC at a pass fetch    ``llr_mapper``
``cov_dp_error_llr_table_register``     LLR table failed its CRC at a register      ``llr_mapper``
                                        access
``cov_dp_error_esc_ring``               escalation ring word failed its CRC         ``escalation``
``cov_dp_error_out_writer``             bank word failed the output writer's check  ``out_writer``
``cov_job_table_full``                  every job slot taken                        ``top_reset_full``,
                                                                                    ``top_stress``, ``seq_b2b``
``cov_plane_buffers_full``              every plane buffer taken                    ``top_esc_full``,
                                                                                    ``top_rb_two_fail``,
                                                                                    ``top_reset_full``
``cov_grant_four_plane_wait``           oldest read request waits for four plane    ``seq_grant4``,
                                        buffers with a younger one behind it        ``seq_soft4_ladder``,
                                                                                    ``seq_soft4_rb``
``cov_grant_six_plane_wait``            oldest read request, a four-level neighbor  ``seq_nbr_bound12``,
                                        round, waits for six plane buffers with a   ``seq_nbr_grant``,
                                        younger one behind it                       ``seq_nbr_mixed``
``cov_esc_ring_full``                   escalation ring full with a job waiting     ``top_esc_full``, ``escalation``
``cov_read_credits_exhausted``          read request waiting with no credit         ``top_stress``, ``seq_credits``,
                                                                                    ``seq_full``
``cov_axi_write_slave_error``           write response SLVERR                       ``top_host_errors``,
                                                                                    ``out_writer``
``cov_axi_write_decode_error``          write response DECERR                       ``top_host_errors``,
                                                                                    ``out_writer``
``cov_commit_while_mapping_old_table``  table commit while a pass maps with the     ``llr_mapper``
                                        old table
``cov_map_wide_pass``                   mapping pass of sense count 4 finished      ``llr_mapper``
                                        without a data-path error
``cov_tbl_commit_wide_while_mapping``   wide table commit installed while a pass    ``llr_mapper``
                                        maps with the old wide table
``cov_tbl_commit_crc_refused``          commit refused, its shadow table failed     ``llr_mapper``
                                        its CRC
``cov_tbl_write_repair``                register write into a shadow table that     ``llr_mapper``
                                        failed its CRC
``cov_tbl_read_crc_error``              register read of a shadow table that        ``llr_mapper``
                                        failed its CRC
``cov_refit_wide_installed``            refit of a wide table written into the      ``llr_mapper``
                                        active copy
``cov_map_nbr_pass_3level``             mapping pass with a three-level neighbor    ``top_nbr_faults``,
                                        table finished without a data-path error    ``top_nbr_recover``,
                                                                                    ``top_nbr_refit_traffic``
``cov_map_nbr_pass_4level``             mapping pass with a four-level neighbor     ``top_nbr_bound12``,
                                        table finished without a data-path error    ``llr_mapper``,
                                                                                    ``llr_mapper_nbr``
``cov_tbl_nbr_commit_while_mapping``    neighbor table commit installed while a     ``llr_mapper``,
                                        pass maps with the old neighbor table       ``llr_mapper_nbr``,
                                                                                    ``llr_mapper_seed5``
``cov_refit_nbr_keep``                  neighbor refit written into the active      ``top_nbr_faults``,
                                        table, keeping some of its entries          ``top_nbr_recover``,
                                                                                    ``top_nbr_refit_traffic``
``cov_refit_nbr_crc_refused``           neighbor refit refused, the active table    ``llr_mapper``,
                                        whose entries it keeps failed its CRC       ``llr_mapper_nbr``,
                                                                                    ``llr_mapper_seed5``
``cov_choice_below``                    hard retry chosen below the last key        ``est_stats``
``cov_choice_above``                    hard retry chosen above the last key        ``est_stats``
``cov_choice_fallback``                 hard retry in table order, the asked side   ``est_stats``
                                        empty
``cov_choice_equal_passed``             untried entry with the last key passed      ``est_stats``
                                        over
``cov_hard_retry_upper_threshold``      hard retry whose copy differs from entry 0  ``seq_soft_ladder``
                                        on a threshold above 0
``cov_soft_best_earlier_round``         soft read with the best entry of an         ``seq_soft_ladder``
                                        earlier round
``cov_esc_all_offsets``                 report of 12 rounds with every offset word  ``escalation``
                                        written
``cov_esc_all_neighbors``               report of 12 rounds with every neighbor     ``top_nbr_bound12``,
                                        word written                                ``top_offsets_report``,
                                                                                    ``top_qlc_escalation``
``cov_cell_type_write_at_accept``       CELL_TYPE write completing in the cycle in  ``seq_page3_tlc``, ``seq_qlc``
                                        which a job on that die is accepted
``cov_choice_below_qlc``                hard retry of a QLC page kind chosen below  ``est_refit``, ``est_reset``,
                                        the last key                                ``est_stats``
``cov_choice_above_qlc``                hard retry of a QLC page kind chosen above  ``est_refit``, ``est_reset``,
                                        the last key                                ``est_stats``
``cov_choice_fallback_qlc``             hard retry of a QLC page kind in table      ``est_refit``, ``est_reset``,
                                        order, the asked side empty                 ``est_stats``
``cov_choice_equal_passed_qlc``         untried QLC entry with the last key passed  ``est_refit``, ``est_reset``,
                                        over                                        ``est_stats``
``cov_esc_page_type``                   page type 3 on a TLC die escalated with     ``top_qlc_page3_tlc``,
                                        reason 6, in the sequencer and in the       ``top_soft_random``,
                                        escalation unit                             ``seq_page3_tlc``
``cov_esc_qlc_all_rounds``              report of a QLC job of 12 rounds            ``top_qlc_escalation``,
                                                                                    ``top_qlc_retention_uniform``,
                                                                                    ``escalation``
``cov_qlc_read``                        QLC read request of each page type, one     ``top_qlc_escalation``,
                                        point a page type                           ``top_qlc_page3_tlc``,
                                                                                    ``seq_qlc``
``cov_qlc_member_read``                 rebuild member read of a QLC stripe         ``top_qlc_rebuild``, ``seq_qlc``
``cov_qlc_xfer_retry``                  QLC round sent again after a failed         ``top_soft_random``,
                                        transfer                                    ``seq_page3_tlc``, ``seq_qlc``
``cov_tbl_qlc_fetch``                   mapping pass fetching a QLC table           ``top_cell_type_change``,
                                                                                    ``llr_mapper``,
                                                                                    ``llr_mapper_qlc``
``cov_tbl_qlc_commit``                  firmware commit of a QLC table installed    ``top_cell_type_change``,
                                                                                    ``llr_mapper``,
                                                                                    ``llr_mapper_qlc``
``cov_tbl_qlc_refit``                   refit written into a QLC table              ``top_cell_type_change``,
                                                                                    ``llr_mapper``,
                                                                                    ``llr_mapper_qlc``
``cov_tbl_qlc_commit_while_mapping``    QLC table commit installed while a pass     ``top_qlc_table_commit``,
                                        maps with the old table                     ``llr_mapper``,
                                                                                    ``llr_mapper_qlc``
======================================  ==========================================  =================================
