.. ============================================================================
.. architecture.rst : microarchitecture and unit interfaces
.. ============================================================================

=====================================
Fornjot-CPR Microarchitecture
=====================================

1 Overview
==========

Fornjot-CPR sits between the shared L2 and the DRAM controller. Every L2 write
to a protected region is tagged at its AW handshake with the current undo
interval and redo generation, and is decided in AW order by a short pipeline:
the first-write filter, the trie walker and the undo-log writer. A write is
released to DRAM once its line is known to be logged in its own interval. The
old copy of a line is logged as a five-beat record in a DRAM ring before the
first write of each interval lands, so a rollback replays the ring backwards.
The hybrid undo/redo scheme follows "KIMA: Hybrid Checkpointing for Recovery
from a Wide Range of Errors" (sections 3 and 4). The write-hold rule, the
ownership hint and the global checkpoint with flush and barrier follow
"ReVive: Cost-Effective Architectural Support for Rollback Recovery in
Shared-Memory Multiprocessors" (sections 3.2.2 and 3.2.3).

The block has one clock and one synchronous active-low reset. Lines are
64 bytes (four 128-bit beats), physical addresses 36 bits and MRAM addresses
30 bits.

The figure below shows the units and the main paths.

.. code-block:: text

      L2 (AXI4 slave)      hint                     APB4     err[15:0]
           |                 |                        |          |
     +-----v-----------------v----+  decision   +-----v----+ +---v------+
     | fj_icpt  write interceptor |------------>| fj_regs  | | fj_recov |
     | tables, hazard CAM, buffers|             +----------+ +----------+
     +--+-------------------^-----+                  |  cfg      | replay
        | dec (AW order)    | release                |           |
     +--v--------+   miss  +-----------+  log  +-----v-----+     |
     | fj_filter |-------->| fj_trie   |------>| fj_undo_wr|     |
     | 512 x 4   |<--fill--| walker,   |       | ring,     |     |
     +-----------+         | node cache|       | segments  |     |
                           | formatter |       +-----+-----+     |
                           +-----+-----+             |           |
                                 |                   |           |
     +---------------------------v-------------------v-----------v--+
     | fj_mem_port (DRAM): L2, undo, trie, recovery  + region guard  |
     +--------------------------------+------------------------------+
                                      v  AXI4 to the DRAM controller
     fj_sched: timers, quiesce handshake, interval advance, redo boundary

     fj_cpr_redo and fj_cpr_redo_mram: redo cluster
     +------------+  jobs  +-----------------------------+  +----------+
     | fj_copier  |<-------| fj_commit: controller, node |->| fj_apply |
     | copy, fold,|        | mover, superblocks,         |  | base     |
     | capture    |        | fj_freelist, fj_consol      |  | apply    |
     +------------+        +-----------------------------+  +----------+
       claims to fj_icpt and fj_trie, folds to fj_trie,  +------------+
       reads on DRAM source 3                            | fj_restore |
                                                         +------------+
     +-----------------------------------------------------------------+
     | fj_mem_port (MRAM): forwards, copier, committer or restore,     |
     | base apply                                                      |
     +-----------------------------------------------------------------+

The units are grouped into cluster modules that hold only the wiring and the
glue logic between them. The hierarchy is given below.

