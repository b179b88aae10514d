.. ============================================================================
.. trie.rst : trie walker and node cache
.. ============================================================================

==========================
Trie Walker and Node Cache
==========================

1 Design
========

``fj_trie`` keeps the per-line redo metadata in a trie held in one of three
DRAM build slots. The root is interior node 0 of the slot and is indexed by
PA[35:28]. The level-1 and level-2 interior nodes are indexed by PA[27:20] and
PA[19:12], and a leaf of 64 ``leaf_ent_t`` entries is indexed by PA[11:6]. An
interior entry is a 24-bit child index in which 0 means no child. Nodes are
stored as 16-byte sectors of 96 payload bits and a CRC-32C over the payload
and its ``sec_pos_t`` position, and the node cache keeps each sector exactly
as it is stored.

The unit is split into the modules below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``fj_trie``
     - Unit top, sharing of the DRAM write channel, B routing
   * - ``fj_trie_walk``
     - Walker top, mark handling, log queue, answers
   * - ``fj_trie_walk_ctx``
     - Context table, input acceptance, chains, engine selection, forward
       answers
   * - ``fj_trie_walk_pipe``
     - Lookup, read and decide stages, cache requests, read hazards
   * - ``fj_trie_walk_step``
     - Decision of one walk step
   * - ``fj_trie_walk_slots``
     - Slot roles, allocators, shortcut registers, formatting, lost state
   * - ``fj_trie_cache``
     - Lookup lanes, request decision, RAM read and write ports, errors
   * - ``fj_trie_fill``
     - Fill table, fill requests, fill CRC check
   * - ``fj_trie_pool``
     - Frame tags, sector bits and data RAM of one pool
   * - ``fj_trie_wb``
     - Cleaner, write-back table and write-back bursts
   * - ``fj_trie_fmt``
     - Build slot formatter
   * - ``fj_trie_pkg``
     - Internal codes, context roles and sizes

Every request is held in a table of 32 walk contexts. An operation takes one
context for its walk of the current trie and, while the forwarding window is
open, a second one for its lookup in the previous trie. A claim or a scan
takes one context in the previous trie and a fold one in the current trie.
At most 22 contexts hold operations and their lookups, 8 hold claims and 2
hold folds or scans, so neither side can lock the other out. The copier
sends folds and scans in different jobs, so they share their contexts.

The walk pipeline has three stages: lookup, read and decide. A ready context
is picked round robin and sends one node-cache lookup. The sector is
registered in the read stage and the step is decided in the third stage. A
step that goes on to its next node re-enters the lookup stage in the next
cycle and keeps the lookup slot from the arbiter, so up to three steps of
different contexts are in flight and the cache takes a lookup in every
cycle. A step whose sector is not in the cache starts a one-beat fill and
parks its context until that sector has been checked and written to the
cache. A claim or a fold that misses its leaf sector reads the rest of the
leaf, from its own sector to the last, in one burst. Folds come sector after
sector, so the folds that follow find their sectors landing, and a capture
into leaves that writes have already created takes no DRAM round trip per
fold.

Operations go ahead of folds, so that the full capture after a start does
not slow the writes it runs beside. At the input, operations and claims are
taken in turn, and a fold is taken only in a cycle in which neither is
waiting. The arbiter of the lookup stage picks a fold only when no other
context is ready, except a fold that has a chained successor, which is
picked like an operation so that it does not hold up the operations behind
it. Folds are never locked out. A fold that has waited ``FOLD_AGE`` (32)
cycles at the input with a context free for it is taken ahead of the
operations, and once a ready fold has waited 32 cycles in the table, folds
join the round robin with every other context until one of them is picked.
The copier's leaf scans are picked in the same way as folds.

Requests on one page are chained in arrival order within each trie.
Operations and folds of a page form one chain in the current trie, and a
chained context there starts in the cycle its predecessor leaves. Forward
lookups and claims of a page form one chain in the previous trie, and there
the order is kept only at the leaf step. A chained lookup or claim walks the
interior nodes and waits for its sector at once. When it reaches its leaf
step before its predecessor has taken its own, it parks and is picked again
in the cycle the predecessor's leaf step is decided. A forward lookup has
taken its leaf step when its forward is decided, so a lookup that waits at
the leaf for the decision of its operation holds every later claim of its
page, and a claim never takes a pointer ahead of an older lookup of its
line. A successor on another leaf sector may be picked one cycle behind a
predecessor that is in the pipeline, and parks again if the predecessor did
not take its leaf step. A lookup or claim that must still wait is picked
only in cycles in which no other context is ready. Because the decide stage
is the only writer of trie state, every allocation and entry update is
ordered without further interlocks, and a forward and a claim of one line
can never both take a pointer.

