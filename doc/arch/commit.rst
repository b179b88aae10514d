.. ============================================================================
.. commit.rst : commit controller and metadata committer datasheet
.. ============================================================================

=======================================================
fj_commit Redo Commit Controller and Metadata Committer
=======================================================

1 Design
========

The commit cluster runs the redo checkpoint of each generation and owns the
MRAM superblocks, the trie arenas and the free list. Its controller is a
sequencer that starts one job at a time (a copier job, a node copy, a
superblock write or a base apply). Each job is pipelined on its own, so the
sequencing adds only a few cycles per step.

A checkpoint of T(g) begins at the redo boundary into g+1 and raises
``o_hold_commit``. At ``i_mid``, once the walker reports that the write-back
of the previous trie of generation g started at the swap is done
(``i_prev_flushed``), a COPY job is sent to the copier with the slot and
node counts of T(g). When the copier reports OK, ``o_fwd_done`` closes the
forwarding window. The controller waits eight cycles so that the walker can
drop ``o_prev_synced`` for its write-back, and then waits for
``i_fwd_idle`` and ``i_prev_synced``. The node mover copies T(g) from its
build slot into the lowest free arena, the partly filled tail ring line is
flushed, and the superblock that appends T(g) to the chain is written. Its
B response publishes the commit (event ``REDO_COMMIT``), ``o_prev_drop`` is
pulsed, and a chain of five entries starts the base apply. In builds with
``CONSOLIDATOR_EN`` = 1 the chain holds up to six entries, and the commit is
followed by the consolidation steps of section 1.5 instead.

The cluster is split into the modules below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``fj_commit``
     - Sub-unit wiring, slot and sequence status. Abort cause priority,
       status word, hold and idle outputs, decoded from the controller
       registers
   * - ``fj_commit_ctl``
     - Controller state machine and sub-unit requests
   * - ``fj_commit_step``
     - Tail ring line flush and superblock write of each controller step,
       stop after write errors
   * - ``fj_commit_meta``
     - Node mover, superblock writer, free list and consolidator behind the
       one MRAM client, DRAM read ID
   * - ``fj_commit_chain``
     - Chain state, slot records, limit and arena choice, consolidation step,
       superblock image, sequence status, release list
   * - ``fj_commit_exh``
     - Usable places and next step of the exhaustion recovery
   * - ``fj_commit_cons``
     - Step dispatch, consolidator (``fj_consol``, own datasheet) and the
       merges of its returns and lost lines
   * - ``fj_commit_pkg``
     - Superblock purpose and chain state types
   * - ``fj_commit_node``
     - Node mover: build slot to arena with checks and node headers
   * - ``fj_commit_node_wr``
     - Beat store, header queue and MRAM bursts of the node mover
   * - ``fj_commit_sb``
     - Superblock scan at start and superblock writes with the error rule
   * - ``fj_commit_mux``
     - Merge of the four MRAM sub-clients, W in AW order, responses by
       IID[5:4]
   * - ``fj_commit_ev``
     - One event queue per source and the output register
   * - ``fj_freelist``
     - Free-list ring, allocator and return packer (own datasheet)

The MRAM client carries four sub-clients, told apart by IID[5:4] as listed
below. The consolidator is idle in builds without it. The DRAM read client is the node mover alone and uses IID[5:4] = 11.

.. list-table:: MRAM sub-clients
   :header-rows: 1

   * - IID[5:4]
     - Sub-client
     - Traffic
   * - 0
     - Node mover
     - Node bursts of 32 or 64 beats, each followed by a one-beat header
   * - 1
     - Superblock
     - 16-beat writes and reads of the two slots
   * - 2
     - Free list
     - Ring line reads and writes
   * - 3
     - Consolidator
     - Node and header reads of both inputs, pool line and tag reads, result
       node and header writes (IID[3:0] set by ``fj_consol``)

1.1 Node mover
--------------

The mover copies T(g) in post-order. Below each interior node the child
subtrees are copied in address order, followed by the node itself. Every node
is therefore written after all of its children, and the root is written
last. All node and header bursts use one AXI ID, and their B responses return
in issue order.

An interior node is read twice from the build slot. The scan read fills the
child list of its level. The copy read is issued after the last child and
carries the node to the arena. Both reads return the same bytes because the
slot does not change during a commit. The copy read of a finished node is
held until the scan read of its next sibling has been issued, which lets the
sibling's children be found while the copy streams. A leaf is read once.
Each read is one burst (64 beats for an interior node, 32 for a leaf) and
never crosses a 4 KB boundary.

Every beat of every read is checked against its sector CRC, every valid leaf
entry must point into the pool (1 to ``MRAM_POOL_LINES`` - 1), and every
non-zero interior entry must be below the interior count (root and level 1)
or the leaf count (level 2). For copy and leaf reads the running CRC over the
node bytes is kept per beat, and the header CRC is finished one cycle after
the last beat. The header takes the node level and prefix from the path.