.. list-table:: Top-level hierarchy
   :header-rows: 1

   * - Instance
     - Module
     - Contents
   * - ``u_undo``
     - ``fj_cpr_undo``
     - The control cluster and the write-path cluster
   * - ``u_undo.u_control``
     - ``fj_cpr_ctl``
     - ``fj_regs``, ``fj_sched`` and ``fj_recov``, the start and restore-clear
       sequence, the tracking state and the collection of events, counter
       pulses and interrupts
   * - ``u_undo.u_write``
     - ``fj_cpr_write``
     - ``fj_icpt``, ``fj_filter``, ``fj_trie``, ``fj_undo_wr`` and the DRAM
       ``fj_mem_port`` with its guard windows, and the sharing of DRAM source 3
       between recovery and the redo cluster
   * - ``u_mram``
     - ``fj_cpr_mram``
     - The two redo clusters in the redo builds, the constant outputs of the
       undo-only build otherwise
   * - ``u_mram.g_redo.u_redo``
     - ``fj_cpr_redo``
     - ``fj_copier``, ``fj_commit`` and ``fj_apply``, the run and stop
       sequence, the folds into the current trie and the DRAM reads of the
       copier and the committer
   * - ``u_mram.g_redo.u_redo_mram``
     - ``fj_cpr_redo_mram``
     - ``fj_restore`` and the MRAM ``fj_mem_port`` with its guard windows, the
       sharing of MRAM client 2 between the committer and the restore engine,
       the stop gate and the count of open MRAM bursts

2 Decision pipeline
===================

2.1 Order
---------

The interceptor presents every protected write and every hint to the filter
in the cycle its AW (or hint) handshake completes, in acceptance order, as a
``dec_req_t``. When the scheduler advances the interval, the interceptor
places a mark (``DEC_MARK``, carrying the new epoch) into the same stream,
after every write accepted up to and including the advance cycle and before
any later one. The mark flows through the filter, the trie walker and the
undo-log writer in order:

* the filter starts its sweep of older tags when the mark passes,
* the trie walker forwards the mark only when every earlier operation has
  left it, so the decisions of interval i all precede those of i+1, and it
  swaps trie roles when the mark opens a new redo generation,
* the undo-log writer opens the new interval's ring segment when the mark
  arrives.

There is at most one mark in the stream ahead of the filter. While the
interceptor still holds a mark (``o_mark_pend``), the scheduler raises no new
quiesce request, because the next advance would change the epoch under it.

Hazards do not gate decisions. A write is decided at once, and its release
to DRAM waits both for its decision and for every older interceptor entry on
its line. The old-line read of a first write must see every older write to
its line, so a log request enters the undo-log writer only once the
interceptor reports its entry's line free (``o_line_free``), that is once
every older entry on the line has retired.

2.2 Release
-----------

Each write or hint entry gets exactly one release, from one of three places:

.. list-table:: Release sources
   :header-rows: 1

   * - Source
     - When
   * - Filter
     - Hit: the line is in the filter with the write's own 8-bit interval tag
   * - Trie walker
     - Miss, but the leaf stamp equals the write's stamp (logged before, evicted
       from the filter), or logging is off for the interval (aborted, tracking
       lost)
   * - Undo-log writer
     - After the record's B response; at once if the interval is aborted

A released write is issued to DRAM once no older entry on its line is
outstanding. A released hint retires.

3 Unit interfaces
=================

Every unit has ``i_clk`` and ``i_rst_n``. Structure types are in
``fj_cpr_pkg``. A valid/ready pair transfers when both are high. Ports named
``*_valid`` without a ready are one-cycle pulses that the receiver must take.

3.1 Engine memory clients
-------------------------

Each engine unit that reaches a memory has one client port to a
``fj_mem_port``. For a prefix ``<p>`` it has the signals below. Every burst
is INCR with 16-byte beats and never crosses a 4 KB boundary. W beats follow
the client's own AW order. A client holds AW and AR, with their payload,
until they are taken. Clients always accept B and R, so they must have room
for every response before issuing the request.

.. list-table:: Memory client port
   :header-rows: 1

   * - Signal
     - Dir (client)
     - Type
   * - ``o_<p>_aw_valid`` / ``i_<p>_aw_ready`` / ``o_<p>_aw``
     - out / in / out
     - ``mem_a_t``
   * - ``o_<p>_w_valid`` / ``i_<p>_w_ready`` / ``o_<p>_w``
     - out / in / out
     - ``mem_w_t``
   * - ``i_<p>_b_valid`` / ``i_<p>_b``
     - in / in
     - ``mem_b_t``
   * - ``o_<p>_ar_valid`` / ``i_<p>_ar_ready`` / ``o_<p>_ar``
     - out / in / out
     - ``mem_a_t``
   * - ``i_<p>_r_valid`` / ``i_<p>_r``
     - in / in
     - ``mem_r_t``

