.. ============================================================================
.. recov.rst : recovery sequencer
.. ============================================================================

==========================================
fj_recov Recovery Sequencer
==========================================

1 Design
========

``fj_recov`` takes events from the sixteen error lines, applies the policy
of each event's class, runs undo rollbacks and, in redo builds, controls
restores from MRAM. It is built from the modules below:

* ``fj_recov_intake`` latches events and picks the next one to serve,
* ``fj_recov_server`` serves software requests and intake events by their
  policy, holds one waiting request and the freeze state,
* ``fj_recov_avail`` finds the rollback depths that are available,
* ``fj_recov`` holds the rollback sequencer and the event output,
* ``fj_recov_replay`` reads, checks and writes back undo records,
* ``fj_recov_restore`` starts, restarts and ends a run of the restore
  engine, and merges its DRAM writes with those of the replay.

The restore engine ``fj_restore`` sits beside ``fj_recov`` at the top
level. Types and ring helpers shared by these modules are in
``fj_recov_pkg``. The build parameter ``REDO_EN`` selects the behaviour on
a failing record (section 5) and enables restores (section 6).

2 Ports
=======

Every port is listed below. Pulses are one cycle wide. Types are from
``fj_cpr_pkg``.

.. list-table:: fj_recov ports
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - Regions, ring base and size, ``redo_ratio``
   * - ``i_err_valid``, ``i_err_class``, ``i_err_mask``
     - in
     - 16, 32, 16
     - Error lines, class of line k in bits [2k+1:2k], line enable
   * - ``i_policy``
     - in
     - ``policy_t`` [4]
     - Policy per class
   * - ``i_sw_rollback``, ``i_sw_depth``
     - in
     - 1, 4
     - Software rollback pulse and depth
   * - ``i_sw_restore``, ``i_sw_position``
     - in
     - 1, 4
     - Software restore pulse and position
   * - ``i_enable``
     - in
     - 1
     - Engine enabled; a REDO policy is refused while low
   * - ``o_rb_req``, ``i_rb_quiesced``, ``o_rb_done``
     - out, in, out
     - 1
     - Rollback quiesce request, L2 acknowledged, release pulse
   * - ``i_gen_gin``, ``i_prev_gin``
     - in
     - ``gin_t``
     - Interval numbers at which the current and the previous redo
       generation began
   * - ``o_rb_cross``, ``i_rb_cross_done``, ``o_rb_folded``
     - out, in, out
     - 1
     - Settle the checkpoint of the previous trie before the replay, settled,
       fold the previous trie after the release
   * - ``i_icpt_idle``, ``i_undo_idle``, ``i_trie_idle``
     - in
     - 1
     - Drain conditions before the first record read
   * - ``i_seg``, ``i_seg_count``
     - in
     - ``seg_t`` [8], 4
     - Segment table, newest first
   * - ``i_wr_pos``, ``i_next_seq``, ``i_epoch``
     - in
     - ``ring_pos_t``, ``seq_t``, ``epoch_t``
     - Next record position and sequence number, current interval
   * - ``o_truncate_valid``, ``o_truncate_depth``
     - out
     - 1, 4
     - Drop the newest segments after a completed rollback
   * - ``o_filter_clear``, ``o_block``
     - out
     - 1
     - Clear the first-write filter, hold the interceptor
   * - ``o_claim_hold``
     - out
     - 1
     - Refuse new copier claims during the drain
   * - ``o_dram_*``, ``i_dram_*``
     - 
     - memory client
     - Record reads and line write-backs
   * - ``o_freeze``, ``i_unfreeze``
     - out, in
     - 1
     - Freeze state, software release
   * - ``o_active``
     - out
     - 1
     - The sequencer is not idle (``STATUS.ROLLBACK``)
   * - ``o_busy``
     - out
     - 1
     - ``o_active``, or a request that will start a rollback or restore is
       held, from the cycle after its pulse or its event (``PERR_BUSY``)
   * - ``o_retained``
     - out
     - 4
     - Rollback depths available now (``STATUS.RETAINED``)
   * - ``o_ev_valid``, ``o_ev``
     - out
     - 1, ``log_ent_t``
     - Error log event, at most one a cycle
   * - ``o_cnt_rollback``, ``o_cnt_restored``, ``o_cnt_err_event``
     - out
     - 1
     - Counter pulses
   * - ``o_irq_event``
     - out
     - 18
     - Interrupt pulses, bits ``IRQ_*``
   * - ``o_restore``
     - out
     - 1
     - A restore is pending or running (``STATUS.RESTORE``)
   * - ``i_mram_idle``
     - in
     - 1
     - Every MRAM write of the redo path has completed
   * - ``o_rs_start``, ``o_rs_position``, ``o_rs_abandon``
     - out
     - 1, 4, 1
     - Restore engine control (``i_start``, ``i_position``, ``i_abandon``)
   * - ``i_rs_busy``, ``i_rs_done``, ``i_rs_ok``
     - in
     - 1
     - Restore engine ``o_busy``, ``o_done`` and ``o_result.ok``
   * - ``o_rs_clear``, ``i_rs_clear_done``
     - out, in
     - 1
     - After a restore that succeeded, the build slots are formatted, the
       ring is cleared and a new redo generation starts from the written
       superblock, numbered above the restored point. The done pulse
       follows when all of it has finished
   * - ``i_rs_dram_*``, ``o_rs_dram_*``
     - 
     - memory client
     - Restore engine DRAM writes (AW, W, B valid), merged onto this unit's
       client. The B payload is ``i_dram_b``

