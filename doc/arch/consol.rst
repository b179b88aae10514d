.. ============================================================================
.. consol.rst : consolidator datasheet
.. ============================================================================

=======================
fj_consol Consolidator
=======================

1 Design
========

The consolidator runs the merge of section 10.13.1 of the interface
specification. It reads an older trie A and a newer trie B from their arenas,
forms the union of their lines in address order, checks every line that the
result keeps against its tag, and writes the result trie to a free arena in
post-order. Pointers that the result no longer references are returned at
the free-list tail while the merge runs, and lost lines are folded and
reported in line order. The committer chooses the step, the inputs and the
arena, and writes the superblock afterwards.

The unit is a pipeline of four stages, each with its own MRAM traffic, so
node reads of both tries, line checks and node writes overlap.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``fj_consol``
     - Arena maps, sequence, AR merge, response routing, result entry
   * - ``fj_consol_rd``
     - Trie reader with node checks, one per input, lines in address order
   * - ``fj_consol_chk``
     - Line merge, tag checks, returns, folds and lost-line reports
   * - ``fj_consol_wr``
     - Leaf builder, interior levels, node and header writes
   * - ``fj_consol_pkg``
     - Line, result and arena map types, sizes and IDs

The unit sets IID[3:0] only and leaves IID[5:4] zero, so that it can be
placed as the fourth sub-client of ``fj_commit_mux`` (IID[5:4] = 3). Reads of
one ID return in order, which lets every stage match its beats to its
requests with a FIFO. The IDs are listed below.

.. list-table:: MRAM IDs
   :header-rows: 1

   * - IID[3:0]
     - Use
   * - 0000
     - Reader A: node body (64 or 32 beats) and header (1 beat)
   * - 0001
     - Reader B: node body and header
   * - 0010
     - Line check: pool line (4 beats) and its tag (1 beat)
   * - 0011
     - Result writes: node body and header, B responses in order

2 Ports
=======

The unit has the ports below, besides ``i_clk`` and ``i_rst_n``.

.. list-table:: fj_consol ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``
     - in
     - ``meta_int_nodes``, ``meta_slot_pages``, arena base and pages, pool
       base and lines, tag base
   * - ``i_start``
     - in
     - Pulse, only while ``o_idle`` is high. The inputs below are taken
       with it
   * - ``i_entry_a``, ``i_entry_b``
     - in
     - Chain entries of the older and the newer trie (arena, node counts,
       generations, full flag)
   * - ``i_arena``, ``i_level``
     - in
     - Free arena for the result, and the chain level of its place
   * - ``o_done``
     - out
     - Pulse when the root is written and every write has its B response
   * - ``o_result``
     - out
     - Chain entry of the result, valid with ``o_done`` until the next start
   * - ``o_mram_err``
     - out
     - Status with ``o_done``: a write had an error response
   * - ``o_node_bad``
     - out
     - Status with ``o_done``: the root header was written marked (CRC
       inverted), or with bit 0 of its CRC flipped after a buffer error
       (10.13.1)
   * - ``o_fold_valid``, ``i_fold_ready``, ``o_fold``
     - out, in, out
     - One fold per lost line, with one mask bit set
   * - ``o_lost``, ``o_lost_line``
     - out
     - Pulse per lost line, with its line address, as the fold is taken
   * - ``o_ret_valid``, ``i_ret_ready``, ``o_ret_ptr``
     - out, in, out
     - Pointer returns
   * - ``o_mram_*``, ``i_mram_*``
     - 
     - MRAM client
   * - ``o_idle``
     - out
     - No merge in progress and the RAM init sweeps are done

The committer must drive the unit as follows. It selects the step of
10.13, takes the lowest free arena, pulses ``i_start`` with A (the current
minute or hour), B (the previous second or minute), the arena and the level
(1 for a minute, 2 for an hour), and passes folds, lost pulses and returns
to the walker fold port, the event queue (``POINT_LOST``, detail 1) and the
free-list return port, which it shares with the copier and the apply engine.
At ``o_done`` it writes the superblock with both inputs replaced by
``o_result`` and the seconds or minutes count updated. With ``o_mram_err`` it
halts as after an apply error. With ``o_node_bad`` it logs ``POINT_LOST``
(detail 3) and runs a full capture. Step 3 and the "becomes" cases of steps
1 and 2 need no merge.

3 Trie readers
==============