3.2 fj_mem_port
---------------

Parameters ``N_CLIENTS`` (4) and ``ADDR_W`` (36 for DRAM, 30 for MRAM).
Client ``c`` is seen on index ``c`` of packed arrays: ``i_c_aw_valid[c]``,
``o_c_aw_ready[c]``, ``i_c_aw[c]``, ``i_c_w_valid[c]``, ``o_c_w_ready[c]``,
``i_c_w[c]``, ``o_c_b_valid[c]``, ``o_c_b`` (shared), ``i_c_ar_valid[c]``,
``o_c_ar_ready[c]``, ``i_c_ar[c]``, ``o_c_r_valid[c]``, ``o_c_r`` (shared).
The master side is a full AXI4 master: ``o_m_awvalid``, ``i_m_awready``,
``o_m_awid``, ``o_m_awaddr``, ``o_m_awlen``, ``o_m_awsize``, ``o_m_awburst``,
``o_m_wvalid``, ``i_m_wready``, ``o_m_wdata``, ``o_m_wstrb``, ``o_m_wlast``,
``i_m_bvalid``, ``o_m_bready``, ``i_m_bid``, ``i_m_bresp``, ``o_m_arvalid``,
``i_m_arready``, ``o_m_arid``, ``o_m_araddr``, ``o_m_arlen``, ``o_m_arsize``,
``o_m_arburst``, ``i_m_rvalid``, ``o_m_rready``, ``i_m_rid``, ``i_m_rdata``,
``i_m_rresp``, ``i_m_rlast``. The master ID is ``{client, iid}``.

``o_m_bready`` and ``o_m_rready`` are high in every cycle outside reset.
AW and AR are arbitrated round robin. The selected client of each channel
is held in a register chosen one cycle ahead, so a client input reaches the
master only through the payload multiplexer. With no other request waiting
the select returns to client 0 (the L2 path on DRAM), whose AW, W, B and R
pass without a register stage. Another client reaches the master one cycle
after it asks. W beats leave in AW order.

The region guard has, per client, an enable ``i_guard_en[c]`` and four
windows ``i_guard_win[c][k]`` (``region_t``, page base and page count, zero
pages means unused). With the guard enabled a write whose burst is not wholly
inside one window is blocked: no master AW is issued, the W beats are taken
and dropped, the client receives B with SLVERR, and ``o_guard_hit`` pulses with
``o_guard_client`` and ``o_guard_addr``.

3.3 fj_icpt
-----------

.. list-table:: fj_icpt ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_s_axi_*``, ``o_s_axi_*``
     - 
     - AXI4 slave from the L2, names as at the top level
   * - ``i_hint_valid``, ``o_hint_ready``, ``i_hint_addr``
     - in, out, in
     - Ownership hint
   * - ``i_claim_valid``, ``o_claim_ready``, ``i_claim_tag[2:0]``, ``i_claim_line``
     - in, out, in, in
     - Copier claim on a line, one per tag
   * - ``o_claim_granted[7:0]``
     - out
     - Claim ``tag`` has no older write outstanding on its line
   * - ``i_claim_drop_valid``, ``i_claim_drop_tag``
     - in
     - Copier drops its claim
   * - ``i_cfg`` (``cfg_t``), ``i_enable``
     - in
     - Regions; logging active
   * - ``i_block``
     - in
     - Accept no new AW, AR or hint (start, replay)
   * - ``i_epoch``, ``i_advance``
     - in
     - Current epoch; advance pulse (an AW in this cycle is still old)
   * - ``o_dec_valid``, ``i_dec_ready``, ``o_dec``
     - out, in, out
     - Decision stream (``dec_req_t``), valid in the AW handshake cycle
   * - ``i_rel_flt_valid``, ``i_rel_flt_ent``
     - in
     - Release from the filter
   * - ``i_rel_trie_valid``, ``i_rel_trie_ent``
     - in
     - Release from the trie walker
   * - ``i_rel_undo_valid``, ``i_rel_undo_ent``
     - in
     - Release from the undo-log writer
   * - DRAM client ``dram`` (3.1)
     - 
     - L2 writes and reads, DRAM ID = table index
   * - ``o_idle``
     - out
     - No write, hint or claim entry held and no DRAM write outstanding
   * - ``o_line_free[19:0]``
     - out
     - Per write and hint entry: no older entry is left on its line
   * - ``o_cnt_write``, ``o_cnt_hint``
     - out
     - Counter pulses (protected writes, hints)
   * - ``i_scrub_tick``, ``o_ecc_corr``, ``o_ecc_uncorr``
     - in, out, out
     - Scrub step; ECC event pulses