Beats of copy and leaf reads are written into a 128-beat store
(``fj_ram_1r1w``) and leave through a three-deep output queue at one beat
per cycle. Because read data cannot be refused, such a read is issued only
when the store and the header queue have room for all of it. Scan reads end
in the child lists and need no store room, and up to eight reads of any kind
are in flight. The entries of the interior node being walked at each level
are kept in a 192-word list RAM, and a 256-bit mask per level marks the
non-zero children, so the next child is found by a priority encoder and
never by a search of the RAM. The encoder works in two levels of 16. The
first reads a registered summary with one bit per group of 16 children, and
the second the mask bits of the lowest group found. A child is taken as soon as its sector has
arrived, and a level is left only once its whole node is in. The node burst
AW and its header AW are issued after the node has arrived, in read order.

The extra reads are of interior nodes only. A trie of n leaves under m
interior nodes takes 32n + 128m DRAM beats and writes 32n + 64m arena beats
and n + m headers.

1.2 Superblocks
---------------

Every superblock is built from the engine chain state, the free-list head
and tail, the limit in force and the regions. A superblock write first
flushes the tail ring line and waits for ``o_ret_idle``. The image is then
passed to ``fj_commit_sb``, which takes 16 cycles for the CRC over the
image and then issues one 16-beat burst.

Superblock k is written to the slot that the previous good write did not
use. A write with an error response logs ``REDO_ABORT`` (detail 7), and the
same image with the next sequence number is issued at once to the same slot.
A retry that completes publishes the commit as the first write would have.
After three consecutive errors no further write is issued until the next
commit or the next redo boundary. A drop, a consolidation step or a release
requested meanwhile takes effect in the engine chain without a write. A
pending apply, including an hour apply, and every step of the exhaustion
recovery are not started, because their superblocks would not be written,
and they do not hold the boundary. At the boundary the mark superblock is
tried again, so a full chain or an exhausted pool gets its applies, and the
limit moves, once MRAM writes succeed again. When the chain holds five
entries the COPY job waits until the apply has removed entry 0. The chain
state is taken as written in every case.

A superblock write that is in flight when ``i_stop`` rises completes, and
its response is still taken, also in the cycle of ``i_clear``: a commit logs
``REDO_COMMIT`` with its interrupt and count, and a final superblock logs
``BASE_APPLIED``. Their details are registered at the completion, because
the clear resets the chain. The rest of the controller stays frozen until
``i_clear``.

The start, the drop of a committed trie, the release after a restore and the
publish step of the exhaustion recovery write the image twice, once to each
slot. Both copies hold the same image apart from the sequence number, so the
second copy records the limit that was in force at the first. A start write
with an error response is not retried and fails the start.

1.3 Limit and arenas
--------------------

A record is kept per slot of the newest superblock that completed without
error: its sequence number, its tail and the arenas of its chain. The limit
given to the free list is the tail of the record with the lower sequence
number. A write with an error response leaves the record of its slot as it
was, except that the arenas of the failed image are added, because the data
may have landed. An arena is free when neither slot record and not the
engine chain names it, and a commit takes the lowest free arena.

1.4 Base apply
--------------

A commit that makes the chain five entries long, and each apply of the
exhaustion recovery (section 3.1), runs the sequence below:

1. The mark superblock (apply mark on entry 0) is written.
2. ``o_apply_start`` is pulsed with entry 0, the base valid flag and the
   area in use. The apply engine returns every pointer of entry 0 through
   the return port while it runs.
3. The tail is flushed and the final superblock is written with entry 0
   removed, the other area in use, the base valid and the base generation
   set to entry 0's last generation. Event ``BASE_APPLIED`` follows.

1.5 Consolidation
-----------------

In builds with ``CONSOLIDATOR_EN`` = 1 every commit superblock sets a
pending flag. While it is set and no apply or fold waits, the controller
takes the step that ``fj_commit_chain`` selects from the engine chain and
the counts in superblock beat 4, as listed below, and writes one superblock
per step. The flag falls when no step applies. The COPY job is not started
while it is set, so the next commit waits for the last step. The steps do
not hold the next redo boundary, except an hour apply, which holds it as
every base apply does.

.. list-table:: Consolidation steps
   :header-rows: 1

   * - Step
     - Condition
     - Action
   * - Second merge
     - Two seconds, seconds count not zero
     - Merge of the current minute (A) and the previous second (B), seconds
       count plus one
   * - Second move
     - Two seconds, seconds count zero
     - The previous second becomes the current minute, seconds count one
   * - Minute merge
     - Seconds count at ``MINUTE_RATIO``, two minutes, minutes count not zero
     - Merge of the current hour (A) and the previous minute (B), minutes
       count plus one, seconds count zero
   * - Minute move
     - As above with minutes count zero
     - The previous minute becomes the current hour, minutes count one,
       seconds count zero
   * - Minute roll
     - Seconds count at ``MINUTE_RATIO``, one minute
     - Seconds count zero
   * - Hour apply
     - Minutes count at ``HOUR_RATIO``, two hours
     - Base apply of entry 0 (section 1.4), minutes count zero in the final
       superblock
   * - Hour roll
     - Minutes count at ``HOUR_RATIO``, one hour
     - Minutes count zero