Two hazards arise between steps of different pages that share an interior
sector. A step whose sector was rewritten by the decide stage in its lookup
cycle or in the next one is retried. A lookup of the sector being written in
the same cycle is not sent, because the node RAMs take no read and write of
one word in a cycle, and that step is also retried. For the same reason the
cleaner delays its read of a sector by one cycle when the decide stage
writes that sector. The burst then carries the new contents, and the dirty
bit is cleared by the delayed read. A paired lookup is not sent when either
of its sectors is being written. The frames used by the read and decide
stages are pinned against replacement.

A step that finds no free frame or fill slot parks. It is ready again as
soon as the cache reports a victim frame in its pool together with a free
fill slot, when a fill lands, or at a retry tick every eight cycles. The
tick covers the cases that the report does not show, such as a fill held
back by an open write-back of its sector.

A leaf frame is tagged by slot and page, so a leaf hit costs one step. Each
slot has a shortcut register that holds the level-2 node of the last
PA[35:20] walked through level 1. When the shortcut matches, the leaf tag
lookup carries that level-2 node, and the interior pool looks it up in the
same cycle. The cache answers from the leaf when it is resident and
otherwise from the level-2 node, and the step then goes on as a level-2
step, so a walk to a new leaf under a known level-2 node costs two lookups
instead of three. When the shortcut does not match, a leaf miss restarts the
walk at the root, or at the level-2 node if the shortcut was set while the
step was in flight.

2 Ports
=======

The port list is the one of ``fj_trie`` in the microarchitecture. The ports
of the redo path are listed below. They are tied inactive inside when
``REDO_EN`` is clear.

.. list-table:: Redo-path ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_pclaim_valid``, ``o_pclaim_ready``
     - in, out
     - logic
     - Claim handshake
   * - ``i_pclaim_line``, ``i_pclaim_tag``
     - in
     - ``line_t``, ``claim_tag_t``
     - Line to claim and its tag
   * - ``o_pclaim_rsp_valid``, ``o_pclaim_rsp``
     - out
     - logic, ``claim_rsp_t``
     - Claim answer with the tag of its claim, or scan answer
       (``CLAIM_SCAN``) with a ``scan_ans_t`` in its pointer field
   * - ``i_scan_valid``, ``o_scan_ready``, ``i_scan``
     - in, out, in
     - ``scan_req_t``
     - Leaf scan of a page of the previous trie and its tag
   * - ``o_fwd_valid``, ``o_fwd_ent``
     - out
     - logic, ``ent_t``
     - Forward decision of a logged operation
   * - ``o_fwd``, ``o_fwd_ptr``
     - out
     - logic, ``mptr_t``
     - Forward to ``o_fwd_ptr`` (1) or no forward (0)
   * - ``o_fwd_exhausted``
     - out
     - logic
     - The forward needed a pointer and found the allocator exhausted
   * - ``i_fold_valid``, ``o_fold_ready``, ``i_fold``
     - in, out, in
     - ``fold_req_t``
     - Fold of one leaf sector into the current trie
   * - ``i_alloc_valid``, ``i_alloc_ptr``
     - in
     - logic, ``mptr_t``
     - Head of the free-list prefetch queue
   * - ``i_alloc_exhausted``
     - in
     - logic
     - No pointer will come before the next commit
   * - ``o_alloc_take``
     - out
     - logic
     - Pops the head
   * - ``i_fwd_done``
     - in
     - logic
     - Closes the forwarding window
   * - ``i_prev_drop``
     - in
     - logic
     - Drops the frames of the previous slot without write-back
   * - ``o_cur_slot``, ``o_prev_slot``
     - out
     - ``slot_t``
     - Slot roles
   * - ``o_prev_valid``, ``o_prev_gen``
     - out
     - logic, ``gen_t``
     - The previous slot holds a walkable trie of this generation
   * - ``o_prev_int_count``, ``o_prev_leaf_count``
     - out
     - ``node_t``
     - One past the highest interior node and leaf of the previous trie
   * - ``o_prev_synced``
     - out
     - logic
     - The stored image of the previous slot is complete
   * - ``o_prev_flushed``
     - out
     - logic
     - The write-back started by the last swap has completed