3 Error intake and policy
=========================

An event on line k is a rising edge of ``i_err_valid[k]`` while
``i_err_mask[k]`` is set. The line's class is sampled in the same cycle.
Each line holds one pending event with the most severe class seen since it
was last served, so a second edge on a pending line merges into it. The
severity order from high to low is power warning (3), watchdog (2), ECC (1)
and lockstep (0). The pending event with the most severe class is served
first, and the lowest line wins among equal classes.

Every served event is logged as ``EV_ERR_INTAKE`` (``SOURCE`` = line,
``CLASS`` = class, ``DETAIL`` = the policy word in the ``POLICYc`` layout)
and pulses ``o_cnt_err_event``. The action of the class policy then
follows the table below.

.. list-table:: Policy actions
   :header-rows: 1

   * - Action
     - Result
   * - ``LOG``
     - Nothing more
   * - ``IRQ``
     - Interrupt ``ERR_EVENT``
   * - ``UNDO``
     - Interrupt ``ERR_EVENT`` and a rollback of ``DEPTH`` (section 4)
   * - ``REDO``
     - A restore with ``DEPTH`` as position (section 6). It is refused with
       ``EV_ROLLBACK_REFUSED`` and interrupt ``ROLLBACK_FAILED``, with
       detail 4 when ``REDO_EN`` = 0 and detail 1 while ``i_enable`` is low
   * - ``FREEZE``
     - ``o_freeze`` is set, ``EV_FREEZE`` is logged and interrupt ``FROZEN``
       is raised. The freeze holds until ``i_unfreeze``
   * - 5 to 7
     - Treated as ``LOG``

A software rollback (``i_sw_rollback``) takes the same path as an ``UNDO``
action, and a software restore (``i_sw_restore``) the same path as a
``REDO`` action, but neither logs ``EV_ERR_INTAKE`` or raises
``ERR_EVENT``. They are served before any pending line event, and a
waiting request (section 6.2) is served before both.

Events that the sequencer logs for itself carry ``SOURCE`` and ``CLASS``
zero. ``GIN`` is always ``i_epoch.gin`` at the time the event leaves.

4 Rollback
==========

4.1 Availability
----------------