A count at or above its ratio counts as reached, so a ratio lowered while
running cannot stall the steps. A merge is started with the lowest free
arena and the level of its place (1 for a minute, 2 for an hour). It waits
in the idle state while no arena is free or ``fj_consol`` is still sweeping
its RAMs. Its superblock replaces entry A by ``o_result`` and removes entry
B. The tail is flushed before it, like every superblock, so it publishes
every line that the merge returned.

The consolidator shares the free-list return port with the copier and the
apply engine inside the unit. The controller runs one job at a time, so the
returns never meet, and the outside returns keep priority regardless. Lost
lines are passed to ``o_fold_*`` and logged as ``POINT_LOST`` (detail 1) on
the queue of the apply engine's lost lines. A merge with ``o_mram_err`` halts
the controller as an apply error does, and no superblock is written for it.
A merge with ``o_node_bad`` is written as usual, logs ``POINT_LOST`` (detail
3, address 0) and sets the capture pending. Both engines hold their status
until their next run, so the controller takes the status of the apply
engine only in ``C_APPLY`` and that of the merge only in ``C_MERGE``.

When an exhaustion apply removes the last entry of a level, the count of
that level returns to zero in the final superblock. When it removes the
older hour while the minutes count has reached ``HOUR_RATIO``, the minutes
count returns to zero as well, which is the hour roll that would follow.

1.6 Resume after a restore
--------------------------

A restore writes the same superblock to both slots, with sequence number
S + 1 to one slot and S + 2 to the other, and then hands the second image
and its slot to ``i_resume_sb`` and ``i_resume_slot`` with a pulse on
``i_resume``. The committer takes it in one cycle, from the off state after
a clear or a reset as well as from the idle state, and needs no start. The
loaded state is listed below.

.. list-table:: State loaded by a resume
   :header-rows: 1

   * - Unit
     - State
   * - ``fj_commit_sb``
     - Sequence number S + 2, and the next write goes to the other slot
   * - ``fj_commit_chain``
     - Engine chain and image: entries, length, base fields, apply mark and
       both counts (counts zero without the consolidator). Committed head,
       head and tail. Both slot records hold the tail and the chain's
       arenas, with sequence numbers S + 1 and S + 2, so the limit is the
       restored tail. The valid entries above the chain length form the
       release list (section 1.7)
   * - ``fj_freelist``
     - Head reset to the restored head, which drops the prefetched
       pointers, and the tail loaded with an empty return packer
   * - ``fj_commit_ctl``
     - Idle and started, with every checkpoint, fold, capture, drop and
       abort cleared and the forwarding window closed. An apply is kept for
       the next redo boundary when the image carries the apply mark, or when
       it holds five entries without the consolidator, and so are the
       consolidation steps with the consolidator. They run after that
       boundary and ahead of the copy, so the restore is followed by no
       superblock of the committer before it

The next superblock therefore takes sequence number S + 3 in the slot of
S + 1, and the next commit appends to the restored chain. No capture
follows, because the new redo generation starts with an empty current trie
in DRAM that already holds the restored contents. The restore also hands
over the pointer words of the tail ring line before the restored tail, and
the return packer starts from them, so the first write of that line keeps
them.

A restore that fails goes on from the chain of the committer itself. While
``i_keep`` is high, a clear leaves the engine chain, the slot records and
the committed head in place, and a resume takes the newest superblock from
them instead of ``i_resume_sb``. Its chain, head and tail are those of the
newest superblock taken, also when that write failed or was skipped, and its
sequence number and slot are those of the newest write that completed
without error, so that a slot with a failed write is written next. Every
ring line before that tail is in MRAM, because the superblock step waits
for the flush and a failed ring write halts the controller. The places of
the tail ring line before the tail are not known to the committer, and the
line can hold returns made after the superblock, which an apply or merge run
again would return a second time. The free list therefore reads that line
back before it takes a return (free-list datasheet, section 4.1). The slot
records, and with them the limit, stay as they were, a halted controller
stays halted, and a full capture follows, because the checkpoint in progress
was lost at the clear.
Until the resume the free list is given a limit of zero, so that it reads
no ring line while the restore engine owns the MRAM client.

1.7 Release after a restore
---------------------------

A restore that keeps a prefix of its chosen chain places the dropped
entries in ``i_resume_sb`` from the chain length up. ``fj_commit_chain``
keeps them as the release list, and their arenas count as used while they
are listed. From the idle state, after an abort or a rollback answer but
ahead of every other job, the controller runs the apply engine on each entry
of the list, oldest first, with ``o_apply_return_only`` high (state
``C_RELEASE``). The engine skips its copy pass and returns every pointer of
the entry's leaves through the return port. Pointers under a node that
fails its checks, including a node read with an error response, are not
returned, and the release never halts the controller.