Each reader walks its trie in address order with one interior node image per
level (root, level 1, level 2) in a 192-word RAM of 96-bit sectors. A 256-bit
mask per level marks the children still to visit, so the next child is found
by a priority encoder. Each cycle one child is picked, at the deepest level
that can go: a leaf while a leaf buffer is free, else a level 2 node once the
previous one has issued all its leaves, else a level 1 node. The child number
is read from the RAM in the next cycle, and two ARs follow, the body and then
the header.

A level is released as soon as its last child has been picked, so the next
node of that level is read while the leaves of the previous one are still in
flight. Its data lands in the level's RAM words only after the older reads,
because every read of a reader uses one ID. Up to seven nodes are in flight,
at most four of them leaves.

Body beats advance a running CRC and go into the level RAM or into one of
four leaf buffers (the valid bit and pointer of each entry). The header beat
finishes the CRC and is checked as in the base apply: CRC, level, prefix,
node number, a generation equal to the entry's last generation, children
below the entry's node counts and OKAY responses. A node is used only after
its header passes.

.. list-table:: Reader output per leaf
   :header-rows: 1

   * - Leaf
     - Lines sent
   * - Passes
     - Each valid entry in line order: valid (pointer 1 to
       ``MRAM_POOL_LINES`` - 1), lost mark (pointer 0) or unknown (pointer
       out of range)
   * - Fails
     - All 64 lines of the page as unknown

An interior node that fails is skipped with its subtree and raises
``o_int_bad``. An uncorrectable ECC error on a level RAM read does the same
for the child being read, and one on a leaf buffer read makes the line
unknown.

A root whose stored CRC is the inverse of the computed one, with every other
check passing, is a marked root. The reader walks below it as below a root
that passes and raises ``o_root_marked``. The merge then treats the input as
one with a failed node, so the result root is marked when the marked input
is B, or is A and B is not full.

4 Merge and line checks
=======================

The merge takes the lower line of the two reader outputs each cycle, or both
when they are equal, in which case B's line is kept and A's pointer, if
valid, is marked for return. A reader that has ended lets the other pass
alone. Merged lines enter a 16-entry line queue in address order. A kept
valid line also enters the check issue queue, which sends a 4-beat read of
the pool line and a 1-beat read of its tag. Beats come back in order on one
ID and advance a running CRC, and the tag beat finishes it. A line passes
when no beat had an error response, the CRC over the 64 data bytes and the
tag with its CRC zero matches, and the tag holds the line address and the
pointer. Up to 16 lines are queued, which covers an MRAM latency of 80
cycles at five beats per line.

The queue head leaves once its check result is in and each of its outputs
has been taken: the result line, a fold with its lost pulse, and up to two
returns (A's pointer first, then the line's own pointer if its tag failed).
The outputs are independent handshakes, so a slow fold or return port
stalls the merge without reordering it.

5 Result writer
===============

The leaf builder collects result lines into sector words of two entries and
writes them into one of two leaf buffers, with a 32-bit mask of written
sectors. A line on a new page closes the leaf and queues a node job. An
unwritten sector is sent as zero.

The node sequencer takes jobs in order. Before a leaf it closes every open
interior node that does not cover the leaf's page, deepest first, and at
the end it closes level 2, level 1 and the root. A closed node is written
from the interior RAM (192 words, one node image per level) with unwritten
sectors as zero. Each node takes the next number of its pool when it is
written, so leaves are numbered from 1 in address order and interior nodes
from 1 in write order, with the root as node 0. As a node's header goes out,
its number is placed into the parent's sector accumulator. The accumulator
spills into the interior RAM when the next child falls in another sector,
and once more when the parent is closed.

The body goes out one beat per cycle: RAM read, then the sector CRC over the
payload and the position word, then the running node CRC and the W queue.
The header follows with the level, prefix, node number and B's last
generation, and its CRC closes the node CRC. The body AW is queued with the
first beat and the header AW with the header, and W beats leave only once
their AW has been accepted. The root header CRC is inverted when an input
has a failed node or a marked root under the rule above. After an
uncorrectable ECC error in the writer's own RAMs the written nodes may hold
wrong pointers, so bit 0 of the root CRC is flipped instead. That root is
neither correct nor marked, and no reader trusts anything below it. Either
case sets ``o_node_bad``.

6 Budgets
=========

The storage of the unit is given below. Every RAM is an ``fj_ram_1r1w``
with SECDED, and the scrubbers stay idle because entries live only for one
node.

.. list-table:: Storage
   :header-rows: 1

   * - Item
     - Size
   * - Reader level RAMs
     - 2 x 192 words of 96 bits
   * - Reader leaf buffers
     - 2 x 128 words of 50 bits
   * - Writer interior RAM
     - 192 words of 96 bits
   * - Writer leaf buffers
     - 64 words of 50 bits
   * - Level masks
     - 2 x 768 bits in the readers, 192 bits in the writer
   * - Line queue and checks in flight
     - 16 entries each

