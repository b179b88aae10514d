.. ============================================================================
.. restore.rst : restore engine datasheet
.. ============================================================================

===============================
fj_restore Restore Engine
===============================

1 Design
========

The restore engine runs section 10.12 of the interface specification. A
validate pass reads both superblock slots and checks every structure that a
recovery point depends on, the choice is made per section 10.11, and an
apply pass writes the chosen recovery point to DRAM. The ring line that
holds the tail of the chosen free list is then read, and two superblocks are
written, to the other slot first and to the chosen slot after the first B
response. Nothing is written to DRAM or MRAM before the choice.

The engine is split into the modules below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``fj_restore``
     - Sequencer of the validate and apply passes, run launch and stop
   * - ``fj_restore_choice``
     - Entry result cache, choice, new superblock image, results, events
   * - ``fj_restore_ar``
     - MRAM read merge and read data steering by IID
   * - ``fj_restore_sb``
     - Reads and checks both slots and the tail ring line, writes one
       superblock with its CRC
   * - ``fj_restore_run``
     - Entry and arena addresses of one run, walk, leaf and line units
   * - ``fj_restore_walk``
     - Interior node walk of one arena trie, node checks
   * - ``fj_restore_leaf``
     - Leaf reads and checks, line jobs from leaves or from a base area, base
       area addresses
   * - ``fj_restore_line``
     - Line and tag reads, tag checks, DRAM writes of restored lines
   * - ``fj_restore_crc``
     - CRC-32C step over one beat, used by every CRC in the engine
   * - ``fj_restore_pkg``
     - Sizes, IIDs, failure details, job and leaf types, arena addresses,
       level counts

A run checks one source: the base area of a superblock or one chain entry.
The walk, leaf and line units form one pipeline, and the sequencer waits
until all three are idle before it reads the result. A run of the validate
pass writes nothing. A run of the apply pass writes every line that passes
its tag check to DRAM. The DRAM writes of one run are all answered before
the next run starts, so a line that is written by two sources lands in
source order.

The MRAM client tells its reads apart by IID as listed below.

.. list-table:: MRAM IDs
   :header-rows: 1

   * - IID
     - Use
   * - 0 0 ssss
     - Line slot s: a 4-beat line read, then a 1-beat tag read
   * - 10 0000
     - Both superblock slot reads, the tail ring line read, and the
       superblock writes
   * - 11 0000
     - Interior node: the header, then the 64-beat body
   * - 11 0001
     - Leaf: the header, then the 32-beat body

Each stream uses one IID, so its bursts return in issue order. The header
of a node is read before its body, so it is in hand when the body CRC
completes, and a tag is read after its line for the same reason.

2 Ports
=======

The engine has the ports below, besides ``i_clk`` and ``i_rst_n``.

.. list-table:: fj_restore ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``
     - in
     - Regions, ``meta_int_nodes``, ``meta_slot_pages`` and the MRAM map
   * - ``i_start``, ``i_position``
     - in
     - Pulse while ``o_busy`` is low, with the position p (4 bits)
   * - ``i_abandon``
     - in
     - Pulse. No further request is issued, every response is drained and
       the engine returns to idle without ``o_done``
   * - ``o_busy``
     - out
     - A restore is running or an event is still queued
   * - ``o_done``
     - out
     - Pulse at the end of a restore that was not abandoned
   * - ``o_result``
     - out
     - ``rs_result_t``, held from the end to the next start. The fields
       are listed below
   * - ``o_new_sb``, ``o_new_slot``
     - out
     - The second superblock as written and its slot, which is the chosen
       slot. The chain places from the prefix length up hold the entries of
       the chosen chain beyond the prefix, so the CRC field does not cover
       this image
   * - ``o_point_gen``
     - out
     - Last generation of the chosen prefix, or the base generation for
       prefix 0, held from the choice to the next choice
   * - ``o_tail_words``
     - out
     - Pointer words of the tail ring line before the tail place, zero from
       the tail place on and for a line that fails its check
   * - ``o_lines_restored``, ``o_apply_cycles``
     - out
     - DRAM writes answered OKAY, and cycles spent in the apply pass
   * - ``o_ev_valid``, ``i_ev_ready``, ``o_ev``
     - out, in, out
     - ``RESTORE_OTHER``, ``RESTORE_DONE`` and ``RESTORE_FAILED``, two at
       most per restore, ``GIN`` and source left zero
   * - ``o_mram_*``, ``i_mram_*``
     - 
     - MRAM client: AR and R for every read, AW, W and B for superblocks
   * - ``o_dram_*``, ``i_dram_*``
     - 
     - DRAM client: AW, W and B of restored lines, IID the write tag

