.. ============================================================================
.. verification.rst : top-level test plan
.. ============================================================================

==========================================
Fornjot-CPR Top-Level Verification
==========================================

1 Testbench
===========

The top-level testbench ``tb_top`` places ``fj_cpr_top`` between
bus-functional models of its peers. It is module-based SystemVerilog with
tasks, and it runs on Verilator 5.052 and Icarus Verilog 13. Every model and
check is written from the interface specification and the top-level ports.

The models are listed below.

.. list-table::
   :header-rows: 1

   * - Model
     - File
     - Function
   * - L2 master
     - ``dv/bfm/fj_axi_l2_master.sv``
     - Full-line, partial, INCR, WRAP and illegal bursts, reads, 64 IDs,
       up to 64 transactions outstanding, random valid gaps and ready
       backpressure. Answers the quiesce handshake: stalls new requests,
       flushes its dirty lines in ``CHECKPOINT`` mode, acknowledges after
       their AW and W handshakes and drops them on a ``ROLLBACK`` exit. The
       acknowledge can be delayed or held back.
   * - DRAM and MRAM memories
     - ``dv/bfm/fj_axi_mem.sv``
     - AXI4 slaves over a 4 MB window (DRAM) that aliases higher addresses,
       or over the whole 30-bit space in 4 KB pages taken on first write
       (MRAM). Fixed or random latency, random ready and valid gaps on every
       channel, responses out of order across IDs and in order per ID, error
       responses by source, line or address range and count, optionally
       after a number of matching transactions and optionally with the data
       still stored, bit flips in the store and on read beats. One write to
       a line or range can be held back, so that its data reaches the store
       only with its late B response. Reset leaves both stores as they are,
       and a power loss fills the DRAM store with random data.
   * - APB driver
     - ``dv/bfm/fj_apb_driver.sv``
     - Read, write with strobes, wait-state count and PSLVERR
   * - Hint driver
     - ``dv/bfm/fj_hint_driver.sv``
     - Queued ownership hints, optionally presented through a reset
   * - Error-intake driver
     - ``dv/bfm/fj_err_driver.sv``
     - One-cycle events on one, two or any set of lines with a class
   * - Direct harness
     - ``dv/tb/fj_tb_direct.sv``
     - A second L2 master wired straight to its own DRAM model, for the
       latency baseline

Latency in the DRAM model is counted from the AR handshake to the first read
beat, and from the last W handshake to the B response. The option
``set_reorder`` of the memory model, off by default, delays every response by
a random number of cycles up to a given spread. It also lets the data of a
random choice of writes reach the store only with their B response, while
writes of one ID still land in order.

2 Reference model and monitors
==============================

The reference model (``dv/tb/fj_ref_model.sv``) watches the L2 slave port.
It keeps a shadow copy of the first megabyte of DRAM, applies every legal
write with its strobes once its data is in, and never applies an illegal
burst. A read is expected to return the shadow contents after every write
accepted before it. At every interval boundary (the end of a quiesce
handshake that had an acknowledge) it takes a snapshot of the lowest 256 KB,
where the tests place their regions. After a rollback of depth d the
protected lines of the shadow are replaced by the snapshot taken at the start
of the d-th newest interval, and DRAM must then equal the shadow exactly,
unprotected lines included.

The model also predicts the interval numbers, the stamp and the redo
generation, the records owed (one per protected line written or hinted in an
interval that is not aborted), ring overflow and wrap drops from
``RING_PAGES`` x 51 slots, and the largest available depth, which it compares
with ``STATUS.RETAINED``. A rollback of depth d from R available depths leaves
R - d + 1, because the interval that the rollback opens counts from its
advance. The stamp after a rollback is only required to be new, so the tests
that follow the redo rhythm across a rollback read it back and continue from
there.

In redo builds the model also keeps the memory at every advance. A
background process reads ``GEN`` after each advance, and when it has changed
that memory is stored as the image at the redo boundary into the new
generation. Sixteen such images are kept, and they survive a reset. A second
advance before the read completes is reported as an error, because the
boundary could then not be placed.

The DRAM monitor (``dv/tb/fj_dram_monitor.sv``) attributes every DRAM
transaction by the top two ID bits and checks the invariants below.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Logged before landing
     - An L2 write to a protected line is issued to DRAM only after a record
       for that line and the write's interval has an OKAY response, unless
       that interval is aborted
   * - L2 writes match
     - Every source-0 DRAM write matches an accepted legal L2 write to the
       same line, within two cycles
   * - Records
     - Five-beat INCR burst on a slot of the ring, CRC-32C correct, line
       inside a region, interval owed, sequence one above the previous,
       position next after the previous, at most one per line and interval.
       An old-line read error allows one skipped position and sequence
       number only when the model has its interval aborted, and only one
       in that interval. An error on a read whose data is discarded allows
       none. After a rollback both continue from the end of the retained
       part.
   * - Record count
     - At test end every unaborted interval since the start has exactly the
       records the model owes it
   * - Engine ranges
     - Undo writer inside the ring, trie walker inside the three slots,
       recovery writes inside the regions and only during a rollback
       quiesce; old-line reads inside the regions, replay reads inside the
       ring
   * - Same-line order
     - No L2 write to a line with another write or a read of it open, no
       L2 read or old-line read of a line with an L2 write open
   * - Ready
     - BREADY and RREADY high outside reset. The first cycle after reset is
       checked in the tests run with ``+STRICT_READY``.

Every channel that the design drives on its three AXI4 ports (L2 B and R,
DRAM and MRAM AW, W and AR) has a hold check (``dv/tb/fj_hold_check.sv``) in
every top-level test. Once a valid is presented without its ready, the valid
must stay high and the payload (ID, address, length, size and burst, or data,
strobes and last, or ID, data, response and last) must not change until the
transfer is taken. A valid must also be known outside reset. A wait that
spans a reset is not checked.

In the tests run with ``+STRICT_RESET`` the top level checks that every
valid, ready, quiesce and interrupt output is low from the second reset cycle
on. In the undo-only build every test checks that the MRAM port stays idle.

The MRAM checker (``dv/tests/redo_lib.svh``) decodes both superblock slots,
their chains, arenas, pool lines, tags, base images and free ring from the
MRAM store with its own CRC-32C, and watches the MRAM port. The redo tests
run the full decode after every superblock write that completes with OKAY
and at their end, and fail at their end when the checker compared no pool
line, made no one-copy check or made no pool account. Its checks are listed below.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Superblock
     - CRC, magic and version decide validity, and the higher valid
       sequence number is current. A valid superblock must also have zero
       reserved bits, the programmed regions, valid bits below the chain
       length only, node counts within the slot, and entry 0 full whenever
       the base image is not valid. The chain follows 10.13: hours, minutes
       and seconds in that order, at most two of each level, generations
       rising from entry to entry, equal first and last generation for a
       second, and merge counts that agree with the minute and hour entries
   * - Arena
     - Every node from the root to the counts has a good header CRC, node
       number and generation and good sector CRCs. The walk from the root
       checks level and prefix of each node, child numbers below the counts
       and used once, and leaf entries with zero upper bits, a pointer from
       1 to the pool size and a protected line. A full entry holds every
       protected line
   * - Pool and base lines
     - Tag CRC, line address and pointer of every pool line of every entry
       and of every line of the base area in use. No pool line appears in
       two entries of one slot
   * - One copy per line
     - Every pool line of entry e holds the line as the reference model had
       it at the boundary that ends entry e
   * - Recovery points
     - Every prefix of the current slot that is a recovery point (10.11)
       rebuilds every protected line equal to the image at its boundary, so
       a line missing from a trie is found
   * - Free and referenced
     - No pointer between head and limit of the current slot is referenced
       by either valid slot, and none of the older slot is referenced by
       that slot. No pointer is free twice. Ring lines that fail their CRC
       or hold a pointer out of range are skipped, as the allocator does
   * - Pool account
     - Every pool line from 1 to the pool size less one is exactly once
       either in a ring place from the head to the tail of the current
       slot or in a trie of its chain, so a leak and a double use both fail.
       A line is excused from the account only when the ring line that held
       it fails its check (10.6), after a power loss or a restore (10.12),
       or after a test corrupted another MRAM structure or had an MRAM read
       answered with an error (10.13.1, 10.13.2). A start superblock (10.4)
       ends every excuse
   * - Writes against references
     - No MRAM write starts on a pool line, tag, arena or base area that a
       valid slot references, no pool line is written again before the B of
       its previous write, and no ring-line write changes a place that a
       valid slot lists as free
   * - Superblock writes
     - Sixteen-beat bursts to 0x0000 or 0x1000 by the committer, one at a
       time. Every write has the number after the previous
       write's and goes to the other slot. After an error response it goes
       to the same slot, with the same contents unless three errors in a row
       ended the retries. The first write of a restore goes to the slot that
       does not hold the chosen superblock with S + 1 (S the higher valid
       sequence number before the restore), and the second to the chosen
       slot with S + 2
   * - Start (10.4)
     - Both slots valid with sequence numbers S + 1 and S + 2 in that order,
       empty chains, base not valid, head at (0, 0), tail and limit after
       the last pointer, ring lines holding 1 to the pool size less one in
       order with a good CRC, ``SB_SEQ`` of S + 2
   * - One pool write per line
     - At the superblock that adds an entry for T(g), every line of the
       entry has exactly one forward or copy (source 0 or 1 tag write) since
       the advance at which ``GEN`` became g + 1, into the pool line that the
       entry names, and no other line has one
   * - Stop (7.2)
     - No MRAM AW or AR valid rises later than the cycle after the access
       phase of the ``CTRL`` write

A test passes only when every check ran and none failed. Each test
prints one final line, ``TEST <name> PASS`` or ``TEST <name> FAIL: <reason>``,
and a watchdog (``+WATCHDOG``, 400,000 cycles by default) ends a hung test.

3 Tests
=======