Every kept line costs five read beats, and every node read costs its body
and header, so the merge is bound by the MRAM read channel. A merge of a
trie of n lines with m leaves of both inputs takes about 5n + 33m read
beats and writes the nodes of the result once.

7 Assertions
============

The modules carry the concurrent assertions below under ``FJ_ASSERT``.

.. list-table:: Assertions
   :header-rows: 1

   * - Name
     - Property
   * - ``a_ar_hold``, ``a_aw_hold``, ``a_w_hold``, ``a_res_hold``,
       ``a_fold_hold``, ``a_ret_hold``
     - Valid and payload stay stable until ready
   * - ``a_r_expected``, ``a_r_last``, ``a_b_expected``, ``a_r_routed``,
       ``a_b_routed``
     - Responses match an outstanding request, its ID and its length
   * - ``a_start_idle``, ``a_input_order``
     - A start only while idle, with A older than B
   * - ``a_leaf_room``, ``a_w_room``, ``a_res_room``
     - Buffers and queues are taken only with room
   * - ``a_order``, ``a_one_spill``, ``a_ret_nonzero``
     - Two lines are taken together only when equal, one sector spill per
       cycle, and pointer 0 is never returned

8 Verification
==============

The unit testbench (``dv/unit/consol``) writes two tries over 48 pages into
the MRAM model with its own generator and bytewise CRC: pages spread over two
root entries and several level 1 and level 2 nodes, leaves numbered in a
scrambled order, random folded flags and stamps, pool lines with tags, and
lines held by both tries. It computes the expected union, returns and lost
lines from the table of 10.13.1, runs the merge and decodes the result
arena on its own, checking every sector CRC, header and entry, the node
counts, leaf numbers in address order, interior numbers in write order, and
that every node's header write follows those of its children. Returns are
compared as a multiset and the lost pulses and folds in line order. Writes
outside the result arena are errors, and the arena is filled with ones
before each merge. The MRAM model has a random latency of 20 to 60 cycles
and ready at 70 %, and the fold and return ports are ready at 70 %.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Content
   * - ``clean``
     - Random tries with about 60 shared lines
   * - ``marks``
     - Lost marks and pointers outside the pool on both sides
   * - ``bad_tags``
     - Flipped data bits, a wrong line and a wrong pointer under a valid
       CRC, on kept lines and on lines that B replaces
   * - ``bad_leaf``
     - A leaf of another generation on each side
   * - ``bad_int_a``, ``bad_int_a_full``, ``bad_int_b``
     - A failing level 2 node in A with B not full and full, and in B
   * - ``empty_a``, ``empty_b``
     - One trie with a root and no leaves
   * - ``read_err``
     - Error responses on a pool line read and on a leaf read
   * - ``write_err``
     - Error response on a node write
   * - ``marked_a``, ``marked_a_full``
     - A marked root in A, with B not full and full. A is read below its
       root, and the result is marked only in the first case
   * - ``marked_a, merged again``
     - The marked result of ``marked_a`` merged as A with a new B, read
       below its root
   * - ``marked_b``
     - A marked root in B with a failing leaf below it
   * - ``wr_ecc``
     - A double error in two check bits of one word of the writer's leaf
       buffer. The lines are intact, the root CRC is neither correct nor
       inverted, and ``o_node_bad`` is set
   * - ``wr_ecc, merged again``
     - The result of ``wr_ecc`` merged as A with a new B. No line of A is
       read and none of its pointers is returned
   * - ``random_0`` to ``random_3``
     - Random choices of the cases above
   * - ``rate``
     - A full-page trie A and a dense B, MRAM latency 40, no backpressure

Icarus runs only ``marks``, ``bad_tags``, ``bad_leaf`` and ``bad_int_b``,
because each case takes it about a minute of processor time.

The rate case merges about 2,700 lines, of which about 900 are held by
both tries. It keeps the MRAM read channel busy 97 % of the time,
with five beats per kept line and the node reads of both inputs, so a faster
merge needs fewer line checks rather than a deeper pipeline. The results of
``dv/unit/consol/run.sh`` are given in the table below.

.. list-table:: Results
   :header-rows: 1

   * - Simulator
     - Seeds
     - Result
     - Merge rate
   * - Verilator 5.052
     - 1 to 3
     - Pass
     - 6.74 to 6.75 cycles per line
   * - Icarus Verilog 13
     - 1 (four fault cases)
     - Pass
     - 
