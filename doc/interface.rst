Interface specification
=======================

This page specifies everything that can be seen at the ports and registers of
``ndb_top``. A testbench built from this page and the decoding specification
(see *Decoding and recovery specification*) can predict every transfer that
the block makes.

Every port runs on the single clock ``clk``. Inputs are sampled and outputs
change on its rising edge. Handshakes follow the AMBA rules: a transfer takes
place in a cycle in which both valid and ready are high, and a source never
withdraws valid or changes its payload before the transfer.

Builds
------

The two builds are two parameter sets of ``ndb_top``. Field widths are the
same in both builds. Only the counts differ.

=====================  ===========  ===========  ============================
Parameter              Large build  Small build  Meaning
=====================  ===========  ===========  ============================
``NUM_CORES``          2            1            decoder cores
``NUM_JOBS``           64           16           job slots
``NUM_DIES``           16           8            dies, and largest stripe
``NUM_READ_CTX``       16           8            read contexts
``NUM_PLANE_BUFS``     16           8            plane buffers
``NUM_ESC_ENTRIES``    16           8            escalation ring entries
=====================  ===========  ===========  ============================

The file lists ``rtl/ndb_large.f`` and ``rtl/ndb_small.f`` select the build.
Every build has at least six plane buffers, because a neighbor round of
sense count 4 reserves six, and a build with fewer is refused at
elaboration.

Ports
-----

==========================  =====  =====  ==========================================
Port                        Dir    Width  Description
==========================  =====  =====  ==========================================
``clk``                     in     1      clock, 400 MHz
``rst_n``                   in     1      synchronous reset, active low
``job_valid``               in     1      job descriptor valid
``job_ready``               out    1      a job slot is free
``job_host_tag``            in     16     host tag, returned in the completion
``job_die``                 in     4      die of the codeword, below ``NUM_DIES``
``job_row``                 in     24     row (page) address on the die
``job_cw_index``            in     2      codeword within the page, 0 to 3
``job_page_type``           in     2      0 lower, 1 middle, 2 upper, 3 top (QLC only)
``job_lba``                 in     64     logical block address
``job_app_tag``             in     16     expected application tag
``job_app_mask``            in     16     application tag compare mask
``job_data_addr``           in     64     host address of the 4,096 data bytes
``job_meta_addr``           in     64     host address of the 124 metadata bytes
``job_stripe_mask``         in     16     dies that are members of the stripe
``job_parity_die``          in     4      parity member of the stripe
``job_rebuild_en``          in     1      stripe rebuild allowed
``rd_req_valid``            out    1      read request, one credit each
``rd_req_tag``              out    8      read tag, generation (7:4) and context (3:0)
``rd_req_die``              out    4      die
``rd_req_row``              out    24     row address
``rd_req_cw_index``         out    2      codeword within the page
``rd_req_page_type``        out    2      page type
``rd_req_qlc``              out    1      cell type of the read, 0 TLC, 1 QLC
``rd_req_offsets``          out    32     read voltage offsets, signed DAC steps, read
                                          threshold *k* in bits 8 *k* + 7 to 8 *k*
``rd_req_sense_count``      out    3      soft-read depth, 1 to 4, and planes to return
``rd_req_neighbor``         out    1      neighbor round: the neighbor and parity planes
                                          follow the page's planes
``rd_credit``               in     1      one request credit returned
``rd_rsp_valid``            in     1      read response valid
``rd_rsp_ready``            out    1      read response ready
``rd_rsp_tag``              in     8      tag of the request
``rd_rsp_status``           in     2      0 OK, 1 NAND error, 2 aborted, 3 reserved
``sense_tvalid``            in     1      sense stream valid
``sense_tready``            out    1      sense stream ready
``sense_tdata``             in     128    sense data
``sense_tlast``             in     1      last beat of a transfer
``sense_tid``               in     8      read tag
``sense_tuser``             in     3      plane: 0 hard, 1 to 3 soft levels,
                                          4 neighbor, 5 parity
``m_axi_aw*``               out           write address channel, see below
``m_axi_w*``                out           write data channel
``m_axi_b*``                in            write response channel
``psel`` ... ``pslverr``                  APB4 slave, 16-bit address, 32-bit data
``irq``                     out    1      level interrupt
==========================  =====  =====  ==========================================

Reset
-----

``rst_n`` is synchronous and active low, and one rising edge of ``clk``
with ``rst_n`` low is a complete reset. While it is low every valid and
ready output (``job_ready``, ``rd_req_valid``, ``rd_rsp_ready``,
``sense_tready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
``pready``) is low and ``irq`` is low, so no port accepts or offers a
transfer. Reset clears every job, read context, buffer owner, credit,
counter, ring index and register to its reset value, and every read context
starts again at generation 0. A job in flight at reset
produces neither a completion record nor an escalation report. The channel
controller and the host are reset with the block, so no transfer of a read
issued before reset arrives afterwards.

In the first cycle after ``rst_n`` rises, ``job_ready``, ``rd_rsp_ready``
and ``sense_tready`` are high and a job, a response or a beat offered in
that cycle is accepted. The register bus accepts an access in that cycle as
well. Accesses to the LLR tables are extended with wait states until the
tables hold their reset defaults, which takes ``NUM_DIES`` × 28 + 1
cycles. The neighbor tables are loaded by the same walk, at the same time as
the other tables, so the walk takes no longer. Mapping passes wait for the
same walk.

Job port
--------

A job is accepted when ``job_valid`` and ``job_ready`` are both high.
``job_ready`` is low only in reset and while all ``NUM_JOBS`` slots are
taken. The job takes the lowest free slot. ``job_data_addr`` and
``job_meta_addr`` must be 16-byte aligned, and ``job_die`` and
``job_parity_die`` must be below ``NUM_DIES``. The block's behaviour for
any other value is not defined.