Tests are selected with ``+TEST=<name>`` and seeded with ``+SEED=<n>``.
``+TRACE_LINE=<hex address>`` prints every L2 write, DRAM transaction, record
and snapshot that touches one line. The
default layout is one region at address 0, the ring at 0x10_0000 and the
metadata area at 0x20_0000 with the smallest slot that passes the check. In
MRAM the base images are at 0x10_0000, the arenas at 0x100_0000, the free
ring at 0x200_0000, the pool at 0x300_0000 and the tags at 0x380_0000, with
a pool of 3P + 1 lines, arenas of the smallest legal size and a ring of the
pool plus P places.
The tests are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - passthrough
     - Random legal traffic with the engine disabled
     - Read data, DRAM contents, no records
   * - smoke
     - Start, 64 protected and 16 unprotected writes, partial writes, reads
     - Records, counters 0 and 2, read data, DRAM contents
   * - reg_reset
     - Reads after reset of every register including the 16 counters and
       0x140 to 0x150, writes to RO registers and unlisted offsets, PSTRB,
       W1C
     - Reset values, PSLVERR with zero data, wait states, ``o_irq``, first
       cycle ready rule
   * - prog_errors
     - Every programming check including ``MRAM_LAYOUT`` (unaligned base,
       base image over a superblock slot, pool over an arena, pool past the
       top, arenas over the tags) and ``MRAM_TOO_SMALL`` (pool of 2P lines,
       arena one page short, ring short of the pool plus P), check order,
       commands while disabled, busy and out of range, configuration writes
       while enabled
     - ``PROG_ERR`` codes, ``CTRL.ENABLE``, events, interrupt
   * - fast_path
     - Logged lines rewritten one at a time through the engine and the
       direct harness, then 128 back-to-back lines
     - Added latency, throughput
   * - first_write_seq, first_write_page
     - 512 sequential first writes, or 64 writes each on a new page, at
       DRAM latency 40
     - First-write rate, one record each
   * - rollback_basic
     - Four intervals, rollbacks of depth 1, 2 and 3 with writes between
     - Snapshot compare, ``RETAINED``, ``GIN``, replay rate
   * - rollback_random
     - Six rounds of random writes, reads, hints and flushed dirty lines
       with random latency and backpressure, random depths including
       unavailable ones (seeds 1 to 3)
     - Snapshot compare, refusals
   * - hint_then_write
     - Hints, then writes to the same lines, then writes then hints
     - One record per line and interval, hint counter
   * - filter_evict_rewrite
     - Eight lines of one filter set written three times, then in a second
       interval
     - One record per line and interval, trie hits
   * - same_line_collisions
     - Writes, reads and hints to four lines with a checkpoint in flight
     - Read data, ordering monitor, snapshot compare
   * - illegal_bursts
     - FIXED, crossing, long, narrow and three-beat WRAP bursts
     - SLVERR, nothing written or logged
   * - ring_overflow, ring_wrap_drop
     - 900 lines in one interval, or 500 in each of two, on a 16-page ring
     - Events, interrupts, ``RETAINED``, refusal, rollback of depth 1
   * - axi_err_old_read, axi_err_record_write
     - One error response on the old-line read or the record write
     - ``UNDO_AXI_ERR`` detail, forced checkpoint, depth 2 refused
   * - record_corrupt
     - One bit or a 32-bit burst flipped in a record, then a rollback, four
       times, then a sample of eight: four single bits and four bursts of 2
       to 32 bits at seeded positions over the 640 bits of a record
     - ``RECORD_BAD`` with the CRC bit and the record address, interrupt.
       Full build: ``ROLLBACK_ESCALATE``. Undo-only build:
       ``ROLLBACK_REFUSED`` (detail 2), no recovery write, DRAM unchanged.
       Detected over injected after each rollback, single bits and bursts
       apart, and every one detected
   * - trie_corrupt
     - One bit flipped in every trie sector with entries, then rewrites,
       with the acknowledge of the forced checkpoint held. Then a sample of
       eight patterns (four single bits, four bursts of 2 to 32 bits at a
       seeded position), each flipped in every sector with entries written
       by one interval of first writes on 64 pages, and the same lines
       written again in the next interval
     - ``TRIE_LOST``, ``TRACKING_LOST`` until the forced checkpoint, which
       is a redo boundary (``GEN`` up by one, stamp 0), records for first
       writes after it, depth 2 refused and depth 1 restored. For each
       pattern ``TRIE_LOST``, interrupt 9 and the forced boundary, with
       detected over injected printed after each
   * - quiesce_timeout
     - Acknowledge held back past ``QUIESCE_TIMEOUT``
     - Event, interrupt, request held, advance once acknowledged
   * - freeze
     - Class 2 event with policy FREEZE, a write while frozen, UNFREEZE
     - ``STATUS.FROZEN``, write held, no advance
   * - error_intake_order
     - Two lines in one cycle twice, a masked line
     - Log order by class and line, counter 10
   * - error_during_rollback
     - Class 1 event with UNDO depth 3 during a depth-1 rollback, class 0
       event with IRQ during a depth-2 rollback
     - ``ROLLBACK_ABANDON``, final depth, snapshot compare
   * - deeper_undo_at_replay_end
     - Five intervals held, 32 first writes in the newest, ``CMD.ROLLBACK``
       of depth 1 and a class 1 event with policy UNDO of depth 3. A first
       case without the event gives the cycles of ``ROLLBACK_DONE`` and of
       the release after the first replay read. Then one case per cycle,
       with the event seen from 40 cycles before ``ROLLBACK_DONE`` to 24
       cycles after the release (full and undo-only builds)
     - ``ERR_INTAKE`` with the policy, ``ERR_EVENT``, counters 5 and 10. The
       request served under the same quiesce (one ``ROLLBACK_DONE`` of depth
       3, and a ``ROLLBACK_ABANDON`` of depth 1 only without a
       ``ROLLBACK_DONE`` of depth 1) or after the release (depth 1, then
       depth 3). It is never refused, because at least four intervals are
       held at every point of the rollback, and never lost. DRAM equal to the
       snapshot at the start of the third newest interval, ``GIN``,
       ``RETAINED``
   * - rollback_in_checkpoint
     - Four intervals, then ``CMD.CHECKPOINT`` with the acknowledge held
       by the L2 and ``CMD.ROLLBACK`` of depth 1 while its request is high,
       again with depth 3 after more writes
     - No refusal, the mode changes to ``ROLLBACK`` with the request high
       and the acknowledge low, one request fall and one advance (``GIN`` up
       by one), ``ROLLBACK_DONE`` with the depth and its interrupt,
       snapshot compare, ``RETAINED``
   * - cmd_after_rollback
     - From a fresh start each time, ``CMD.ROLLBACK`` of depth 1 followed at
       once by a second register write. ``CMD.CHECKPOINT`` (also one and two
       cycles later), ``CMD.RESTORE``, ``CMD.UNFREEZE``, ``CMD.ROLLBACK`` and
       ``CTRL.ENABLE`` = 0 (full and undo-only builds)
     - ``PROG_ERR`` of ``BUSY`` (or ``NOT_BUILT`` for the restore in the
       undo-only build) with its event and interrupt, the rollback alone
       carried out (one quiesce, one advance, ``ROLLBACK_DONE``), no restore
       event, ``CTRL.ENABLE`` 1, ``GIN``, DRAM contents
   * - reset_mid_traffic
     - Reset with traffic in flight, APB read and AXI write from the first
       cycle after
     - Outputs low in reset, APB without wait states, write accepted within
       256 cycles and not logged
   * - reset_one_cycle
     - Reset for one clock edge in first writes with random DRAM timing, and
       again a few cycles after ``CMD.CHECKPOINT`` with writes queued, each
       with an APB read of ``ID`` set up in the first cycle after it. Then a
       start, writes, a checkpoint and a depth-2 rollback (full and
       undo-only builds)
     - No design assertion, the ``ID`` read without wait states or error, a
       protected write accepted within 257 cycles and not logged, register
       reset values, one record per first write after the start, snapshot
       compare
   * - random_init
     - smoke from random (Verilator) or X (Icarus) initial state
     - Outputs known after reset, then as smoke
   * - undo_period
     - ``UNDO_PERIOD`` of 2,000 cycles and no ``CMD.CHECKPOINT``, writes in
       every interval, then a rollback of depth 3
     - Request 2,000 cycles (within 16) after each advance, ``GIN``,
       ``STAMP``, ``GEN``, snapshot compare
   * - redo_boundary
     - ``REDO_RATIO`` of 3, seven checkpoints, rollback of depth 3 across a
       boundary, one of depth 2, four more checkpoints, a depth-2 rollback,
       a rollback command of depth 4 and a depth-1 rollback. In redo builds
       the advance that the ratio makes a boundary is taken once
       ``REDO_STATUS`` [11:6] reads zero, because a redo job postpones it
     - ``STAMP`` back to 0 and ``GEN`` up by one every third advance, and
       at the next advance after a redo abort, ``RETAINED`` capped at 3,
       ``DEPTH_RANGE``, refusal, snapshot compare
   * - policy_redo_refused
     - Class 1 with policy REDO on line 2
     - ``ERR_INTAKE``, ``ROLLBACK_REFUSED`` (detail 4), ``ROLLBACK_FAILED``
       without ``ERR_EVENT``, no quiesce, ``GIN`` unchanged, later rollback
   * - intake_merge
     - All 16 lines at once (lines 0 to 14 class 3, line 15 class 0), then
       line 15 again with class 1 two cycles later
     - 16 log entries in service order, line 15 once with class 1,
       counter 10
   * - hint_reset
     - Reset with hints and writes in flight, a hint held valid through the
       reset, then a start and hints before writes
     - Hint ready low in reset, hint accepted within 256 cycles and not
       logged, one record per hinted line after the start
   * - stop_restart
     - ``CTRL.ENABLE`` 1, 0 with 200 writes in flight, 100 writes while
       stopped, 1 again once ``REDO_STATUS`` [11:6] reads zero
     - No record while stopped, DRAM contents, ``NOT_ENABLED``, new ``GIN``,
       ``RETAINED`` of 1, first record at the ring base, rollback
   * - stop_while_starting
     - ``CTRL.ENABLE`` = 0 written while ``STATUS.STARTING`` is set, every
       3 cycles from 4 to 60 cycles after the access phase of the start and
       at 14 steps over the rest of the start, each case from a stopped
       engine whose build slots and MRAM the case before has used (full and
       undo-only builds)
     - The stop refused with ``BUSY``, its event and interrupt, and the
       start carried on to ``START_DONE`` (section 4). A stop that is taken
       is counted as a failure and then held to 7.2: no MRAM AW or AR from
       the third cycle after its access phase, ``REDO_STATUS`` [11:6] never
       zero with a burst open, no ``REDO_ABORT`` or ``REDO_COMMIT``,
       ``CTRL`` and ``STATUS`` low, a new start (written at once in every
       other case, and once the MRAM port is quiet in the rest) refused only
       with ``BUSY`` while the busy bits are up, then ``STARTING``,
       ``START_DONE``, the start checks of 10.4 and a higher ``GIN``. After every start the same
       64 lines are written in its first interval, followed by a commit of
       the capture (full build) or a depth-2 rollback (undo-only build), with
       no ``TRIE_LOST``, the DRAM contents and the MRAM checks
   * - old_read_order
     - Logged line written again (W0) with its B held 200 cycles,
       checkpoint, then a first write of the new interval to the line
     - Record of the new interval holds W0, rollback restores W0
   * - old_read_after_advance
     - A region starting above line 0. A first write held behind a
       150-cycle L2 read of its line, ``CMD.CHECKPOINT`` before either
       finishes, then a depth-2 rollback (full and undo-only builds)
     - Every old-line read of the written line, the record of the old
       interval holds the start contents of the line, DRAM contents, the
       rollback restores the start contents
   * - filter_fill_advance
     - First write to a line at DRAM latency 200, checkpoint before its
       decision, two writes to the line in the new interval
     - No hit for the first of them, a hit for the second, one record per
       interval, the new record holds the first write
   * - hint_alone
     - One hint with no traffic behind it, 1,000 idle cycles, checkpoint
     - One record for the line, in the interval that accepted the hint
   * - stream_latency
     - 128 logged lines, then 600 paced INCR writes of one to four beats
       from the line start, each issued through the engine and the direct
       harness in the same cycle, DRAM latency 10
     - Added latency of every write at most 2 cycles, one record per line,
       DRAM contents
   * - hint_bound
     - Eight lone hints, then 24 hints among 640 first writes to other
       lines, DRAM latency 40 (full and undo-only builds)
     - Every hint recorded within the hint bound at latency 40
   * - trie_loss_deadlock
     - Regions of 40 and 24 pages, ``REDO_RATIO`` 4, ``UNDO_PERIOD``
       20,000, L2 traffic (one in eight a read) queued faster than the
       engine drains, so that 16 requests stay open. After 1,500 accepted
       writes one error response on a trie sector read, and a second one in
       the undo-only build (seeds 1 and 2, full and undo-only builds)
     - Forced boundary, ``TRIE_LOST``, ``TRACKING_LOST``, records and L2
       responses in each of four 5,000-cycle windows after every loss and,
       in the full build, in ten more of 10,000 cycles. In the full build,
       while the traffic goes on, the commit of the capture and the commit
       of the next generation, each within its bound from sections 9 and
       10.1 of the interface specification counted from the forced
       boundary. Every request answered once the traffic stops, then a
       commit in the full build, no ``QUIESCE_TIMEOUT``, DRAM contents

The undo-only part (``REDO_EN`` = 0) is a second build of the testbench. It
runs rollback_basic, record_corrupt, policy_redo_refused, hint_bound and
restore_refused_undo. old_read_order and
filter_fill_advance come from the counterexamples of the write-path model
(old-line read overtaking an older write, filter fill carrying an old tag).

The redo-path tests are listed below. Each starts with the checks of 10.4,
runs the MRAM checker after every superblock and at its end, and stops at
once when the start fails. Tests named ``redo_cr_*`` come from the
counterexamples of the commit and recovery model. Recovery from MRAM is not
in this release, so the decoder stands in for it: a case holds when the slot
that recovery would choose decodes to the memory of a boundary that is
still part of the run.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - redo_intervals
     - ``REDO_RATIO`` 4, six redo boundaries with random writes, partial
       writes and hints, lines of one generation written again early in the
       next, random DRAM and MRAM latency and backpressure
     - Checker after every commit, counters 11 to 14, ``REDO_COMMIT`` event
       and interrupt, no ``REDO_ABORT``, ``REDO_STATUS``, ``SB_SEQ`` and
       ``REDO_GEN`` against the decoded superblock
   * - redo_wb_reorder
     - DRAM model with ``set_reorder`` (spread 24), ``REDO_RATIO`` 3, bursts
       of 50 to 330 first writes to consecutive lines with a checkpoint
       after each, until three redo boundaries have passed (at most 60
       bursts, seeds 1 to 4)
     - A commit for every generation ended, no ``REDO_ABORT`` counted or
       logged and no interrupt, late DRAM writes seen, ``REDO_STATUS``,
       ``SB_SEQ`` and ``REDO_GEN`` against the decoded superblock, DRAM
       contents
   * - redo_first_write_seq, redo_first_write_page
     - 512 first writes in the forwarding window of the full capture at DRAM
       and MRAM latency 40, sequential or cycling over 64 pages so that no
       two writes in a row share a leaf
     - One line every 12 cycles in steady state and from the first AW, 512
       forwards, 512 records, DRAM contents, then a commit and the checker
   * - redo_copier_rate
     - Full capture of 64 pages copied at DRAM and MRAM latency 40
     - Source-1 MRAM traffic from the first AW to the last B, divided by the
       pool lines written, at most 8 cycles per line, and 4,096 copies
   * - redo_copier_page_race
     - Writes to the page the copier is on and the next, while it copies
     - Forwards and copies add up to the protected lines, every pool line
       holds the boundary image
   * - redo_mram_err_commit
     - Error response on the third arena write of a commit
     - ``REDO_ABORT`` (1) and interrupt, no commit, ``SB_SEQ`` unchanged,
       boundary forced at the next advance, the next checkpoint commits with
       the folded lines
   * - redo_reset_before_sb
     - Superblock AW held off after the arena writes, then a power loss
     - The previous superblock stays current and decodes to its boundary.
       A start on that MRAM numbers above it
   * - redo_sb_err
     - One superblock error with the data landed, then three errors with
       nothing landed
     - ``REDO_ABORT`` (7), retry at once to the same slot with the next
       number and the same contents, ``SB_SEQ`` of the retry. After three
       errors no superblock until the next commit or redo boundary, and the
       next one uses that slot
   * - redo_sb_err_exhausted
     - Pool of 2P + 1 lines, ``REDO_RATIO`` 2, ``CONSOL_RATIO`` 0x0202,
       every line written in every redo interval. Three superblock write
       errors in a row after the first commit that leaves fewer than P
       places between head and limit
     - Three ``REDO_ABORT`` (7), then with every MRAM write good a commit
       within eight redo intervals and another within eight more, the MRAM
       checks
   * - redo_exhaustion
     - Pool of 2P + 1 lines, ``REDO_RATIO`` 1, every line written in every
       generation
     - ``REDO_ABORT`` (2), ``POINT_LOST`` (2), ``BASE_APPLIED``, interrupt
       17, base valid, a later commit
   * - redo_ring_corrupt
     - One bit flipped in ring line 30 after the start
     - ``RING_LINE_BAD`` with its address, counter 15, none of its pointers
       referenced, no pointer free and referenced
   * - pool_bad_ring
     - Two regions of two pages (P = 256), a pool of 2P + 1 lines, a ring
       of 16 pages, ``UNDO_PERIOD`` 2,000 and ``REDO_RATIO`` 2, every line
       written once per redo interval. After the start one bit is flipped
       in each of ring lines 21, 24, 27 and 30, beyond the reach of the
       capture, so 60 pointers are lost and a checkpoint of nearly P lines
       meets the limit after every commit (seeds 1 to 3, and the build
       without the consolidator)
     - Every ``REDO_ABORT`` (2) followed by ``POINT_LOST`` (2) and
       ``BASE_APPLIED``, then by the commit of the generation it was in
       before the boundary after that one. No two exhaustion aborts without
       a commit between them, a commit for at least every second
       checkpoint, ``RING_LINE_BAD`` for the four lines only and no other
       event. At the end every pool pointer is free, held by the chain or
       in a corrupted ring line
   * - redo_rollback_cross
     - ``REDO_RATIO`` 4. A depth-4 rollback from the third interval of a
       generation with the previous checkpoint committed, and a depth-2
       rollback from its first interval with the checkpoint held open by
       slow MRAM, both across the redo boundary
     - No valid slot offers the crossed trie at the first replay write,
       ``REDO_ABORT`` (5) only in the open case, DRAM contents, later commits
   * - rollback_two_boundaries
     - ``REDO_RATIO`` 4 with advances by ``CMD.CHECKPOINT`` only. Eight
       lines written in the last interval of generation 1, writes in
       generation 2 up to stamp 3, a depth-3 rollback whose advance is the
       boundary into generation 3, then rollbacks of depth 4, 3 and 2,
       writes, a commit and a restore of position 0
     - ``RETAINED`` of 2 after the first rollback, depths 4 and 3 refused
       with no quiesce and no ``REDO_ABORT``, depth 2 carried out with
       ``REDO_ABORT`` (5), snapshot compare, the MRAM checks after the
       commit, restore checks
   * - redo_lost_trie
     - Read error on a trie sector fill in the first generation (current
       trie), then in a forwarding window (previous trie)
     - ``TRIE_LOST``, ``TRACKING_LOST`` until the forced checkpoint, ``GEN``
       up by one, ``REDO_ABORT`` (6) for the previous trie, next checkpoint
       full
   * - redo_base_apply
     - ``REDO_RATIO`` 1, five commits
     - Marked superblock before the first base-line write, ``BASE_APPLIED``
       with the generation of entry 0, base valid, chain of 4, ``REDO_GEN``
   * - redo_start_twice
     - Start, two commits, stop, start again, stop, corrupt the newer slot,
       start a third time, each start once ``REDO_STATUS`` [11:6] reads zero
     - Start checks each time, numbers above the old ones, then above the
       valid slot only
   * - redo_cr_drop_first
     - ``REDO_RATIO`` 4, B of the superblock of T(g) held 1,500 cycles,
       depth-4 rollback across the boundary into g+1 (``FIX_DROP_FIRST``)
     - Replay after that B, no valid slot offers T(g) at the first replay
       write
   * - redo_cr_drop_both
     - ``REDO_RATIO`` 4, depth-4 rollback that drops the only checkpoint,
       then the newer slot corrupted (``FIX_DROP_BOTH``)
     - Neither slot, nor the fall-back alone, offers the dropped trie
   * - redo_cr_cut_wait
     - ``CMD.RESTORE`` with the B of the first restore superblock held
       1,500 cycles (``FIX_CUT_WAIT``)
     - Quiesce up until that B, then the checks of the restore tests
   * - redo_cr_drain
     - MRAM latency 500, rollback of depth 4 while the copier runs
       (``FIX_DRAIN``)
     - ``REDO_ABORT`` (5), no pool line written again before its B, no
       write to a referenced line, later commit
   * - redo_cr_src_check
     - One bit flipped in a pool line of entry 0 before the chain reaches
       five (``FIX_SRC_CHECK``)
     - ``POINT_LOST`` (1) with the line address, ``BASE_APPLIED`` by the
       end of the same apply, the line in the next checkpoint
   * - redo_cr_ring_room
     - A ring of exactly the pool lines, then one of the pool plus P, and
       24 commits with applies so that the ring wraps (``FIX_RING_ROOM``)
     - ``MRAM_TOO_SMALL``, then no ring write over a free place of either
       slot
   * - redo_cr_mark_base
     - Power loss during a later apply, 32 base-line writes after its marked
       superblock, with the apply before it finished (``FIX_MARK_BASE``)
     - Marked superblock current with the base valid, and every recovery
       point of it, the base alone included, decodes to its boundary
   * - redo_stop
     - ``CTRL.ENABLE`` = 0 at the first copier write, at the first arena
       write of a commit and at the first base-line write of an apply, with
       MRAM latency of 300 or 600 cycles, then a start while the busy bits
       are high, and a start after they fall
     - No MRAM burst after the stop, ``REDO_STATUS`` [11:6] high until the
       last response, ``BUSY`` and ``CTRL.ENABLE`` 0 for the early start,
       superblocks unchanged, no ``REDO_ABORT`` and no commit, the current
       slot (the marked one for the apply) decodes to its boundary, start
       checks of 10.4 for the late start
   * - redo_stop_copying
     - Four rounds, each from its own start, 64 pages, ``REDO_RATIO`` 2.
       ``CTRL.ENABLE`` = 0 from 20 to 15,000 cycles after the first pool
       write of the copier on the full capture, in two rounds with 64
       first writes under way
     - Copier running at the stop, ``REDO_STATUS`` [11:6] low within
       50,000 cycles with no MRAM burst open, no abort, commit or
       ``REDO_ABORT``, both superblock slots unchanged, DRAM contents, a
       commit after the last start
   * - redo_stop_forwards
     - Six rounds, 16 pages, ``REDO_RATIO`` 2. 64 first writes in the
       forwarding window of the full capture, with ``CTRL.ENABLE`` = 0
       written 200 to 400 cycles into them
     - Forwards before the stop, no MRAM AW or AR from the third cycle
       after the access phase of the stop, ``REDO_STATUS`` [11:6] never
       zero with a burst open, DRAM contents, a commit after a new start
   * - redo_commit_in_stop
     - Superblock B of the second commit held 600 cycles, with
       ``CTRL.ENABLE`` = 0 written while it is open. Then from a new start
       the same held superblock, one first write, one bit flipped in the
       newest record and a depth-1 rollback
     - The superblock completes, ``REDO_COMMIT`` with its generation and
       number, interrupt and counter 13. After the stop ``SB_SEQ`` naming
       it, ``o_irq`` high and no ``REDO_ABORT``. After the rollback
       ``RECORD_BAD``, ``ROLLBACK_ESCALATE``, the superblock completed
       inside the rollback quiesce and chosen, restore checks
   * - redo_checker_selftest
     - No start. A one-page image of generation 4 written into MRAM by the
       testbench (trie, pool lines, tags, free ring, two superblocks), then
       faults planted one at a time: a pool bit, a changed memory line, a
       referenced line among the free places, a leaf header bit, a leaked
       pool line, a line both free and referenced, second and missing
       copies, and superblock writes out of order
     - The clean image decodes to one point with no checker error, every
       planted fault is reported, and the restored image is clean again