W beats of a DRAM line leave only after its AW has been accepted. The unit
keeps no state between restores other than its results, which are listed
below.

.. list-table:: Result fields
   :header-rows: 1

   * - Field
     - Meaning
   * - ``ended``, ``ok``, ``detail``
     - The restore has ended, without failure, and the failure detail
       (table 4). Set at the end, cleared at the start
   * - ``slot``, ``prefix``, ``seq``
     - Chosen slot, prefix length and sequence number
   * - ``chain_len``, ``valid_len``
     - Chain length of the chosen superblock and its valid prefix
   * - ``other``, ``other_len``, ``other_seq``
     - The other superblock gives a recovery point, its prefix length and
       sequence number
   * - ``position``
     - The position p of the restore

The recovery sequencer starts the engine, abandons it for a larger
position and clears the undo state after it (``doc/arch/recov.rst``).

3 Validate pass
===============

3.1 Superblocks
---------------

Both slots are read under one IID. A slot is valid when its CRC, magic and
version match, no reserved bit is set, the chain length is at most 6, the
entries below the length are valid and the others zero, each entry has a
level below 3, a first generation not above its last, an interior count from
1 to ``META_INT_NODES`` and a leaf count that fits in a build slot, the
apply index is below the length when the mark is set (zero otherwise), and
every free-list position has a place below 15 and a ring line inside the
ring. A valid slot is taken further only when its regions equal ``i_cfg``.

The levels and the seconds and minutes counts of beat 4 must also describe
a chain that the consolidator can write. The rules below are checked on the
entries below the chain length. A chain of a build without the consolidator
has only seconds and both counts zero, so it always passes them.

.. list-table:: Level rules
   :header-rows: 1

   * - Rule
     - Reason
   * - Levels do not rise from the oldest entry to the newest
     - Hours come first, then minutes, then seconds
   * - At most two hour entries and two minute entries
     - A previous and a current entry of each level
   * - A nonzero seconds count needs a minute entry, and a nonzero minutes
       count an hour entry
     - A count belongs to the current entry of its level
   * - Two minute entries need a nonzero seconds count, and two hour
       entries a nonzero minutes count
     - Of two entries the newer is the current one

The CRC steps are instances of ``fj_restore_crc``, which takes the package
masks with constant selects. The package function ``crc32c_beat`` gives the
same logic, but Icarus rebuilds its 4 Kbit mask constant on every call,
which made the unit test about ten times slower.

Slot 0 is checked before slot 1. An entry of slot 1 that equals an entry
already checked in slot 0, and a base area already checked for slot 0, take
the earlier result, because MRAM does not change during a restore.

3.2 Tries
---------

The walker loads the root, then descends depth first. Each of the three
interior levels keeps its node in a 256-word node RAM and a 256-bit mask of
nonzero entries, filled while the body arrives, so the next child comes from
a priority encoder. A child is taken in three cycles (sector read, read
register, decision). A leaf number goes to the leaf unit, which reads the
leaf into one of eight leaf buffers and issues the next leaf at once, so up
to eight leaves are in flight. The checks are listed below.

.. list-table:: Node checks
   :header-rows: 1

   * - Check
     - Rule
   * - Header CRC
     - Matches the CRC over the node bytes and the header, CRC field zero
   * - Level, prefix, node number
     - Agree with the place of the node in the trie
   * - Generation
     - From the entry's first generation to its last
   * - Children
     - Nonzero and below ``ints`` (interior) or ``leaves`` (level 2)
   * - Leaf region
     - The leaf's page lies in a programmed region
   * - Leaf entries
     - A valid entry points from 1 to ``MRAM_POOL_LINES`` - 1
   * - Read
     - No error response, no uncorrectable node or leaf RAM word