A job samples the cell type of its die from ``CELL_TYPE`` in the cycle in
which it is accepted and keeps it for its whole life, its rebuild member
reads included. Its cell type and page type make its page kind (see
*Decoding and recovery specification, Cells and pages*), which selects its
retry entries and LLR tables. Every page type is legal on a QLC die. A job
with page type 3 on a die that it sampled as TLC is not read: it ends at
once in an escalation report with reason 6 and no round, raised in
``IRQ_STATUS.ESC`` like any other report. The job counts once in
``JOBS_ACCEPTED`` when it is accepted and once in ``JOBS_ESCALATED`` when
its report is written. No other counter changes for it (``ROUNDS``,
``DECODES0`` and the rest), because it has no round, transfer, decode, check
or rebuild.
Firmware must keep every die of a stripe of one cell type, because member
reads use the cell type of the job.

Every accepted job ends in exactly one completion record or one escalation
report. A slot is freed only after that and after nothing of the job is in
flight, so a slot can be reused for a new job in the cycle after it is
freed.

Read requests and credits
-------------------------

The block sends a read request by raising ``rd_req_valid`` for one cycle with
the request fields. There is no ready signal. The block holds a credit
counter that is zero after reset, adds one for every cycle in which
``rd_credit`` is high, and takes one for every request. It sends a request
only while the counter is above zero. The channel controller must never have
more than 32 credits outstanding.

``rd_req_tag`` names the read context (bits 3:0) and that context's
generation (bits 7:4). The tag comes back on the response and on ``TID`` of
every transfer of the round. ``rd_req_sense_count`` is 1 for a hard read, 2
for a two-level soft read, 3 for a three-level soft read and 4 for a
four-level soft read. It is also the number of transfers (planes) that the
round returns, at sense levels 0 to count − 1. The block never sends 0 or a
value above 4.

``rd_req_neighbor`` marks a neighbor round (see *Decoding and recovery
specification, Neighbor read*). Such a round returns the planes of its
sense count and two more: the neighbor plane (``TUSER`` 4) and the parity
plane (``TUSER`` 5), so it has sense count + 2 transfers. Its sense count is
3 or 4. The flag is 0 on every other request, rebuild member reads
included.

``rd_req_qlc`` is the cell type that the job sampled, and with
``rd_req_page_type`` it names the page kind. ``rd_req_offsets`` holds the
round's retry entry: one signed offset for each read threshold of the page, threshold 0 in the low byte (see *Decoding and
recovery specification, Cells and pages*). The bytes of thresholds that the
page does not have are 0, and the channel controller ignores them. A round
sends its whole entry as it was copied when the round was started, so a
round never sends part of an old entry and part of a new one, and a round
retried after a failed transfer sends the same copy again.

Read responses
--------------

Every request gets exactly one response, taken when ``rd_rsp_valid`` and
``rd_rsp_ready`` are both high. ``rd_rsp_ready`` is high except in reset. A
response may come before, between or after the round's transfers, and
responses of different requests may come in any order. Status 0 (OK) means
the read succeeded. Statuses 1, 2 and 3 alike fail the round as a NAND
error, which is counted in ``NAND_ERRORS`` and gives the round record
transfer status 6. A response whose tag does not match an open context and
its current generation, or that is taken after its round has ended, is
dropped and counted (``STALE_RSP`` counter).

Every beat and response is judged by the cycle in which it is taken at the
port, its port cycle. A round is complete in the port cycle of the later of
its last ``TLAST`` beat and its OK response. It fails on a transfer error, a
non-OK response, or when the time-out (``ROUND_TIMEOUT`` register) expires
before every plane and the response are in. With the request sent in cycle
*R*, an item taken in cycle *R* + ``ROUND_TIMEOUT`` or earlier is in time.
The time-out expires in cycle *R* + ``ROUND_TIMEOUT`` + 1, and an item taken
in that cycle or later is late, so a ``ROUND_TIMEOUT`` of 0 fails every
round. A round that times out is counted in ``TIMEOUTS``. When several of
these end a round in one port cycle, the time-out comes first, then a
transfer error, then a non-OK response, then completion.

When a round ends, for any reason, its context is closed and its generation
advances, so every later beat or response of that round is dropped.

Sense data stream
-----------------

Each plane of a round arrives as one transfer of 291 beats on the AXI4-Stream
port: 290 data beats and a CRC beat that carries ``TLAST``. Codeword bit *n*
is bit *n* mod 128 of data beat *n* / 128, so byte *k* of the transfer is
``TDATA[8(k mod 16)+7 : 8(k mod 16)]`` of beat *k* / 16. Bits 31:0 of the
CRC beat hold the CRC-32C of the 4,640 data bytes (see *Decoding and
recovery specification, CRC definitions*). The other bits of the CRC beat are
ignored.

``TID`` and ``TUSER`` are sampled on the first beat of a transfer and ignored
on its other beats. Transfers are not interleaved beat by beat, but the
transfers of different rounds may come in any order. ``sense_tready`` is high
whenever the block is out of reset. The block never applies backpressure to
this port.

``TUSER`` names the plane of a transfer. A sense level of 0 carries the
hard bit, and levels 1, 2 and 3 the first, second and third soft bit of
every cell (see *Decoding and recovery specification, Soft bins*). Values 4
and 5 carry the neighbor plane and the parity plane of a neighbor round (see
*Decoding and recovery specification, Neighbor planes*). A round has the
planes 0 to sense count − 1, and 4 and 5 as well when it is a neighbor
round. The planes of a round may come in any order. Values 6 and 7 belong
to no round. The outcome of a transfer is decided as follows, in this
order.

============================================  =========================================
Condition (first beat unless stated)          Outcome
============================================  =========================================
context number ≥ ``NUM_READ_CTX``, or         whole transfer dropped, every beat up to
context not open, or generation differs       and including ``TLAST`` counted
                                              (``STALE_BEATS`` counter)
plane that the round does not have            round fails, level error
plane already received or in progress         round fails, duplicate plane
``TLAST`` before the 291st beat               round fails, framing error
no ``TLAST`` on the 291st beat                round fails, framing error; beats are
                                              dropped up to the next ``TLAST``
CRC beat does not match                       round fails, CRC error
otherwise                                     plane received
============================================  =========================================