The tests below exercise the connected path where requests of the write
path, the copier and the aborts meet. The DRAM model takes a read latency
per address range for them, and a copier line read is a DRAM read by
source 3 with ID bit 5 set to a protected line.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - redo_cr4_order
     - 256 lines of T(g) over 16 pages. After the boundary into g+1 every
       read of the interior nodes of the three build slots takes 300 cycles
       and every other read 10. While the copier runs, each new copier line
       read is followed by first writes to the next three lines of T(g)
       above it
     - Slow interior reads seen, every written line traced to a forward or
       a copy, copies and forwards add up to T(g), every pool line of the
       entry of T(g) equals the snapshot at the boundary into g+1
   * - redo_cr8_spec_err
     - Eight lines of one filter set written, then written again in the
       same interval with SLVERR on the first old-line read
     - One error response given, a trie hit, no new record and no skipped
       record position, ``STATUS.ABORTED`` low, ``RETAINED`` as modelled,
       no ``REDO_ABORT`` or ``TRIE_LOST``, no interrupt but
       ``REDO_COMMIT``, the generation committed, one ``UNDO_AXI_ERR``
       with detail 2 and the address of the line read
   * - redo_rollback_claims
     - Copier on a T(g) of 512 lines with copier line reads at 400 cycles,
       L2 writes to lines whose claim reads are open, then a depth-1
       rollback, twice
     - Writes still held at the rollback, rollback done, DRAM equal to the
       snapshot of the target, no ``REDO_ABORT``, T(g) committed
   * - redo_abort_claims
     - As above, with an error response on the fifth copier pool write
     - ``REDO_ABORT`` (1) and interrupt, no commit, T(g) not in the chain,
       DRAM contents, boundary forced at the next advance, the next
       checkpoint commits
   * - redo_first_write_copier
     - 512 sequential first writes in pages 56 to 63, then 512 to a new
       page each over pages 24 to 55, while the copier copies the full
       capture of 64 pages from page 0, DRAM and MRAM latency 40. The
       writes stay off the lines the copier claims, because a write to a
       claimed line waits for the claim's read (10.10)
     - One line every 12 cycles in steady state and from the first AW,
       copier running through all 512 writes, 512 records each
   * - redo_first_write_capture
     - The same two runs, each right after its own start while the full
       capture runs
     - As above, with the capture running through all 512 writes
   * - redo_fast_path_bg
     - The measurements of fast_path on logged lines while the copier runs,
       then, after the next boundary and copy, while the retired build slot
       is formatted
     - At most 2 added cycles and one line every 4 cycles, copier running at
       the end, empty sectors written during the measurement, no records
   * - redo_fast_path_wb
     - Streams of 256 back-to-back full-line writes to logged lines at DRAM
       and MRAM latency 20, first with the redo path idle, then while the
       copier copies the full capture and the walker writes the trie back,
       until the capture commits
     - At most 4 cycles per line (DRAM AW to AW) in every stream that meets
       walker writes, printed as a figure, no records, the capture
       committed, DRAM contents
   * - redo_write_stream
     - One region of 64 pages, ``UNDO_PERIOD`` 2,000 and ``REDO_RATIO`` 2.
       Once the start's capture has committed with the L2 idle, the L2
       keeps full-line writes queued for 300,000 cycles, so that an AW is
       on offer in every cycle outside the quiesce handshakes. Seeds 1 and
       2 write 16 lines in turn at DRAM and MRAM latency 20, one line in
       every fourth page for seed 1 and random lines for seed 2. Seed 3
       (``+STREAM_FIRST``) writes 384 lines in turn, a new page for each
       write, at DRAM latency 40, so that every write is a first write.
       The default pool of 3P + 1 lines leaves no room for exhaustion with
       tries of that size
     - AWVALID high outside the handshakes, every quiesce request
       ``UNDO_PERIOD`` after the previous advance and every advance within
       8 cycles of its acknowledge. GIN, STAMP and GEN after each advance,
       STAMP below 127. Redo commits at most the slot format bound, three
       periods and the read bounds of 10.1 for a trie of the whole set
       apart, with a test allowance of 4,000 cycles, and boundaries within
       that time and one more period. The accepted write rate within the
       background share (printed as a figure), every B response OKAY, no
       ``REDO_ABORT``, one ``REDO_COMMIT`` entry per commit, and for seed
       3 one record per write. After the stream a commit, DRAM contents
       and the MRAM checks
   * - redo_corrupt_sample
     - Pool of 6P + 1 lines. Chain of three commits, then nine restores,
       each after one fault: a single bit, then bursts of 2 to 32 bits
       (fixed seed), in turn in the current superblock, a leaf of the
       newest entry and the tag of one of its lines. A commit follows each
       restore
     - The testbench decoder sees each fault, ``RESTORE_STATUS`` shows the
       fall-back (other slot, or a valid prefix one shorter), the checks of
       the restore tests pass, and detected over injected is printed per
       structure (superblock, MRAM node, line tag) after every sample and
       as a figure at the end
   * - redo_corrupt_ring_sample
     - Pool of 5P + 1 lines. Eight free-ring lines corrupted three to a
       round, each 3, 8 or 13 ring lines past the head: four single bits,
       then four bursts of 2 to 32 bits at seeded positions over the 512
       bits. Each round writes every protected line and commits
     - One ``RING_LINE_BAD`` with the address of each corrupt line,
       counter 15 up by the lines corrupted, none of their pointers
       referenced, the head past them, the MRAM checks after each commit,
       detected over injected printed after each round
   * - redo_abort_forward
     - ``REDO_RATIO`` 2, 4 pages. Three rounds in which every protected line
       is written in g and then written again in g+1, with an error
       response on a forward's pool write at a seeded place (forward 1 to
       224) so that the abort lands while first writes are still issued.
       Then two rounds, each after a start with a pool of 2P + 1 + x lines
       (x from 8 to 223, seeded), in which the third checkpoint meets
       exhaustion after x forwards of the same stream. The copier is held
       back, so only forwards take pool lines. Every start uses a ring of
       4P + 1 places. The writes accepted between the abort's interrupt and
       the window closing (``REDO_STATUS`` [6] polled) are printed, and at
       least one abort must land among them
     - ``REDO_ABORT`` (1 or 2) and interrupt 13, no ``INTERVAL_ABORTED``,
       ``TRACKING_LOST`` or ``REDO_COMMIT``, counter 14 up by one and 13
       unchanged, ``SB_SEQ`` unchanged (write error), ``STATUS.ABORTED``
       low, ``RETAINED``, window, copy and commit bits of ``REDO_STATUS``
       low, aborted generation not in the chain, DRAM contents. Exhaustion
       also ``POINT_LOST`` (2), ``BASE_APPLIED``, interrupt 17 and the base
       valid. The next advance is a redo boundary and that checkpoint
       commits. From each boundary the pool lines between the committed
       head and the tail are ranked in ring order, and every forward or
       copy write must go to a ranked line, at most once per checkpoint
       (data and tag), and none after the abort has closed the window.
       The committed entry holds exactly the first lines in ring order.
       The MRAM checks (free or referenced, pool account) run after each
       abort and commit
   * - redo_abort_overrun
     - ``REDO_RATIO`` 2, 4 pages, every line written in g, MRAM latency
       6,000 from the boundary into g+1, then back-to-back
       ``CMD.CHECKPOINT`` until the abort
     - ``GEN`` held while T(g) is open, the abort with the stamp at 127,
       ``REDO_ABORT`` (4) and interrupt 13, counter 14 up by one and 13
       unchanged, ``SB_SEQ`` unchanged, ``STATUS.ABORTED`` low, T(g) not in
       the chain, DRAM contents, the boundary into g+2 with stamp 0, and
       the next commit holding every line
   * - redo_abort_commit_check
     - ``REDO_RATIO`` 2, 64 lines written in g, MRAM latency 6,000. Once
       the copier has issued its 64 pool writes and the trie port is
       quiet, one bit flipped in every build-slot sector of T(g) that was
       written with entries
     - ``REDO_ABORT`` (3) and interrupt 13, no ``TRIE_LOST``, the checks
       of redo_abort_overrun after an abort, the boundary at the next
       advance, and the next checkpoint full and committed
   * - reset_mid_restore
     - Chain of two commits, ``CMD.RESTORE`` of position 1 while enabled,
       reset (6 cycles) after a seeded number of lines of the apply pass, before
       any restore superblock, then ``CMD.RESTORE`` while disabled
       (``+STRICT_RESET``)
     - The reset checks below, the MRAM checks, then the checks of the
       restore tests and a commit after the restore
   * - reset_mid_copy
     - Chain of two commits, every protected line written, the reset (6
       cycles) while the copier copies T(g) with L2 writes and hints in
       flight, then ``CMD.RESTORE`` while disabled (``+STRICT_RESET``)
     - The reset checks below, both superblocks as before and decoding
       with a point (10.9), the newest point chosen, the checks of the
       restore tests and a commit after the restore

The two reset tests above check after the reset that every valid, ready,
quiesce and interrupt output was low from the second reset cycle, that an
APB read of ``ID`` in the first cycle after it completes without wait
states, that an L2 write to a protected line presented from that cycle is
accepted within 256 cycles and not logged, that every register with a
fixed reset value holds it (control, status, interrupts, periods,
policies, layout, counters, redo and restore status), that the
superblock slots are unchanged and that a rollback command is refused with
``NOT_ENABLED``. With reset_mid_traffic, hint_reset,
random_init and reg_reset this covers each rule of the reset section
(7.1): outputs in reset, register values, the first-cycle APB access, the
256-cycle limit of the L2 and hint ports, unlogged writes after the reset,
no checkpoint held, and MRAM and DRAM kept, which the restores after the
reset rely on. The outputs are checked from the second reset cycle,
because a synchronous reset takes effect at the first clock edge that
samples it.

The restore tests run ``CMD.RESTORE``, a REDO policy or an escalated undo
rollback against MRAM built by the engine itself. Before each restore the
testbench decodes both slots with its own validate pass (10.12) and chooses
the recovery point, so the expected values come from the decoder and the
reference model's image at the chosen boundary. Every restore that finds a
point is checked as follows:

* ``RESTORE_DONE`` with the prefix length and the chosen sequence number,
  ``RESTORE_OTHER`` exactly when the other slot gives a point, interrupt 14
  and ``STATUS.RESTORE`` seen during the restore. ``RESTORE_STATUS`` and
  ``RESTORE_SEQ_LO`` give the decoder's slot, prefix, chain length, valid
  prefix, other point and position.
* Every protected line equal to the image at the chosen boundary, every
  other line of the data window unchanged, the three build slots formatted.
* Two superblock writes, the first with S + 1 to the slot that does not
  hold the chosen superblock and the second with S + 2 to the chosen slot,
  both holding the chosen prefix and the chosen free list (decoded from the
  write data). Consolidation steps or an apply of the restored chain may
  follow them, so ``SB_SEQ`` and ``REDO_STATUS`` are compared, once the
  MRAM writes have stopped, with the newest superblock written without
  error.
* ``GEN`` one more than the larger of ``GEN`` before the release (one after
  a restore written while disabled, because of its start) and the last
  generation of the chosen prefix.
* No pool line of a dropped entry free in either slot, the full MRAM check,
  and a commit of new traffic after the restore.