The leaf region check is not in the specification. It keeps a restore from
writing DRAM outside the regions, and a committed trie always passes it.
Sector CRCs are not checked again, because the header CRC covers every
byte of the node.

Each valid leaf entry, and each line of a base area, becomes a line job.
The line unit gives it one of 16 slots and reads the line and then its tag.
Data beats go into a 64-word line RAM and advance the slot CRC, and the tag
beat finishes it. A line passes when the CRC over the 64 bytes and the tag
matches, the tag holds the expected line address and pointer (0 for a base
line), and no beat had an error response. Slots are checked and freed in
order.

The first failure stops the run. The walk and leaf units stop issuing, every
outstanding response is drained, and the entry or base area fails. Leaf
buffers that are still held at the stop are closed with the run and freed by
the next start, so they never emit a line job after the stop has been
released. A restore leaves its idle state only when the three units are
idle. The valid prefix of a superblock ends before its first failing entry,
and a base area that fails leaves the superblock without a recovery point.

4 Choice and results
====================

Within the valid prefix V of a slot, the position p selects the prefix of
length V - p. It is a recovery point when the base image is valid, or when
some entry below it is full. Of the two slots, the one ending at the higher
generation is chosen, then the one with the higher sequence number.
Generations are compared without wrap. The other slot, if it gives a
recovery point, is reported with ``RESTORE_OTHER``.

The written superblocks hold the chosen prefix, the chosen free list, its
base fields and regions. An apply mark is kept when its entry lies inside
the prefix and cleared otherwise. The seconds count is kept when the prefix
holds every minute entry of the chosen chain, and the minutes count when it
holds every hour entry. Otherwise the count is written as zero, because the
entry that it belonged to has been dropped and a remaining entry of that
level is a previous one. The first is written to the slot that does not
hold the chosen superblock with sequence number S + 1, and the second to the
chosen slot with S + 2, where S is the highest sequence number of a valid
slot. The chosen superblock therefore stays intact until a copy of the
prefix has its B response, and the committer resumes alternating from the
chosen slot.

The committer takes the written superblock, ``o_new_slot`` and
``o_tail_words`` when it resumes. It returns the pool lines of the entries
beyond the prefix, which ``o_new_sb`` carries above its chain length, and
then writes its own superblocks (``doc/arch/commit.rst``). Later returns fill the tail ring line and
write it whole, so the places before the tail must reach it with their
pointers, or free places would be rewritten as unused. The line is read
after the apply pass under the superblock IID and passes when its CRC over
bytes 0 to 63 matches, no response is an error, and every word has bits
[31:24] zero and a pointer below ``MRAM_POOL_LINES``. A line that fails is
handed over as unused places, as the allocator skips it whole anyway.

The scheduler takes ``o_point_gen`` with the restore clear. The release
advance then sets ``GEN`` to one more than the larger of ``GEN`` and that
generation, so a restore after a power loss, which starts from ``GEN`` 0,
still opens a generation above every one in the restored chain.

The failure details are given below. The event carries the same detail and
address.

.. list-table:: Failure details
   :header-rows: 1

   * - Detail
     - Cause
     - Address
   * - 1
     - No recovery point in either slot
     - 0
   * - 2
     - A line failed its tag check in the apply pass (a leaf that fails
       there gives address 0)
     - Line address or 0
   * - 3
     - Error response on a superblock write
     - 0
   * - 4
     - Error response on a DRAM write
     - Line address

Details 3 and 4 are not defined by the specification. After a failure in
the apply pass the lines already written stay written, and no superblock is
written.

5 Assertions
============

The modules carry the concurrent assertions below under ``FJ_ASSERT``.

.. list-table:: Assertions
   :header-rows: 1

   * - Name
     - Property
   * - ``a_ar_hold``, ``a_aw_hold``, ``a_w_hold``, ``a_leaf_hold``,
       ``a_job_hold``
     - Valid and payload stay stable until ready
   * - ``a_start_idle``, ``a_request_idle``
     - A start or request only while idle
   * - ``a_choose_once``
     - The choice and the end of a restore never fall in one cycle
   * - ``a_r_expected``, ``a_r_last``, ``a_r_slot_open``, ``a_r_known``,
       ``a_b_expected``
     - Responses match an outstanding request and its length
   * - ``a_buf_room``, ``a_release_held``, ``a_dtag_free``, ``a_w_queue``,
       ``a_slot_order``, ``a_ev_room``
     - Buffers, tags and queues are taken only when free
   * - ``a_no_dram_in_validate``, ``a_sb_write_after_apply``
     - DRAM is written only in the apply pass, superblocks only after it

