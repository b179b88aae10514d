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
     - AXI4 slaves over a 4 MB window (DRAM) that aliases higher addresses.
       Fixed or random latency, random ready and valid gaps on every
       channel, responses out of order across IDs and in order per ID, error
       responses by source, address and count, bit flips in the store and on
       read beats. One write can be held back, so that its data reaches the
       store only with its late B response.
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
beat, and from the last W handshake to the B response.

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
       Each old-line read that got an error response allows one skipped
       position and sequence number. After a rollback both continue from the
       end of the retained part.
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

In the tests run with ``+STRICT_RESET`` the top level checks that every
valid, ready, quiesce and interrupt output is low from the second reset cycle
on. Every test checks that the MRAM port stays idle. A test passes only when every check ran and none failed. Each test
prints one final line, ``TEST <name> PASS`` or ``TEST <name> FAIL: <reason>``,
and a watchdog (``+WATCHDOG``, 400,000 cycles by default) ends a hung test.

3 Tests
=======

Tests are selected with ``+TEST=<name>`` and seeded with ``+SEED=<n>``.
``+TRACE_LINE=<hex address>`` prints every L2 write, DRAM transaction, record
and snapshot that touches one line. The
default layout is one region at address 0, the ring at 0x10_0000 and the
metadata area at 0x20_0000 with the smallest slot that passes the check.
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
     - Reads after reset, writes to RO registers and unlisted offsets, PSTRB,
       W1C
     - Reset values, PSLVERR with zero data, wait states, ``o_irq``, first
       cycle ready rule
   * - prog_errors
     - Every programming check, check order, commands while disabled, busy
       and out of range, configuration writes while enabled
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
     - One bit or a 32-bit burst flipped in a record, then a rollback
     - ``RECORD_BAD`` with the CRC bit and the record address, interrupt.
       Full build: ``ROLLBACK_ESCALATE``. Undo-only build:
       ``ROLLBACK_REFUSED`` (detail 2), no recovery write, DRAM unchanged
   * - trie_corrupt
     - One bit flipped in every trie sector with entries, then rewrites
     - ``TRIE_LOST``, ``TRACKING_LOST``, rollback refused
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
   * - reset_mid_traffic
     - Reset with traffic in flight, APB read and AXI write from the first
       cycle after
     - Outputs low in reset, APB without wait states, write accepted within
       256 cycles and not logged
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
       a rollback command of depth 4 and a depth-1 rollback
     - ``STAMP`` back to 0 and ``GEN`` up by one every third advance,
       ``RETAINED`` capped at 3, ``DEPTH_RANGE``, refusal, snapshot compare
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
       stopped, 1 again
     - No record while stopped, DRAM contents, ``NOT_ENABLED``, new ``GIN``,
       ``RETAINED`` of 1, first record at the ring base, rollback
   * - old_read_order
     - Logged line written again (W0) with its B held 200 cycles,
       checkpoint, then a first write of the new interval to the line
     - Record of the new interval holds W0, rollback restores W0
   * - filter_fill_advance
     - First write to a line at DRAM latency 200, checkpoint before its
       decision, two writes to the line in the new interval
     - No hit for the first of them, a hit for the second, one record per
       interval, the new record holds the first write
   * - hint_alone
     - One hint with no traffic behind it, 1,000 idle cycles, checkpoint
     - One record for the line, in the interval that accepted the hint

The undo-only part (``REDO_EN`` = 0) is a second build of the testbench. It
runs rollback_basic and record_corrupt. old_read_order and
filter_fill_advance come from the counterexamples of the write-path model
(old-line read overtaking an older write, filter fill carrying an old tag).
The counterexamples of the commit and recovery model concern the MRAM path,
which is idle in this release, so they have no top-level test yet.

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
undo-only build, in which ``tb_top`` passes ``REDO_EN`` = 0 and
``CONSOLIDATOR_EN`` = 0 to the design (``-GREDO_EN=0`` on Verilator,
``-Ptb_top.REDO_EN=0`` on Icarus). Each pair of simulator and build is built
once and shared by its tests. A line of the form ``unit <name> <command>`` is
run as a shell command from the repository root, with ``BUILD`` replaced by
a folder of its own. It passes when the command exits with 0 and counts in the
same totals. Unit lines run in parallel with the builds and the top-level
tests, which take precedence once their build is ready.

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
     - Seconds per test or unit line (default 600)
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
into many files. The C++ is compiled without optimization because the build,
not the runs, dominates the time.

6 Results
=========

The whole list was run with ``make test`` (``dv/run_tests.py``) on Verilator
5.052 and Icarus Verilog 13: 56 lines passed and none failed. One line carries
a ``known_fail:`` marker, because the design misses a target of the interface
specification.

.. list-table::
   :header-rows: 1

   * - Test
     - Departure
   * - rollback_basic (undo-only build)
     - Replay at 10.52 cycles per line against 10, because the undo-only
       build reads and checks every record before it writes any line

7 Cases for parts not built
===========================

The cases below belong to the redo path, which this release does not
contain. Their rules are in section 10 of the interface specification, and
each becomes a directed test when its unit lands.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - Corrupt pool or base line
     - Commit a redo checkpoint, flip one bit of a pool line and of a base
       line, power loss, redo recovery
     - The validate pass reports the corrupt checkpoint and falls back, and
       DRAM is not written from it
   * - Line never written after start
     - Load line X, start on blank MRAM, commit checkpoints without writing
       X, power loss
     - Recovery restores X, or reports that no recovery point exists before
       the first full checkpoint commits
   * - Lost trie
     - Write A, inject a leaf-fill CRC error, next redo boundary, power loss
     - A's newest data is restored
   * - Interrupted base apply
     - Reset in the middle of a base apply with a corrupt node in the
       applied trie
     - Recovery restores the previous base image, never a mixture
   * - First writes in the forwarding window
     - New page per write inside the forwarding window, DRAM latency 40
     - One line every 12 cycles
   * - Copier before the role swap
     - REDO_RATIO 1, a write decided late into the previous trie
     - The line is copied or forwarded
   * - Copier claim before the grant
     - Copier claim and a write to the same line in the forwarding window
     - The MRAM copy holds the line as at the redo boundary
   * - Rollback across a committed boundary
     - Superblock B delayed, rollback across the boundary, reset after the
       first replay write
     - Recovery lands on the earlier boundary
   * - Fall-back superblock after a drop
     - Drop a committed trie, corrupt the newer superblock, power loss
     - No superblock offers the dropped trie
   * - Resume before the chain cut
     - Delay the B of the cut superblock after a redo recovery
     - The L2 stays quiesced until the B
   * - Abort with writes in flight
     - MRAM B delayed 500 cycles, rollback during a commit
     - No MRAM write lands on a line after it is allocated again
   * - Free ring too small
     - Program a free ring of exactly the pool lines
     - Start is rejected