A restore without a point must log ``RESTORE_FAILED`` (detail 1), show
state 3 with detail 1 in ``RESTORE_STATUS``, write no superblock and leave
DRAM unchanged. The tests are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - restore_power_loss
     - Random traffic and commits with random DRAM, L2 and MRAM timing, then
       a power loss in traffic, after a boundary or in the arena writes of a
       commit (seeds 1 to 3 take each kind once), then ``CMD.RESTORE`` while
       disabled
     - Newest point taken, restore checks, commit after it
   * - restore_loss_rounds
     - Five rounds of one or two commits, a power loss of a random kind and
       a restore while disabled, each round going on from the restored
       memory (seeds 1 to 6)
     - Restore checks in every round
   * - restore_loss_before_sb
     - Superblock AW held after the arena writes of a commit, power loss
     - The superblock before the lost one is current and chosen
   * - restore_corrupt_node, restore_corrupt_tag, restore_corrupt_sb,
       restore_corrupt_ring
     - One bit flipped in a leaf or a line tag of the newest entry, in the
       current superblock or in a free-ring line after the head, with a
       power loss for the node and the ring line
     - Valid prefix one shorter and the point before it chosen, or the older
       slot chosen. A bad ring line changes no choice and is skipped with
       ``RING_LINE_BAD`` and counter 15 after the restore. With both slots
       corrupt the restore fails
   * - restore_corrupt_hour
     - One second per minute and three minutes per hour, commits until the
       last step of a commit merges the previous minute into the current
       hour, then one bit flipped in a leaf of the merged hour
     - Valid prefix ending before the hour, the intact older slot chosen
       with its whole chain
   * - restore_position
     - Position 1, then position 15
     - The point one entry shorter, then no point
   * - restore_failed_enabled
     - Chain of two commits, ``CMD.RESTORE`` of position 7 while enabled,
       then a class 1 event with policy REDO and depth 9
     - After each failure ``RESTORE_FAILED`` (1), ``REDO_STATUS``,
       ``REDO_GEN`` and ``SB_SEQ`` unchanged, ``CTRL.ENABLE`` 1, then two
       checkpoints that each commit within four redo intervals and add to
       the kept chain
   * - restore_short_prefix
     - Pool of 3P + 1 lines, ``CONSOL_RATIO`` 0x0202, every line written
       for each commit until the base is valid with a chain of two, then
       ``CMD.RESTORE`` of a position equal to the chain length and twelve
       checkpoints with every line written
     - ``RESTORE_DONE`` with prefix 0, the recovery point in DRAM, restore
       checks without the one on lines of dropped entries (10.12 returns
       them), each checkpoint committed within three redo intervals, the
       MRAM checks
   * - restore_escalate
     - One record of the newest interval corrupted, depth-1 rollback
     - ``RECORD_BAD``, ``ROLLBACK_ESCALATE``, no ``ROLLBACK_DONE``, restore
       of position 0 under the same quiesce
   * - restore_policy_redo
     - Class 1 event with policy REDO and depth 1
     - ``ERR_INTAKE``, no refusal, restore of position 1
   * - restore_error_during
     - A class 2 REDO request of depth 1 during a restore of position 0, and
       a class 0 IRQ event during another restore
     - The deeper restore taken, then ``ERR_EVENT`` with the restore
       finished normally
   * - deeper_redo_at_restore_end
     - Chain of three commits, class 2 policy REDO of position 1 and
       ``CMD.RESTORE`` of position 0. A first case without the event gives
       the cycles of the B of the second restore superblock (the
       ``RESTORE_DONE`` event), of the interrupt and of the release after
       the AW of the first restore superblock. The event is then seen at
       every cycle from 8 before to 4 after that B, at two points between,
       and from 8 before the interrupt to 4 after the release. Each case
       ends with a commit of new traffic
     - ``ERR_INTAKE``, no refusal and no ``RESTORE_FAILED``. The newest
       ``RESTORE_DONE`` with the prefix of position 1 and the sequence
       number of the chosen superblock or of one written since, at most two
       restores, protected lines equal to the point of position 1 and the
       other lines unchanged, build slots formatted, ``RESTORE_STATUS``,
       ``GEN`` after one or two releases, the newest superblock holding the
       prefix, the MRAM checks
   * - undo_req_after_restore
     - Chain of two commits, class 2 policy UNDO of depth 1, MRAM latency 60.
       ``CMD.RESTORE`` of position 0 while enabled, and a class 2 event once
       the restore has issued eight MRAM reads
     - No quiesce after the release of the restore, ``ERR_INTAKE``,
       ``ROLLBACK_REFUSED`` (1) and interrupt ``ROLLBACK_FAILED``, no
       ``ROLLBACK_DONE``, restore checks
   * - restore_during_rollback
     - Class 1 event with policy REDO while a depth-1 rollback of 192 lines
       replays at DRAM latency 200
     - ``ROLLBACK_ABANDON`` (1), no ``ROLLBACK_DONE``, restore of position 0
       under the same quiesce
   * - redo_req_in_rollback_drain
     - Chain of two commits, class 0 policy REDO. A depth-1 rollback with 16
       of 120 first writes open at DRAM latency 60 to 90 and no new L2
       request, and a class 0 event 0 to 60 cycles after the rollback
       quiesce rises (seeds 1 and 2)
     - No replay read or write-back before the event, ``ERR_INTAKE``,
       ``ROLLBACK_ABANDON`` (1), no ``ROLLBACK_DONE`` or
       ``ROLLBACK_REFUSED``, restore checks, the queued writes after the
       release
   * - restore_apply_cut
     - Power loss after 32 base-line writes of the first apply (fourth commit
       at one second per minute and one minute per hour, fifth without the
       consolidator), then a restore while disabled
     - Marked superblock current, restore checks
   * - restore_apply_bad_src
     - One bit flipped in the pool line of entry 0 that the first apply
       reads, one more commit, then a restore
     - ``BASE_APPLIED``, ``POINT_LOST`` (1) with the line address, the line
       in the next checkpoint, restore checks against the choice of the
       decoder
   * - redo_consol_many
     - ``REDO_RATIO`` 1 with one second per minute and two minutes per hour,
       14 commits, then restores of positions 1 and 0 (also without the
       consolidator, where the fifth commit applies)
     - Checker after every superblock, registers after every commit, a base
       apply, restore checks
   * - restore_refused_undo
     - Undo-only build: ``CMD.RESTORE`` while enabled and disabled, policy
       REDO
     - ``NOT_BUILT``, ``ROLLBACK_REFUSED`` (4), no quiesce
   * - restore_line_failed
     - Chain of two commits, every protected line written again, then
       ``CMD.RESTORE`` of position 0. After the first line of the apply
       pass, one bit flipped in the pool line of the highest line of the
       newest entry
     - ``RESTORE_FAILED`` (2) with the line address, ``RESTORE_STATUS``
       failed with detail 2, interrupt 15 without 14, quiesce released, no
       superblock written. Entries are applied oldest first, so the failed
       line holds the copy of the older entry, every other line of the
       newest entry the point or that older copy, and every other line the
       point. Unprotected lines unchanged, superblocks still decoding with a
       point, DRAM contents after later writes
   * - redo_consol_merged_lost
     - Two commits at the reset ``CONSOL_RATIO``, one bit flipped in the
       last interior node of the newest second, then a third commit, whose
       first step merges that second into the current minute
     - ``POINT_LOST`` (3) at address 0, interrupt 17, the merged entry in
       the newest superblock with its root header CRC inverted, the next
       checkpoint full with every line equal to the memory at its boundary
   * - merge_root_loss
     - Two regions of four pages (P = 512), a pool of 3P + 1 lines,
       ``REDO_RATIO`` 2, ``UNDO_PERIOD`` 2500, ``CONSOL_RATIO`` 0x0202 and
       random traffic on 200 protected lines. One bit is flipped in the root
       header of the full minute of the first two generations and in that
       of the one-second minute four generations later, before the merges
       that read them, and the pool then runs short (seeds 1 to 3)
     - The merged hour and minute with their roots marked, no gap between
       commits longer than 224,924 cycles within the 304,924 cycles after
       the second flip, two commits after the first ``REDO_ABORT``, and at
       the end every pool line free between head and tail or held by the
       current chain exactly once, except those below the two corrupted
       roots
   * - restore_return_read_err
     - ``REDO_RATIO`` 2, ``UNDO_PERIOD`` 2500, ``CONSOL_RATIO`` 0x0201 and
       random traffic with random DRAM, MRAM and L2 timing until a boundary
       finds an hour, a minute and a second. The first line of the second's root then answers reads with
       SLVERR through ``CMD.RESTORE`` of position 0 while enabled and the
       return of the dropped second, and reads correctly afterwards (seeds 1
       to 3)
     - ``RESTORE_DONE`` with the prefix before the second, restore checks,
       the two return superblocks with the restored chain and the chosen
       free list. Then a merge superblock and at least two commits after it,
       ``SB_SEQ`` and ``GEN`` rising, no ``REDO_ABORT`` entry, count or
       interrupt, the MRAM checks and the DRAM window
   * - pool_restore_audit
     - Pool of 10P + 1 lines and MRAM latency of 100 to 200 cycles while
       the returns run, with the engine started again for each of four
       cases. A failed ``CMD.RESTORE`` (position 7) after one of the first
       three ring-line writes of the first merge, or without the
       consolidator of step 3 of the first apply, before the superblock that
       publishes them. A restore that keeps entry 0 alone, then a second
       restore of position 0, or a failed one of position 7, after one of
       the first three ring-line writes of its returns. A depth-4 rollback
       at ``REDO_RATIO`` 4 that drops T(g) and meets a corrupt record, so
       that it escalates to a restore before T(g) is folded. Seeds 1 to 3,
       and 1 and 2 without the consolidator
     - The events, ``RESTORE_STATUS`` and memory of each restore, the drop
       superblocks in both slots, and the command ahead of the superblock
       that publishes the returns. After three further commits, every pool
       line from 1 to ``MRAM_POOL_LINES`` - 1 exactly once in the current
       superblock, either in a ring place from the head to the tail or in a
       valid leaf entry of its chain. A line found nowhere is lost and one
       found twice is in double use
   * - apply_read_err
     - Build without the consolidator, ``REDO_RATIO`` 1, four commits. The
       reads of the pool line of entry 0 that holds a random line (seed 1),
       or of a random leaf of entry 0 (seed 2, ``+APPLY_ERR_LEAF``), answer
       SLVERR from before the fifth boundary until the apply of entry 0 has
       ended. Then two commits with writes to other lines
     - No ``REDO_ABORT`` entry, count or interrupt and no MRAM write error,
       the marked superblock, ``BASE_APPLIED`` with the generation of entry
       0, the superblock after the apply (base valid with that generation,
       chain of 4, mark clear), ``REDO_STATUS`` and ``REDO_GEN``. The log
       since the fifth boundary holds one ``REDO_COMMIT``, one
       ``BASE_APPLIED`` and one ``POINT_LOST`` (1) with the line address
       for each line under the source, counted by serial number where the
       64 lines of a leaf overrun the log. Interrupt 17, the pool line of a
       lost line back in the free list, or those below the leaf kept out of
       it, every lost line in the next checkpoint, and the MRAM checks with
       the pool accounts strict
   * - mixed_random
     - 24 events drawn at random, each after a phase of random reads,
       writes, hints and same-line runs with random DRAM, MRAM and L2
       timing, ``REDO_RATIO`` 1 to 4 and a random ``UNDO_PERIOD``: an error
       line with a random policy (LOG, IRQ or UNDO of a random depth, or the
       line masked), an error response on an old-line read or a record
       write, on a pool-line write or on a superblock write, a power loss
       and a restore, and a reset in traffic followed by a start or a
       restore. Seeds 1 to 4, and seed 1 on the undo-only build with the
       undo events alone
     - After each event the DRAM window against the model, ``GIN``,
       ``STATUS``, counters 5, 6 and 10, every error log entry and interrupt
       bit against the events drawn, the MRAM checker, and every pool line
       free or referenced exactly once in the current superblock (lines of
       entries that a restore dropped excepted). A forced checkpoint after an
       undo error, a new commit after a redo abort, the restore checks, and
       after a reset the lines without a write in flight unchanged and an
       APB read and L2 write from the first cycle. After an old-line read
       error ``REDO_ABORT`` (1) is required when the line is valid in T(g)
       and its first write comes before the copier starts, allowed while the
       copier walks T(g) or where the model does not know the lines of T(g)
       (a fold, rollback or restore in the last two generations, or a write
       released unlogged), and refused when ``REDO_STATUS`` shows the
       forwarding window closed, the line was logged since the boundary or
       T(g) does not hold it

Of the binding decisions of the same model, ``DEC_LINE_CRC`` is covered by
redo_cr_src_check, ``DEC_FOLD_ALL`` by redo_lost_trie and ``DEC_LATE_FREE``
by the free and referenced check, which runs in every redo test with the
one-pool-write check.

4 Performance figures
=====================

The tests print each figure on a line that starts with ``FIGURE`` and fail
when a target is missed. The targets and their measurement are given below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Test
     - Measurement
     - Target
   * - Added write latency
     - fast_path
     - Worst AW-to-B difference against the direct harness, DRAM latency 10
     - 2 cycles
   * - Logged-write throughput
     - fast_path
     - Spacing of B handshakes over 128 full-line writes
     - 4 cycles per line
   * - First writes
     - first_write_seq, first_write_page
     - Spacing of B handshakes over 512 sequential lines or 64 new pages
       (the figure from the first AW is printed too)
     - 12 cycles per line
   * - First writes in the forwarding window
     - redo_first_write_seq, redo_first_write_page
     - Spacing of B handshakes over 512 lines, and from the first AW
     - 12 cycles per line
   * - First writes with the copier or the capture running
     - redo_first_write_copier, redo_first_write_capture
     - Spacing of B handshakes over 512 lines, sequential and a new page
       each, and from the first AW, counted over the writes completed while
       the job runs
     - 12 cycles per line
   * - Fast path with background jobs
     - redo_fast_path_bg
     - As fast_path, while the copier runs and while a slot is formatted
     - 2 cycles, 4 cycles per line
   * - Write stream with the redo path running
     - redo_write_stream
     - Cycles outside the quiesce handshakes divided by the writes accepted
       over the stream
     - 4 cycles per logged write and 12 per first write, each divided by
       the share of the DRAM channels left to the write path
   * - Copier
     - redo_copier_rate
     - First source-1 MRAM AW to the last source-1 B, divided by the pool
       lines written
     - 8 cycles per line
   * - Undo replay
     - rollback_basic, rollback_random
     - First recovery read to last recovery B, divided by the lines written
       back
     - 10 cycles per line

5 Running
=========

``dv/run_tests.py`` runs every line of ``dv/tests.list``. A top-level line
gives the test name, the simulators, the seed, optional plusargs and an
optional ``known_fail:`` reason. The token ``build=undo`` selects the
undo-only build (``-GREDO_EN=0`` on Verilator, ``-Ptb_top.REDO_EN=0`` on
Icarus), in which ``tb_top`` passes ``REDO_EN`` = 0 and ``CONSOLIDATOR_EN`` =
0 to the design, and ``build=noconsol`` the build without the consolidator
(``CONSOLIDATOR_EN`` = 0). Each pair of simulator and build is built
once and shared by its tests. A line of the form ``unit <name> <command>`` is
run as a shell command from the repository root, with ``BUILD`` replaced by
a folder of its own. It passes when the command exits with 0 and counts in the
same totals. The trie unit test has three lines, one for its two Verilator
runs and one for each Icarus run, so that each simulator is reported and the
long Icarus runs can be scheduled apart.

