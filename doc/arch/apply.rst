.. ============================================================================
.. apply.rst : base apply engine datasheet
.. ============================================================================

=============================
fj_apply Base Apply Engine
=============================

1 Design
========

The base apply engine runs step 2 of section 10.7 of the interface
specification and the pointer returns of step 3. Every protected line j is
copied, in order, into base line j of the area not in use, from the pool line
of the chain entry if its trie holds the line, or else from base line j of
the area in use. Each source line is checked against its tag before it is
copied, and the new tag is written with it.

The work is done in two passes over the arena trie of the entry. The copy
pass merges the trie walk with the sweep over protected lines and writes the
new base area. When every write has its B response without error, the return
pass walks the trie again and returns every pointer of the entry below nodes
that pass their checks. Returns are kept out of the copy pass so that an
apply that fails on a write leaves every pool line of the entry in place,
because the entry then stays in the chain.

The engine is split into the modules below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``fj_apply``
     - Sequence, area bases, AR merge, page queue, pointer returns
   * - ``fj_apply_walk``
     - Arena trie reader with node checks, interior and leaf node RAMs
   * - ``fj_apply_copy``
     - Line sequencer, 16 line slots, tag checks, destination writes, folds
   * - ``fj_apply_pkg``
     - Page descriptor and leaf entry types, sizes

The MRAM client (source 3) tells reads apart by IID as listed below.

.. list-table:: MRAM IDs
   :header-rows: 1

   * - IID
     - Use
   * - 1xxxx0
     - Node body read (64 beats interior, 32 beats leaf)
   * - 1xxxx1
     - Node header read
   * - 0 s 0
     - Line slot s: source line read, destination line write
   * - 0 s 1
     - Line slot s: source tag read, destination tag write

2 Ports
=======

The engine has the ports below, besides ``i_clk`` and ``i_rst_n``.

.. list-table:: fj_apply ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``
     - in
     - Regions, ``meta_int_nodes``, ``meta_slot_pages`` and the MRAM map
   * - ``i_start``
     - in
     - Pulse, only while ``o_idle`` is high. ``i_entry``, ``i_base_valid``
       and ``i_base_area`` are taken with it
   * - ``i_return_only``
     - in
     - Taken with ``i_start``. The run skips the copy pass and only returns
       the pointers of the entry (section 5)
   * - ``i_entry``
     - in
     - Chain entry to apply: arena, node counts, last generation
   * - ``i_base_valid``, ``i_base_area``
     - in
     - The area in use holds a valid image, and which area it is
   * - ``o_done``
     - out
     - Pulse when both passes are over, or after the copy pass on a write
       error
   * - ``o_mram_err``, ``o_node_bad``
     - out
     - Status with ``o_done``, held until the next ``o_done``: a write of
       the copy pass had an error response, a node failed its checks in the
       copy pass
   * - ``o_fold_valid``, ``i_fold_ready``, ``o_fold``
     - out, in, out
     - One fold per bad source line, with one mask bit set
   * - ``o_lost``, ``o_lost_line``
     - out
     - Pulse per bad source line, with its line address
   * - ``o_ret_valid``, ``i_ret_ready``, ``o_ret_ptr``
     - out, in, out
     - Pointer returns of the return pass
   * - ``o_mram_*``, ``i_mram_*``
     - 
     - MRAM client
   * - ``o_idle``
     - out
     - No apply in progress and nothing outstanding

3 Trie walk
===========

The walker visits the protected pages in line order (regions 0 to 3, pages
in address order) and sends one page descriptor per page through a 4-entry
queue. A descriptor names the page and says whether its lines come from a
leaf, from the base image (no leaf) or are bad. The page's entries are
looked up from the root through the two interior levels in the node RAMs, one
level per cycle. A node is loaded when the path needs one that is not held at
its level, so each node is read once per region that it covers, in the order
root, level 1, level 2, leaf.