An entry is marked done at the end of its run and leaves the list when the
next superblock is taken, whose tail covers its returns. The list survives
a clear while ``i_keep`` is high. A resume clears every done mark and adds
the entries dropped by its own restore, so every return not yet published is
made again from the resumed tail, and an entry that the resumed chain holds
again leaves the list. Since no commit runs while an entry is pending, the
entries of two restores never share a place. A kept list does not hold
``o_idle`` low in the off state, because the resume that ends the clear
needs it.

After the last entry the tail is flushed and the release superblock, which
holds the restored chain with the new tail and no apply mark, is written to
both slots with sequence numbers S + 3 and S + 4. Both slot records then
hold the new tail, so the returned lines are allocatable at once. A mark
carried by the restored chain is written again by the apply at the next
redo boundary. The release holds the next copy but not the redo boundary,
and ``o_idle`` is low while it is pending. The same superblock, with the
chain after the drop, follows the FOLD_FREE of a dropped trie (section 3),
and publishes the returned lines at the end of an exhaustion recovery
(section 3.1).

The top entry removed by a drop superblock joins the list at its own place
when that superblock is taken. Its FOLD_FREE returns its lines and marks it
done, and the release run skips it while that job is pending or waits for
the replay. A resume or a lost trie clears the pending fold, and the entry
is then released from its arena like the others.

2 Ports
=======

The unit has the ports listed below, besides ``i_clk`` and ``i_rst_n``. The
memory clients follow the engine memory client port of the architecture
document. Parameter ``CONSOLIDATOR_EN`` (default 0) builds the consolidator
and the steps of section 1.5.

.. list-table:: fj_commit ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``
     - in
     - Regions, metadata area, MRAM layout, ``minute_ratio`` and
       ``hour_ratio``
   * - ``i_enable``
     - in
     - Low holds the controller off and clears its state
   * - ``i_stop``
     - in
     - High freezes the controller in its state. No sub-unit request, job,
       event or superblock is started, so the status word keeps its busy
       bits. A superblock write already issued still reports its event
       (section 1.2)
   * - ``i_clear``
     - in
     - One-cycle pulse at the end of a stop. Clears the controller, the
       chain and the node mover, superblock and free-list sub-units. The
       busy bits and holds fall at once and a start is taken. The node
       mover sweeps its RAMs again, so ``o_idle`` stays low for up to 256
       cycles
   * - ``i_start``, ``o_start_done``, ``o_start_fail``
     - in, out
     - Start job of interface section 10.4
   * - ``i_resume``, ``i_resume_sb``, ``i_resume_slot``
     - in
     - One-cycle pulse while ``i_enable`` and ``o_idle`` are high, with the
       second superblock written by a restore, the dropped entries above its
       chain length, and its slot (sections 1.6 and 1.7)
   * - ``i_keep``
     - in
     - Level. A clear keeps the chain, and a resume goes on from it with a
       full capture (section 1.6)
   * - ``i_redo_boundary``, ``i_gen``, ``i_mid``
     - in
     - Redo boundary into ``i_gen`` and the copy start point
   * - ``o_hold_commit``
     - out
     - A checkpoint of the previous trie is not committed
   * - ``o_hold_job``
     - out
     - A fold, capture, drop or apply is pending or running
   * - ``i_overrun``, ``o_force_redo``
     - in, out
     - Overrun abort, and end of the redo interval after an abort
   * - ``i_prev_*``
     - in
     - Previous trie of the walker: valid, slot, generation, counts, synced
       (forward and claim pointers included) and flushed (swap write-back
       done, used for COPY and FOLD jobs)
   * - ``o_fwd_done``, ``o_prev_drop``, ``i_trie_lost``
     - out, out, in
     - Forwarding window closed, previous slot dropped, trie lost
   * - ``i_trie_lost_level``
     - in
     - The walker holds a lost trie and drops folds until its recovery
   * - ``o_alloc_*``, ``i_alloc_take``
     - out, in
     - Allocator head of the free list, passed to the walker
   * - ``o_alloc_reset``
     - out
     - Pulse when the free-list head is reset, at the start scan and at the
       end of an abort. Refuses the claims still in the walker
   * - ``o_cjob_*``, ``i_cjob_*``, ``o_cabort``
     - both
     - Copier job port
   * - ``o_apply_*``, ``i_apply_*``
     - both
     - Apply engine port. ``i_apply_lost_line`` gives the line of each
       ``i_apply_lost`` pulse. ``o_apply_return_only`` is high with the
       start of a release
   * - ``i_ret_valid``, ``o_ret_ready``, ``i_ret_ptr``
     - in, out, in
     - Returns from the copier and the apply engine
   * - ``o_fold_valid``, ``i_fold_ready``, ``o_fold``
     - out, in, out
     - Folds of lines lost in a merge, one line each. Low in builds without
       the consolidator
   * - ``i_fwd_idle``, ``i_fwd_err``, ``i_fwd_exhausted``
     - in
     - Forward writes of the undo-log writer
   * - ``i_rb_cross``, ``o_rb_cross_done``, ``i_rb_done``
     - in, out, in
     - Rollback across the redo boundary
   * - ``o_redo_status``, ``o_sb_seq``, ``o_redo_gen``, ``o_free_places``
     - out
     - Registers ``REDO_STATUS``, ``SB_SEQ``, ``REDO_GEN``, ``FREE_PLACES``
   * - ``o_ev_valid``, ``i_ev_ready``, ``o_ev``
     - out, in, out
     - Events ``REDO_COMMIT``, ``REDO_ABORT``, ``RING_LINE_BAD``,
       ``POINT_LOST``, ``BASE_APPLIED``; ``gin`` is left zero for the top
   * - ``o_irq_*``, ``o_cnt_*``
     - out
     - Interrupt and counter pulses
   * - ``o_mram_*``, ``i_mram_*``
     - both
     - MRAM client (source 2)
   * - ``o_dram_ar_*``, ``i_dram_r_*``
     - both
     - DRAM read client (source 3, IID[5:4] = 11)
   * - ``o_idle``
     - out
     - No job pending or running and no ring write open