A line with a ``known_fail:`` reason must also carry ``expect=REGEX``, a
pattern without spaces. When such a line fails, the runner collects every
failing check of its run (the lines with ``ERROR``, ``Assertion failed``,
``%Error``, a watchdog or a timeout, from the output and from the part logs
that a unit script names), leaving out the lines that only repeat one, such
as the final verdict. The run counts as known-fail only if every one of those
lines matches the pattern. Any other failing check, a run with no failing
check found and a run stopped at its time limit count as failed.

Jobs start in order of the processor time expected from their start to the
end of the last job that waits for them, longest first. A build counts with
its longest run, so that it starts ahead of shorter jobs and the short
Verilator runs fill the end of the run. On 2 cores the Icarus run of the trie
unit test with redo starts at once beside the full build. The expected times
are a fixed table in ``dv/run_tests.py`` and only decide the order.

The options are listed below.

.. list-table::
   :header-rows: 1

   * - Option
     - Meaning
   * - ``--sim``
     - ``verilator``, ``icarus`` or ``both`` (default)
   * - ``--filter``
     - Regular expression on test and unit names
   * - ``-j``
     - Parallel jobs, also passed to the Verilator C++ build (default 2)
   * - ``--build``
     - Build and log folder
   * - ``--list``
     - Test list
   * - ``--timeout``
     - Processor seconds per top-level run (default 600), so that a loaded
       machine does not cut a run short. Four times as many wall seconds
       stop a stalled run.
   * - ``--unit-timeout``
     - Seconds per unit line (default 3600), because a unit script builds
       and runs both simulators, and the Icarus run of the trie unit test
       with redo takes about 21 minutes of processor time
   * - ``--no-unit``
     - Skip the unit lines
   * - ``--no-dut``
     - Wire the L2 master straight to DRAM to check the models alone

A missing final line, a crash or a timeout counts as a failure. Known
failures are counted apart on the line before the last. The last line is
``N passed, N failed``, and the exit code is not zero when a test without a
marker failed, a build failed or nothing ran.

Icarus builds the design without ``FJ_ASSERT`` because it rejects the
design's concurrent assertions, and runs a smaller subset of the list because
it is slow on the full design. Each test body runs from its own ``initial``
block, so Verilator generates one coroutine per test and can split the C++
into many files. The test sequences inline every library task they call and
make up 138 of the 159 MB of C++ of the full build, so a Verilator build
compiles only the dispatch blocks of the tests it runs. The runner copies
``dv/tests`` into the build folder without the other dispatch blocks and
names that copy as the include folder. A test body is never changed, and a
test whose dispatch block is not found makes the runner fall back to the
complete folder.

The C++ levels of the Verilator builds are given in the table below. The
test sequences are compiled at ``-O0`` in every build, because they take
little of the run time. ``FJ_MODEL_OPT`` overrides the model level for a
quicker debugging build, and ``make mutants`` sets it to ``-O0``.

.. list-table::
   :header-rows: 1

   * - Build
     - Model files
     - Reason
   * - ``full``
     - ``-O1``
     - Carries the long redo and random tests
   * - ``noconsol``
     - ``-O1``
     - Carries long redo and restore tests, which run about three times as
       fast as at ``-O0``
   * - ``undo``
     - ``-O0``
     - Five short tests, which do not repay an optimized model

Every model file goes through the compiler wrapper ``dv/model_compile.py``,
which adds ``-fno-exceptions``. Neither Verilator's output nor its headers
throw or catch, and at ``-O0`` the exception tables cost about a seventh of
the compile time of a large test sequence (section 5.2). The objects of the
Verilator runtime library keep their usual flags and are compiled once per
run.

The unit scripts compile their Verilator builds through the same wrapper,
at ``-O0`` unless ``FJ_COMPILE_OPT`` set before the runner gives another
level. Each unit testbench runs its tests from one ``initial`` block whose
tasks Verilator inlines at every call, so most of its C++ is one large
function. The trie, copier and commit scripts unroll loops four deep
(``--unroll-count 4``), which cuts their C++ to between a half and a quarter,
and raise any level the runner gives to ``-Og``. Their lines then take
between a half and nine tenths of their earlier processor time (section
5.2). This applies in ``make mutants`` too. The apply, consolidator and
free-list scripts already unrolled four deep and stay at ``-O0``. The logs of
the trie, copier and commit units are the same under both settings, apart
from the simulators' timing lines.

The restore testbench also unrolls four deep, but its main function is 45 MB
of C++ that ``-Og`` does not compile in a reasonable time, while the
evaluation of its model takes nearly all of its Verilator run time. Its
script therefore sets ``FJ_MODEL_COMPILE_OPT`` to ``-O1`` when the runner
gives a level, and compiles each generated file on its own
(``--output-groups 0``). The wrapper then compiles a file whose lines are
mostly coroutine bodies at the runner's level, with the plain header in
place of the precompiled one, which GCC refuses at another level, and every
other generated file at ``-O1``.

Verilator writes the source names into the generated C++. Most unit scripts
with rows in the mutant table run from the top of the tree and name their
sources from there, so that a mutant build in a copy of the tree generates
the same files as the unmutated build wherever the mutant leaves them alone,
and ccache serves those files. The commit script still names its sources
by absolute path.

5.1 Run time
------------

CI runs ``.ci/run`` on a clean clone with 2 cores. A run must end within 120
minutes, and the target is 30 minutes. The phases run one after the other,
and the test and mutant phases keep two jobs running, so on 2 cores the wall
time is about half the processor time of those two phases plus the wall time
of lint, elaboration and formal. The target therefore needs the whole run to
stay near 3,300 s of processor time.

A clean clone of main at 0294a8e was run with ``env -i PATH=$PATH
HOME=<empty folder> JOBS=2 bash .ci/run`` under one build slot of the shared
machine, while the load average of its 8 cores stayed between 7 and 10. It
exited with 0: 137 passed and 4 known-fail, 97.2 % of RTL lines, 95.4 % of
branch arms and 37 of 37 cover points, 51 mutants killed and 2 waived. Its
phases are given in the table below. Only the processor times compare
between runs, because the wall times depend on the load.

.. list-table::
   :header-rows: 1

   * - Phase
     - Wall time
     - Processor time
   * - lint
     - 16 s
     - 27 s
   * - elab
     - 30 s
     - 53 s
   * - formal
     - 63 s
     - 73 s
   * - test
     - 2,858 s
     - 6,447 s
   * - coverage
     - 17 s
     - 17 s
   * - mutants
     - 590 s
     - 1,296 s
   * - Total
     - 3,573 s
     - 7,914 s

The whole run takes 2.4 times the processor time that the target allows.
The test phase is made up as given in the table below.

.. list-table::
   :header-rows: 1

   * - Part of ``make test``
     - Processor time
   * - Icarus runs of the trie unit test (two lines)
     - 1,888 s
   * - Icarus parts of the other unit lines (from the times of their logs)
     - about 1,200 s
   * - Verilator parts of the unit lines, builds included
     - about 960 s
   * - 12 top-level Icarus runs
     - 539 s
   * - 111 top-level Verilator runs, instrumented
     - 830 s
   * - Top-level builds (three Verilator, two Icarus)
     - 1,029 s
   * - Whole test phase
     - 6,447 s

The Icarus runs take about 3,600 s, or 56 % of the test phase. Every unit
line that has a ``+quick`` option already runs its Icarus part with it, and
the trie unit test runs 6 of its 24 intervals on Icarus. The 20 costliest
jobs of the test phase, as printed by ``dv/run_tests.py`` at the end of the
run, are given in the table below. A unit line includes its own builds.

.. list-table::
   :header-rows: 1

   * - Job
     - Wall time
     - Processor time
   * - Unit ``trie_icarus_on`` (Icarus, known-fail)
     - 1,282 s
     - 1,281 s
   * - Build ``verilator`` (full, instrumented)
     - 402 s
     - 721 s
   * - Unit ``trie_icarus_off`` (Icarus)
     - 607 s
     - 607 s
   * - Unit ``copier``
     - 212 s
     - 378 s
   * - Unit ``consol``
     - 284 s
     - 303 s
   * - Unit ``restore``
     - 266 s
     - 284 s
   * - Build ``verilator-noconsol`` (instrumented)
     - 129 s
     - 211 s
   * - Unit ``apply``
     - 201 s
     - 205 s
   * - Unit ``recov``
     - 172 s
     - 187 s
   * - Unit ``undo_wr``
     - 166 s
     - 175 s
   * - Unit ``commit``
     - 152 s
     - 175 s
   * - Unit ``regs``
     - 100 s
     - 152 s
   * - ``redo_start_twice`` on Icarus
     - 146 s
     - 146 s
   * - ``rollback_basic`` on Icarus
     - 119 s
     - 112 s
   * - Build ``verilator-undo`` (instrumented)
     - 82 s
     - 94 s
   * - Unit ``trie`` (Verilator, known-fail)
     - 89 s
     - 89 s
   * - Unit ``common``
     - 39 s
     - 57 s
   * - ``reset_mid_traffic`` on Icarus
     - 62 s
     - 55 s
   * - Unit ``freelist``
     - 45 s
     - 54 s
   * - ``smoke`` on Icarus
     - 47 s
     - 47 s

The costliest rows of ``make mutants`` were the two restore rows (121 s
each), the top-level stream_latency row (81 s), two undo_wr rows (79 s and
78 s) and the two commit rows (59 s and 57 s). The phase spends its time in
the rebuild of a unit for each row, since most rows stop at their first
failing check. ccache served 444 of the 1,021 compiles that it could cache
over the test and mutant phases (43 %), and every compile of a second,
unmutated build of the icpt unit in another folder was a hit. The restore
and commit scripts named their sources by absolute path, so every file of
their mutant builds differed from the test build. Named from the top of the
tree, the M51 mutant of the restore unit changes only one generated file of
1.2 MB, and the 45 MB test-sequence file stays the same (Verilator run on
two copies of the tree, without a compile). The restore script now names
them so, and its unit line passed in 292 s of processor time in a
clean-clone run of ``.ci/run``. The commit script is unchanged.

Two compiler changes were measured on the 5.5 MB test-sequence file
``Vtb_top___024root__2.cpp`` of the full build and left out, each compile
without the precompiled header. GCC compiles it in 25 s to 31 s at ``-O0``,
while clang 14 was stopped after 14 minutes on it.
``-fno-asynchronous-unwind-tables`` gave 28.3 s and 28.1 s against 30.6 s
and 25.4 s without it, which is within the spread of the shared machine.

The rest of the distance to the target lies outside the runner and the
build settings. The Icarus work needs shorter Icarus configurations in the
unit testbenches, above all a trie configuration with fewer or smaller slot
formats, or faster Icarus code for the wide registers that the trie units
write in parts (section 5.2). The top-level builds are mostly test sequences
compiled at ``-O0``, which only a smaller test body reduces.

5.2 Build settings
------------------

The settings of section 5 were chosen from the measurements below, which
were made before the clean-clone run of section 5.1. The reference run is a
clean-clone run of ``.ci/run`` at main ee4c446 on 6 cores (``JOBS=6``,
``taskset -c 2-7``), whose run took 8,914 s of processor time.

The largest jobs are compared in the table below. Each pair of unit lines
was run side by side with the runner (``dv/run_tests.py --filter`` with the
unit names, the before column from a clone at main 6f6ef17) while other work
kept the load average between 40 and 51, which raises processor time by
about 1.6 times over the reference run. The compile figures are one file
compiled with and without ``-fno-exceptions`` at the same time. The first
column gives the job's processor time in the reference run where it was
recorded.

.. list-table::
   :header-rows: 1

   * - Job
     - Reference run
     - Before, side by side
     - After, side by side
   * - Unit ``trie_icarus_on`` (Icarus only, known-fail)
     - 1,230 s
     - Unchanged
     - Unchanged
   * - Build ``verilator`` (``-O2``, every full-build test)
     - 830 s
     - 43.5 s for a 5.6 MB sequence file
     - 37.2 s for that file, model files unchanged
   * - Unit ``trie_icarus_off`` (Icarus only)
     - 625 s
     - Unchanged
     - Unchanged
   * - ``redo_start_twice`` on Icarus (known-fail, stopped at the limit)
     - 600 s
     - Unchanged
     - Unchanged
   * - Build ``verilator-noconsol`` (``-O2``)
     - 569 s
     - As the full build
     - As the full build
   * - Unit ``copier``
     - 462 s
     - 795 s
     - 704 s
   * - Unit ``restore``
     - Not printed
     - Not run
     - 652 s
   * - Unit ``commit``
     - Not printed
     - 340 s
     - 254 s
   * - Unit ``trie`` (both Verilator runs)
     - Not printed
     - 282 s
     - 145 s

The units consol, apply, undo_wr, filter and freelist took the same
processor time within 5 % at ``-Og`` with loops unrolled four deep, and regs
took 381 s against 255 s, because its runs last under a second, so these
units keep their previous settings. Scaled to the reference run, the changes save about
300 s in the test phase, and the trie and copier rows of the mutant phase
save about 250 s by their faster builds, so the whole run is estimated at
8,350 s of processor time. On 2 cores that is about 4,100 s of wall time for
the test and mutant phases and about 150 s for the others, or 71 minutes.
That is inside the 120-minute limit and over the 30-minute target. A
clean-clone run on 2 cores was not made with these changes.

The model files of the full and no-consolidator builds were then lowered
from ``-O2`` to ``-O1``. The full build was made at both levels from the same
tree, one after the other under one build slot, and the 89 Verilator lines of
that build were then run on both binaries side by side. The figures are
given in the table below.

.. list-table::
   :header-rows: 1

   * - Processor time, full build
     - ``-O2``
     - ``-O1``
   * - Verilation
     - 72 s
     - 68 s
   * - Model files (21 MB of C++)
     - 280 s
     - 81 s
   * - Test sequences at ``-O0`` (157 MB of C++)
     - 396 s
     - 402 s
   * - Whole build
     - 783 s
     - 579 s
   * - Runs of the 89 lines
     - 581 s
     - 584 s

Every line had the same verdict and reason at both levels. The
no-consolidator build took 198 s at ``-O1``, against 569 s at ``-O2`` in the
reference run, and its nine lines passed in 47 s (``dv/run_tests.py --list``
with those lines). The change saves about 200 s in the full build and about
370 s in the no-consolidator build, so the estimate of the whole run falls
to about 7,780 s of processor time, or about 66 minutes on 2 cores.

The restore unit line was then run with its model at ``-O1`` and its initial
block at ``-O0`` (``dv/run_tests.py --filter`` under one build slot, before
beside the recov and regs lines and after alone). The figures are given in the table below. The Verilator
and Icarus logs were the same apart from the simulators' timing lines. The
Icarus run is not changed, and its two figures show how much the load of the
shared machine moves a processor time.

.. list-table::
   :header-rows: 1

   * - Processor time, unit ``restore``
     - Before
     - After
   * - Verilator build
     - 138 s
     - 141 s
   * - Verilator runs (three seeds and the sweep, wall time)
     - 155 s
     - 25 s
   * - Icarus run
     - 185 s
     - 127 s
   * - Whole line
     - 475 s
     - 291 s