``XFER_ERRORS`` counts the rounds that the sense stream fails, once each,
and the rest of the failing transfer is dropped without a count. A round
that fails by a response status or a time-out is counted in ``NAND_ERRORS``
or ``TIMEOUTS`` instead (see *Read responses*). Every other beat taken after
its round has ended is dropped and counted in ``STALE_BEATS``, including the
rest of a transfer that was still arriving when its round ended by a
response, the time-out or completion. A transfer that would fail a round
that has already ended is such a stale transfer and counts as no transfer
error.

A hard plane (level 0) with at most ``ERASED_THRESHOLD`` zero bits among its
37,120 bits is erased. Only the hard plane decides whether the page is
erased. A plane that arrives intact before its round ends keeps its results
even if the round then fails:

- a hard plane's ones count goes to the round record;
- an erased hard plane is counted in ``ERASED_PAGES``;
- a neighbor plane's zeros count and erased flag go to the round's neighbor
  word in the escalation report.

A round that completes with an erased hard plane ends its job with an erased
completion and no data write. A round that fails after an erased hard plane
arrived intact is retried like any failed round (see *Decoding and recovery
specification, Recovery ladder*), and its round record keeps the erased bit
at 0.

The zeros of a neighbor plane received without error are counted too. A
neighbor plane with at most ``ERASED_THRESHOLD`` zero bits marks the
neighbor row erased (see *Decoding and recovery specification, Neighbor
read*). It is not counted in ``ERASED_PAGES`` and does not end the job. The
threshold is sampled for a neighbor plane as for a hard plane. A parity
plane is not counted.

Host write master
-----------------

The block is a write-only AXI4 master with a 128-bit data bus. It never
drives a read channel. Every write uses ``AWID`` 0, ``AWSIZE`` 4,
``AWBURST`` INCR, ``AWCACHE`` 4'b0011 and ``AWPROT`` 3'b000. Bursts are at
most 16 beats long and never cross a 4 KiB boundary.

For a job that passes its checks, the block writes:

1. The 4,096 user data bytes to ``job_data_addr`` (256 beats).
2. The 124 bytes of protection information and controller metadata
   (payload bytes 4,096 to 4,219) to ``job_meta_addr`` (8 beats, the last
   with ``WSTRB`` 16'h0FFF). The CRC-32C bytes are not written.
3. One completion record (one beat) at ``CPL_BASE`` + 16 × tail, after every
   write response of steps 1 and 2 has come back OKAY or EXOKAY.

Write data never leaves the block unless the codeword had a zero syndrome and
passed every check, and every stored word was checked against its CRC-32C
just before it was put on the bus. If a write response is SLVERR or DECERR,
no completion record is written for the job and it is escalated
(reason 2). If the completion record's own write response is SLVERR or
DECERR, ``CPL_TAIL`` does not advance, no completion is counted
(``JOBS_COMPLETED``, ``IRQ_STATUS.CPL``), and the job is escalated with
reason 2. If a stored word fails its CRC-32C, the block sends nothing more
of that job, waits for its outstanding responses and escalates it (reason 3).

An erased page gets only a completion record, with status 1 and no data or
metadata write.

The completion ring holds ``CPL_SIZE`` records of 16 bytes at ``CPL_BASE``.
The block writes at index ``CPL_TAIL`` and advances it, modulo ``CPL_SIZE``,
when the record's write response is OKAY. Software consumes records and
advances ``CPL_HEAD``. The block waits while the ring is full, that is while
(tail + 1) mod ``CPL_SIZE`` equals ``CPL_HEAD``. Records appear in the order
in which jobs reach the output stage, and the data of the next job can start
while the previous job's responses are still outstanding.

==========  ======  ==========================================================
Bytes       Field   Content
==========  ======  ==========================================================
0 to 1      tag     host tag, little-endian
2           status  0 data written and verified, 1 erased page
3           rounds  read rounds used on the job's own die
4           iter    iterations of the final decode of the job's own die (0 for an
                    erased page or a rebuilt codeword)
5           flags   bit 0 data from a soft decode of the job's own die, bit 1 rebuilt,
                    bit 7 phase
6           slot    job slot
7           sense   sense count of the final decode of the job's own die, 1 to 4
                    (0 for an erased page or a rebuilt codeword)
8 to 15     lba     LBA, little-endian
==========  ======  ==========================================================

The phase bit is 1 during the first pass through the ring and toggles every
time the tail wraps to 0, so software can find new records without reading
``CPL_TAIL``. ``CPL_TAIL`` bit 16 toggles at the same wraps and starts at 0,
so the next record's phase bit is its inverse.

Register bus
------------

The register bus is an APB4 slave with a 16-bit byte address and 32-bit
registers at word-aligned addresses. ``PSTRB`` and ``PPROT`` are ignored, so
every write writes a whole register. Every access takes one wait state, in
which the block decodes the address registered in the setup phase, so a
register access completes in the second cycle of its access phase. A read
of any register but the LLR tables and the escalation ring returns the value
that the register holds in the first cycle of its access phase, the cycle
after its setup phase.
Accesses to the LLR tables, TLC, QLC and neighbor, and to the escalation
ring window hold ``PREADY`` low for a few cycles more.

A write of ``LLR_COMMIT`` also completes after one wait state while the
table store has room for the commit. The store queues up to four commits
and installs at most one every three cycles, and it also serves refits and
table register accesses. A write that finds fewer than two free places in
the queue is held with ``PREADY`` low until a queued commit has been taken,
so no commit is ever lost.

``PSLVERR`` is raised, and the access has no effect, on an address that is
not mapped (including LLR tables of dies at or above ``NUM_DIES`` and ring
entries at or above ``NUM_ESC_ENTRIES``) and on a write to a read-only
register. An address that is not a multiple of 4 is not mapped. Reads of
write-only fields return 0. A write of ``LLR_COMMIT`` whose table index is
at or above the number of tables of the set that bits 10 to 8 name is
ignored. With bit 10 set, bit 9 is ignored, because a neighbor table index
already names the cell type through the page kind:

======  =====  =====  ===================  ===================
Bit 10  Bit 9  Bit 8  Set                  Tables
======  =====  =====  ===================  ===================
0       0      0      TLC, short           ``NUM_DIES`` × 9
0       0      1      TLC, wide            ``NUM_DIES`` × 3
0       1      0      QLC, short           ``NUM_DIES`` × 12
0       1      1      QLC, wide            ``NUM_DIES`` × 4
1       any    0      neighbor, 3-level    ``NUM_DIES`` × 7
1       any    1      neighbor, 4-level    ``NUM_DIES`` × 7
======  =====  =====  ===================  ===================

Register map
~~~~~~~~~~~~

Access types: RO read-only, RW read-write, W1C write 1 to clear, WO
write-only (reads return 0).

=======  ====================  ======  ============  ===========================================================
Offset   Name                  Access  Reset         Fields
=======  ====================  ======  ============  ===========================================================
0x000    ``ID``                RO      0x4E44_4201   block identifier
0x004    ``BUILD``             RO      per build     [1:0] cores, [14:8] job slots, [20:16] dies,
                                                     [28:24] escalation entries
0x008    ``CTRL``              RW      0x0000_0006   [0] check-node mode (0 offset min-sum, 1 corrected),
                                                     [1] soft steps enabled, [2] stripe rebuild enabled,
                                                     [3] deepest soft read (0 three-level, 1 four-level),
                                                     [4] neighbor read enabled
0x00C    ``ITER_CAP``          RW      0x0000_001F   [4:0] iteration cap minus 1 (cap 1 to 32)
0x010    ``OFFSETS``           RW      0x0000_0001   [3:0] β for offset min-sum, [11:8] βc for the corrected mode
0x014    ``ERASED_THRESHOLD``  RW      0x0000_0040   [15:0] largest zeros count of an erased page
0x018    ``ROUND_TIMEOUT``     RW      0x0004_0000   [31:0] round time-out in cycles
0x01C    ``RETRY_CTRL``        RW      0x0000_0009   [3:0] hard retries after entry 0, writes above 9 store 9,
                                                     [31:16] ones-count margin
0x020    ``CPL_BASE_LO``       RW      0             [31:4] completion ring base address bits 31:4
0x024    ``CPL_BASE_HI``       RW      0             [31:0] completion ring base address bits 63:32
0x028    ``CPL_SIZE``          RW      0x0000_0010   [15:0] completion ring entries, 2 to 65,535
0x02C    ``CPL_TAIL``          RO      0             [15:0] next record index, [16] wrap parity
0x030    ``CPL_HEAD``          RW      0             [15:0] first record not yet consumed
0x034    ``ESC_TAIL``          RO      0             [4:0] escalation reports written, modulo 2 × entries
0x038    ``ESC_HEAD``          RW      0             [4:0] escalation reports freed, modulo 2 × entries
0x03C    ``LLR_COMMIT``        WO      0             [7:0] table index to commit, [8] wide table,
                                                     [9] QLC table, [10] neighbor table, [31:11]
                                                     ignored
0x040    ``IRQ_STATUS``        W1C     0             see below
0x044    ``IRQ_ENABLE``        RW      0             same bits as ``IRQ_STATUS``
0x048    ``CNT_CLEAR``         WO      0             [0] write 1 to clear every counter
0x04C    ``CELL_TYPE``         RW      0             [15:0] cell type of die *d* in bit *d*, 0 TLC, 1 QLC
0x050    ``FEATURES``          RO      0x0000_0007   [0] four-level soft input, [1] QLC dies with an offset per
                                                     read threshold, [2] neighbor read
0x054    ``BLOCK_ROWS``        RW      0x0000_0008   [4:0] rows of a block as a power of two, 0 to 24,
                                                     writes above 24 store 24
0x100    ``JOBS_ACCEPTED``     RO      0             counter
0x104    ``JOBS_COMPLETED``    RO      0             counter
0x108    ``JOBS_ESCALATED``    RO      0             counter
0x10C    ``MISCORRECTIONS``    RO      0             counter
0x110    ``XFER_ERRORS``       RO      0             counter
0x114    ``NAND_ERRORS``       RO      0             counter
0x118    ``TIMEOUTS``          RO      0             counter
0x11C    ``STALE_BEATS``       RO      0             counter
0x120    ``STALE_RSP``         RO      0             counter
0x124    ``DP_ERRORS``         RO      0             counter, every data-path error source
0x128    ``ERASED_PAGES``      RO      0             counter
0x12C    ``ROUNDS``            RO      0             counter of read requests sent
0x130    ``REBUILDS``          RO      0             counter of rebuilds that combined every member
0x134    ``REBUILD_FAILURES``  RO      0             counter of rebuilds that ended before every member was
                                                     combined or found no member
0x138    ``REFITS``            RO      0             counter of refitted tables applied
0x13C    ``REFIT_SKIPS``       RO      0             counter of refits skipped for too few cells
0x140    ``DECODES0``          RO      0             decodes finished by core 0
0x144    ``ITERATIONS0``       RO      0             iterations run by core 0
0x148    ``DECODES1``          RO      0             core 1, large build only
0x14C    ``ITERATIONS1``       RO      0             core 1, large build only
0x400    ``RETRY_TABLE``       RW      see below     16 entries of each of 7 page kinds, 112 registers
0x800    ``LLR_TABLE``         RW      see below     shadow LLR tables of sense counts 1 to 3, 2 registers
                                                     each
0x1000   ``ESC_RING``          RO      0             escalation report window
0x2000   ``LLR_TABLE4``        RW      see below     shadow LLR tables of sense count 4, 4 registers each
0x3000   ``QLC_LLR_TABLE``     RW      see below     shadow QLC LLR tables of sense counts 1 to 3, 2
                                                     registers each
0x3800   ``QLC_LLR_TABLE4``    RW      see below     shadow QLC LLR tables of sense count 4, 4 registers each
0x4000   ``NBR_LLR_TABLE``     RW      see below     shadow neighbor LLR tables of sense count 3, 4 registers
                                                     each