6 Verification
==============

The unit testbench (``dv/unit/restore``) builds its own images from the
interface specification with a bytewise CRC: base areas, arena tries with
node numbers taken in a random page order, merged tries, pool lines, tags
and both superblocks with their levels and counts. The MRAM model has a random latency of 20 to 60 cycles, ready
at 70 % and interleaved bursts. The DRAM model completes bursts out of order
and lands the data at the B response, so a missing barrier between sources
shows as wrong data. The testbench computes the choice, the events, the
expected DRAM contents, both new superblocks with their write order, the
point generation and the tail ring words, and compares them. Its own level
rules decide which superblocks are valid. The ring line under each slot's
tail is written with random pointers and unused places. Two lines in three
are bad, with a flipped pointer bit before the tail that only the CRC
shows, a pointer past the pool, a nonzero top byte or a flipped CRC bit.

Verilator runs every case on nine protected pages in three regions, with six
random cases after the directed ones. Icarus simulates about a thousand
cycles a second here, so it runs 13 directed cases with seed 1 on four pages
in the same three regions, two of them across a level-2 boundary, with the
same checks: base and four tries, p = 2 without a base, a corrupt node byte
and a corrupt tag, a bad superblock CRC, a dropped apply mark, the
consolidated chain at p = 0 and 2, the corrupt merged hour with a node byte,
levels out of order, two minutes without a seconds count, a valid chain of
a previous hour and minute, and the abandon in the apply pass.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Content
   * - Plain
     - Base and four tries, no base with a full first trie, base only,
       p from 1 to 4
   * - Corruption
     - A node header, a node byte, a pool line, a tag and a base line
   * - Two superblocks
     - A newer one with a corrupt last entry, an older one with a longer
       intact chain, a bad CRC in one or both, other regions
   * - No recovery point
     - No base with the full trie corrupt, a corrupt base under both
   * - Apply mark
     - A mark kept and a mark dropped
   * - Consolidated chain
     - Two hours (one merged from two tries), two minutes and a second,
       at p of 0, 2 and 4, with both counts checked in the new superblocks
   * - Corrupt merged hour
     - The older superblock holds a valid chain, the newer one a merged hour
       with a corrupt node byte or header in place of its current hour and
       its previous minute. The older chain, which ends later, is chosen and
       the newer one is reported with its base-only recovery point
   * - Level rules
     - Each rule of section 3.1 broken once in the newer superblock, a
       reserved bit above the counts, and a valid chain of a previous hour
       and a previous minute with both counts zero
   * - Abandon
     - In the validate pass and in the apply pass, then a full restore
   * - Throughput
     - 32 pages, MRAM and DRAM latency 40, no backpressure
   * - Detection sweep
     - Every bit of a superblock and of a leaf and the root with their
       headers (``SWEEP=full``), bursts of 2 to 32 bits

The results obtained in this release are recorded below. The throughput
figures are apply cycles per restored line at MRAM and DRAM latency 40 with
no backpressure.

.. list-table:: Results
   :header-rows: 1

   * - Run
     - Result
   * - Verilator 5.052, seeds 1 to 3, directed and six random cases each
     - Pass
   * - Verilator 5.052, throughput (``+rate``, seed 1)
     - 6.49 cycles per line (0.154 lines per cycle) with base and half the
       lines, 6.60 (0.151) with a full trie and no base
   * - Verilator 5.052, sampled sweep
     - Every injected error detected: 31 of 31 superblock bursts, 70 of 70
       leaf bits and 31 of 31 leaf bursts, 137 of 137 root bits and 31 of
       31 root bursts
   * - Icarus Verilog 13, seed 1, 13 directed cases on four pages
       (``+quick``)
     - Pass, 139,881 cycles in 167 s of processor time (``vvp``)