The change saves about 130 s in the test phase and as much in each restore
row of ``make mutants`` that runs all of its seeds, so the estimate of the
whole run falls to about 7,650 s of processor time, or about 65 minutes on
2 cores.

The jobs that decide the rest are Icarus runs and the test sequences of the
top-level builds, which no build option reaches. The Icarus work alone is
about 3,000 s of processor time: the two trie runs, the known-fail
``redo_start_twice`` run at its 600 s limit, the two copier seeds and the
top-level Icarus tests. A Verilator run of the trie unit test shows where
its time goes. The random intervals take under 1 % of it. Most of its cycles
format metadata slots of 16,384 beats, three at each start and one at each
new generation and each recovery from a lost trie, so fewer intervals do not
shorten the Icarus run, and a shorter Icarus configuration needs a smaller
slot or fewer generation changes in the testbench. A profile of the first
75 s of the Icarus run with redo (``perf record`` on ``vvp``) puts 33 % of
its time in part writes of four-state vectors and another 19 % in copying
and allocating vectors wider than 64 bits, so the wide registers that the
trie units write in parts are the first place to look for a faster Icarus
run.
The test sequences are about 150 MB of C++ in the full build, because
Verilator inlines every library task at each call.

6 Results
=========

The whole list was run by ``.ci/run`` (``make test``) on Verilator 5.052 and
Icarus Verilog 13 from a clean clone of the release at 6913b39. Every line
without a ``known_fail:`` marker passed (137 results), and the four marked
lines failed as their markers say. A marked line carries the first failure
it showed as its reason, and the groups are summarised below.

.. list-table::
   :header-rows: 1

   * - Tests
     - Departure
   * - redo_first_write_copier
     - First writes on a new page while the copier runs take 13.86 cycles
       per line (14.18 from the first AW) against 12. The sequential phase
       passes
   * - rollback_basic (undo-only build)
     - Replay at 10.54 cycles per line against 10, because the undo-only
       build reads every record twice
   * - unit trie, unit trie_icarus_on
     - The walker needs 9.21 cycles per first write inside the forwarding
       window on Verilator and 9.53 on Icarus, to the last forward, against
       its unit budget of 8

Every other redo and restore line passes, among them redo_copier_rate,
redo_first_write_seq (10.01 cycles per line, 10.36
from the first AW), redo_first_write_page (10.98 and 11.33),
redo_first_write_capture and redo_fast_path_bg (2 cycles added, 4.00 cycles
per line, during formatting as well).
redo_exhaustion and redo_copier_page_race also run in the build without the
consolidator (``build=noconsol``). redo_base_apply, redo_stop,
redo_cr_mark_base and redo_cr_src_check run in that build only, because the
fifth commit applies entry 0 only there (10.1). The apply of the full build
is reached at the fourth commit with one second per minute and one minute
per hour, which restore_apply_cut and restore_apply_bad_src use.

After the amendment of 10.12 the redo and restore lines were run again on
Verilator (``dv/run_tests.py --sim verilator --filter`` with the names
below, ``-j 2``). redo_rollback_cross, redo_cr_drop_first,
redo_cr_drop_both (at ``REDO_RATIO`` 4), redo_ring_corrupt,
redo_cr_ring_room, redo_base_apply, redo_stop, redo_cr_mark_base,
redo_cr_src_check, redo_cr8_spec_err, axi_err_old_read,
axi_err_record_write and redo_checker_selftest pass. With the restore that
follows the amended 10.12 every other restore line passes as well, and so
do redo_consol_many and redo_cr_cut_wait in both builds. restore_apply_bad_src
passes in both builds, and its restore finds no recovery point. After an
apply with a bad source line the base copy of that line fails its tag, and
by 10.12 the superblock then gives no recovery point until a later apply
writes the line again.

redo_intervals issues software checkpoints back to back. A commit of the
start's full trie takes about 7,000 cycles, and checkpoints every 47 cycles
reach stamp 127 before it ends, which is an overrun by the rules of 3.5 and
10.8. The test therefore waits for each commit before it asks for the next
boundary, and the copy start of the redo tests now follows
``STATUS.STAMP``, because the reference model's stamp wraps at
``REDO_RATIO`` and ignores postponed boundaries.

redo_corrupt_sample stopped at sample 7 in that run because its test was
wrong, not the committer. Six of its nine restores keep the newest
superblock and drop its newest entry, whose lines then stay out of the free
list until the next start (10.12). With the default pool of 3P + 1 lines
only 9 places were left after the eighth restore, so the next checkpoint
met exhaustion and was aborted (10.8, detail 2), and the test made no
further advance that could end the interval. The reference model also kept
the boundary memory of only 16 generations, fewer than the restored chain
spans by then. The test now uses a pool of 6P + 1 lines and the model keeps
32 generations. On Verilator at ``FJ_MODEL_OPT=-O0`` (``dv/run_tests.py
--sim verilator`` with redo_corrupt_sample, redo_corrupt_ring_sample and
every restore line, ``-j 2``) redo_corrupt_sample detects 9 of 9 faults (3
of 3 each in the superblock, an MRAM node and a line tag), and every
restore line passes. restore_loss_rounds passes with seeds 1 to 6, no pool
line left the pool in those runs, and the stop after four restores that
seed 3 showed once in an earlier run was not seen again.

The trie write-back changes (write-backs of a node on one ID, background
write-backs, and a background AW at the DRAM port that gives way until
selected) were run on Verilator with ``dv/run_tests.py --sim verilator
--no-unit -j 2`` and the lines fast_path, stream_latency, first_write_seq,
first_write_page, trie_corrupt, redo_lost_trie, redo_fast_path_bg,
redo_first_write_seq, redo_first_write_page, redo_copier_rate,
redo_intervals, redo_fast_path_wb and trie_loss_deadlock (both builds), and
every one passed. redo_fast_path_wb measures 3.94 cycles per line over the
57 of 60 streams that meet walker writes (4.85 before the change), and
first_write_page 11.14 in steady state and 11.63 from the first AW.
redo_wb_reorder passes with seeds 1 to 4 (three generations, three commits
and no abort each), and trie_loss_deadlock with seeds 1 and 2 in both
builds. The unit tests mem_port and trie (Verilator,
with and without redo) pass, and the trie window measures 6.74 to 6.86
cycles per first write over 16 to 32 random intervals.

The copier that takes its lines from walker scans was run on Verilator at
``FJ_MODEL_OPT=-O0`` (``dv/run_tests.py --sim verilator -j 2`` with every
redo and restore line, the lines of the undo-only and no-consolidator
builds, smoke, fast_path, the first-write lines and the unit tests copier,
trie and commit). Every line without a marker passed, and
redo_first_write_copier and the unit test trie failed as their markers say.
redo_copier_rate copies 7.11 cycles per line.

In an earlier run of that design restore_loss_rounds stopped with seed 4
because its test was wrong. The first copy after the fifth restore met the
free-list limit and the checkpoint was aborted on exhaustion (10.8, detail
2), so the commit that the test waited for never came. A restore from the
disabled state keeps the free list of the chosen superblock and formats no
ring (10.12), so the five restores of the test run on the pool of the first
start, and meeting the limit while a line is needed is exhaustion (10.6).
The MRAM checker found no pool line leaked. The test now uses a pool of
6P + 1 lines, and passes with seeds 1 to 6.

After the amendments of 10.7 and 10.8 (an error response on a read of a
base apply fails its line or node, and one on the old-line read of a
forwarded line aborts the checkpoint with detail 1), apply_read_err and
mixed_random were run on Verilator with ``-j 2``. mixed_random passes with
seeds 1 to 4 of the full build. Seed 4 meets an abort that the test requires
(event 14, the line in T(g) and the copier not started), and the other old-line
read errors of the four seeds fell where the forwarding window was closed or
where the test allows either outcome. apply_read_err ended the apply with
``REDO_ABORT`` (1) at the first read error in both seeds on the apply engine
before the amendment. With the engine of the amended 10.7 both seeds pass:
one ``POINT_LOST`` (1) for the line, or 64 for the leaf, whose pool lines
then stay out of the free list.

After the amendments of 10.5, 10.6, 10.8 and 10.12 (superblocks stopped by
three write errors are tried again at the next redo boundary, the lines of
the entries beyond a restore's prefix and of a dropped trie come back with a
superblock to both slots, and a superblock that completes during a stop is
reported) these lines were run on Verilator with ``-j 2`` and pass:
redo_sb_err, redo_mram_err_commit, redo_exhaustion and redo_consol_many in
both builds, redo_base_apply, restore_position, restore_loss_rounds with
seeds 1 and 4, redo_corrupt_sample, restore_power_loss with seed 1,
redo_rollback_cross, redo_sb_err_exhausted and restore_short_prefix. The
unit tests commit and freelist pass. redo_commit_in_stop passes both its
parts.

A clean clone of main at f23a482 ran ``bash .ci/run`` with an empty HOME
on 8 cores and exited 0 in 3,404 s. ``make test`` gave 166 passed, 0
failed and 5 known-fail lines, of which the Icarus trie line with redo passed
(6.80 cycles per first write in the forwarding window, 7.20 to the last
forward) and was then taken off the known-fail list. ``make coverage`` gave
97.5 % of lines, 95.7 % of branch arms and 37 of 37 cover points, and ``make
mutants`` 54 of 57 rows killed, 2 waived and 1 proved equivalent. Every line
of the write-path, control and reset cases and of the redo checkpoint, commit
and restore cases passed, and mixed_random seeds 1 to 3 passed.

With background writes escalated only while a redo boundary, a start or a
restore waits (section 9 of the interface specification), these lines were
run on Verilator with ``dv/run_tests.py --sim verilator -j 2`` and pass:
fast_path, stream_latency, redo_fast_path_bg (2 cycles added, 4.00 cycles
per line while the copier runs and while a slot is formatted),
redo_fast_path_wb (3.94 cycles per line over the 57 of 60 streams that
meet walker writes), first_write_seq (10.02 and 10.30), first_write_page
(11.14 and 11.63), redo_first_write_seq (10.02 and 10.36),
redo_first_write_page (10.99 and 11.33), redo_copier_rate (7.11),
redo_write_stream seeds 1 and 2, trie_loss_deadlock seeds 1 and 2 in both
builds, redo_boundary, redo_intervals, redo_start_twice, redo_lost_trie,
restore_position, trie_corrupt, redo_wb_reorder seeds 1 to 4,
redo_first_write_capture (new page 11.08 and 11.36), redo_abort_forward
seeds 1 and 2, redo_exhaustion in the full and no-consolidator builds,
redo_stop in the no-consolidator build, redo_commit_in_stop and smoke.
redo_write_stream commits at most 36,010 and 35,704 cycles apart (bound
45,840), takes a boundary at most 16 advances after the
last (STAMP at most 16) and accepts a write every 4.53 and 4.52 cycles
(budget 5.08). trie_loss_deadlock commits 155,011 and about 275,500 cycles
after the forced boundary (bounds 354,912 and 849,248). The unit tests
sched and mem_port (Verilator and Icarus) and trie (Verilator, with and
without redo) pass. The trie formats a slot under a lasting hold with
formatter AWs at most 18 cycles apart and 1,335 and 1,407 format beats in
12,000 cycles, and its window measures 6.79 cycles per first write (7.12 to
the last forward). ``make lint``, ``make elab`` and ``make formal`` pass.

A clean clone of main at 0634663 ran ``bash .ci/run`` with an empty HOME on
8 cores and exited 0 in 2,935 s. ``make test`` gave 182 passed, 0 failed and
3 known-fail lines (redo_first_write_copier, rollback_basic and mixed_random
seed 1 in the undo-only build). Every line of the restore return, window,
base apply and write stream cases passed, and mixed_random seeds 1 to 4 of
the full build passed. redo_write_stream committed at most 36,010, 35,704 and
49,221 cycles apart against bounds of 61,504, 59,944 and 112,960, with STAMP
at most 16. ``make coverage`` gave 97.6 % of lines, 96.2 % of branch arms and
37 of 37 cover points, and ``make mutants`` 54 of 57 rows killed, 2 waived
and 1 proved equivalent.
The Icarus lines of the trie unit test were not run.

With the read bounds of 10.1 added to its commit-gap bound,
redo_write_stream was run on Verilator with seeds 1 to 3 in the full build,
and with seed 3 also in the build without the consolidator, and every run
passed. In the stream of first writes (seed 3) the 148 advances kept
``UNDO_PERIOD``, commits came at most 49,221 cycles apart against the bound
of 112,960, ``STATUS.STAMP`` reached 16 (23 without the consolidator), and
the write path accepted one write every 12.06 cycles (11.81) against a
budget of 18.58. Seeds 1 and 2 kept their commits at most 36,010 and
35,704 cycles apart against 61,504 and 59,944.

A clean clone of main at 465b376 ran ``bash .ci/run`` with an empty HOME on
8 cores and exited 0 in 1,842 s and 9,660 s of processor time (lint 7, elab
16, formal 39, test 1,272, coverage 17, mutants 490). ``make test`` gave 194
passed, 0 failed and the same 3 known-fail lines. pool_bad_ring (four lines
of each run), merge_root_loss (seeds 1 to 3) and pool_restore_audit (five
lines) passed. Each of them failed on the RTL before the exhaustion
recovery, the marked root and the kept release list. In pool_bad_ring seed 1
the design made 11 commits, 11 exhaustion aborts and 10 recovery applies by
``GEN`` 23, and the longest time from an exhaustion abort to the next commit
was 15,283 cycles. In merge_root_loss the longest gap between commits was
27,528 to 27,790 cycles against a bound of 224,924, and the pool audit found
no line lost or held twice. ``make coverage`` gave 97.7 % of lines (7,713 of
7,897), 96.1 % of branch arms (3,299 of 3,432) and 37 of 37 cover points,
and ``make mutants`` 54 of 57 rows killed, 2 waived and 1 proved
equivalent. No rows were drawn for the changed units.

7 Cases for recovery from MRAM
==============================

The cases below were listed before recovery from MRAM was connected. The
test in the last column checks the MRAM state that recovery would read, with
the MRAM checker standing in for the validate pass. The restore tests
(``restore_power_loss`` and the others of ``dv/tests/restore.svh``) now run
the restore itself.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
     - Checked now by
   * - Corrupt pool or base line
     - Commit a redo checkpoint, flip one bit of a pool line and of a base
       line, power loss, redo recovery
     - The validate pass reports the corrupt checkpoint and falls back, and
       DRAM is not written from it
     - redo_cr_src_check
   * - Line never written after start
     - Load line X, start on blank MRAM, commit checkpoints without writing
       X, power loss
     - Recovery restores X, or reports that no recovery point exists before
       the first full checkpoint commits
     - Recovery-point check in every redo test
   * - Lost trie
     - Write A, inject a leaf-fill CRC error, next redo boundary, power loss
     - The newest data of A is restored
     - redo_lost_trie
   * - Interrupted base apply
     - Reset in the middle of a base apply with a corrupt node in the
       applied trie
     - Recovery restores the previous base image, never a mixture
     - redo_cr_mark_base
   * - Rollback across a committed boundary
     - Superblock B delayed, rollback across the boundary, reset after the
       first replay write
     - Recovery lands on the earlier boundary
     - redo_cr_drop_first
   * - Fall-back superblock after a drop
     - Drop a committed trie, corrupt the newer superblock, power loss
     - No superblock offers the dropped trie
     - redo_cr_drop_both
   * - Resume before the chain cut
     - Delay the B of the cut superblock after a redo recovery
     - The L2 stays quiesced until the B
     - redo_cr_cut_wait