The handshake rules are given in the table below.

.. list-table:: Port rules
   :header-rows: 1

   * - Port
     - Rule
   * - ``i_pclaim_valid``, ``o_pclaim_ready``
     - Up to eight claims are open. Operations and claims are taken in
       turn, one per cycle, and nothing is taken while a mark is held.
   * - ``i_fold_valid``, ``o_fold_ready``
     - Up to two folds are open. A fold is taken when no operation or claim
       can be taken in the cycle, or after it has waited 32 cycles with a
       context free for it.
   * - ``i_scan_valid``, ``o_scan_ready``
     - Up to two scans are open, in the contexts of folds. A scan is taken
       in the turn of the claims, ahead of a claim.
   * - ``o_pclaim_rsp_valid``
     - One pulse per claim, in any order, and one per answered sector of a
       scan, in sector order.
   * - ``o_alloc_take``
     - One-cycle pulse, only while ``i_alloc_valid`` is high. A step that
       needs a pointer while neither ``i_alloc_valid`` nor
       ``i_alloc_exhausted`` is high waits.
   * - ``o_fwd_valid``
     - Exactly one pulse for every log request with ``fwd`` set, never
       before the handshake of that request.
   * - ``o_fwd_exhausted``
     - Registered pulse in the cycle of the ``o_fwd_valid`` it belongs to.
       It is asserted only when the entry in the previous trie is valid
       with pointer 0 and ``i_alloc_exhausted`` was high at the decision,
       and ``o_fwd`` is then 0.
   * - ``o_rel_valid``, ``o_fill_valid``
     - Registered pulses. A logged-before line gives both in the same cycle.
   * - ``o_log_valid``
     - Four-entry queue in decision order. Marks take the same queue.
   * - ``o_slot_ready``
     - High while a formatted spare slot exists.
   * - ``i_boundary_wait``
     - Level from the scheduler. While it is high, and from ``i_start`` to
       ``o_start_done``, background writes are escalated (section 4).
   * - ``o_prev_synced``
     - Registered level. High when no sector of the previous slot is dirty
       in the cache and no write-back of it is open.
   * - ``o_prev_flushed``
     - Registered level, low while ``o_prev_valid`` is low. It falls at
       the swap and rises when the flush started by the swap has ended.
       Later pointer writes into the previous trie do not lower it.
   * - ``o_idle``
     - No context, mark or log request held, and no fill, write-back or
       flush open. Formatting may run.
   * - ``i_enable``
     - While low, operations are released without touching the trie,
       claims fail and folds are dropped.
   * - ``i_prev_drop``
     - One-cycle pulse, given only while no claim or forward lookup is
       open.
   * - ``i_abort``
     - Sampled in every cycle. A claim or forward lookup held or taken
       while it is high is refused (section 3). No pointer is taken in that
       cycle.

3 Operation
===========

A ``DEC_WRITE`` or ``DEC_HINT`` looks up the entry of its line in the current
trie. Missing interior nodes and leaves are allocated from per-slot bump
allocators that start at 1. A new node is installed in a frame whose sectors
are all valid and read as zero, because its slot was formatted, so it needs no
fill. The answers are given in the table below.

.. list-table:: Answers
   :header-rows: 1

   * - Case
     - Entry update
     - Answer
   * - Valid, not folded, stamp equals ``epoch.stamp``
     - None
     - ``o_rel`` and ``o_fill``, ``o_cnt_trie_hit``
   * - Otherwise
     - As above
     - ``o_fill``, then ``o_log``
   * - Trie lost or ``i_enable`` low
     - None
     - ``o_rel`` only

With ``REDO_EN`` set and the forwarding window open, an operation starts its
lookup in the previous trie when it arrives, in parallel with its walk of
the current trie. The log request is queued at the current-trie decision
with ``fwd`` set, which means that a forward decision will follow on
``o_fwd_valid``. The lookup only reads the previous trie, and a missing node
means the line is not valid there. A line that the current trie logs and
whose previous entry is valid with pointer 0 takes a pointer from the
allocator, the pointer is written into the previous trie and ``o_fwd``
is 1. Any other logged line, and a line that finds the allocator exhausted,
gives ``o_fwd`` 0. A lookup whose operation is not logged ends without an
answer. A lookup that reaches a line needing a pointer before the decision
of its operation is known waits for it.