3 Aborts and folds
==================

An abort is taken only while the checkpoint is in progress and its
superblock write has not started. The first cause seen is kept. The abort
raises ``o_fwd_done``, stops a running COPY job with ``o_cabort``, lets a
running node copy drain, and waits for ``i_fwd_idle`` and
``i_prev_synced``. It then resets the free-list head to the committed head
and logs ``REDO_ABORT``. The follow-up of each cause is given below.

.. list-table:: Abort causes
   :header-rows: 1

   * - Detail
     - Cause
     - Follow-up
   * - 1
     - Error response on a node write, a copier write, a forward write or
       the old-line read of a forward (``i_fwd_err``)
     - FOLD of T(g), ``o_force_redo``
   * - 2
     - Copier or forward exhaustion, or no free arena
     - FOLD, ``o_force_redo``, then the exhaustion recovery
   * - 3
     - Sector CRC, pointer or count check of the node mover, or
       ``NODE_BAD`` from the COPY job
     - CAPTURE into the current trie, ``o_force_redo``
   * - 4
     - ``i_overrun``
     - FOLD, ``o_force_redo``
   * - 5
     - ``i_rb_cross``
     - ``o_rb_cross_done``, FOLD after ``i_rb_done``, ``o_force_redo``
   * - 6
     - ``i_trie_lost``
     - No fold

Every ``i_rb_cross`` is held pending until it is answered by
``o_rb_cross_done``. A rollback that meets a checkpoint in progress is
answered when the abort finishes, whatever cause the abort carries, and the
fold or capture then waits for ``i_rb_done``. A rollback across a committed
T(g) writes the drop superblock to both slots, pulses ``o_rb_cross_done``
and runs FOLD_FREE of T(g) after ``i_rb_done``. The release superblock
(section 1.7) then publishes the returned lines in both slots. The dropped
entry waits on the release list meanwhile, so a restore or a lost trie
before the job does not lose its lines. A rollback that meets the
superblock write of T(g) waits for it and then drops. A rollback that meets
a running FOLD of T(g) waits for the job to end. With nothing to abort or
drop, ``o_rb_cross_done`` is given at once, and a pending fold of T(g), or
one that already ran in this generation, is run after ``i_rb_done``. A
halted controller answers once ``i_fwd_idle`` is high.

A capture runs after the start and after the boundary that follows a lost
trie. The walker recovers at the mark of the new generation, which can reach
it some cycles after the boundary, so the capture after a loss is issued only
once ``i_trie_lost_level`` is low. Meanwhile that pending capture does not
hold the boundary. A capture, a FOLD that ends in ``NODE_BAD``, and a FOLD or FOLD_FREE
of a full trie mark the current trie full, and its checkpoint carries the
full flag. The last case keeps the base rule when the aborted or dropped
trie was the only full one.

The busy bits [11:6] of the status word are high whenever the controller
holds the next boundary. Committing covers the time from the end of the copy
to the commit superblock, the consolidation steps and a pending step, and a
pending capture, fold or apply shows the bit of its job. The publish
superblock of the exhaustion recovery shows applying. A halted controller
shows no pending job.

An apply whose engine reports an MRAM error leaves the marked superblock
current. An error response on a ring write is handled the same way at any
time, because a later superblock would publish a tail past a line that may
not be in MRAM. A ring read error is not an MRAM error: the free list skips
the line and reports it as ``RING_LINE_BAD``. The controller then halts: it logs ``REDO_ABORT`` (detail 1),
writes no further superblock, keeps the forwarding window closed and starts
no checkpoint until the next start. The returned pointers of entry 0 are
never published, so no referenced line is handed out again.

3.1 Exhaustion recovery
-----------------------