The other cases of the earlier list now have tests: first writes in the
forwarding window (redo_first_write_page), the copier claim against a write
(redo_copier_page_race), an abort with MRAM writes in flight (redo_cr_drain)
and a free ring too small (redo_cr_ring_room). An abort with forward lookups
in flight is run by redo_abort_forward, and a reset in the apply pass of a
restore or during the copy, each followed by a restore from the disabled
state, by reset_mid_restore and reset_mid_copy. The copier before the role
swap is exercised by every test with ``REDO_RATIO`` 1, where a line missing
from a checkpoint fails the recovery-point check.

8 Formal proofs
===============

The common FIFO, the skid buffer, the round-robin arbiter and the memory port
are also checked with SymbiYosys. Each unit is instantiated in a wrapper in
``dv/formal`` that holds its properties. The properties are written on the
unit's ports, with extra registers for history, and a few induction aids read
internal registers through hierarchical names, so no RTL file is changed.
Yosys reads the wrappers through ``read_slang`` with ``FORMAL`` defined, which
selects one-expression assertions. Without ``FORMAL`` the same wrapper holds
concurrent SVA forms of the properties, which Verilator runs in
``dv/formal/tb_formal.sv``. The induction aids and a few per-cycle checks are
kept in the formal form only.

8.1 Method
----------

Ordering and loss in the FIFO and the skid buffer are proved with a tracked
item. A free input picks an accepted item, whose data is recorded together
with the number of items ahead of it, and picks the next one once it has left. Each pop decrements that number, and the
pop at zero must present the recorded data. Because the item is arbitrary,
every item leaves exactly once and in order. Occupancy is compared with a
count of the handshakes.

Arbiter fairness counts the grants taken by other requesters while a request
is held. The count is proved to stay at or below N - 1, so a held request is
granted at the N-th take at the latest, and within N cycles when a grant is
taken every cycle. The induction aid bounds the count by the distance from
the first position searched to the requester.

The memory port is driven by client models that number their bursts, hold
every request until it is taken and tag each W beat with client, burst
number, beat and length. At the master the AW and W handshakes must each
match exactly one client handshake of the same cycle. The W tags show whether
two bursts interleave, and the n-th W burst is compared with the n-th master
AW for a free ordinal n. A W burst that starts before its AW is taken must
belong to the AW on offer.

8.2 Sizes and assumptions
-------------------------

The sizes and stimulus limits are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Size and assumptions
   * - fj_fifo
     - WIDTH 4, DEPTH 4 and DEPTH 3
   * - fj_skid
     - WIDTH 4
   * - fj_rr_arb
     - N 4 and N 3. Take only with a request.
   * - fj_mem_port
     - N_CLIENTS 2, ADDR_W 16 (16 pages). Windows and enables are taken in
       reset and held. Bursts of 1 to 3 beats stay inside their 4 KB page,
       and a client keeps at most six bursts between AW and its last W beat.
       Responses are routed from the second cycle after reset.

8.3 Results
-----------

Every proof runs with ``smtbmc`` (yices for the library, boolector for the
memory port). The cover tasks reach a tracked item leaving a full FIFO, an
item leaving through the skid entry, a requester granted after the longest
wait, a guard error, a W burst ahead of its AW and an ordinal pair of the
memory port, all within their depths. Times depend on the load of the
machine. The results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 12 10 8 24 16

   * - Property
     - Unit
     - Mode
     - Depth
     - Result
     - Task
   * - Tracked item leaves once and in order, count matches handshakes, no
       push accepted when full
     - fj_fifo
     - prove
     - 8
     - proven (DEPTH 4 and 3), 1 s to 3 s
     - fifo d4, d3
   * - Tracked item through the skid entry, at most two entries, output held
       while stalled
     - fj_skid
     - prove
     - 6
     - proven, 1 s to 3 s
     - skid prf
   * - Grant one-hot, only to requesters, some grant when requested, index
       matches, at most N - 1 grants to others while a request is held
     - fj_rr_arb
     - prove
     - 6
     - proven (N 4 and 3), 1 s to 2 s
     - rr_arb n4, n3
   * - AW and W pass exactly once, guarded AW never on the master, guard
       error once per dropped burst with its ID, one W burst at a time, W in
       AW order, master requests held, B and R routed by ID
     - fj_mem_port
     - bmc
     - 10
     - passed to depth 10, 20 s to 52 s
     - mem_port bmc

The memory port is not proved beyond its depth, because k-induction does not
close on it without further aids. Progress of the port, the latency of a
guard error and the interceptor CAM are not covered by these proofs. The
Verilator run of the SVA forms lasts 20,000 cycles with a reset every 997
cycles, and it fails when a tracked item, a longest wait, a guard error or an
ordinal pair was never seen.

8.4 Running
-----------

``make formal BUILD=<dir>`` runs every task and the Verilator build, prints
one line per task with its status and time, and fails when any task is not
``PASS``. An undecided induction counts as a failure. The work folders are
placed in ``<dir>/formal``, where the models are removed after each task and
the traces are kept.

9 Mutants
=========

The rows of the mutant table (``dv/mutants/mutants.tsv``) are deliberate
test bugs. Each is a one-line fault in the RTL, given by the old and the new
text of its line and by the test that must catch it. A row is applied only
to a temporary copy of the tree and never to the product. The table is
committed before any of its rows is run, a row leaves it only when it does
not build or its line is gone, and later draws only add rows.

9.1 Drawing
-----------

``dv/mutants/draw.py`` draws the lines of each unit listed in
``dv/mutants/units.txt`` with ``shuf`` from a fixed random source, and takes
each line's fault from a fixed operator list (``==`` and ``!=`` swapped,
``&&`` and ``||`` swapped, ``<`` to ``<=``, ``>=`` to ``>``, a constant bit
inverted, a negation dropped, ``+ 1`` to ``- 1``, ``&`` to ``|``). Half of
each unit's rows are drawn from control lines (conditions, states,
handshakes). Comments, assertions, declarations and lines that name the
reset are not drawn. Each unit line names the test of its rows, and a row
may name the part of that test that covers its line.

The draws are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Draw
     - Units
     - Rows
   * - Earlier draws
     - common, mem_port, filter, undo_wr, sched, recov, regs, icpt, trie,
       copier, freelist, apply
     - M01 to M46, of which M17, M19 and M28 left the table when their
       lines were gone
   * - Third draw
     - commit, restore, consol, walk (the five walker files of the trie),
       and two more rows of mem_port, whose file now holds the traffic
       classes
     - M47 to M56
   * - Latest draw
     - regs, two more rows from its six files, which now include
       ``fj_regs_dec`` and ``fj_regs_irq``, and one more row each of commit
       and restore after their split into more files
     - M57 to M60

9.2 Deciding a kill
-------------------

``dv/mutants/run.py`` copies ``rtl``, ``dv`` and ``sw``, replaces the row's
line in the copy and runs the row's test there. A row is killed when the
test builds, runs to its end or to a failing check and reports a failure.
The cycle watchdog of a testbench counts as a failure. A build error, a
wall-clock time-out and a missing line are reported and never counted as a
kill.

A test that fails on the unmutated tree is run once on an unmodified copy
as a baseline. Such a test is one whose unit script or top-level test
carries a ``known_fail:`` marker in ``dv/tests.list``. Its rows run every
part of the test, and a row is killed only by a failing check that the
baseline does not report. The failure lines are compared after cycle
numbers, values and log paths are removed. A row that fails only the
baseline's checks is undecided, because its fault may show only in those
checks. Every other test carries no marker, so any failure of its rows is
taken as new. ``--baseline all`` runs a baseline for every test.

The trie unit test carries a marker, because the walker misses its budget of
8 cycles per first write in the forwarding window. The trie and walker rows
therefore run its two Verilator parts with the plusarg ``+no_window_budget``
(given through ``FJ_SIM_ARGS``), which prints that figure without checking
it. Their baseline then passes, so each of these rows is decided by every
other check of the test. A fault whose only effect is a slower window is not
caught by these rows.

A survivor gets a new test, which must pass on the unmutated tree and take
its expected values from the unit's model, or an equivalence proof with
eqy. The proof of a row is ``dv/mutants/eqy/<row>.eqy``. The runner runs it
on the unmodified tree for every survivor that is not waived, and counts the
row as equivalent only when eqy reports a pass. A failed or timed-out proof
leaves the row a survivor or undecided. At most two survivors may be waived,
each with its reason in ``dv/mutants/waivers.tsv``. The waived rows are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Reason
   * - M02
     - The reset value of ``scrub_stale_r`` in ``fj_ram_1r1w`` is never
       read, because the flag is used only in the cycle after a scrub read,
       which loads it. This is proved by ``dv/mutants/eqy/M02.eqy``.
   * - M56
     - The reset value of ``op_first_r`` in ``fj_trie_walk_ctx`` only
       decides which of an operation and a claim offered in the same cycle
       is taken first after a reset or a start. The walker must take the
       two in turn and neither is named as first, so both orders meet
       every rule and no test can expect one of them. The module differs
       at its ports in that cycle, so no equivalence proof applies.

9.3 Results
-----------

Every row was run by ``make mutants JOBS=2`` at main ``8c83b8b`` on
Verilator 5.052. The run printed 53 rows: 51 killed, 0 survived, 2 waived,
0 with their line gone and 0 undecided. It took 1,032 s of wall time and
1,898 s of processor time. The baseline of the trie and walker rows, run
with ``+no_window_budget``, passed with no failing check. The rows of the
DRAM port (M03 to M05, M39, M40, M47, M48) and M43 name the files that
their lines moved to when ``fj_mem_port`` and ``fj_regs`` were split.

In that run, 27 kills showed only that a unit script's run had failed,
because the simulator log that names the check is removed with the copy.
The runner now reads the log that the script names, or every log of the
build when it names none, and counts a row whose log holds no failing check
as undecided. Those 27 rows (M09 to M14, M21, M23 to M25, M32 to M38,
M41, M42, M45, M46 and M49 to M54) were run again with it by
``python3 dv/mutants/run.py --ids`` and ``-j 2`` on the same RTL and unit
tests, and every one was killed by a named check (554 s of wall time, 1,140 s of
processor time).

After that run, ``fj_ram_1r1w``, the commit unit test and the restore unit
script changed on main. Rows M01, M02 and M49 to M52 were run again at
``9c749e7`` with the same verdicts. The eqy proof of M02 failed there,
because ``scrub_load_r`` was matched by name and became a free input of the
partition that holds the stale flag. It is now left to the sequential proof
with the flag and ``scrub_check_r``, and ``dv/mutants/eqy/M02.eqy`` passes at
``9c749e7``.

At ``379e1a6`` the regs, recovery and common files that their unit scripts
build were added to ``dv/mutants/units.txt``. M36 was moved to line 206,
the clear of ``pk_dirty_r`` in the format branch that it was drawn on. A
branch added above it had left two equal lines at the same distance from its
old line 203, and the runner had taken the one in the reset branch. No row
had moved to another file. M36, M57 and M58 were run by
``python3 dv/mutants/run.py --ids`` with ``-j 2``. M36 and M57 were killed.
M58 survived the regs unit test. It sets the reset value of
``mram_overlap_r`` in ``fj_regs_check``, which is read only in the final
state of a check, and that state is reached only through a start, which
clears the flag. ``dv/mutants/eqy/M58.eqy`` proves the module unchanged at
its ports, and a control in which the start no longer clears the flag fails
the same proof.

After the commit and restore split, M59 and M60 were drawn and run with M58
at ``e6a325c`` (718 s of wall time, 911 s of processor time, of which the
proof of M58 took 418 s). No earlier row had moved to another file. M59 was
killed. M60 survived the restore unit test and is open. It lets a
superblock pass the field check with the apply mark set and an apply index
equal to the chain length, which section 3.1 of the restore engine
datasheet rejects. The unit test writes no superblock with a valid CRC and
such an index. The case "apply mark at the chain length" was then added
to the restore unit test (the reference choice applies the same rule), and
``python3 dv/mutants/run.py --ids M60`` printed the row killed by that case.

The results are given in the table below with the first failing check that
the runner printed, in which values are replaced by ``#``.