A rollback of depth d is available when 1 <= d <= ``i_seg_count``,
d <= ``redo_ratio`` and none of segments 0 to d-1 is aborted. In redo builds
segment d-1 must also have a ``gin`` not below ``i_prev_gin``, so no
rollback crosses more than the current redo boundary. A request for
a depth that is not available logs ``EV_ROLLBACK_REFUSED`` with detail 1,
raises ``ROLLBACK_FAILED`` and changes nothing else. ``o_retained`` is the
largest available depth. Availability is checked when the request is
served and again after the drain, because the segment table may move while
the quiesce is raised. A depth found unavailable at the second check is
refused in the same way, with ``o_rb_done`` releasing the quiesce.
``i_prev_gin`` takes its new value in the cycle of the redo boundary, and
the segment table is read one place deeper from the advance, so
``o_retained`` follows the advance after one cycle.

4.2 Sequence
------------

The sequencer raises ``o_active`` and ``o_rb_req`` and waits for
``i_rb_quiesced``. It then raises ``o_block`` and waits until
``i_icpt_idle``, ``i_undo_idle`` and ``i_trie_idle`` are all high, so no
write, hint, record or forward is still waiting for its B response. The
replay follows (section 5).

``o_claim_hold`` is high during that wait and refuses new copier claims at
the interceptor. A running copy would otherwise keep a claim open at every
moment, and the interceptor would not go idle before the copy ends. Claims
already granted finish with their DRAM reads, which also lets the writes that
wait behind them complete. The copier goes on during the replay, because
every line that the replay writes already has its pool line in T(g) and is
skipped by the copier.

A completed replay ends with the cycle shown below. ``o_rb_req`` stays high
up to and including the ``o_rb_done`` cycle. ``o_block`` stays high in that cycle
and the next, in which the scheduler's advance reaches the interceptor. A write
or hint accepted before the advance would carry the interval that was just
truncated, and its record would be placed in the segment of an older interval.

.. list-table:: End of a completed rollback
   :header-rows: 1

   * - Signal
     - Value in the release cycle
   * - ``o_truncate_valid``, ``o_truncate_depth``
     - 1, d
   * - ``o_filter_clear``, ``o_rb_done``, ``o_cnt_rollback``
     - 1
   * - ``o_block``
     - 1
   * - ``o_active``
     - 0
   * - ``o_irq_event``
     - ``ROLLBACK_DONE``

``EV_ROLLBACK_DONE`` with detail d is logged just before the release.

4.3 Errors during a rollback
----------------------------

Intake keeps running while a rollback is active, and every event is
logged. An ``UNDO`` event whose depth is greater than the running depth
and available abandons the replay. Reads and write-backs already issued
drain, ``EV_ROLLBACK_ABANDON`` is logged with the new depth, and the replay
starts again from the newest record. Before the replay has begun the
deeper depth simply replaces the running one. A greater depth that is not
available is refused as in 4.1 and the rollback continues. Any other event
leaves the rollback running. A ``FREEZE`` action is held until the
rollback has ended and is then applied as in section 3.

5 Replay
========

5.1 Record order
----------------

The replay visits records from the newest (the position before
``i_wr_pos``, sequence ``i_next_seq - 1``) back to the start of segment
d-1, inclusive. The record count is ``i_next_seq - i_seg[d-1].seq``. The
position before slot 0 of page p is slot 50 of page p-1, and page 0 is
preceded by page ``ring_pages - 1``. A record's byte address is
``(ring_base + page) * 4096 + slot * 80``.

5.2 Reads and checks
--------------------

Each record is read with one five-beat INCR burst. Up to eight reads are
outstanding, each with its own ID (0 to 7), and data may return in any
order. Read data is registered once and then goes into an eight-entry
reorder buffer in flops (8 x 80 bytes), and a running CRC-32C is kept per
entry as beats arrive.
Records are checked strictly in replay order. A record passes when every
check below holds, and a failing record sets each failing bit in the
detail of ``EV_RECORD_BAD``.