``fj_commit_exh`` counts the pointers taken from the allocator since the
committed head was last set. The count restarts at every head reset, at a
format or a resume, and at the image load of a commit superblock, which
makes the head of that moment the committed head. Every head reset latches
the count as U and the limit as L0. Only the latch of an exhaustion abort is
used, because the allocator met the limit before that abort and U is then
the number of usable places before L0. The registers are listed below.

.. list-table:: fj_commit_exh registers
   :header-rows: 1

   * - Register
     - Content
   * - ``taken_r``
     - Pointers taken since the committed head was set
   * - ``used_r``, ``limit0_r``
     - U and L0, latched at each head reset
   * - ``usable_r``
     - U plus the places from L0 to the free-list tail, each cycle
   * - ``prot_lines_r``
     - P

Places are counted in ring order with the lap bit, over 15 x 64 x
``MRAM_RING_PAGES`` places per lap. The tail includes the places of a partly
filled tail ring line, which the flush ahead of every superblock writes to
MRAM. While the exhaustion flag of the controller is set, the unit asks for
one of the steps below. The controller starts it from the idle state once
the fold and any capture are done, ahead of the consolidation steps and the
copy, and clears the flag when no step is asked for and no fold or apply is
pending.

.. list-table:: Recovery steps
   :header-rows: 1

   * - Step
     - Condition
     - Action
   * - Apply
     - Chain not empty, ``usable_r`` below P
     - Mark superblock and the sequence of section 1.4, with ``POINT_LOST``
       (detail 2)
   * - Publish
     - No apply, tail not at the limit
     - Release superblock with the unchanged chain to both slots
   * - None
     - Otherwise
     - The recovery ends

The boundary is held through ``o_hold_job`` while the flag is set, except
while superblocks are stopped (section 1.2). A drop of the previous slot
left pending by a commit or an abort (``o_prev_drop``) also holds it until
the drop is given, because a drop after the boundary would take the trie of
that boundary.

U falls short of the usable places when the abort was for want of an arena,
or when the limit moved between the exhaustion and the head reset. The
recovery can then apply an entry that was not needed, but it never ends with
fewer than P usable places while the chain holds an entry.

4 Assertions
============

The modules carry the concurrent assertions below under ``FJ_ASSERT``.

.. list-table:: Assertions
   :header-rows: 1

   * - Name
     - Property
   * - ``a_*_hold`` (all modules)
     - Valid and payload stay stable until ready on AW, W, AR, the job port
       and the event port. A clear may withdraw a job offer, because it
       resets the copier in the same cycle
   * - ``a_r_expected``, ``a_r_last``, ``a_b_expected``
     - Responses match an outstanding request and its length
   * - ``a_store_room`` (``fj_commit_node``)
     - The beat store never overflows
   * - ``a_copy_held``, ``a_leaf_after_copy`` (``fj_commit_node``)
     - A copy read is issued only for a held node, and no leaf read passes a
       held copy
   * - ``a_group_summary`` (``fj_commit_node``)
     - During a scan, every bit of the group summary equals the OR of its
       16 mask bits
   * - ``a_chain_len``, ``a_drop_nonempty``
     - The chain holds at most five entries (six with the consolidator), and
       a drop has one to remove
   * - ``a_drop_place``
     - The entry removed by a drop finds its place on the release list free
   * - ``a_arena_free``, ``a_merge_arena_free``
     - A node copy or a merge never targets an arena that a slot or the chain
       names
   * - ``a_b_routed``, ``a_r_routed`` (``fj_commit_mux``)
     - Every response goes to exactly one sub-client
   * - ``a_start_idle``, ``a_one_return``, ``a_one_lost`` (``fj_commit_cons``)
     - A merge starts only on an idle consolidator, and its returns and lost
       lines never meet those of the copier or the apply engine
   * - ``a_base_rule``
     - A chain with the base not valid has a full entry 0
   * - ``a_limit_order`` (``fj_commit_exh``)
     - During a recovery, L0 and the limit lie less than a lap behind the
       tail
   * - ``a_resume_idle``, ``a_tail_load_idle`` (``fj_freelist``)
     - A resume is taken only while the unit is idle, and the free-list tail
       is loaded only with no return or ring write open
   * - ``a_job_done_expected``, ``a_apply_done_expected``,
       ``a_merge_done_expected``
     - Done pulses only while the job runs

5 Verification
==============

The unit testbench (``dv/unit/commit``) runs the unit with the real free list
against an MRAM model and a DRAM model with random latency up to 40 cycles
and random ready backpressure. MRAM contents are kept across an engine
reset. The testbench builds each trie T(g) in its DRAM build slot with its
own generator (random lines, shuffled node numbers, sector CRCs computed
bytewise). A copier stand-in takes pointers from the allocator port, writes
them into the slot and answers jobs after random delays with a chosen
status. Like the halted copier, the stand-in refuses jobs and takes no pool
line while ``i_stop`` is high, and it drops its job at ``i_clear``. An apply
stand-in returns the pointers of entry 0. Every superblock written is
decoded by the testbench and checked for CRC, magic, sequence, slot rule,
regions, chain against the testbench model, head, tail and limit.
Every arena node and header written by a commit is checked against the
source slot.