0x4800   ``NBR_LLR_TABLE4``    RW      see below     shadow neighbor LLR tables of sense count 4, 8 registers
                                                     each
=======  ====================  ======  ============  ===========================================================

Counters are 32 bits wide and saturate at 0xFFFF_FFFF. On the small build,
``DECODES1`` and ``ITERATIONS1`` are not mapped. For each counter of an event
at the ports, the table gives the earliest read that sees the event, as the
cycles from the event's cycle at the ports to the read's setup phase. The
other counters count events inside the block.

==================  ================================================  ======
Counter             Event at the ports                                Cycles
==================  ================================================  ======
``ROUNDS``          the read request                                  1
``JOBS_ACCEPTED``   the job's handshake                               2
``STALE_BEATS``     the stale beat                                    6
``ERASED_PAGES``    the ``TLAST`` beat of the erased hard plane       6
``XFER_ERRORS``     the beat that fails the transfer                  6
``STALE_RSP``       the stale response                                7
``NAND_ERRORS``     the response with a non-OK status                 7
``TIMEOUTS``        cycle *R* + ``ROUND_TIMEOUT`` + 1, in which the   7
                    time-out expires
``JOBS_COMPLETED``  the write response of the completion record       8
==================  ================================================  ======

A write of ``CNT_CLEAR`` clears exactly the events that a read whose setup
phase is two cycles after the write's ``PREADY`` would see, and every later
event counts.

``FEATURES`` tells firmware which later additions to the first release the
block holds. A bit is 1 when the block has the feature. Bits that the table
does not name read 0, and firmware must treat them as features that it does
not know. A block whose bit 1 reads 0 has no ``CELL_TYPE`` register and no
QLC retry entries or tables. A block whose bit 2 reads 0 has no neighbor
read, no ``CTRL`` bit 4, no ``BLOCK_ROWS`` register and no neighbor tables.

``CTRL`` bit 4 and ``BLOCK_ROWS`` are sampled when a job is accepted, like
``CTRL`` bit 3, and hold for the whole job. A job accepted in the cycle in
which the write completes (``PREADY`` high) takes the value before the
write. A block has 2\ :sup:`BLOCK_ROWS` rows, and the last row of a block is
a row whose low ``BLOCK_ROWS`` bits are all ones. With ``BLOCK_ROWS`` at 0
every row is the last of its block. With ``CTRL`` bit 4 at 0 the block
behaves exactly as a block without the neighbor read.

The bits of ``CELL_TYPE`` of dies at or above ``NUM_DIES`` read 0 and are
ignored on write. A write changes only the jobs accepted after it, and a job
accepted in the cycle in which the write completes (``PREADY`` high) takes
the value before the write.

Retry table
~~~~~~~~~~~

The retry table holds 16 entries for each page kind. Entry *e* of page kind
*p* is the register at 0x400 + 64 *p* + 4 *e*, and its byte *k* holds the
signed offset of read threshold *k*. Entry 0 is the entry of the first
read. The bytes of thresholds that the page kind does not have read 0 and
are ignored on write, so an entry of a TLC lower page holds one offset, in
bits 7:0. A write replaces the whole entry, and its key (see *Decoding and
recovery specification, Estimator*), in one cycle.

The reset values follow from the offset *r* = (−1)\ :sup:`e` × 4 ×
⌈*e* / 2⌉ of entry *e*, that is 0, −4, 4, −8, 8 and so on. A TLC entry
holds *r* on every threshold of its page. A QLC entry holds, for a threshold
at state boundary *b*, 2 *r* *b* / 15 rounded to the nearest integer (no
value falls halfway), so its offsets grow with the threshold's position as
retention does. The reset values are:

=====  ===========  ===========  ===========  ===========  ===========  ===========  ===========
Entry  Kind 0       Kind 1       Kind 2       Kind 3       Kind 4       Kind 5       Kind 6
=====  ===========  ===========  ===========  ===========  ===========  ===========  ===========
0      0x0000_0000  0x0000_0000  0x0000_0000  0x0000_0000  0x0000_0000  0x0000_0000  0x0000_0000
1      0x0000_00FC  0x0000_FCFC  0xFCFC_FCFC  0xFAFD_FEFF  0xF9FB_FCFE  0xF8FA_FBFD  0x00F9_FCFF
2      0x0000_0004  0x0000_0404  0x0404_0404  0x0603_0201  0x0705_0402  0x0806_0503  0x0007_0401
3      0x0000_00F8  0x0000_F8F8  0xF8F8_F8F8  0xF4FA_FCFF  0xF2F6_F9FD  0xF0F3_F5FB  0x00F1_F7FE
4      0x0000_0008  0x0000_0808  0x0808_0808  0x0C06_0401  0x0E0A_0703  0x100D_0B05  0x000F_0902
5      0x0000_00F4  0x0000_F4F4  0xF4F4_F4F4  0xEEF6_FAFE  0xEBF2_F5FB  0xE8ED_F0F8  0x00EA_F3FD
6      0x0000_000C  0x0000_0C0C  0x0C0C_0C0C  0x120A_0602  0x150E_0B05  0x1813_1008  0x0016_0D03
7      0x0000_00F0  0x0000_F0F0  0xF0F0_F0F0  0xE9F3_F7FE  0xE4ED_F1FA  0xE0E6_EBF5  0x00E2_EFFC
8      0x0000_0010  0x0000_1010  0x1010_1010  0x170D_0902  0x1C13_0F06  0x201A_150B  0x001E_1104
9      0x0000_00EC  0x0000_ECEC  0xECEC_ECEC  0xE3F0_F5FD  0xDDE8_EDF8  0xD8E0_E5F3  0x00DB_EBFB
10     0x0000_0014  0x0000_1414  0x1414_1414  0x1D10_0B03  0x2318_1308  0x2820_1B0D  0x0025_1505
11     0x0000_00E8  0x0000_E8E8  0xE8E8_E8E8  0xDDED_F3FD  0xD6E3_EAF6  0xD0DA_E0F0  0x00D3_E6FA
12     0x0000_0018  0x0000_1818  0x1818_1818  0x2313_0D03  0x2A1D_160A  0x3026_2010  0x002D_1A06
13     0x0000_00E4  0x0000_E4E4  0xE4E4_E4E4  0xD7EA_F1FC  0xCFDE_E6F5  0xC8D3_DBED  0x00CC_E2F9
14     0x0000_001C  0x0000_1C1C  0x1C1C_1C1C  0x2916_0F04  0x3122_1A0B  0x382D_2513  0x0034_1E07
15     0x0000_00E0  0x0000_E0E0  0xE0E0_E0E0  0xD1E6_EFFC  0xC9DA_E2F3  0xC0CD_D5EB  0x00C4_DEF7
=====  ===========  ===========  ===========  ===========  ===========  ===========  ===========