.. list-table:: Record checks
   :header-rows: 1

   * - Bit
     - Check
   * - ``RBAD_CRC``
     - CRC-32C over the 80 bytes, CRC field taken as zero, equals the CRC field
   * - ``RBAD_SEQ``
     - Sequence is ``i_next_seq - 1`` for the first record and one less for
       each one after
   * - ``RBAD_INTERVAL``
     - Interval number equals ``gin`` of the segment holding the record
   * - ``RBAD_ADDR``
     - Line lies in a protected region and the two reserved header bits are
       zero
   * - ``RBAD_AXI``
     - Read returned no error response and exactly five beats

The segment of a record is found from its distance r to the newest record.
It is the newest segment k for which r < ``i_next_seq - i_seg[k].seq``.
Because records and sequence numbers both advance by one, this is the same
segment as the one found from ring positions.

5.3 Write-back
--------------

A passing record's old line is written to its line address with one
four-beat INCR burst. Every write-back uses ID 8, so write-backs of the same
line land in replay order. W beats are sent only after their AW is
accepted. A reorder buffer entry is freed when its last W beat is staged,
and the next record read can then reuse it. The rollback completes after
the B response of every write-back. ``o_cnt_restored`` pulses for each
write-back that ends with an OKAY response.

5.4 Check pass
--------------

The undo-only build checks every target record before it writes any, in a
check pass that keeps no data. This pass reads the target records of one
ring page with a single INCR burst, from the oldest of them to the newest,
so a burst covers up to 51 records (255 beats) and never crosses a 4 KB
boundary. Pages are taken from the newest back, every burst uses ID 0 and up
to four bursts are outstanding. Records are checked as they stream in, one
every five beats, with the checks of 5.2. The expected sequence number and
interval of a record come from its distance to the newest record.
``RBAD_AXI`` also flags a burst whose RLAST is not on its last beat. After a
failing record no further burst is issued, the bursts already issued are
checked to their end, and the failing record nearest to the newest is
reported. The write pass then reads and checks every record again.

5.5 Failing records
-------------------

The outcome of a failing record depends on the build, as shown below.

.. list-table:: Failing record
   :header-rows: 1

   * - Build
     - Behaviour
   * - ``REDO_EN = 1``
     - The replay stops at the failing record. Records before it in replay
       order are restored, so DRAM is partly rolled back. ``EV_RECORD_BAD``
       (address = record address) and ``EV_ROLLBACK_ESCALATE`` (detail d)
       are logged, and a restore with position 0 follows under the same
       quiesce (section 6). The rollback ends with ``o_filter_clear``,
       ``ROLLBACK_FAILED`` and ``o_rb_done`` but without truncation.
   * - ``REDO_EN = 0``
     - The check pass of 5.4 runs before any write. On a failure ``EV_RECORD_BAD`` and ``EV_ROLLBACK_REFUSED`` (detail 2)
       are logged, ``ROLLBACK_FAILED`` is raised and the quiesce is
       released with ``o_rb_done``. Nothing is written. Otherwise the
       write pass of 5.2 and 5.3 follows.

A write-back that receives an error response stops the replay in either
build. It is logged as ``EV_RECORD_BAD`` with detail ``RBAD_AXI`` and the
line address, followed by ``EV_ROLLBACK_ESCALATE``, and ends as a failing
record of the full build.

6 Restore
=========

6.1 Sequence
------------

A restore request in Idle raises the quiesce as for a rollback and waits for
the drain. The sequencer then hands the position to ``fj_recov_restore``,
which waits for ``i_mram_idle`` and an idle engine and pulses
``o_rs_start``. When the engine reports ``i_rs_done`` with ``i_rs_ok``,
``o_rs_clear`` pulses and the release waits for ``i_rs_clear_done``. A
failed restore ends without the clear. The release cycle carries the
signals below.

.. list-table:: End of a restore
   :header-rows: 1

   * - Signal
     - Value in the release cycle
   * - ``o_filter_clear``
     - 1 after a restore that succeeded, or after an escalation
   * - ``o_truncate_valid``, ``o_cnt_rollback``
     - 0
   * - ``o_rb_done``
     - 1
   * - ``o_irq_event``
     - ``RESTORE_DONE`` or ``RESTORE_FAILED``, and ``ROLLBACK_FAILED`` after
       an escalation