.. list-table::
   :header-rows: 1
   :widths: 8 10 30 52

   * - Row
     - Unit
     - Line
     - Result
   * - M01
     - common
     - ``fj_ram_1r1w.sv`` 241
     - Killed, cycle watchdog
   * - M02
     - common
     - ``fj_ram_1r1w.sv`` 218
     - Survived, waived
   * - M03
     - mem_port
     - ``fj_mem_port_wr.sv`` 262
     - Killed, assertion ``a_w_early_needs_aw``
   * - M04
     - mem_port
     - ``fj_mem_port_wr.sv`` 261
     - Killed, ``background AW started with write data still owed``
   * - M05
     - mem_port
     - ``fj_mem_port_wr.sv`` 306
     - Killed, ``client # iid # resp #``
   * - M06
     - filter
     - ``fj_filter.sv`` 157
     - Killed, ``release without a hit``
   * - M07
     - filter
     - ``fj_filter.sv`` 226
     - Killed, ``hit not released one cycle after handshake``
   * - M08
     - filter
     - ``fj_filter.sv`` 289
     - Killed, ``after fills during a sweep: # entries differ from the model``
   * - M09
     - undo_wr
     - ``fj_undo_seg.sv`` 81
     - Killed, ``entry # released before the B of seq #``
   * - M10
     - undo_wr
     - ``fj_undo_wr.sv`` 237
     - Killed, ``record seq # written twice``
   * - M11
     - undo_wr
     - ``fj_undo_wr.sv`` 232
     - Killed, assertion ``a_take_known``
   * - M12
     - undo_wr
     - ``fj_undo_wr.sv`` 742
     - Killed, ``o_idle high in reset``
   * - M13
     - sched
     - ``fj_sched.sv`` 244
     - Killed, ``timeout did not pulse exactly once``
   * - M14
     - sched
     - ``fj_sched.sv`` 102
     - Killed, assertion ``a_advance_acked``
   * - M15
     - recov
     - ``fj_recov_server.sv`` 189
     - Killed, ``sequencer did not return to idle``
   * - M16
     - recov
     - ``fj_recov.sv`` 576
     - Killed, ``one ABANDON of depth #``
   * - M18
     - recov
     - ``fj_recov_server.sv`` 265
     - Killed, ``FREEZE event``
   * - M20
     - regs
     - ``fj_regs_check.sv`` 93
     - Killed, ``metadata on the ring: PROG_ERR #, expected #``
   * - M21
     - icpt
     - ``fj_icpt_wbuf.sv`` 352
     - Killed, ``txn # beat #: strobe mismatch``
   * - M22
     - icpt
     - ``fj_icpt_wbuf.sv`` 282
     - Killed, ``stream_latency`` latency check
   * - M23
     - icpt
     - ``fj_icpt_rd.sv`` 336
     - Killed, ``traffic did not drain``
   * - M24
     - icpt
     - ``fj_icpt_rd.sv`` 95
     - Killed, ``ready or valid high during reset``
   * - M25
     - icpt
     - ``fj_icpt_wr.sv`` 194
     - Killed, ``B for id # with none owed``
   * - M26
     - trie
     - ``fj_trie_wb.sv`` 258
     - Killed, drain not finished in 600,000 cycles
   * - M27
     - trie
     - ``fj_trie_fmt.sv`` 117
     - Killed, ``sector written to # carries a bad CRC``
   * - M29
     - trie
     - ``fj_trie_walk_slots.sv`` 274
     - Killed, assertion ``a_format_idle``
   * - M30
     - trie
     - ``fj_trie_walk_step.sv`` 155
     - Killed, ``fill of # while its write-back is in flight``
   * - M31
     - recov
     - ``fj_recov_replay.sv`` 417
     - Killed, assertion ``a_done_in_run``
   * - M32
     - copier
     - ``fj_copier.sv`` 448
     - Killed, ``line # claimed # times, want once``
   * - M33
     - copier
     - ``fj_copier_walk.sv`` 431
     - Killed, cycle watchdog
   * - M34
     - copier
     - ``fj_copier.sv`` 298
     - Killed, ``output valid in reset``
   * - M35
     - freelist
     - ``fj_freelist.sv`` 324
     - Killed, ``ring line # in MRAM differs from the returns``
   * - M36
     - freelist
     - ``fj_freelist.sv`` 206
     - Killed, ``o_ret_idle low after the format of an empty pool``
   * - M37
     - apply
     - ``fj_apply_walk.sv`` 339
     - Killed, ``clean: base line # (line #) differs, bad expected #``
   * - M38
     - apply
     - ``fj_apply_walk.sv`` 286
     - Killed, ``clean: base line # (line #) differs, bad expected #``
   * - M39
     - mem_port
     - ``fj_mem_port_rd.sv`` 483
     - Killed, ``too few background starts: # AW, # soon after the hold, # AR under the limit``
   * - M40
     - mem_port
     - ``fj_mem_port_rd.sv`` 553
     - Killed, assertion ``a_bg_ar_limit``
   * - M41
     - undo_wr
     - ``fj_undo_wr.sv`` 400
     - Killed, cycle watchdog
   * - M42
     - undo_wr
     - ``fj_undo_early.sv`` 117
     - Killed, cycle watchdog
   * - M43
     - regs
     - ``fj_regs_cmd.sv`` 387
     - Killed, ``restore start not kept``
   * - M44
     - trie
     - ``fj_trie_walk_step.sv`` 220
     - Killed, drain not finished in 600,000 cycles
   * - M45
     - copier
     - ``fj_copier.sv`` 280
     - Killed, cycle watchdog
   * - M46
     - copier
     - ``fj_copier_mwr.sv`` 139
     - Killed, ``MRAM W last in the wrong place``
   * - M47
     - mem_port
     - ``fj_mem_port_rd.sv`` 476
     - Killed, assertion ``a_read_count``
   * - M48
     - mem_port
     - ``fj_mem_port_rd.sv`` 536
     - Killed, ``background AR of # beats with # outstanding behind write-path reads``
   * - M49
     - commit
     - ``fj_commit.sv`` 451
     - Killed, ``committing bit while a copy runs in the open window``
   * - M50
     - commit
     - ``fj_commit.sv`` 456
     - Killed, ``folding bit in a run with no fold``
   * - M51
     - restore
     - ``fj_restore_line.sv`` 316
     - Killed, assertion ``a_b_expected``
   * - M52
     - restore
     - ``fj_restore_leaf.sv`` 153
     - Killed, ``position # without base: ok #, expected #``
   * - M53
     - consol
     - ``fj_consol_chk.sv`` 218
     - Killed, ``marks: line # kind # ptr #, expected kind # ptr # (A #/#, B #/#)``
   * - M54
     - consol
     - ``fj_consol_chk.sv`` 281
     - Killed, assertion ``a_ret_nonzero``
   * - M55
     - walk
     - ``fj_trie_walk_ctx.sv`` 480
     - Killed, drain not finished in 600,000 cycles
   * - M56
     - walk
     - ``fj_trie_walk_ctx.sv`` 444
     - Survived, waived
   * - M57
     - regs
     - ``fj_regs_cmd.sv`` 118
     - Killed, ``checkpoint, rollback and unfreeze pulses``
   * - M58
     - regs
     - ``fj_regs_check.sv`` 217
     - Survived, proved equivalent by ``dv/mutants/eqy/M58.eqy``
   * - M59
     - commit
     - ``fj_commit_node_wr.sv`` 198
     - Killed, ``MRAM W burst length differs from AW``
   * - M60
     - restore
     - ``fj_restore_sb.sv`` 199
     - Killed, ``apply mark at the chain length: chain # valid #, expected
       # and #``

9.4 Running
-----------

``make mutants`` runs every row. ``--ids`` and ``--units`` select rows,
and ``-j`` sets the number of rows run at once. Each result line gives the
verdict with the row's wall and processor time, and the baseline of a
known-failing test is printed with its failing checks. The last line counts
the rows killed, survived, waived, proved equivalent, with their line gone
and undecided. A build error, a time-out, a failing run whose log holds no
failing check and a row that fails only its baseline's checks are undecided.
The run fails when a row survives without a waiver or a passing proof or is
undecided, or when more than two rows are waived.

10 Coverage
===========

``make test`` builds its top-level Verilator models with line and user
coverage (``--coverage-line --coverage-user``), so the suite runs once and
each run writes one data file. The RTL is instrumented and the testbench and
the test sequences are not (``dv/coverage/fj_cov.vlt``). A failing run ends
in ``$fatal``, which leaves the main loop without writing the data file, so
the coverage builds register an exit callback
(``dv/coverage/fj_cov_exit.cpp``) that writes it there as well. The unit
tests and the Icarus runs are not instrumented. ``COVERAGE=0`` builds
without instrumentation.

The runner writes ``<build>/sim/coverage/manifest`` with one data file per
top-level Verilator run, and each run writes ``<tag>.dat`` beside it.
``make coverage`` runs the self-test of the report (``dv/coverage/selftest.py``)
and then the report (``dv/coverage/report.py``). The report reads every data
file and stops at the first one that does not have the Verilator header or
holds a line that is not a coverage point, because ``verilator_coverage``
merges an empty, truncated or foreign file without a complaint. It then
merges the files with ``verilator_coverage`` into ``merged.dat`` and the lcov
records of ``merged.info``, applies the exclusions and lists the cover points
with their hits.

The figures are taken over the files under ``rtl/``, over every instance,
parameter set and build. A line counts when its lcov record in
``merged.info`` is above zero. A branch arm is an ``if`` or ``else`` arm, a
side of a conditional operator or a ``case`` item, named by its file, line
and column, so that every instance of a module shares it. The lines and arms
that no run reached are written to ``<build>/sim/coverage/uncovered``.

``make coverage`` fails in each of the cases below.

* A data file named in the manifest is missing (a crash, a time-out or a
  build that failed) or cannot be read, or the manifest is missing or empty.
* A cover point of section 10.2 was never hit and is not listed in
  ``dv/coverage/known_misses``, or a listed one was hit.
* The total line or branch figure is below 90 %.
* An exclusion rule has no reason, or an excluded function is not found or
  was reached in simulation.

The self-test writes small data sets of its own over two RTL files and the
cover points, runs the report on each and fails unless the report passes on
the sets that meet every figure and fails on every case above, 21 sets in
all, including a figure of exactly 90 % and the known-miss cases.

A cover point that no test reaches yet is listed in
``dv/coverage/known_misses`` with its reason. The report prints it as a
known miss, which leaves the target passing in the same way as a
``known_fail`` marker of the test list, and the README lists it.

10.1 Exclusions
---------------

Lines are excluded only by the conditional block or the constant function
that holds them, as listed in ``dv/coverage/exclusions`` and in the table
below. A branch on an excluded line is excluded with it. No line is excluded
because no test reaches it.

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - ```ifdef FJ_ASSERT``
     - Assertion-only code, compiled only with ``FJ_ASSERT``
   * - ```ifndef SYNTHESIS``
     - Simulation-only code, removed by synthesis
   * - ```ifndef FJ_SRAM_MACRO``
     - Simulation model of a RAM macro, replaced by the macro
   * - ``check_masks`` in ``fj_secded_enc``, ``data_positions`` in
       ``fj_secded_dec``, ``pair_table`` in ``fj_regs_check``
     - Constant functions, evaluated only at elaboration for a
       ``localparam``. The report fails if any of their lines is reached.

10.2 Cover points
-----------------

The cover points of the test plan are ``cover property`` statements in
``dv/tb/fj_tb_cover.sv``, which is bound into ``tb_top`` in the coverage
builds only. They observe the top-level ports, the APB reads made by the
tests and the testbench's own decoding of DRAM records and MRAM
superblocks, never a signal inside the design. An event of the error log
counts when a test reads its ``ERRLOG_DATA0`` with the code and detail
given, and a restore result when a test reads ``RESTORE_STATUS`` with
``STATE`` 2. The cover points are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Scenario and observation
   * - cp_write_held_for_record
     - An L2 write whose DRAM write is issued after the B of its line's
       record, which came after the write's AW at the slave. Records are
       decoded from the undo writer's bursts (source 1)
   * - cp_filter_evict_rewrite
     - A line logged, evicted from the filter and written again in one
       interval: a read of counter 3 (trie hits) other than zero
   * - cp_abort_old_read_err, cp_abort_record_write_err
     - ``UNDO_AXI_ERR`` with detail 0 and 1
   * - cp_discarded_read_err
     - ``UNDO_AXI_ERR`` with detail 2, which aborts nothing
   * - cp_abort_ring_overflow, cp_abort_trie_lost, cp_ckpt_dropped
     - ``RING_OVERFLOW``, ``TRIE_LOST`` and ``CKPT_DROPPED``
   * - cp_redo_abort_mram_write, cp_redo_abort_exhaustion,
       cp_redo_abort_commit_check, cp_redo_abort_overrun,
       cp_redo_abort_rollback, cp_redo_abort_lost_trie,
       cp_redo_abort_sb_write
     - ``REDO_ABORT`` with each detail from 1 to 7 (10.8), detail 2 being
       free-list exhaustion
   * - cp_rollback_writes_in_flight
     - Quiesce request in ``ROLLBACK`` mode, not yet acknowledged, while L2
       writes accepted at the slave have no B
   * - cp_rollback_in_checkpoint
     - The mode rising from ``CHECKPOINT`` to ``ROLLBACK`` while the request
       is high (3.5)
   * - cp_error_during_rollback
     - An error line raised during a ``ROLLBACK`` quiesce
   * - cp_rollback_refused_depth, cp_rollback_escalate, cp_rollback_abandon
     - ``ROLLBACK_REFUSED`` detail 1, ``ROLLBACK_ESCALATE`` and
       ``ROLLBACK_ABANDON``
   * - cp_reset_before_sb
     - A reset after writes to the trie arenas and before the superblock
       that follows them
   * - cp_apply_on_exhaustion, cp_apply_bad_source, cp_consol_merged_lost
     - ``POINT_LOST`` with detail 2, 1 and 3
   * - cp_ring_line_bad
     - ``RING_LINE_BAD``
   * - cp_base_apply
     - A superblock with the apply mark followed by one without it and with
       the base valid
   * - cp_consol_minute, cp_consol_hour
     - A superblock whose seconds count, or minutes count, is at least 2,
       so that a second was merged into an existing minute, or a minute into
       an existing hour
   * - cp_consol_hour_to_base
     - A superblock with the apply mark set and an hour (level 2) as
       entry 0
   * - cp_restore_slot0, cp_restore_slot1
     - A finished restore that chose slot 0, and one that chose slot 1
   * - cp_restore_fallback
     - A finished restore whose chosen superblock has a valid prefix shorter
       than its chain, so an entry that failed was given up
   * - cp_restore_other_slot, cp_restore_position
     - A finished restore with ``OTHER`` set, and one with a position above 0
   * - cp_restore_no_point, cp_restore_line_failed
     - ``RESTORE_FAILED`` with detail 1 and 2

10.3 Results
------------

The figures below were printed by ``make coverage`` at 8c83b8b after the
106 top-level Verilator runs of ``dv/tests.list`` on the full,
no-consolidator and undo-only builds, of which 103 passed and 3 were
known-fail. They are listed in the table below.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - RTL lines
     - 90 %
     - 97.2 % (7,218 of 7,424)
   * - RTL branch arms
     - 90 %
     - 95.4 % (3,072 of 3,221)
   * - Cover points
     - every one
     - 32 of 37

The cover points never hit are cp_redo_abort_commit_check,
cp_redo_abort_overrun, cp_rollback_in_checkpoint, cp_consol_merged_lost and
cp_restore_line_failed. No test of the list provokes their scenario, so they
are listed as known misses. Each of the five is now reached by its own test
(rollback_in_checkpoint, redo_abort_overrun, redo_abort_commit_check,
redo_consol_merged_lost and restore_line_failed, each run alone with
``--coverage``), and ``dv/coverage/known_misses`` no longer lists them. The
whole list has not been run with ``make coverage`` since.
``fj_recov_server.sv`` is the only file below 90 %
of its lines (83.8 %, branch arms 76.1 %). Five more files are below 90 %
of their branch arms: ``fj_commit.sv`` (4 of 6), ``fj_apply.sv`` (46 of 54,
where an apply that ends with an MRAM error is never reached),
``fj_sched.sv`` (87.3 %), ``fj_commit_ev.sv`` (7 of 8) and
``fj_commit_ctl.sv`` (88.7 %). The ``default`` items of fully decoded
``case`` statements are counted, and they are among the arms never reached.

The builds and runs of a74eea8 were measured with and without
instrumentation, one after the other under one build slot, with
``python3 dv/run_tests.py --sim verilator --no-unit -j 2`` and the same
command with ``--coverage``, at a load average of about 9 on the shared
machine. The times are given in the table below.

.. list-table::
   :header-rows: 1

   * - Job
     - Wall, instrumented
     - Processor, instrumented
     - Wall, plain
     - Processor, plain
   * - Build ``verilator`` (``-O2``)
     - 833 s
     - 1,136 s
     - 439 s
     - 766 s
   * - Build ``verilator-noconsol`` (``-O2``)
     - 366 s
     - 453 s
     - 344 s
     - 542 s
   * - Build ``verilator-undo`` (``-O0``)
     - 67 s
     - 93 s
     - 43 s
     - 72 s
   * - 106 top-level runs
     - 909 s (sum)
     - 901 s
     - 654 s (sum)
     - 653 s
   * - Whole run
     - 1,247 s
     - 2,583 s
     - 742 s
     - 2,032 s
   * - ``make coverage`` (self-test, merge and report)
     - 14 s
     - 13 s
     -
     -

The instrumentation adds 551 s of processor time (27 %) to the top-level
Verilator part of ``make test``, most of it in the full build and in the
runs. The 35 runs of at least 5 s took 1.0 to 1.7 times as long, 1.36 times
at the median. The no-consolidator build took
less processor time with instrumentation than without, which is within the
spread of the shared machine. The data files of the 106 runs take 81 MB.
