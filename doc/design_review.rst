.. ============================================================================
.. design_review.rst : review findings and their coverage
.. ============================================================================

=======================
Design Review Findings
=======================

1 Scope
=======

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second review of the plan and requirements
followed. Each finding below was worked as a concrete case. The fix column
gives what the design does now, and the coverage column names the test or
model run that exercises it. A finding on a part that is not built yet is
kept as a rule in the specification, and its coverage is marked not built.
Here n:k means undo interval k of redo interval n.

2 First review
==============

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - DR-1
     - A write of n:3 decided after the advance to n+1:0 was stamped into
       T(n+1) and forwarded into T(n), so T(n) held stale data
     - Critical
     - Every write carries its generation. The trie walker swaps roles when
       the interval mark of a new generation passes, after every older
       decision
     - Model ``write_path``; unit test ``trie`` (mark and swap cases)
   * - DR-2
     - Same-ID read data returning out of order blocked RREADY, and an
       old-line read sat behind it
     - Critical
     - A 64-byte slot per read entry; the memory masters hold RREADY and
       BREADY high outside reset
     - DRAM monitor in every top-level test; unit test ``icpt``
   * - DR-3
     - A committed T(n) dropped by a rollback across its boundary was never
       folded, so its lines missed every later checkpoint
     - Critical
     - Fold from the DRAM slot whether or not committed; the dropping
       superblock returns its lines
     - Top-level ``redo_rollback_cross``, ``redo_cr_drop_first``, ``redo_cr_drop_both``; unit tests ``commit``, ``recov``; model ``commit_recovery``
   * - DR-4
     - A build slot was reused while a fold still read it
     - Critical
     - The redo boundary waits for the fold and for a formatted slot; an
       undo boundary that would pass stamp 127 waits for the redo boundary
     - Unit test ``sched`` (postponement and the 127 rule)
   * - DR-5
     - Replay read a ring slot before its record write had its B response
     - Major
     - Before the first record read, the recovery sequencer waits for the
       interceptor, trie walker and undo-log writer to be idle
     - Top-level ``hint_then_write``, ``rollback_basic``, ``rollback_random``
   * - DR-6
     - Commit ran ahead of a forward whose line was not yet written
     - Minor
     - Commit waits for every allocated line's MRAM B response
     - Unit test ``commit`` (copy and forward writes acknowledged before the node copy); top-level ``redo_intervals``
   * - DR-7
     - With ``REDO_RATIO`` = 1 a filter tag repeated across a redo boundary
       and a write skipped its record
     - Critical
     - Filter tags hold the low 8 bits of ``GIN``; a sweep clears older tags
       after every advance
     - Unit test ``filter``; top-level ``filter_evict_rewrite``
   * - DR-8
     - A corrupted free-ring word handed out a referenced line
     - Critical
     - Ring lines of fifteen pointers with a CRC-32C; bad lines skipped
     - Unit test ``freelist`` (corrupt ring lines); top-level ``redo_ring_corrupt``
   * - DR-9
     - Falling back to the older superblock met lines the newer one had
       freed and reused
     - Critical
     - A line freed by superblock k is allocatable after superblock k+1
     - Unit tests ``commit`` and ``freelist`` (limit rule); monitor "no MRAM line both free and referenced" in every redo test; model ``commit_recovery``
   * - DR-10
     - An interrupted base apply left a torn base that recovery could choose
     - Critical
     - Superseded by R2-5
     - Unit test ``commit`` (apply sequence); top-level ``redo_base_apply``, ``redo_cr_mark_base``; model ``commit_recovery``
   * - DR-11
     - The undo-only build escalated a failing record to a redo recovery
       that does not exist
     - Minor
     - The undo-only build checks every record of the target before writing
     - Unit test ``recov`` (both builds); top-level ``record_corrupt`` on both builds
   * - DR-12
     - The filter read, SECDED decode and compare did not fit one cycle
     - Critical
     - 512-deep RAM per way, raw compare, syndrome in parallel, non-zero
       syndrome is a miss
     - Unit test ``filter``; timing in ``doc/synthesis.rst``
   * - DR-13
     - First writes on a new page each time cost 45 write beats a line
     - Major
     - Sectored node cache, formatted build slots; with R2-4 each sector
       carries its own CRC, so no header moves
     - Top-level ``first_write_page``, unit test ``trie``
   * - DR-14
     - Two copier claims could not copy a full redo set in time
     - Major
     - Eight claims, each dropped when its read data arrives
     - Unit test ``copier`` (eight claims, 7.3 cycles per line); top-level ``redo_copier_rate``
   * - DR-15
     - MRAM capacity was never checked and exhaustion could abort every
       later checkpoint
     - Major
     - Start-time pool checks; early base apply on exhaustion
     - Unit test ``commit`` (exhaustion and apply loop); top-level ``redo_exhaustion``
   * - DR-16
     - Stamp 127 was both a real stamp and the fold marker
     - Critical
     - Folded entries carry their own flag; all 128 stamps are real
     - Unit test ``trie``; unit test ``sched`` (127 rule)