While ``i_enable`` is high every AW is accepted only if ``i_dec_ready`` is
high, and ``o_dec_valid`` is raised in that same cycle for a protected write. A write outside the protected
regions, or any write while ``i_enable`` is low, gets no decision and is
released at once. ``i_dec_ready`` is driven from a register of the filter.

3.4 fj_filter
-------------

.. list-table:: fj_filter ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_dec_valid``, ``o_dec_ready``, ``i_dec``
     - in, out, in
     - Decision stream from the interceptor
   * - ``o_rel_valid``, ``o_rel_ent``
     - out
     - Hit release, one cycle after the decision handshake
   * - ``o_miss_valid``, ``i_miss_ready``, ``o_miss``
     - out, in, out
     - Misses and marks to the trie walker, in order
   * - ``i_fill_valid``, ``i_fill``
     - in
     - Fill from the trie walker (``flt_fill_t``)
   * - ``i_clear``, ``o_busy``
     - in, out
     - Invalidate every entry (after a rollback); sweep or clear running
   * - ``o_cnt_hit``
     - out
     - Counter pulse
   * - ``i_scrub_tick``, ``o_ecc_corr``, ``o_ecc_uncorr``
     - in, out, out
     - Scrub and ECC events

The set is ``line[8:0]``, the tag ``line[29:9]`` with the low 8 bits of the
global interval number. All four ways are read in the handshake cycle, the raw
tags are compared in the next cycle and a non-zero syndrome counts as a miss.

3.5 fj_trie
-----------

.. list-table:: fj_trie ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``, ``i_enable``
     - in
     - Metadata area; tracking on
   * - ``i_start``, ``o_start_done``
     - in, out
     - Format all three build slots, then report
   * - ``o_slot_ready``
     - out
     - A formatted slot is waiting, so a redo boundary may happen
   * - ``i_op_valid``, ``o_op_ready``, ``i_op``
     - in, out, in
     - Misses and marks from the filter
   * - ``o_rel_valid``, ``o_rel_ent``
     - out
     - Logged before (or logging off): release
   * - ``o_fill_valid``, ``o_fill``
     - out
     - Filter fill
   * - ``o_log_valid``, ``i_log_ready``, ``o_log``
     - out, in, out
     - Log requests and marks to the undo-log writer, in decision order
   * - ``i_abort``
     - in
     - Free-list head reset: claims and forward lookups held are refused
   * - ``i_pclaim_valid``, ``o_pclaim_ready``, ``i_pclaim_line``
     - in, out, in
     - Copier claim of an entry of the previous trie
   * - ``o_pclaim_rsp_valid``, ``o_pclaim_rsp``
     - out
     - ``claim_rsp_t``, also the answers of leaf scans (``CLAIM_SCAN``)
   * - ``i_scan_valid``, ``o_scan_ready``, ``i_scan``
     - in, out, in
     - Copier scan of a leaf of the previous trie for its lines to copy
   * - ``i_fwd_done``
     - in
     - Copier finished: close the forwarding window
   * - ``o_alloc_req``, ``i_alloc_valid``, ``i_alloc_ptr``, ``i_alloc_fail``
     - out, in, in, in
     - MRAM line allocation (free-list manager)
   * - DRAM client ``dram`` (3.1)
     - 
     - Sector fills, write-backs and formatting, metadata area only
   * - ``o_trie_lost``, ``o_lost_addr``
     - out
     - A fill failed its CRC or returned an error
   * - ``o_idle``, ``o_cnt_trie_hit``
     - out
     - No operation in flight; counter pulse
   * - ``i_scrub_tick``, ``o_ecc_corr``, ``o_ecc_uncorr``
     - in, out, out
     - Scrub and ECC events