The cases around restores also run a pool audit. It reads the ring places
from the committed head to the tail from the MRAM model, checks the CRC of
each ring line, and counts them with the pointers of every chain entry and
of every entry still to be released. Every pointer from 1 to
``MRAM_POOL_LINES`` - 1 must be counted exactly once. The stand-ins can hold
an apply after its returns, or a release after a given number of returns,
and ``i_keep`` then models a restore that stops the running committer.

The MRAM model returns B responses in order and records the cycle of each
arena B response. For every commit the testbench checks that both bursts of
each node (node and header) complete after both bursts of every one of its
children, and that the root completes after every other node. A superblock
AW with an arena write still open is an error.

Ring lines spoiled by the testbench (a bit flip in word 0) are skipped whole
in its model of the head. At each ``o_alloc_reset`` the testbench records
the pointers that its copier stand-in took since the committed head, the
limit of its slot records, and the applies that its chain model needs
before the usable places reach P. An exhaustion abort must come after
exactly the usable places before that limit. Each apply of a recovery must
be needed when its mark superblock is written. After the recovery the
number of ``POINT_LOST`` (detail 2) events must match the model, no needed
apply may be left, the limit must have reached the tail, and
``FREE_PLACES`` must equal the places from the committed head to the tail.
In every case, ``o_prev_drop`` after a boundary and before the commit or the
head reset that ends the checkpoint of that boundary is an error.

The testbench is built twice, with ``CONSOLIDATOR_EN`` = 0 for the cases
that predate the consolidator and with ``CONSOLIDATOR_EN`` = 1 for the
``consol`` cases. In the second build the copier stand-in also writes each
pool line and its tag to the MRAM model, and ``MINUTE_RATIO`` and
``HOUR_RATIO`` are 2. The superblock checker keeps its own model of the
steps of interface section 10.13 and of the merge line table of 10.13.1. It
checks every step superblock against it: levels, generations, full flags,
node counts of each merged trie (leaves one past its pages, interior nodes
one past its level-1 and level-2 prefixes), the tail after the returns, both
counts of beat 4, and a result arena that no slot or chain entry names. A
commit superblock that arrives while a step still applies is an error.
Every superblock of the first build must have both counts zero.

Two layouts are used. The default one protects five pages, and its tries
have at most five leaves under six interior nodes. The dense layout protects
64 pages in two regions that each span two level-2 nodes, and every page
holds a valid line. Its tries have 64 leaves, four level-2 nodes, two level-1
nodes and the root.

The cases run, each with three seeds, are listed below.