With the table at its reset values, a TLC lower page is read at the same
offsets and in the same order as by a block with one offset per read. TLC
middle and upper reset entries all have key 0, so those pages take their
retries in table order until firmware writes entries with per-threshold
offsets. The keys of QLC reset entries grow in size with \|*r*\|. On the
QLC pages of four thresholds (kinds 3 to 5) they have the sign opposite to
*r*, and on the top page (kind 6), which has three, the sign of *r*.

LLR tables
~~~~~~~~~~

Each die, page kind and sense count has a table of signed 5-bit LLRs,
indexed by the soft bin (see *Decoding and recovery specification, Soft
bins*). Tables of sense counts 1 to 3 have 8 entries and are called short,
tables of sense count 4 have 16 and are called wide. A die has TLC and QLC
tables side by side, and a job maps and refits only the tables of the cell
type that it sampled.

=====  =============================================  ==================================
Cell   Short table (sense counts 1 to 3)              Wide table (sense count 4)
=====  =============================================  ==================================
TLC    *t* = (die × 3 + page type) × 3 + sense count  *w* = die × 3 + page type, at
       − 1, at 0x800 + 8 *t*                          0x2000 + 16 *w*
QLC    *t* = (die × 4 + page type) × 3 + sense count  *w* = die × 4 + page type, at
       − 1, at 0x3000 + 8 *t*                         0x3800 + 16 *w*
=====  =============================================  ==================================

A short table occupies two registers, the first holding entries 0 to 3 and
the second entries 4 to 7. A wide table occupies four, register *k* holding
entries 4 *k* to 4 *k* + 3. In every table register, entry *e* sits in bits
4:0 of byte *e* mod 4. The other bits read 0 and are ignored on write, and a
written value of −16 is stored as −15.

These registers are the shadow copy. Writing them changes nothing in use.
Writing *t* to ``LLR_COMMIT`` with bit 8 clear copies short shadow table *t*
into the active set, and writing *w* with bit 8 set copies wide shadow table
*w*, from the TLC tables with bit 9 clear and from the QLC tables with bit 9
set. Every such write with a table index in range is applied, in the order
written, and back-to-back writes are paced with wait states as described
under Register bus. A commit reaches the active table some time after its
``PREADY``, and the delay is not bounded, so a mapping pass that starts in
between maps with either the old or the new table. A pass reads its active
table once, when it starts, so a codeword is never mapped with two tables.
If a commit from ``LLR_COMMIT`` and a refit of the same table land in the
same cycle, the refit is applied first and the commit last.

Each table, shadow or active, is stored as one word with a CRC-32C. A
register read of a shadow table that fails its CRC-32C ends with
``PSLVERR``, returns 0 and counts a data-path error. A register write never
merges new entries into a stored table that fails its CRC-32C: it stores
the written entries, sets every other entry of that table to 0, writes a
fresh CRC-32C and counts a data-path error. The write itself completes
without ``PSLVERR``. Each read, write or commit that finds a table failing
its CRC-32C counts one data-path error in ``DP_ERRORS`` and sets
``IRQ_STATUS.DP_ERROR``. You can therefore always repair
a table by writing all of its registers again. A commit checks every shadow word that
it copies: if one fails its CRC-32C, nothing of that table is installed, the
active table stays as it was, and a data-path error is counted and raised in
``IRQ_STATUS.DP_ERROR``. A mapping pass that finds an active word failing
its CRC-32C fails its round with a data-path error.

Both copies are loaded with defaults after reset. The sign is + for a hard
bit of 0 and − for a hard bit of 1. The defaults are the exact channel LLRs
at the reference raw bit error rate, in LLR units, as *Decoding and recovery
specification, Accuracy reference* gives them for every sense count. Every
entry has a default, including the bins that a read of that sense count
cannot produce. A QLC table has the default of the TLC tables of its sense
count.

Neighbor tables
~~~~~~~~~~~~~~~

A neighbor round is mapped with a neighbor table of its die, page kind and
sense count, 3 or 4 (see *Decoding and recovery specification, Neighbor
read*). A neighbor table of sense count 3 has 16 entries and one of sense
count 4 has 32. Entry *i* of a cell is its bin plus 8 × (class XOR parity)
for sense count 3 and 16 × (class XOR parity) for sense count 4, where the
class and the parity are the cell's bits of the neighbor and parity planes.

==============================  ======================================
Table                           Shadow registers
==============================  ======================================
Sense count 3, *n* = die × 7 +  0x4000 + 16 *n*, 4 registers
page kind
Sense count 4, *n* = die × 7 +  0x4800 + 32 *n*, 8 registers
page kind
==============================  ======================================

Register *k* of a table holds entries 4 *k* to 4 *k* + 3, each in bits 4:0
of its byte, as in the other tables. Writing *n* to ``LLR_COMMIT`` with bit
10 set commits neighbor table *n*, of sense count 3 with bit 8 clear and of
sense count 4 with bit 8 set. Shadow and active copies, the commit queue,
commits between passes, the CRC-32C of every stored table, the repair by a
register write, the rule for a commit whose shadow fails its CRC-32C, and
the order of a refit and a commit in one cycle are those of the other
tables. A mapping pass that uses a neighbor table reads it once, when it
starts. A pass of a neighbor round whose neighbor row is erased reads the
job's table of the same cell type, page kind and sense count instead, and
no neighbor table.