3.6 fj_undo_wr
--------------

.. list-table:: fj_undo_wr ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``, ``i_enable``, ``i_start``
     - in
     - Ring placement; logging on; reset the ring and open the first segment
   * - ``i_start_epoch``
     - in
     - Epoch of the first segment
   * - ``i_log_valid``, ``o_log_ready``, ``i_log``
     - in, out, in
     - Log requests and marks
   * - ``o_rel_valid``, ``o_rel_ent``
     - out
     - Release after the record's B response
   * - DRAM client ``dram`` (3.1)
     - 
     - Old-line reads and record writes, ring only
   * - MRAM client ``mram`` (3.1)
     - 
     - Forwarded old lines (idle without the redo path)
   * - ``i_mram_pool_base``
     - in
     - MRAM byte address of data line 0
   * - ``o_seg[RETAINED]``, ``o_seg_count``
     - out
     - Segment table, newest (current) first
   * - ``o_wr_pos``, ``o_next_seq``
     - out
     - Next record position and sequence number
   * - ``i_truncate_valid``, ``i_truncate_depth``
     - in
     - After a replay: drop the newest ``depth`` segments and move the write
       position and sequence to the start of the oldest one dropped
   * - ``o_abort``, ``o_abort_cause``, ``o_abort_addr``
     - out
     - Interval aborted (AXI error on read or write, ring overflow)
   * - ``o_aborted``
     - out
     - Current segment is aborted
   * - ``o_dropped``
     - out
     - Oldest retained segment dropped by the ring wrap
   * - ``o_idle``, ``o_cnt_record``
     - out
     - Nothing in flight and every B received; counter pulse

3.7 fj_sched
------------

.. list-table:: fj_sched ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``, ``i_enable``, ``i_start``, ``i_start_done``
     - in
     - Period and ratio; engine on; start pulse; start finished
   * - ``o_epoch``, ``o_advance``
     - out
     - Current epoch; advance pulse
   * - ``o_quiesce_req``, ``o_quiesce_mode``, ``i_quiesce_ack``
     - out, out, in
     - Four-phase handshake with the L2
   * - ``i_sw_ckpt``, ``i_force_ckpt``
     - in
     - Checkpoint now
   * - ``i_rb_req``, ``o_rb_quiesced``, ``i_rb_done``
     - in, out, in
     - Rollback quiesce: request, L2 acknowledged, release with advance
   * - ``i_freeze``
     - in
     - Raise the quiesce in ``CHECKPOINT`` mode and hold it, with no advance
   * - ``i_slot_ready``, ``i_redo_hold``
     - in
     - Trie has a formatted slot; redo path holds the boundary
   * - ``o_redo_boundary``
     - out
     - Pulse with the advance that starts a new generation
   * - ``o_timeout``, ``o_quiescing``
     - out
     - Quiesce timeout pulse; quiesce in progress

3.8 fj_recov
------------