.. list-table:: Unit test cases
   :header-rows: 1

   * - Case
     - Checks
   * - ``normal``
     - Nine commits, chain reaching five and four or more applies
   * - ``node_err``
     - Error on an arena write: abort 1, fold, forced boundary, later commits
   * - ``sb_err``
     - Two superblock errors: retries in the same slot, two detail-7 events
   * - ``bad_sector``
     - Sector CRC failure during commit: abort 3 and capture
   * - ``exhaust``
     - Pool exhaustion: abort 2, fold, the recovery applies with
       ``POINT_LOST`` and its publish superblock
   * - ``exhaust_bad``
     - Fourteen ring lines between the committed head and the limit fail
       their CRC, so the allocator finds fewer than P lines although the
       places reach P: abort 2, the two applies that the model needs, and
       the limit at the tail. The next boundary is asked for as soon as the
       abort is logged, and two commits follow
   * - ``exhaust_empty``
     - The only chain entry is dropped by a rollback, and its release
       superblock fails three times, which leaves its lines beyond the
       limit. Spoiled ring lines make the next checkpoint exhaust the pool
       with an empty chain: no apply, the publish superblock in both slots
       and the limit at the tail. A commit follows
   * - ``overrun``
     - Overrun during the copy: abort 4
   * - ``rb_progress``
     - Rollback during the checkpoint: abort 5, fold only after the replay
   * - ``rb_abort``
     - Rollback three cycles after an overrun abort was latched: answered
       once the abort finishes, fold only after the replay
   * - ``rb_same``
     - Rollback in the same cycle as an overrun, as ``rb_abort``
   * - ``rb_halted``
     - Rollback one cycle after an apply error halts the controller:
       answered
   * - ``rb_fold``
     - Rollback while the FOLD of a T(g) aborted before its copy runs:
       answered after the job ends, and T(g) folded again after the replay
   * - ``rb_committed``
     - Rollback after the commit: drop written to both slots, FOLD_FREE
   * - ``lost``
     - Lost trie: abort 6, no fold, capture after its boundary, full flag
   * - ``reset``
     - Reset at the superblock AW after the arena writes: the previous
       superblock stays current, and a new start continues its sequence
   * - ``apply_err``
     - Apply with an MRAM error: abort 1, the marked superblock stays
       current, no later superblock or checkpoint
   * - ``copy_status``
     - COPY jobs ending in ``MRAM_ERR`` (abort 1) and ``NODE_BAD`` (abort 3
       and capture)
   * - ``status``
     - Six clean commits with the busy bits checked every cycle: a running
       copy, fold or capture job shows its bit, committing is low while a
       copy runs in the open window, and folding never rises in a run with
       no abort
   * - ``fwd_dirty``
     - Forwards keep the previous trie unsynced until ``o_fwd_done``: three
       commits and no abort
   * - ``fwd_exh_idle``
     - ``i_fwd_exhausted`` with no checkpoint in progress: no abort
   * - ``ring_err``
     - Ring write error during an apply: abort 1, no final superblock and
       no later superblock
   * - ``sb_stop``
     - Three superblock errors on the commit that fills the chain: no mark
       superblock and no apply until the next boundary, then applies resume
   * - ``perf``
     - Node copy rate at a fixed latency of 40 cycles with no backpressure
   * - ``dense``
     - Four commits of dense tries with random latency and backpressure
   * - ``dense_perf``
     - Node copy rate of dense tries, as ``perf``
   * - ``consol``
     - Sixteen commits with the consolidator: every step of 10.13 runs, at
       least one hour is applied, no abort and no lost line
   * - ``consol_lost``
     - Tags of three lines of the newest second fail: each line the model
       loses has one ``POINT_LOST`` (detail 1) event and one fold, in line
       order, with the right address and mask
   * - ``consol_err``
     - Error response on the first arena write of a merge: ``REDO_ABORT``
       (detail 1), no superblock after it, boundary holds released
   * - ``resume``
     - Three commits, then both slots are written as a restore to the chain
       of the second commit would write them, and the image of the second
       slot is passed to ``i_resume``. The status must show it at once. The
       next superblock must take the next sequence number in the other slot.
       Without the consolidator it is the commit, whose chain must be the
       restored one plus the new entry, whose head must continue from the
       restored head, and whose tail must be the restored tail. Three more
       commits follow with no abort, and without the consolidator at least
       one apply. Run in both builds
   * - ``release``
     - Three commits, then a restore to the third commit with its newest
       entry left out. The release of that entry ends with the MRAM error
       status high, and the stand-in holds it until its next run, so no
       later state may take it for its own. The two release superblocks
       must follow with the restored chain, and four more commits must
       follow with no abort, including a merge with the consolidator and an
       apply without it. Run in both builds
   * - ``keep_apply``
     - Without the consolidator, the first apply is held after its returns
       have filled the tail ring line of the mark superblock, and a failed
       restore follows. The resume must take the mark superblock's tail, the
       apply runs again, and the pool audit must pass after three more
       commits
   * - ``keep_final``
     - As ``keep_apply``, but the final superblock of the apply fails three
       times before the failed restore. The resume must take the final
       superblock's tail and chain, and the pool audit must pass
   * - ``release_again``
     - Four commits, then a restore keeps two entries and leaves the others
       out. Its release is held after three returns and a failed restore
       follows, after which the whole list must be released again. That
       release is held as well, and a good restore to one entry follows,
       whose source superblock held two. Every dropped entry must be
       released, the release superblocks must follow, and the pool audit
       must pass before and after two more commits. Run in both builds
   * - ``drop_restore``
     - Rollback after the commit, then a good restore to the drop superblock
       before the replay ends. No FOLD_FREE may run, T(g) must be released
       from its arena, and the pool audit must pass
   * - ``drop_lost``
     - Rollback after the commit, then a lost trie before the replay ends.
       No FOLD_FREE may run, T(g) must be released, and the pool audit must
       pass after three more boundaries
   * - ``stop_copy``, ``stop_commit``
     - ``i_stop`` during the copy and during the node moves: the status word
       is held for 2000 cycles, no superblock write and no event, busy bits
       and holds low after ``i_clear``, then a new start and a commit.
       ``stop_copy`` starts at once, and ``stop_commit`` first waits for
       ``o_idle``, which must rise within 256 cycles

The node copy rate is measured from the first build slot read to the last
arena beat of each commit, over four commits. Arena beats include the
headers. The ``perf`` tries hold 60 to 120 valid lines in five leaves and
six interior nodes. Each level of their walk waits one read latency, and
interior nodes, which are read twice and are mostly empty, carry most of the
beats. A dense trie takes 2,944 DRAM beats for 2,567 arena beats, which
bounds its rate at 0.87 with one DRAM beat per cycle. The results are given
below.

.. list-table:: Node copy rate (Verilator 5.052, seed 1)
   :header-rows: 1

   * - Case
     - Arena beats
     - Cycles
     - Beats per cycle
   * - ``perf``
     - 2,220
     - 4,684
     - 0.47
   * - ``dense_perf``
     - 10,268
     - 13,132
     - 0.78