A load reads the node body as one burst and its 16-byte header as another.
Interior nodes go into a RAM of three node images (one per level, 96 bits per
sector) and leaves into one of four leaf buffers, which keep only the valid
bit and pointer of each entry. The node CRC is advanced over the body beats
as they arrive and finished over the header beat with its CRC field zero.
Entries are used only after the checks below have passed. Sector CRCs are
not checked again, because the header CRC covers every byte of the node.

.. list-table:: Node checks
   :header-rows: 1

   * - Check
     - Rule
   * - Header CRC
     - Matches the CRC over the node bytes and the header. In the return
       pass the root also passes with the inverse of that CRC (marked root)
   * - Level
     - 3 root, 2 level 1, 1 level 2, 0 leaf
   * - Prefix
     - PA[35:12] of the page with the bits below the node's level zero
   * - Node number, generation
     - Equal to the number looked up and to ``last_gen`` of the entry
   * - Bounds
     - A nonzero child is below ``ints`` (interior) or ``leaves`` (leaf)
   * - Read
     - No error response on the body or header

A node that fails makes every page below it bad, and ``o_node_bad`` is set
for the apply. A failed interior node is remembered at its level, so the
pages below it are marked bad without further reads. An uncorrectable ECC
error on a node RAM read makes the page bad as well.

4 Line copy
===========

The line sequencer takes one line every three cycles, or two for a bad line,
which needs no reads. The source of line j
is chosen as below, and the line is given the next of 16 slots, which are
used in order.

.. list-table:: Source of line j
   :header-rows: 1

   * - Page
     - Leaf entry
     - Source
   * - Leaf
     - Valid, pointer 1 to ``MRAM_POOL_LINES`` - 1
     - Pool line p and its tag, tag pointer p expected
   * - Leaf
     - Valid, pointer out of range
     - Bad line
   * - Leaf or no leaf
     - Not valid
     - Base line j of the area in use if ``i_base_valid``, else bad
   * - Bad
     - 
     - Bad line

A slot with a source issues a 4-beat read of the line and a 1-beat read of
its tag. Data beats go into a line RAM of four beats per slot and advance the
slot's CRC, and the tag beat is kept in the slot. Slots are checked in order.
A line passes when no read had an error response, the CRC over the 64 bytes
and the tag with its CRC zero matches, and the tag holds line j and the
expected pointer. The new tag (line j, pointer 0) reuses the CRC state of the
data beats, so no second pass over the data is needed.

The write stage then sends a 4-beat burst to base line j of the other area
and a 1-beat burst to its tag, one W beat per cycle from the line RAM through
a 4-entry queue. A bad line is written as zeros with an all-zero tag, which
fails every check, so the destination never keeps an older image of the line.
A bad line also sends one fold (page, sector, one mask bit) and one
``o_lost`` pulse, in line order. An uncorrectable ECC error on a line RAM
read makes the engine write the tag with its CRC inverted and fold the line.

5 Pointer returns
=================

The return pass reads each good leaf two entries per access and offers every
valid pointer from 1 to ``MRAM_POOL_LINES`` - 1 on the return port, one per
cycle when ready. Leaves that fail their checks, and entries with a pointer
out of range, are not returned, so their pool lines are lost rather than
returned twice. The return pass reads every node again and checks it as in
section 3, so a node that failed in the copy pass only, after a transient
read error, has its lines folded and its pointers returned. A marked root
(10.13.1 of the interface specification) is handled the same way. The copy
pass counts it as a failed node and folds every line, and the return pass
accepts it and returns the pointers below it. The walker takes the inverted
CRC only for the root and only while the engine is in its return pass. After
an error response on a write of the copy pass the return pass is skipped and
``o_done`` carries ``o_mram_err``.

A run started with ``i_return_only`` writes nothing and goes from the setup
straight to the return pass. The committer uses it to release the entries
that a restore dropped from its chain. A node read with an error response
fails there like any other node, so its pointers are not returned, and the
run ends with ``o_mram_err`` and ``o_node_bad`` low. A marked root passes
in this run as well. A root whose CRC is neither correct nor inverted fails
in both passes, so nothing under it is returned.

6 Assertions
============