3 Second review
===============

The second review worked six cases through the plan. Every one held for the
plan as written.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - R2-1
     - No check covered MRAM pool or base-image lines, so a bit flip there
       was restored as good data
     - Critical
     - A tag per line (CRC-32C and line address) checked by the validate pass
       before DRAM is written
     - Unit tests ``undo_wr`` and ``copier`` (tags written), ``apply`` (tags checked), ``restore`` (tags checked by the validate pass)
   * - R2-2
     - A build slot had to stay intact for a rollback across a boundary and
       already be zeroed for the next trie at the same boundary
     - Critical
     - Three build slots; a retired slot is formatted during the following
       redo interval by the trie walker, present in every build, and the
       boundary waits for it
     - Unit tests ``trie`` and ``sched``
   * - R2-3
     - Lines never written after start, or recorded only in a lost trie,
       were never captured in MRAM
     - Critical
     - At start and after a lost trie every protected line enters the trie
       as folded; blank MRAM has no recovery point until that commit
     - Unit test ``copier`` (capture); unit test ``commit`` (full flag); top-level ``redo_intervals``, ``redo_lost_trie``
   * - R2-4
     - A stamp bit flip in a fetched sector could not be checked, so a write
       skipped its record
     - Critical
     - Every 16-byte sector holds 96 bits of entries and its own CRC-32C
       over the entries and its position, checked on every fill
     - Unit test ``trie``; top-level ``trie_corrupt``
   * - R2-5
     - A reset during a base apply with a corrupt trie left a half-updated
       base chosen as valid
     - Critical
     - The updated base is built in a second area and switched by one
       superblock write
     - Unit tests ``apply`` and ``commit`` (second area, switch by one superblock); top-level ``redo_base_apply``; model ``commit_recovery``
   * - R2-6
     - Scattered first writes in the forwarding window needed 13 write beats
       a line against the 12-cycle target
     - Major
     - Per-sector CRC removes header write-backs: 4 + 5 + 1 + 1 = 11 beats
     - Top-level ``redo_first_write_page`` inside the forwarding window, and
       ``first_write_page`` outside it

4 Model findings
================