Both copies are loaded with defaults after reset. Every neighbor table of
sense count 3 holds the 16 values of the neighbor table of a TLC lower page
in *Decoding and recovery specification, Neighbor gain*, and every table
of sense count 4 holds the 32 values of the 4-level neighbor table given
there, whatever its page kind.

Interrupts
~~~~~~~~~~

``irq`` is high while any bit of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` is set.
A status bit is set by its event and cleared by writing 1 to it. The bit,
and ``irq`` with it, rises one cycle before the counter of the same event
changes, so a read sees the bit one cycle sooner than the counter. For an
event at the ports whose counter the table under *Register map* gives *L*
cycles, the bit and ``irq`` are high from cycle *p* + *L* on, *p* being the
event's cycle at the ports. A write of 1 clears exactly the events that a
read whose setup phase is in the cycle before the write's ``PREADY`` would
see, and a later event leaves the bit set.

===  ================  ========================================================
Bit  Name              Set when
===  ================  ========================================================
0    ``CPL``           a completion record has been written
1    ``ESC``           an escalation report has been written
2    ``DP_ERROR``      a data-path error was detected anywhere
3    ``XFER_ERROR``    a transfer error, NAND error or time-out ended a round
4    ``MISCORRECT``    a converged codeword failed its checks
5    ``STALE``         a stale beat or response was dropped
6    ``REBUILD_FAIL``  a stripe rebuild ended before every member was combined or
                       found no member
===  ================  ========================================================

Escalation ring
~~~~~~~~~~~~~~~

A job that runs out of recovery steps, or fails on the host bus, is reported
in the on-chip escalation ring of ``NUM_ESC_ENTRIES`` entries. The block
writes entry ``ESC_TAIL`` mod entries and advances ``ESC_TAIL``. Firmware
reads the entry through the window and frees it by advancing ``ESC_HEAD``.
The ring is full when ``ESC_TAIL`` − ``ESC_HEAD`` equals the number of
entries (indexes count modulo twice the number of entries). A job whose
report finds the ring full waits, holding only its job slot.

Entry *n* occupies 64 words at 0x1000 + 256 *n*. Words 60 to 63 read 0, and
so does every word of an entry that has not been written since reset.

=========  ==============================================================
Word       Content
=========  ==============================================================
0          [15:0] host tag, [21:16] job slot, [27:24] reason, [31:28] rounds
1          [3:0] die, [5:4] page type, [7:6] codeword index,
           [8] rebuild enable, [9] cell type (0 TLC, 1 QLC), [15:12] parity
           die, [31:16] stripe mask as the job gave it, bits of absent dies
           included
2          [23:0] row address
3, 4       LBA bits 31:0, 63:32
5          [15:0] application tag, [31:16] application tag mask
6, 7       data address bits 31:0, 63:32
8, 9       metadata address bits 31:0, 63:32
10         [15:0] stripe members that passed, [31:16] members that failed
11         [0] history error: a round record failed its CRC-32C,
           [3:1] how the rebuild ended, [31:16] members read a second time
12 to 35   round records 0 to 11, two words each (bits 31:0, then 63:32)
36 to 47   offsets of rounds 0 to 11, one word each, read threshold *k* in
           byte *k*, as the round sent them on ``rd_req_offsets``
48 to 59   neighbor words of rounds 0 to 11, one word each, 0 for a round
           that was not a neighbor round
=========  ==============================================================

Bits of a word that the table does not name read 0, and so do round
records, offset words and neighbor words that the job did not use. A round record holds:

=======  ==================================================================
Bits     Field
=======  ==================================================================
3:0      retry entry whose offsets the round sent; for a soft read, the
         entry of the best round
7:4      zero
10:8     sense count, 1 to 4
14:11    transfer status: 1 OK, 2 CRC error, 3 framing error, 4 level error,
         5 duplicate plane, 6 NAND error, 7 time-out, 8 data-path error,
         9 erased
30:15    ones count of the hard plane, 0 when it did not arrive intact
36:31    iterations
48:37    syndrome weight of the last iteration
49       converged
52:50    check result: 0 not checked, 1 pass, 2 data-path error, 3 CRC-32C,
         4 guard, 5 reference tag, 6 application tag. When several checks
         fail, the first of CRC-32C, guard, reference tag and application
         tag is given
53       erased, set when the round completed with an erased hard plane
54       valid
63:55    zero
=======  ==================================================================

A neighbor word holds:

=======  ==================================================================
Bits     Field
=======  ==================================================================
15:0     zeros count of the neighbor plane, 0 when it did not arrive intact
16       neighbor round
17       neighbor row erased
31:18    zero
=======  ==================================================================

The round record of a neighbor round has the sense count that the round
sent and, in its entry field, the entry of the best round, as a soft read
has.

A member passed when its last read was decoded, checked and combined
into the rebuild buffer, and failed when its last read failed or was still
in flight when the rebuild ended. A member that was never read, or whose
read passed but was not yet combined when the rebuild ended, is reported
neither as passed nor as failed. The rebuild end is 0 when no rebuild ran,
1 when every member was combined, 2 when a member failed both reads, 3 on a
data-path error in the rebuild buffer, 4 when the rebuilt codeword failed
its checks and 5 when the stripe has no other member.

The reasons are 1 recovery ladder used up, 2 host write error, 3 data-path
error on output, 4 rebuild failed, 5 job descriptor corrupted and 6 page
type 3 on a die sampled as TLC. A report with reason 5 carries the slot
number, and its descriptor words hold whatever was read. A report with
reason 6 has no rounds. A job whose descriptor is found corrupted when it
is first read ends with reason 5, whatever its page type. Every stored word of the ring carries a CRC-32C. A read that
finds a mismatch ends with ``PSLVERR`` and counts a data-path error. A round
record that fails its own CRC-32C in the job history sets word 11 bit 0 and
counts a data-path error as well.

Contention and ordering
-----------------------

Where two requests meet on one resource, the outcome is as follows.

=============================================  ===========================================================
Meeting                                        Outcome
=============================================  ===========================================================
Several jobs waiting for a read context,       granted strictly in the order in which the requests
plane buffers and a credit                     started waiting. A request starts waiting when the
                                               sequencer takes the event that asks for it: the job's
                                               acceptance, the decision on the job's previous outcome,
                                               or the rebuild engine's member read. The sequencer takes
                                               one event a cycle from its sources in turn, so the order
                                               between a job's first request and a request that started
                                               waiting after the job was accepted, but before the
                                               sequencer took the acceptance, is free. The oldest
                                               waiting request holds back every younger request, even
                                               one whose context, buffers and credit are free, so a
                                               request for three or four planes is never overtaken
                                               while buffers come free one at a time
Two jobs on the same die                       requests are sent in the order above; the order of their
                                               responses and transfers is free
Response and transfers of one round            any order
Transfers of different rounds                  any order, never interleaved beat by beat
Two codewords waiting for a decoder core       oldest request mapped first, to the core with a free LLR
                                               bank that holds the fewest codewords (mapping, mapped or
                                               decoding), the lower core on a tie, so a core that holds
                                               no codeword is taken whenever there is one. Each core
                                               starts its oldest mapped codeword
Jobs reaching the output stage                 completion records in that order
Completion ring full                           the output stage waits; later jobs wait behind it
Escalation ring full                           the job waits holding its slot; other jobs continue
Register write of a decode or mapping setting  sampled when a decode or mapping pass starts; passes
during traffic                                 already running are not affected
``CTRL`` bit 3 written while jobs are in       sampled when a job is accepted; jobs already accepted
flight                                         keep the depth they were accepted with, and a job
                                               accepted in the cycle in which the write completes
                                               (``PREADY`` high) takes the value before the write
``RETRY_CTRL`` written while jobs are in       the retry count is read each time a hard round of a job
flight                                         ends without data (its decode does not converge or its
                                               codeword fails its checks), at the decision between another
                                               hard retry and the next step, which reads ``CTRL`` bit 1 as
                                               well. The ones-count margin acts at the same decision,
                                               through the entry that the estimator offers. A count
                                               lowered below the retries that a job has made ends its hard
                                               step there. A write whose ``PREADY`` comes before the round
                                               is complete applies to the decision, and one whose
                                               ``PREADY`` comes in or after the cycle in which the job's
                                               next read request is sent, or after its escalation report
                                               is written, does not. Between the two either value can
                                               apply, unless *Latency* below fixes it
``ERASED_THRESHOLD`` written while planes      sampled once for each hard plane received without error,
arrive                                         two cycles after its ``TLAST`` beat, so no plane is judged
                                               by two values. A plane whose ``TLAST`` beat is taken three
                                               or more cycles before the cycle of ``PREADY`` is judged by
                                               the old value, and every later plane by the new value
``ROUND_TIMEOUT`` written while rounds are in  sampled when a request is sent, so a round keeps one
flight                                         time-out from its request to its end. A request sent in a
                                               cycle after the write completes (``PREADY`` high) takes the
                                               new value, and one sent in that cycle or earlier the old
                                               value
``CTRL`` bit 4 or ``BLOCK_ROWS`` written       sampled when a job is accepted, like ``CTRL`` bit 3;
while jobs are in flight                       jobs already accepted keep whether they may run the
                                               neighbor read
``CELL_TYPE`` written while jobs on the die    sampled when a job is accepted, like ``CTRL`` bit 3;
are in flight                                  a job in flight keeps its cell type and page kind,
                                               so it goes on with the retry entries and tables of
                                               that kind, its refits included, and tables of the
                                               other cell type are not touched
Shadow table write during a pass               no effect until the table is committed
Commit during a pass, TLC, QLC or neighbor     the running pass keeps its table, and a later pass maps
table                                          with the new table once the commit has reached the active
                                               table, which has no bound (see *LLR tables*)
``RETRY_TABLE`` entry written while jobs use   the entry and its key change together; a round sends
it                                             the whole entry as copied when it was started, old or
                                               new, and its record and offset word hold what it sent;
                                               the last key and the best entry of a job are those of
                                               rounds already sent and do not change
Firmware commit and refit of one table         refit first, commit last
in one cycle
``CNT_CLEAR`` and a counter event              the events that a read whose setup phase is two cycles
                                               after the write's ``PREADY`` would see are cleared, and
                                               every later event counts
``IRQ_STATUS`` clear and its event             the events that a read whose setup phase is in the cycle
                                               before the write's ``PREADY`` would see are cleared, and
                                               a later event leaves the bit set
``CPL_HEAD`` write and a record write          free: the ring check uses the value before or after
=============================================  ===========================================================

Latency
-------

Most latencies of the block depend on the traffic, the channel and the host,
and this page does not bound them. A decode waits for the codewords ahead of
it on its core and for a free hard-decision bank, and a job that passed its
checks keeps its bank until its host writes are done, which can wait for the
completion ring. You can rely on the two bounds below.

A decode that runs to its iteration cap *N* without converging takes at least
555 *N* cycles, because a core processes one circulant a cycle. The ladder
decides on a round only after its decode, so it decides on such a round no
earlier than 555 *N* cycles after the round is complete, *N* being the cap
that the decode started with. A write of the ``RETRY_CTRL`` retry count or of
``CTRL`` bits 1 and 2 whose ``PREADY`` comes earlier than that applies to the
decision. The ones-count margin has no such bound, because it reaches the
decision through the estimator's offer, which is refreshed on a schedule of
its own.

A round of a job on its own die starts its decode at most 200 cycles after it
is complete when, from the cycle in which its request is sent until then, the
block holds no other job, no LLR table register is accessed and no
``LLR_COMMIT`` is written. The block holds no other job once every other job
that was accepted has had the write response of its completion record taken
or has written its escalation report. The round then passes through a fixed
pipeline: its report to the sequencer, the decode request queue, a mapping
pass of 145 columns at one a cycle after one table read, and the start of an
idle core. A write of a decode setting whose ``PREADY`` comes 200 or more
cycles after the round is complete therefore leaves that decode alone.