A claim walks the previous trie in the same way. A valid entry with pointer 0
takes a pointer and is answered ``CLAIM_ALLOC``, any other entry
``CLAIM_SKIP``, and an exhausted allocator ``CLAIM_FAIL``. A claim fails at
once while the previous slot holds no walkable trie. A claim that is held in
the walker while ``i_abort`` is high, or is taken in that cycle, is refused.
It is answered ``CLAIM_FAIL`` without a pointer once the older requests of
its page have taken their leaf steps. A forward lookup held or taken in that
cycle is refused as well. It takes no pointer and, once its operation is
decided and logged, is answered with ``o_fwd`` 0 and no exhaustion. A forward
decided before the reset but not yet sent is sent with ``o_fwd`` 0, because
the reset gives its pointer back to the free list.

A scan walks the previous trie to the leaf of its page and then steps
through the leaf's 32 sectors in order, one lookup each. It parks after each
sector and is picked like a fold, so it takes the lookup stage only in
cycles that no operation, lookup or claim needs. A scan that misses
its leaf reads the rest of it in one burst, as a claim does, so the copier's
claims of the leaf find it resident. Every sector that holds a valid line
with pointer 0 is answered ``CLAIM_SCAN`` with the mask of those lines, and
sector 31 is answered with the last flag. A scan whose page has no path
answers last with no lines, and a scan without a walkable previous trie
answers last with the fail flag. A scan takes no pointer, writes nothing and
joins no chain, so the lookups and claims of its page never wait for it. A
line that a forward or claim takes after its sector was scanned is claimed
by the copier and answered ``CLAIM_SKIP``.

A fold sets each masked line of its leaf sector valid and folded with stamp
0 and pointer 0 in the current trie, and leaves a valid line unchanged.
Missing nodes are allocated as for operations. A fold is not answered. The
copier uses the same port for the full image after a start or a lost trie,
with every sector of every protected page and mask 11.

A ``DEC_MARK`` is held at the input until the context table is empty. A
mark whose ``epoch.gen`` differs from the current generation then swaps the
slot roles before the mark is queued. The first generation after
``i_start`` is taken from the first operation or mark.

4 Build Slots
=============

Slot ``s`` starts at ``META_BASE + s * META_SLOT_PAGES * 4 KB``. Interior
node ``n`` is at offset ``n * 1024`` and leaf ``n`` at
``META_INT_NODES * 1024 + n * 512``. The slots take the roles below.

.. list-table:: Slot roles
   :header-rows: 1

   * - Event
     - Current
     - Previous
     - Spare
   * - ``i_start`` (all three formatted)
     - 0
     - 2, holds no trie
     - 1, ready
   * - Swap
     - Old spare
     - Old current
     - Old previous, ready at once if it held no trie, else formatted in
       the background

A swap opens the forwarding window (``REDO_EN`` builds), and ``i_fwd_done``
closes it. The previous slot is flushed at the swap, when the window closes
and whenever it is dirty while the window is closed. A flush ends when no
frame of the slot is dirty and none of its bursts is open, and
``o_prev_synced`` is high from then until the next pointer write, so the
committer can read the slot from DRAM. ``o_prev_flushed`` rises at the end
of the flush started by the swap and stays high until the next swap. The
valid, folded and stamp fields of a trie no longer change after its swap,
so the copier can walk the stored slot once ``o_prev_flushed`` is high even
while forwards and claims still write pointers into it. ``o_prev_int_count`` and
``o_prev_leaf_count`` bound the nodes of the stored image. Frames of a slot
are invalidated without write-back when its formatting starts and on
``i_prev_drop``. Without ``REDO_EN`` the frames of the old current trie are
dropped at the swap.