The Murphi models (``doc/models.rst``) worked the write path and the commit
and recovery protocol at their smallest colliding sizes. Each fault below was
found with the fix taken out again and passes with it in.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - WP-1
     - An old-line read overtook an older, released write to its line that
       had no B response yet, so the record held stale data
     - Critical
     - A log request enters the undo-log writer only once every older entry
       on its line has retired (``o_line_free``)
     - Model ``write_path``; top-level ``same_line_collisions``,
       ``old_read_order``, ``rollback_random``
   * - WP-2
     - The copier started before the trie walker swapped roles and missed a
       line stamped late into the previous trie
     - Critical
     - Copier starts after the generation's mark passes the walker
     - Unit test ``commit`` (copy only after the swap write-back); top-level ``redo_intervals``
   * - WP-3
     - The copier's previous-trie claim overtook an older write's decision
     - Critical
     - Claim the trie entry only after the interceptor grant
     - Unit test ``copier`` (walker claim only after the interceptor grant); top-level ``redo_copier_page_race``
   * - WP-4
     - A filter fill decided before a mark arrived after the sweep with the
       old tag
     - Minor
     - The filter drops fills whose tag is older than the last decision
     - Unit test ``filter``; top-level ``filter_fill_advance``
   * - MC-1 to MC-7
     - Replay before the crossed trie is dropped, a fall-back superblock still
       offering a dropped trie, resume before the chain cut lands, an abort
       with MRAM writes in flight, a corrupt source line in a base apply, a
       lost base image during a marked apply, a free ring too small for the
       fall-back
     - Critical to minor
     - Rules in section 10 of the interface specification
     - Top-level ``redo_cr_drop_first``, ``redo_cr_drop_both``, ``redo_cr_cut_wait``, ``redo_cr_drain``, ``redo_cr_src_check``, ``redo_cr_ring_room``, ``redo_cr_mark_base``; model ``commit_recovery``

5 Review of the redo path
=========================

A reviewer with only the requirements, the plan and the redo-path rules of
the specification worked cases through the redo path before it was built.
The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - RR-1
     - A fold or copier walk read T(n) from DRAM while a dirty sector of it
       was still in the node cache, so a stamped line was missed
     - Critical
     - At the generation swap the walker writes back every dirty sector of
       the retired trie, and the copier, a fold or the committer read the slot
       only after that write-back (``o_prev_synced``)
     - Unit test ``trie`` (previous-slot image after the flag rises);
       top-level ``redo_intervals``, ``redo_rollback_cross``
   * - RR-2
     - One bad MRAM line stopped the base apply for good
     - Major
     - The apply treats a source line that fails its tag as lost, folds it
       into the current trie, reports ``POINT_LOST`` and finishes
     - Unit tests ``apply`` (bad tags) and ``consol`` (lost lines);
       top-level ``redo_cr_src_check`` (no consolidator) and
       ``restore_apply_bad_src`` (both builds)
   * - RR-3
     - Recovery never tried the intact older superblock
     - Major
     - Rules in the interface specification (10.11, 10.12), built in the
       restore engine
     - Unit test ``restore`` (a newer superblock with a corrupt entry against
       an intact older one, and a corrupt merged hour); top-level
       ``restore_corrupt_hour``, ``restore_corrupt_node`` and
       ``restore_corrupt_sb``
   * - RR-4
     - One error response on a node sector fill stopped all checkpointing
       until a new start
     - Major
     - A lost trie forces a checkpoint that is also a redo boundary, aborts
       the checkpoint in progress, starts a formatted trie with a full
       capture and clears the filter; undo logging goes on
     - Unit test ``trie`` (lost trie in each slot); unit test ``sched``;
       top-level ``trie_corrupt``, ``redo_lost_trie``
   * - RR-5
     - First writes in the forwarding window fell short of one line per 12
       cycles because the previous-trie lookup followed the current-trie walk
     - Budget
     - The previous-trie lookup starts at the filter miss in parallel, and
       its forward decision joins the undo-log writer by entry
     - Unit tests ``trie`` (window rate) and ``undo_wr`` (decisions before
       and after their requests); top-level ``redo_first_write_seq``,
       ``redo_first_write_page``
   * - RR-6
     - A superblock write with an error response was taken as not written,
       while the slot might hold it
     - Major
     - The next superblock takes the next sequence number in the same slot,
       and lines are published only by the limit rule of 10.6
     - Unit test ``commit`` (superblock error); top-level ``redo_sb_err``

6 Review of the redo RTL
========================

