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
     - Operation table, walk engine, slot roles, allocators, marks
   * - ``fj_trie_cache``
     - Request decision, fill table, fill CRC check, RAM write ports
   * - ``fj_trie_pool``
     - Frame tags, sector bits and data RAM of one pool
   * - ``fj_trie_wb``
     - Cleaner, write-back table and write-back bursts
   * - ``fj_trie_fmt``
     - Build slot formatter
   * - ``fj_trie_pkg``
     - Internal codes and sizes

Every operation from the filter is placed in an eight-entry operation table.
A single walk engine takes one ready entry at a time and steps it through the
trie, one node per step. A step issues a lookup to the node cache, registers
the sector in the next cycle and decides in the third. A step whose sector is
not in the cache starts a one-beat fill and parks the entry, so later
operations keep the engine busy while the fill is outstanding. A parked entry
becomes ready again when its fill has been checked and written to the cache.
Operations on one page are chained in arrival order, so a later operation on
a page starts only after the earlier one has left the table. Because the
engine is the only writer of trie state, every allocation and every entry
update is ordered without further interlocks.

A leaf frame is tagged by slot and page, so a leaf hit costs one step. On a
leaf miss the walk starts from the root, or from the level-2 node when the
shortcut register holds the node for the same slot and PA[35:20].

2 Ports
=======

The port list is the one of ``fj_trie`` in the microarchitecture. The
handshakes that the list leaves open are fixed as follows.

.. list-table:: Port rules
   :header-rows: 1

   * - Port
     - Rule
   * - ``o_alloc_req``
     - One-cycle pulse. At most one request is open, and it is closed by one
       pulse of ``i_alloc_valid`` or ``i_alloc_fail``.
   * - ``i_pclaim_valid``, ``o_pclaim_ready``
     - One claim is in the walker at a time, because ``claim_rsp_t`` carries
       no tag. A claim and an operation offered in one cycle are taken claim
       first.
   * - ``o_pclaim_rsp_valid``
     - One pulse per claim, in claim order.
   * - ``o_rel_valid``, ``o_fill_valid``
     - Registered pulses. A logged-before line gives both in the same cycle.
   * - ``o_log_valid``
     - Four-entry queue in decision order. Marks take the same queue.
   * - ``o_slot_ready``
     - High while a formatted spare slot exists, and always high once the
       trie is lost.
   * - ``o_idle``
     - No operation or mark held, log queue empty, no fill, write-back or
       flush outstanding and no allocation open. Formatting may run.
   * - ``i_enable``
     - While low, operations are released without touching the trie.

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
   * - Otherwise, ``i_abort`` high at the decision
     - Valid, not folded, stamp set, pointer kept
     - ``o_rel`` and ``o_fill``
   * - Otherwise
     - As above
     - ``o_fill``, then ``o_log``
   * - Trie lost or ``i_enable`` low
     - None
     - ``o_rel`` only

With ``REDO_EN`` set and the forwarding window open, a logged line continues
into the previous trie before its log request is queued. The previous trie is
only read on this path, and a missing node means the line is not valid there.
A valid entry with pointer 0 gets an MRAM line through ``o_alloc_req``, the
pointer is written into the previous trie and the log request carries
``fwd`` and ``fwd_ptr``. A failed allocation gives a log request without
``fwd``.

A claim walks the previous trie in the same way. A valid entry with pointer 0
is allocated and answered ``CLAIM_ALLOC``, any other entry ``CLAIM_SKIP``, and
a failed allocation ``CLAIM_FAIL``.

A ``DEC_MARK`` is held at the input until the operation table is empty. A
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
closes it. At the swap the dirty sectors of the new previous trie are
written back, and ``i_fwd_done`` writes back the previous trie again so that
the stored image carries the forwarded pointers. Frames of a slot are
invalidated without write-back when its formatting starts. Without
``REDO_EN`` the frames of the old current trie are dropped at the swap.

The formatter writes every sector of a slot with payload zero and its CRC,
the interior pool first and then the leaf pool, in 16-beat bursts on 256-byte
boundaries. It starts only when no write-back is outstanding, raises no
burst while a fill or a write-back is waiting, and keeps up to eight bursts
open.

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

Each sector has a valid, a zero and a dirty bit. A fill reads exactly one
sector and is checked against ``sector_crc`` before it is written. Up to
eight fills are open, and a fill whose sector is covered by an unanswered
write-back is retried after that write's B. A victim is chosen round robin
among frames that are neither dirty nor pinned by a parked operation, an open
fill or the cleaner. The cleaner writes back the frames at the victim
pointers ahead of use, and every frame of a slot being flushed. A write-back
burst covers a run of up to 16 contiguous dirty sectors, and up to eight
bursts are open.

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
     - Write-back table index
   * - 2
     - Formatting
     - 0

6 Lost Trie
===========

A fill with a CRC mismatch or an error response, an error response to a
write-back or a formatting burst, and an uncorrectable ECC error in a node
RAM read or scrub all lose the trie. ``o_trie_lost`` pulses once with
``o_lost_addr`` (0 for a scrub error). From then until the next ``i_start``
every operation is answered with ``o_rel`` only, every claim with
``CLAIM_FAIL``, and marks pass without a swap. An operation already past its
lookup when the loss is seen is answered in the same way.

7 Verification
==============

The unit testbench in ``dv/unit/trie`` runs the unit with ``REDO_EN`` set and
cleared on Verilator and Icarus. A DRAM slave with random latency and ready
holds the metadata area from random contents. It makes written data visible
at the B response and flags a fill of a sector with a write still open. Every
written sector is checked against a bytewise CRC-32C written in the
testbench. A reference model keeps the stamp and pointer of every line of
the current and previous tries and checks each answer, each filter fill and
each forward and claim. The stored images of the previous and current tries
are walked through their pointers at the end and compared with the model.
The lost-trie path is run with a bit flip and with an error response on a
fill.

The figures measured at a fixed DRAM latency of 40 cycles are listed below.

.. list-table:: Measured rates
   :header-rows: 1

   * - Stream
     - Cycles per operation
     - DRAM beats per operation
   * - First writes, a new page each time
     - 8.65
     - 0.01 read, 0.77 write
   * - First writes on a resident leaf
     - 3.05
     - 0
   * - Logged-before lines on a resident leaf
     - 3.05
     - 0