The formatter writes every sector of a slot with payload zero and its CRC,
the interior pool first and then the leaf pool, in two-beat bursts on 32-byte
boundaries. These are background writes on the DRAM port, which fits each
one between L2 writes. The formatter starts only when no write-back is
outstanding. It raises no burst while a fill or a write-back is waiting. A
raised burst that the port has not selected gives way to a write-back
(section 5), so a formatter burst held back by L2 traffic does not delay a
walk. While write-backs are in flight it raises the next AW only once the data of the
last burst has gone, so that a write-back can take the channel between
bursts. Otherwise it raises the next AW with the data of one burst still
owed, even in the cycle the last AW is taken, so that bursts can follow each
other every two cycles. Up to 16 bursts are open, all on one ID.

Background bursts are escalated while they are wanted, that is while the
scheduler reports a postponed redo boundary (``i_boundary_wait``) and from
a start or restore (``i_start``) until ``o_start_done``. The trie then
counts the cycles in which a formatter burst is held back, by a fill, a
write-back or the port, or a background write-back waits, and at 16
(``ESC_AGE``) one burst is escalated. An escalated formatter burst is raised
whatever waits, goes ahead of the write-backs and is offered to the port as
write-path traffic until taken. With no formatter burst waiting, the
background write-back on offer is escalated instead. An escalated take, and
any take of the waiting writer, restarts the count, so escalated bursts are
at least 16 cycles apart (2 W beats in 16 cycles) and a formatter burst
waits at most 28 cycles for a port that serves a write-path AW within 8.
Write-path bursts of the write-back engine restart nothing. Without a want
the count is held at zero and background bursts take only the free cycles
of the port. Every flag in the escalation is a register, and the formatter
reports a held burst from the cycle after, so the port readies do not reach
the urgent input of the formatter.

5 Node Cache
============

The cache has the frames below. Tags and sector bits are flops, and sector
data sits in ``fj_ram_1r1w`` wrappers.

.. list-table:: Frames
   :header-rows: 1

   * - Pool
     - Frames
     - Sectors
     - Tag
     - Data RAM
   * - Leaf
     - 32
     - 32
     - Slot, page, leaf index
     - 1024 x 128
   * - Interior
     - 64
     - 64
     - Slot, node index
     - 4096 x 128

Each sector has a valid, a zero and a dirty bit. A fill reads one sector, or
for a claim or a fold the rest of the leaf in one burst of up to 32 beats. Every beat
is checked against ``sector_crc`` of its own position and passes through an
8-entry landing queue, which is written to the cache in cycles in which the
walker does not write. A beat is written only when its sector is not
resident, so a sector written by the walker while the burst was open is
never overwritten. Every beat wakes the steps waiting for its sector. The
DRAM read channel cannot be stalled, so no lookup is sent while the queue
holds 3 or more beats, and the steps already in flight stop writing before
the queue is full. Up to 16 fills are open, and a fill that covers a sector
of an unanswered write-back is retried after that write's B, so a node is
never read back before its own write-back has landed. A victim is chosen round robin
among frames that are neither dirty nor pinned by a parked step, a step in
the pipeline, an open fill or the cleaner. The cleaner writes back dirty
frames within 12 leaf frames and 4 interior frames of the victim pointers
ahead of use, and every frame of a slot being flushed. A write-back burst
covers a run of up to 4 contiguous dirty sectors. The sectors of a burst are
read into an 8-beat queue before its AW is raised, because the walker's
lookups have the node RAM ports first and a burst whose data trickled out
behind them would hold the DRAM write channel for every other writer. The AW
then moves to an output register, and the cleaner takes the next frame while
it waits for the port.

The write-back table holds one entry for each node with bursts open, and
the entry index is the ID of those bursts. A burst of a node that already
has an entry takes the same ID, so the DRAM applies the bursts of a node in
the order they were issued, and a newer copy of a sector never lands ahead
of an older one. An entry covers the span of all its bursts and is freed by
the last of their B responses. The limits are given below.

.. list-table:: Write-back limits
   :header-rows: 1

   * - Item
     - Value
   * - Entries (nodes with bursts open)
     - 16
   * - Bursts open on one entry
     - 7, a further burst of the node waits for a B
   * - Sectors per burst, background
     - 2
   * - Sectors per burst, write path
     - 4