The modules carry the concurrent assertions below under ``FJ_ASSERT``.

.. list-table:: Assertions
   :header-rows: 1

   * - Name
     - Property
   * - ``a_ar_hold``, ``a_aw_hold``, ``a_w_hold``, ``a_fold_hold``,
       ``a_ret_hold``
     - Valid and payload stay stable until ready
   * - ``a_start_idle``
     - A start only while idle
   * - ``a_ret_range``
     - A returned pointer lies inside the pool
   * - ``a_r_expected``, ``a_r_slot_busy``, ``a_r_last``, ``a_b_expected``,
       ``a_r_owner``
     - Responses match an outstanding request and its length
   * - ``a_leaf_release``, ``a_leaf_room``
     - Leaf buffers are loaded only when free and released only when held
   * - ``a_w_queue``, ``a_one_push``, ``a_slot_order``
     - The W queue never overflows, and slots are checked after allocation

7 Verification
==============

The unit testbench (``dv/unit/apply``) builds a random trie, its arena
image with sector CRCs and node headers, the pool lines and the base image
in the MRAM model with its own generator and bytewise CRC, independent of
the RTL. Three regions out of address order cover three root entries and
more than one level 2 node. The testbench computes the expected destination
area and tags, the bad lines and the pointers to return, runs the apply and
compares the destination area and every tag byte for byte. It checks that
the folds and ``o_lost`` pulses name exactly the bad lines in line order,
that every expected pointer is returned exactly once (none after a write
error), and the two status bits. The MRAM model gives an error response
either to the next read of an address or to every read of it. Fold and
return ready are random at 70 %, and the MRAM model has a random latency of
20 to 60 cycles and ready at 70 %.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Content
   * - Clean
     - 40 % of the lines in the trie, base valid
   * - Full trie, no base
     - Every line in the trie, base not valid
   * - No base, partial trie
     - Lines missing from the trie are bad
   * - Bad tags
     - A flipped data bit, a tag with a wrong line and a tag with a wrong
       pointer under a valid CRC
   * - Bad nodes
     - A leaf with a bad header CRC, a level 1 and a level 2 node of another
       generation, a root entry past the node count
   * - Error responses
     - A failed source read and a failed destination write
   * - Read errors
     - A full apply with no write error: the header of a level 2 node and
       the body of a leaf fail in both walks, the body of another leaf in
       the copy walk only, and one pool line and one base tag read fail.
       Their lines are folded in order, ``o_mram_err`` stays low,
       ``o_node_bad`` is high, and every pointer is returned once except
       those below the two nodes that fail in both walks
   * - Return only, read errors
     - A return-only run with a failed header read of a level 2 node and a
       failed body read of a leaf: no write and no fold, every pointer
       returned once except those below the two nodes, and no error status
   * - Clean after a return-only run
     - As the clean case, run right after the return-only run
   * - Buffer ECC
     - A double error in the line RAM on one good line, which is folded and
       whose destination tag carries the inverted CRC
   * - Marked root
     - A root with its CRC inverted: every line folded, ``o_node_bad`` high
       and every valid pointer returned once
   * - Return only, marked root
     - A return-only run over a marked root with a level 2 node of another
       generation below it: every valid pointer returned once except those
       below that node
   * - Corrupted root, return only, corrupted root
     - A root CRC with bit 0 flipped, in a full apply and in a return-only
       run: every line folded in the first, and no pointer returned in either
   * - Throughput
     - One region of 32 pages, half the lines in the trie, MRAM latency 40,
       no backpressure

The ECC path of the node RAMs is not exercised. The results of
``dv/unit/apply/run.sh`` are given below. The throughput case runs on Verilator
only.

.. list-table:: Results
   :header-rows: 1

   * - Simulator
     - Seeds
     - Result
     - Copy pass
     - With return pass
   * - Verilator 5.052
     - 1 to 3
     - Pass
     - 6.10 to 6.16 cycles per line
     - 7.61 to 7.67 cycles per line
   * - Icarus Verilog 13
     - 1
     - Pass
     - 
     - 