The engine logs ``RESTORE_OTHER``, ``RESTORE_DONE`` and ``RESTORE_FAILED``
on its own event port, so ``fj_recov`` logs no event for a restore. Every
write of the engine answered OKAY pulses ``o_cnt_restored``. The DRAM
client belongs to the engine from the start of the restore control to its
end and to the replay otherwise. Neither has a burst or a response open at
the change.

6.2 Requests during a rollback or a restore
-------------------------------------------

The table below gives the outcome of a request that is served while the
sequencer is busy.

.. list-table:: Arbitration
   :header-rows: 1

   * - Running
     - Request
     - Outcome
   * - Undo rollback, from the quiesce to the last write-back response
     - ``REDO``
     - The rollback is abandoned (``EV_ROLLBACK_ABANDON`` with the depth
       being run), a replay in progress drains first, and the restore runs
       under the same quiesce, without a rollback interrupt
   * - Undo rollback, after its replay has ended
     - ``REDO``
     - Waits and is served after the release
   * - Undo rollback
     - ``UNDO``
     - Section 4.3
   * - Restore, before the engine has ended
     - ``REDO`` with a larger position
     - ``o_rs_abandon``, the engine drains, and it starts again with the
       new position
   * - Restore
     - Any other ``UNDO`` or ``REDO``
     - Waits. One request waits at a time. A ``REDO`` replaces an ``UNDO``,
       and a larger value replaces a smaller one of the same action. It is
       served when the sequencer is idle again
   * - Either
     - ``FREEZE``
     - Applied after the release

A restore that is pending but not yet handed to the engine takes a larger
position directly. A waiting ``UNDO`` always followed a restore and is
refused with detail 1 and ``ROLLBACK_FAILED`` when it is served, without a
look at the segment table, because the restore has emptied the ring and the
release has begun a new interval.

7 Performance
=============

Each restored line costs five read beats and four write beats. The table
below gives the replay rate measured by the unit testbench with 600
records, a fixed DRAM latency of 40 cycles and no backpressure. The
overall figure runs from the first record read to ``o_rb_done``.

.. list-table:: Measured replay rate (cycles per restored line)
   :header-rows: 1

   * - Build
     - Overall
     - Write pass
   * - ``REDO_EN = 1``
     - 7.13
     - 7.13
   * - ``REDO_EN = 0``
     - 12.21
     - 7.13

The check pass of the undo-only build takes 5.08 cycles a line in this run,
close to the five read beats of a record. The build reads every record
twice, so its overall rate cannot meet one line every 10 cycles, while its
write pass does.

8 Assertions
============

The assertions below are compiled with ``FJ_ASSERT``.

.. list-table:: Assertions
   :header-rows: 1

   * - Module
     - Property
   * - ``fj_recov_replay``
     - AR, AW and W hold valid and payload until ready
   * - ``fj_recov_replay``
     - Reorder buffer never holds more than eight records, and at most eight
       reads are outstanding
   * - ``fj_recov_replay``
     - Read data only arrives for an outstanding entry and never past five
       beats
   * - ``fj_recov_replay``
     - AW and W only in the write pass, B only with a write-back outstanding
   * - ``fj_recov_replay``
     - Issue, check and write-back pointers stay in order
   * - ``fj_recov_replay``
     - Check pass data only with a burst outstanding and on ID 0, one
       outstanding read per queued burst, every burst within its page
   * - ``fj_recov``
     - One replay at a time and only in the run states
   * - ``fj_recov``
     - DRAM writes only while ``o_block`` is high in a write pass
   * - ``fj_recov``
     - ``o_rb_done`` and a high ``o_block`` follow the release state
   * - ``fj_recov``
     - No restore request is left when the sequencer is idle
   * - ``fj_recov_intake``
     - A served line was pending
   * - ``fj_recov_server``
     - One request served at a time, no waiting request in the undo-only
       build
   * - ``fj_recov_restore``
     - Restore writes only during a restore, replay writes never during
       one, no start while the engine is busy

9 Verification
==============