The redo RTL was read by a reviewer who worked cases through it before the
top-level redo tests ran. The findings are listed below. The redo cluster is
now connected at the top level, and the top-level tests named below run
with it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - RT-1
     - A redo build never finished its start, because the committer was held
       in reset until the engine was enabled
     - Critical
     - The redo cluster runs from the start pulse on
     - Seen at the top level while the cluster was connected; to be covered
       by every full-build test once it is connected again
   * - RT-2
     - A rollback crossing the redo boundary hung the engine when another
       abort was pending
     - Critical
     - Every crossing request is answered after the abort or drop completes
     - Unit test ``commit`` (``rb_abort``, ``rb_same``, ``rb_halted``); unit
       test ``recov`` (crossing)
   * - RT-3
     - The copy never started once a forward had been made, because forward
       writes kept the previous trie dirty
     - Critical
     - The committer starts the copy on a new input that only the swap
       write-back raises, driven by the walker's ``o_prev_flushed``
     - Unit tests ``commit`` (``fwd_dirty``) and ``trie`` (flag after the
       swap write-back)
   * - RT-4
     - A write that needed no pool line aborted the checkpoint whenever the
       allocator happened to be empty
     - Major
     - The walker reports exhaustion (``o_fwd_exhausted``) only for a
       forward that needed a line
     - Unit tests ``commit`` (``fwd_exh_idle``) and ``trie`` (window with
       an exhausted allocator)
   * - RT-5
     - A free-list MRAM error outside an open checkpoint was dropped, and a
       failed ring write could later be published
     - Major
     - Such an error stops the redo path, and a failed ring read is reported
     - Unit tests ``commit`` (``ring_err``) and ``freelist``
   * - RT-6
     - A rollback crossing was answered while T(g)'s fold was pending, and
       more superblocks were issued after three errors
     - Minor
     - Crossings wait for the fold; no superblock after three errors until
       the next commit
     - Unit test ``commit`` (``rb_fold``, ``sb_stop``)
   * - RT-7
     - The base-apply guard window covered every pool tag
     - Minor
     - The window starts at the base-image tags
     - To be checked when the cluster is connected
   * - RT-8
     - With the cluster connected, the full capture at start stalled the
       filter long enough for a second advance to change the epoch under a
       mark that was still waiting, so the filter would have missed one
       interval's mark
     - Critical
     - The scheduler starts no quiesce while the interceptor holds an
       untaken mark (``o_mark_pend``), and both units assert it
     - Unit tests ``sched`` (section 10, stalled mark) and ``icpt``
   * - RT-9
     - A stop during a redo job reset the committer while the copier still
       ran, and a start could be taken before the MRAM responses were in
     - Major
     - A stop drains the cluster before its units are cleared (7.2 of the
       interface specification), and a start is refused with ``BUSY`` while
       it drains
     - Unit tests ``commit`` (``stop_copy``, ``stop_commit``) and ``regs``
       (start while draining)
   * - RT-10
     - Folds of the full capture took the walker ahead of write
       operations, which slowed first writes at start to 17 cycles per line
     - Major
     - Operations go ahead of folds, with an age limit of 32 cycles so that
       folds are not starved
     - Unit test ``trie`` (first writes against a fold flood)
   * - RT-11
     - A restore stopped on a bad entry left line jobs in the leaf unit,
       which the next restore took as its own
     - Major
     - A stopped run stays closed and the next start frees its buffers; a
       restore starts only with its three units idle
     - Unit test ``restore`` (random cases)
   * - RT-12
     - The start was reported done before the node cache had swept its
       RAMs, so the first hint after a start waited about 430 cycles with
       the walker closed
     - Major
     - The trie reports its start done only after the sweep
     - ``hint_bound`` (both builds)
   * - RT-13
     - The DRAM monitor kept reads open across a reset when no write was
       open, and reported a later L2 write to the same line as unordered
     - Minor (testbench)
     - The monitor drops all bus state on the first cycle of reset
     - ``hint_reset``
   * - RT-14
     - Previous-trie claims of one page read their leaf sectors one at a
       time, so the copy at the top ran at 25.94 cycles per line
     - Major
     - Claims of one page follow each other at the leaf step only, and a
       claim that misses fills the rest of its leaf in one burst (CR-1)
     - Top-level ``redo_copier_rate`` (7.59 cycles per line)
   * - RT-15
     - A forward lookup still in the walker at the head reset that ends an
       abort was not refused. One that had taken its pointer before the
       reset, while its log request waited in the walker's queue, sent it
       after the reset had given the line back, and one that was still
       waiting could take a pointer from the reset head for a checkpoint
       that no longer existed. Either way a pool line could be written for
       the aborted checkpoint after the next checkpoint had taken it
     - Critical
     - Forward lookups held at the reset, or taken in its cycle, are
       refused like claims and answer no forward. A forward decided before
       the reset but not yet sent is sent as no forward, and no pointer is
       taken in the reset cycle
     - Unit test ``trie`` (forward lookups across a head reset, one after
       taking its pointer and one before); assertions ``a_abort_no_take``
       and ``a_abort_no_fwd``