Write-backs are background traffic on the DRAM port (``o_dram_aw_bg``), so
they take the write channel only between L2 writes, unless the write path
may wait on the cleaner. They are write-path traffic while an operation,
its forward lookup or a mark is in the walker, because any of their steps
can need a clean frame. A claim, fold or scan can be turned away for want
of a victim frame, or for a fill that overlaps an open write-back. The
write-backs stay background while it waits, so that the copier takes no W
beats from a stream of L2 writes, but after 2,048 cycles of such waiting
they turn write-path, so that these walks are slowed by the L2 and never
stopped. The wait ends when the pool has a victim frame again, or with the
next write-back AW for an overlapping fill.

While a redo boundary, a start or a restore waits, background write-backs
are escalated as in section 4, so the flush of the previous trie that the
commit waits for, and the write-backs that a formatter waits for before it
starts, complete under any traffic.

A burst scanned as background is at most two sectors long, and its AW is
marked background only while the write path does not wait on the cleaner.
A write-path AW on offer is held until the port takes it, as is any AW
while the port selects the trie (``i_dram_aw_sel``). A background AW that
the port has not selected may be replaced, so a write-back whose class
rises goes out as write-path traffic, and a waiting write-back is offered
ahead of a waiting formatter burst that is not escalated.

The write channel is shared with the formatter through a queue of AW owners,
so the next AW can go while the data of the last burst is still being sent.
With the queue empty, the writer whose AW is on offer sends W along with it,
a background writer only once the port selects it.

The DRAM IDs are given below.

.. list-table:: DRAM IDs
   :header-rows: 1

   * - ``id[5:4]``
     - Use
     - ``id[3:0]``
   * - 0
     - Sector fill
     - Fill table index
   * - 1
     - Write-back
     - Write-back table entry of the node
   * - 2
     - Formatting
     - 0

6 Lost Trie
===========

A fill with a CRC mismatch or an error response, an error response to a
write-back or a formatting burst, and an uncorrectable ECC error in a node
RAM read or scrub all lose the trie. ``o_trie_lost`` pulses once with
``o_lost_addr`` (0 for a scrub error), and ``o_lost`` stays high
until the recovery. From the loss until the next generation
mark every operation is answered with ``o_rel`` only, claims fail, folds
are dropped and no forward is made. A step already past its lookup when the
loss is seen is answered in the same way.

The next mark of a new generation is the recovery. It waits for a formatted
spare and for every fill to land, swaps the roles as usual and invalidates
every frame without write-back. The previous slot then holds no walkable
trie, so ``o_prev_valid`` is low and no window opens. The lost slot and the
old previous slot are both formatted before they are used again.
Operations continue on the new current trie, which the copier rebuilds with
folds. A slot whose formatting saw a burst error is formatted again.

7 Verification
==============

