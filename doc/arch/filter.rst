.. ============================================================================
.. filter.rst : first-write filter
.. ============================================================================

==================
First-Write Filter
==================

1 Design
========

``fj_filter`` remembers which lines have been logged in the current undo
interval. It has 512 sets of 4 ways. Each way is one ``fj_ram_1r1w`` of 512
words of 30 bits, so a fill writes one way without a read-modify-write.

The entry format is given below.

.. list-table:: Entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 29
     - valid
     - Entry in use
   * - 28:8
     - tag
     - ``line[29:9]``
   * - 7:0
     - itag
     - Low 8 bits of the global interval number that logged the line

The set index is ``line[8:0]``.

2 Lookup
========

A decision (``DEC_WRITE`` or ``DEC_HINT``) taken in cycle *t* reads all four
ways of its set. In cycle *t* + 1 the raw stored bits are compared with the
request while each way's syndrome is checked in parallel. A way hits if it is
valid, its tag matches, its itag equals ``epoch.gin[7:0]`` of the request and
its syndrome is zero. On a hit ``o_rel_valid`` and ``o_cnt_hit`` pulse in
cycle *t* + 1 with ``o_rel_ent``. These are combinational from the compare
and must be registered by the receiver.

A miss, and every ``DEC_MARK``, is placed in a four-entry queue to the trie
walker (``o_miss_*``) in decision order, with the request unchanged.

``o_dec_ready`` comes from a register. It is high only when the arrays are
initialised, no clear is running, and the queue has room for the request in
the pipeline plus one more. It is low for the first 512 cycles after reset.

3 Fill
======

A fill (``i_fill_valid``) can arrive in any cycle. It writes
``{1, line[29:9], tag}`` into one way of set ``line[8:0]``. The way is chosen by
a 2-bit round-robin pointer per set, held in flops and reset to way 0. The
pointer advances on every fill to its set. The filter does not check whether
the line is already present, so a set can briefly hold the same line twice.
This is harmless because either copy gives the same answer.

A fill and a lookup of the same set in the same cycle are independent. The
lookup sees the old contents.

4 Sweep and Clear
=================

When a ``DEC_MARK`` is taken, its ``epoch.gin[7:0]`` becomes the current tag and
a walk over all 512 sets starts. The walk reads a set on any cycle in which
no lookup uses the read port and, one cycle later, writes an invalid entry
to every way that has a different itag or a non-zero syndrome. ``i_clear``
starts the same walk in clear mode, which invalidates every way. While a
clear runs, ``o_dec_ready`` is low. ``o_busy`` is high while any walk runs. A
mark or clear during a walk does not rewind it. The walk goes on from the set
it has reached and runs a full lap of 512 sets from there, with the new tag or
in clear mode. A clear also overrides a running sweep. While a walk runs,
lookups give up one read cycle in eight (``o_dec_ready`` is held low for one
cycle after seven lookups in a row), so every set is visited within a few
intervals under any load and an 8-bit tag never lives long enough to repeat.

The walk takes 514 cycles when idle. With one decision every four cycles it
took about 700 cycles in the unit test, well within the shortest interval
(1,024 cycles). Under heavier load it slows down, because lookups have
priority.

Fills have priority over walk writes. If a fill hits the set and way the walk
is writing, the fill wins. If a fill on the same way goes to another set, the
walk loses its write port and rewinds to the set it was writing. A fill that
lands on the set being read by the walk in the same cycle is masked from the
walk write that follows.

A fill that arrives after a mark can still carry the previous tag, for a
miss decided before the mark. Such an entry never hits, and it is removed by
the next sweep.

5 ECC and Scrub
===============

A way with a non-zero syndrome is a miss, so the trie walker decides and the
entry is later corrected by the scrubber or dropped by the next walk.
``i_scrub_tick`` goes to all four arrays, and ``o_ecc_corr`` and
``o_ecc_uncorr`` are the OR of their scrub pulses.

6 Assertions
============

The concurrent assertions, compiled with ``FJ_ASSERT``, are listed below.

.. list-table:: Assertions
   :header-rows: 1

   * - Name
     - Property
   * - ``a_miss_room``
     - No push into a full miss queue
   * - ``a_fill_after_init``
     - No fill before the arrays are initialised
   * - ``a_miss_stable``
     - Miss output held until taken
   * - ``a_one_read``
     - Lookup and walk never read in the same cycle

7 Verification
==============

The testbench ``dv/unit/filter/tb_filter.sv`` keeps a reference model of
every set (valid, tag, itag, round-robin pointer). It drives random writes,
hints and marks over a small line pool, with backpressure on the miss queue,
and answers most misses with a fill after a random delay. The expected hit,
release cycle and miss order come from the model. The stored contents are
compared with the model after the walks. Directed tests inject a single-bit
error (a miss, then a scrub correction and a hit), measure the walk idle and
at one decision in four cycles, and check a clear.