``dv/unit/recov/run.sh`` runs ``tb_recov`` for both builds on Verilator
and Icarus. A DRAM model returns reads of different IDs in random order and
reads of one ID in order, after a fixed latency, with optional
backpressure, and applies write-backs. It accepts record reads of one record
or of several whole records within a page, and an injected read error hits
the beats of one record. A model of the restore engine runs for a set
number of cycles, writes a set number of lines through the restore DRAM
port and reports a set result, and a model of the clear empties the
segment table. The testbench fills the ring with records whose CRC comes from its own
table-driven CRC-32C, keeps a shadow memory and snapshots it at each
interval start. The cases are listed below.

.. list-table:: Testbench cases
   :header-rows: 1

   * - Case
     - Expected result
   * - Depths 1 to 6, ring wrapping backwards, sequence numbers wrapping,
       an empty interval
     - DRAM equals the snapshot of the target, one ``EV_ROLLBACK_DONE``,
       truncate depth, one write-back per record
   * - Depth 0, 9, past the segment count, past the ratio, over an aborted
       segment
     - ``EV_ROLLBACK_REFUSED`` detail 1, no quiesce, no write
   * - One flipped bit, 16 cases, and a burst of 2 to 32 bits, 16 cases
     - The record is found, ``EV_RECORD_BAD`` names it. Full build: partial
       image and ``EV_ROLLBACK_ESCALATE``. Undo-only: no write and
       ``EV_ROLLBACK_REFUSED`` detail 2
   * - Read error, address outside regions, wrong interval, wrong sequence,
       each with a valid CRC
     - The single matching ``RBAD`` bit
   * - Simultaneous lines of mixed classes, a masked line, a merged second
       edge
     - Service order by class then line, merged class
   * - ``IRQ``, ``REDO``, ``FREEZE``, ``UNDO`` policies
     - Events and interrupts of section 3
   * - Shallower ``UNDO``, deeper ``UNDO`` and ``FREEZE`` during a rollback
     - One ``EV_ROLLBACK_ABANDON``, DRAM equals the deeper snapshot, freeze
       raised after the release
   * - Write-back error response
     - ``EV_RECORD_BAD`` with ``RBAD_AXI`` and the line, no truncation
   * - 600 records at latency 40
     - Rates of section 7, undo-only check pass read in page bursts
   * - Software restore with five engine writes, a failing restore
     - One start at the position, clear, filter clear, five lines counted
       and in DRAM, ``RESTORE_DONE`` only, or ``RESTORE_FAILED`` and no
       clear. Undo-only build: ``EV_ROLLBACK_REFUSED`` detail 4
   * - ``REDO`` policy, and ``REDO`` while disabled
     - A start at the policy depth, or ``EV_ROLLBACK_REFUSED`` detail 1
   * - Failing record in the full build (every corruption case)
     - A restore with position 0 after ``EV_ROLLBACK_ESCALATE``
   * - ``REDO`` with a larger position, then an ``UNDO`` and a smaller
       ``REDO`` during a restore
     - One abandon, starts at 1, 3 and then the waiting 2, every event
       logged
   * - ``UNDO`` during a restore, with the segment table emptied and with it
       kept by the clear
     - Refused with detail 1 after the release, no record read
   * - ``REDO`` during an undo rollback, at each of the first 60 cycles after
       the request and at each cycle near the end of the replay
     - ``EV_ROLLBACK_ABANDON`` of the depth, a restore, ``RESTORE_DONE`` only,
       or after the replay has ended ``EV_ROLLBACK_DONE`` and then the
       restore. Never a restore request left over
   * - ``REDO`` while the cross waits
     - ``EV_ROLLBACK_ABANDON``, no record read, a restore
   * - Previous boundary at the fifth newest interval, and one GIN past it
     - ``o_retained`` 5 and 4, depth 6 refused with detail 1 and no quiesce,
       depth 5 crosses once. Undo-only build: 6 and no limit
   * - Software rollback, policy rollback and software restore
     - ``o_busy`` from the cycle after the request to the release