The unit testbench in ``dv/unit/trie`` runs the unit with ``REDO_EN`` set and
cleared on Verilator and Icarus. A DRAM slave with random latency and ready
holds the metadata area from random contents. It returns reads in order, one
beat per cycle, takes write data offered with an AW ahead of the address
handshake, makes written data visible at the B response and flags a
fill that covers a sector with a write still open, or that is not one sector
or the rest of one leaf. It also flags a write to a sector that has a write
open on another ID, a formatter AW taken as write-path traffic within 16
cycles of the last formatter AW or with no start and no boundary wait
raised by the testbench, and a background burst of more than two beats. In front of it a stand-in for the
DRAM port selects a background AW only after two cycles with the hold low
and takes it from the next cycle on, and holds the select while a selected
AW waits. The hold runs high and low at random in a third of the random
intervals. Every written sector is checked against a bytewise CRC-32C
written in the testbench. The free list is a prefetch queue with
random refill and a mode in which it runs dry. A reference model keeps the valid, folded, stamp and
pointer fields of every line of the current and previous tries. It checks
every answer, filter fill, log request and forward decision, and every claim
answer by its tag. A forward of 0 for a line whose previous entry is valid
with pointer 0 must carry ``o_fwd_exhausted``, and any other forward must
not. Whenever ``o_prev_flushed`` rises, the valid, folded and stamp fields
of the stored previous slot are compared with the model, and the level must
not fall without a swap. A pointer must come from the allocator and be given out
once, and a line that a claim or forward skipped must have been given a
pointer by the other. Claims with random tags race forward lookups of the
same lines, and folds are mixed with writes. In a directed case the log
queue is held full, so that a first write is not decided, and its lookup in
the previous trie waits 300 cycles for an interior fill. A claim of the same
line arrives during that fill and reaches its resident leaf sector while the
lookup waits for its decision. The claim must not be answered before the log
queue is released, it must be answered ``CLAIM_SKIP``, and the forward must
take the pointer. Scans of the pages just written race their forward
lookups and claims. Every line a scan offers must be valid with pointer 0 in
the model, and a line it leaves out that the model has valid with pointer 0
must be given a pointer by a forward or claim by the end of the window,
unless a forward lookup of the line was refused at a head reset.
Sectors must be answered in order, a scan that finds no leaf must be on a
page with no valid line, and a scan may fail only without a walkable
previous trie. An assertion in ``fj_trie_walk_ctx`` checks in every run
that no claim takes its leaf step while an older forward lookup of its line
has not taken its own. In some intervals ``i_abort`` is held high while
operations and claims run, and every claim held or taken during it must be
answered ``CLAIM_FAIL`` while the operations are logged as usual, and every
forward lookup held or taken during it must answer no forward without
exhaustion. In a directed case the head is reset while two forward lookups
are in the walker: one has taken its pointer and waits for the handshake of
its log request, the other waits for the decision of its write behind the
full log queue. Both must answer no forward, no pointer may be taken after
the reset, and a later claim must allocate the line of the second. The stored
image of the previous slot is walked and compared with the model whenever
``o_prev_synced`` rises after a window. In a directed case a formatter AW
is raised in the one cycle in which the hold is low, so the stand-in does
not select it, and the hold then stays high while 128 first writes to new
pages need leaf frames that only write-backs can free. Every operation must
be answered within 100,000 cycles. In a second directed case the hold stays
high for 12,000 cycles of a slot format with the boundary wait raised and
the stand-in always ready, while 128 first writes to new pages keep fills
and write-backs going. The formatter AWs must follow each other within 24
cycles, formatting must take at most two of every 16 write beats, and every
operation must be answered. Lost tries are made in the current
slot and in the previous slot by a corrupted fill, by an uncorrectable node
cache word and by a fill error response, each followed by the recovery mark,
a check of the roles and normal operation.

The figures measured on Verilator at a fixed DRAM latency of 40 cycles are
listed below. The testbench requires at most 8 cycles per operation in the
window and at most 4 cycles per claim on leaves that are not resident. The
window figure depends on the cache state left by the random phase, and runs
with 16 to 32 random intervals measure 6.74 to 6.86. The Icarus run enters
the rate phase after 6 random intervals instead of 24.

.. list-table:: Measured rates
   :header-rows: 1

   * - Stream
     - Cycles per answer
   * - First writes, a new page each time, no previous trie
     - 3.37
   * - First writes, a new page each time, window closed
     - 3.77
   * - First writes, a new page each time, window open, every line forwarded
     - 6.85 (7.17 to the last forward)
   * - First writes on a resident leaf
     - 3.05
   * - Logged-before lines on a resident leaf
     - 3.05
   * - Claims, 8 open, resident leaf, every claim allocated
     - 2.17
   * - Claims, 8 open, every line of 8 pages whose leaves are not resident
     - 3.26
   * - Claims, 8 open, a new page each time
     - 22.5
   * - First writes, a new page each time, during a fold flood of 3,072
       folds (without the flood)
     - 5.12 (4.27)
   * - Scans, 2 open, 8 full leaves that are not resident, cycles per scan
     - 105.4
   * - Claims, 8 open, every line of the 8 leaves left by those scans
     - 1.93

A scan of a leaf that is not resident waits for the DRAM latency and the
burst of its leaf, and then takes one lookup per sector in the cycles that
other requests leave free. The claims that follow find the leaf resident.

A claim on a new page reads the rest of its leaf, 16 beats on average in
this stream, so the one-beat-per-cycle read channel of the testbench sets
that figure. On a page whose leaf is not resident the burst serves every
later claim of the page, and claims on different sectors follow each other
through the pipeline one cycle apart.

In the window every operation dirties a new leaf of the current trie and a
leaf of the previous trie, so two one-beat write-back bursts are needed per
operation, and the cleaner is busy in about 86 % of the cycles. A leaf
victim is missing in about a fifth of the cycles. The lookup stage is used
in about 90 % of the cycles, so the lookup stage and the cleaner together
set the next limit.