.. list-table:: fj_recov ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_err_valid[15:0]``, ``i_err_class[31:0]``, ``i_err_mask``
     - in
     - Error lines, class per line, enable per line
   * - ``i_policy[4]``
     - in
     - ``policy_t`` per class
   * - ``i_sw_rollback``, ``i_sw_depth``
     - in
     - Software rollback command
   * - ``o_rb_req``, ``i_rb_quiesced``, ``o_rb_done``
     - out, in, out
     - To the scheduler
   * - ``i_icpt_idle``, ``i_undo_idle``, ``i_trie_idle``
     - in
     - Drain conditions before the first record read
   * - ``i_seg[RETAINED]``, ``i_seg_count``, ``i_wr_pos``, ``i_next_seq``, ``i_epoch``
     - in
     - Ring state
   * - ``o_truncate_valid``, ``o_truncate_depth``
     - out
     - To the undo-log writer
   * - ``o_filter_clear``, ``o_block``
     - out
     - Clear the filter; hold the interceptor during replay
   * - DRAM client ``dram`` (3.1)
     - 
     - Record reads, line writes (protected regions only)
   * - ``o_freeze``, ``i_unfreeze``, ``o_active``
     - out, in, out
     - Freeze state; rollback running
   * - ``o_ev_valid``, ``o_ev``
     - out
     - Error log events (``log_ent_t``)
   * - ``o_cnt_rollback``, ``o_cnt_restored``, ``o_cnt_err_event``, ``o_irq_event``
     - out
     - Counter and interrupt pulses

3.9 fj_regs
-----------

The register block owns the APB4 slave, the programming checks, the interrupt
and error-log logic and the counters. It drives ``o_cfg``, ``o_enable``,
``o_start`` and the command pulses, and takes event records from every unit
through a small event queue into the error log RAM.

3.10 Redo cluster
-----------------

``fj_cpr_redo`` holds the redo copier, the commit cluster (controller, node
mover, superblock writer, free-list manager and, with ``CONSOLIDATOR_EN`` =
1, the consolidator) and the base apply engine. ``fj_cpr_redo_mram`` beside
it holds the restore engine and the MRAM master port. The controller is the only sequencer of redo jobs. It starts a
copy of the previous trie at the scheduler's ``o_mid`` pulse, closes the
forwarding window when the copier finishes, waits for every forward and copy
write to have its MRAM B response and for the walker's ``o_prev_synced``, and
then copies the trie to an arena and writes the superblock. Folds, full
captures, merges and base applies are jobs of the same controller, and one
job runs at a time. The scheduler postpones a redo boundary while
``o_hold_commit`` or ``o_hold_job`` is high.

The trie walker orders every forward and every copier claim on a line, and
the interceptor holds writes to a line while the copier's claim on it is
granted and the line is not yet read. The copier reads only the interior
nodes of the previous trie. It hands each leaf to the walker as a scan and
claims the lines that the walker finds valid with pointer 0 in its leaf
frame, so each leaf is read from DRAM once per copy. Forward decisions reach the undo-log
writer on their own channel (``o_fwd_valid``, ``o_fwd_ent``) because the
previous-trie lookup runs in parallel with the current-trie walk.

The MRAM clients of the cluster's master port are listed below. Each client
has guard windows for the areas it may write.

.. list-table:: MRAM clients
   :header-rows: 1

   * - Source
     - Client
     - Guard windows
   * - 0
     - Forwards of the undo-log writer
     - Pool lines, pool tags
   * - 1
     - Copier
     - Pool lines, pool tags
   * - 2
     - Committer with the free list and the consolidator, or the restore
       engine while it runs
     - Superblock slots, arenas, free-list ring
   * - 3
     - Base apply engine
     - Both base-image areas, base-image tags

The copier and the committer share DRAM source 3 with recovery. They only
read. The copier sets IID[5:4] to 2'b10 and the committer to 2'b11, the
cluster merges the two with a grant that is held while an address waits,
and the top level merges the result with recovery, which keeps IID[5] clear.