7 Review of the copy path and port sharing
==========================================

The connected redo cluster missed its budgets at the top level, and the
plan was amended for the copy path and for sharing the DRAM port (CR-1 to
CR-3). A reviewer with only the requirements and the amended plan worked
cases through the amendment and found CR-4 to CR-8. The findings are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - CR-1
     - The copier's claim hold included the walker's latency, and the walker
       chained each claim of a page behind its predecessor's one-beat sector
       fill, so the copy ran at 25.9 cycles per line
     - Budget
     - The copier issues the line read and the walker claim side by side at
       the interceptor grant, drops the claim once the data is buffered and
       lets the walker's answer decide the buffer. A claim that misses its
       leaf fills the rest of the leaf in one burst
     - Unit tests ``copier`` (read at the grant, drop after the data, 6.70
       to 6.76 cycles per line) and ``trie`` (3.26 cycles per claim on
       leaves that are not resident); top-level ``redo_copier_rate``
   * - CR-2
     - A first write to a new page held its entry for a sector fill, an
       old-line read, a record write and the data write in series
     - Budget
     - The old-line read is issued at the filter miss once the write's
       hazards have cleared, beside the trie walks, and is dropped if the
       trie finds the line logged
     - Unit test ``undo_wr`` (early reads, drops before, during and after
       the read); top-level ``first_write_page``
   * - CR-3
     - Background traffic (capture, copier, fold) took the DRAM write
       channel, and first writes fell to 17 cycles per line
     - Budget
     - The DRAM port serves the write path first, with the limits of CR-5
       and CR-7
     - Unit test ``mem_port``; top-level ``first_write_seq``,
       ``redo_first_write_capture``, ``redo_first_write_copier``
   * - CR-4
     - A copier claim found a resident leaf sector and took the pointer
       ahead of an older forward lookup of its line that waited on an
       interior fill, so the copy carried data from after the boundary
     - Critical
     - Lookups and claims of one page take their leaf steps in arrival
       order, and the walker claim is sent only after the interceptor grant
     - Assertion ``a_claim_order``; unit test ``trie`` (claim during a
       slow interior fill); top-level ``redo_cr4_order``
   * - CR-5
     - Write-path reads waited 40 to 100 beats behind background reads that
       the DRAM returns in order, and each T(n) leaf was read twice
     - Major
     - At most 8 background read beats are outstanding while a write-path
       read waits or is outstanding, and background gets 2 of every 12 read
       beats when both wait. The copier reads only T(n)'s interior nodes and
       takes its lines from walker scans of each leaf (valid entries with
       pointer 0 in the walker's leaf frame), so each leaf is read once per
       copy
     - Unit test ``mem_port`` (limit and share); ``make formal`` (limit);
       unit tests ``copier`` (no leaf read in a copy, only offered lines
       claimed) and ``trie`` (scans racing forwards and claims); top-level
       ``redo_first_write_copier`` (13.53 cycles per line, still above 12)
   * - CR-6
     - Write beats inside the forwarding window were undercounted
     - Budget
     - Write-backs carry no separate header beats, and several write bursts
       are kept outstanding
     - Top-level ``redo_first_write_page``, ``redo_first_write_seq``
   * - CR-7
     - A background write burst blocked the fast path, because AXI4 does not
       interleave write data
     - Major
     - Background write bursts are at most two beats and start only while
       no L2 write is in the fast-path pipeline. A redo boundary waits for
       its formatted slot
     - Unit test ``mem_port`` (hold and two-beat limit); ``make formal``
       (hold); top-level ``redo_fast_path_bg``
   * - CR-8
     - An error response on a speculative old-line read of a line already
       logged aborted an interval that nothing had damaged
     - Minor
     - An error acts where its data is used. On discarded data it is logged
       (``UNDO_AXI_ERR``, detail 2) and aborts nothing. The copier treats a
       read error on a skipped line the same way
     - Unit tests ``undo_wr`` and ``copier``; top-level
       ``redo_cr8_spec_err``

8 Faults found by the top-level redo and restore tests
======================================================

The top-level redo and restore tests, run with the cluster connected, found
the faults below in the RTL. Each was fixed in the RTL and is covered by the
test named. Faults that were in the tests themselves were fixed there and are
not listed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 32 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Coverage
   * - TR-1
     - After an aborted checkpoint the next advance was not a redo boundary,
       so the folded trie joined the next generation's checkpoint late
     - Major
     - The scheduler holds the forced checkpoint until a boundary can be
       taken, so the advance after an abort is the forced redo boundary
     - Unit test ``sched``; top-level ``redo_mram_err_commit``,
       ``redo_abort_claims``
   * - TR-2
     - A superblock write whose retry completed was not counted as a
       commit, so the chain in MRAM ran ahead of the published one
     - Major
     - A completed retry publishes the commit (``REDO_COMMIT``)
     - Unit test ``commit``; top-level ``redo_sb_err``
   * - TR-3
     - A rollback that had to drain while the copier held granted claims
       waited for the whole copy, which could take longer than the quiesce
       allows
     - Major
     - The recovery sequencer pauses copier claims while a rollback drains,
       and every granted claim finishes its read
     - Unit test ``recov``; top-level ``redo_rollback_claims``
   * - TR-4
     - The full capture after a lost trie could start before the trie had
       recovered, and the folds the lost trie dropped left a checkpoint
       marked full without 314 of its lines
     - Critical
     - The capture waits for the trie's recovery, and a pending capture does
       not hold the redo boundary meanwhile
     - Top-level ``redo_lost_trie``
   * - TR-5
     - A fold that missed its leaf read one sector at a time, so the capture
       after a second start ran at 19.5 cycles per fold and held the next
       boundary to stamp 127
     - Budget
     - A fold miss fills the rest of its leaf in one burst, as a claim does
     - Top-level ``redo_first_write_capture``, ``redo_lost_trie``
   * - TR-6
     - The trie's write-back raised its AW before its data was read, so an
       L2 write waited behind a 16-beat burst (11 cycles added)
     - Major
     - Write-back data is read before its AW, bursts are at most four
       sectors, and the DRAM port's background hold is registered
     - Unit test ``mem_port``; ``make formal``; top-level
       ``redo_fast_path_bg``
   * - TR-7
     - An undo write tracker read the forward-decision wait bit of a record
       buffer that a newer request had already reused, so releases inside
       the forwarding window came about 37 cycles late
     - Budget
     - Each tracker latches that its own forward decision is in
     - Unit test ``undo_wr``; top-level ``redo_first_write_seq``,
       ``redo_first_write_page``
   * - TR-8
     - A restore wrote its first superblock over the chosen one, so a power
       loss during that write could leave only the superblock that failed
       its check
     - Critical
     - The first restore superblock goes to the other slot, the second to
       the chosen slot, and every superblock write alternates slots
     - Unit test ``restore``; top-level ``restore_corrupt_sb``,
       ``restore_power_loss``
   * - TR-9
     - After a power loss the generation count restarted below the restored
       chain's last generation, so later entries could carry older
       generations than the entries before them
     - Critical
     - The release after a restore loads one more than the larger of
       ``GEN`` and the chosen point's last generation
     - Unit test ``sched``; top-level ``restore_power_loss``,
       ``restore_loss_rounds``
   * - TR-10
     - After a restore the committer rewrote the restored tail ring line
       with its free places marked unused, which lost pool lines
     - Major
     - The restore reads and checks the tail ring line and hands its
       pointers to the free list's tail
     - Unit test ``restore``; top-level ``restore_escalate``