The committer runs from its start job to the next stop. A start asked for by
``CMD.RESTORE`` while the engine is off leaves MRAM as it is, so the
committer is not started and the forwarding window stays closed. While the
committer does not run, the walker is given a closed window and an exhausted
allocator, and a rollback across a redo boundary is answered at once.

A stop of the engine, or a restore request, stops the cluster as listed
below. The restore engine starts only after the clear, with no MRAM burst
open, so client 2 changes hands while idle. A restore that ends well leaves
its second superblock (``o_new_sb``, ``o_new_slot``) to the committer, which
takes it through ``i_resume`` once it is idle and then runs on the restored
chain, free list and sequence. A restore request stops the cluster only
once, so the resumed committer runs on while the request is still high.

A restore that stops a running committer raises ``i_keep`` until its
result. The clear then leaves the chain, the slot records and the committed
head in place. If the restore fails, the committer resumes on that chain
with the sequence, slot and head of the newest superblock and runs a full
capture, because the checkpoint in progress was lost and the restore may
have written lines that no trie holds. After a failed restore that found
the committer off, the committer stays off until the next start.

The restore clear is a start of the trie walker, the filter and the undo-log
writer that software does not see. The writer opens its segment with the
interval number, stamp 0 and generation that the release advance will take.
The clear also pulses the scheduler's ``i_restart``, so the release advance
starts the new redo generation at stamp 0 without a redo boundary. The
committer then runs on the restored chain and first checkpoints the trie of
the new generation at the next redo boundary.

.. list-table:: Stop of the redo cluster
   :header-rows: 1

   * - Step
     - Action
   * - Stop
     - The controller is frozen with ``i_stop`` and the copier is halted.
       AW and AR requests that the copier, committer and apply engine raise
       after the stop cycle are held back from the MRAM port, and so are
       the committer's DRAM reads. Requests already raised are issued. The
       copier's DRAM reads are not held, because the halted copier drops an
       interceptor claim only once the claimed line has been read.
   * - Drain
     - The cluster waits until every MRAM burst and DRAM read it has issued
       has its response, every interceptor and walker claim is closed, and
       no request is still offered to a port, the interceptor or the walker.
       ``REDO_STATUS`` keeps its busy bits, and ``o_busy`` makes the
       registers refuse a start.
   * - Clear
     - ``i_clear`` resets the controller and its sub-units, and the copier
       and the apply engine are reset with it.

The committer resets the free-list head to the committed head at the end of
a checkpoint abort (``o_alloc_reset``). The same pulse drives the walker's
``i_abort``, so that claims and forward lookups still in the walker are
refused instead of taking pointers that the reset has given back. A forward
that took its pointer before the reset but has not been sent is sent as no
forward, because its line is given out again after the reset.

4 Storage formats
=================

The formats seen in memory are specified in the interface specification.
Inside the engine the node cache keeps sectors exactly as they are stored
(96 bits of entries and a CRC-32C), so a write-back needs no conversion.

5 Unit datasheets
=================

Each unit has its own datasheet beside this document, listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Datasheet
   * - Common library (SECDED, RAM wrappers, FIFO, skid buffer, arbiter)
     - ``arch/common.rst``
   * - Memory master port
     - ``arch/mem_port.rst``
   * - Write interceptor
     - ``arch/icpt.rst``
   * - First-write filter
     - ``arch/filter.rst``
   * - Trie walker and node cache
     - ``arch/trie.rst``
   * - Undo-log writer
     - ``arch/undo_wr.rst``
   * - Interval scheduler
     - ``arch/sched.rst``
   * - Recovery sequencer
     - ``arch/recov.rst``
   * - Registers and error log
     - ``arch/regs.rst``
   * - Redo copier
     - ``arch/copier.rst``
   * - Commit controller, node mover and superblocks
     - ``arch/commit.rst``
   * - MRAM free-list manager
     - ``arch/freelist.rst``
   * - Base apply engine
     - ``arch/apply.rst``
