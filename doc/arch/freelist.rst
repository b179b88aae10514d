.. ============================================================================
.. freelist.rst : free-list manager datasheet
.. ============================================================================

=============================
fj_freelist Free-List Manager
=============================

1 Design
========

The free-list manager owns the MRAM free-list ring of section 10.6 of the
interface specification. Pool pointers are handed to the trie walker from a
prefetch queue at the head of the ring, and pointers that come back are packed
at the tail, fifteen to a ring line. The unit sits inside ``fj_commit``, which
sets the limit, resets the head after an abort and sets IID[5:4] of every
request. The unit uses IID[3:0] as listed below.

.. list-table:: MRAM IDs
   :header-rows: 1

   * - IID[3:0]
     - Use
   * - 0000
     - Ring line writes (one ID, so B responses return in write order)
   * - 1000, 1001
     - Ring line reads into read buffer 0 or 1

A ring position (``fpos_t``) is a line number, a place from 0 to 14 and a lap
bit that flips at each wrap. Ring line k is read and written as one 4-beat
burst at ``MRAM_RING_BASE`` + k x 64, so no burst crosses a 4 KB boundary.
Words 0 to 14 hold pointers and word 15 the CRC, which is taken over the 64
bytes with word 15 as zero and computed one beat per cycle as the beats
stream in or out.

2 Ports
=======

The unit has the ports below, besides ``i_clk`` and ``i_rst_n``. Pulses last
one cycle.

.. list-table:: fj_freelist ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``
     - in
     - ``mram_ring_base``, ``mram_ring_pages`` and ``mram_pool_lines`` are
       used
   * - ``i_format``, ``o_format_done``
     - in, out
     - Pulse to write the ring with pointers 1 to ``MRAM_POOL_LINES`` - 1.
       Done pulses when every ring write has its B response
   * - ``o_alloc_valid``, ``o_alloc_ptr``, ``i_alloc_take``
     - out, out, in
     - Head of the prefetch queue. A take pops it and moves the head
   * - ``o_alloc_exhausted``
     - out
     - Level: the queue is empty and the reader has reached the limit
   * - ``o_head``
     - out
     - Place after the last pointer taken
   * - ``i_head_reset``, ``i_head_value``
     - in
     - Drop the queue and every read in flight, and restart at the value
   * - ``i_limit``
     - in
     - Level. No place at or beyond it is read into the queue
   * - ``o_free_places``
     - out
     - Places from ``o_head`` to ``i_limit``, registered
   * - ``i_ret_valid``, ``i_ret_ptr``
     - in
     - Returned pointer, placed at the tail
   * - ``i_ret_flush``
     - in
     - Pulse to write the partly filled tail line
   * - ``o_tail``
     - out
     - Place after the last returned pointer
   * - ``i_tail_load``, ``i_tail_value``, ``i_tail_words``
     - in
     - Pulse to set the tail, with the pointer words of its ring line before
       it
   * - ``i_tail_fetch``
     - in
     - Given with ``i_tail_load`` when the words are not known, which are
       then read back from the tail ring line
   * - ``o_ret_ready``
     - out
     - Return handshake, low while a flush or a tail line read is pending
   * - ``o_ret_idle``
     - out
     - No ring write queued or without its B response, no flush or tail line
       read pending and no pointer returned since the last write of its line
   * - ``o_ring_bad``, ``o_ring_bad_addr``
     - out
     - Pulse per ring line skipped, or tail line read back, that fails its
       CRC or holds a pointer out of range, with the MRAM byte address of the
       line
   * - ``o_mram_err``
     - out
     - Pulse per error response on a ring write
   * - ``o_mram_*``, ``i_mram_*``
     - 
     - MRAM client

3 Allocation
============

The reader keeps its own position, which runs ahead of the head. It issues a
read of the line at that position while the position lies before the limit,
a read buffer is free and no write to that line is queued or in flight. Up to
two line reads are outstanding. The places it will use run from its position
to the end of the line, or to the limit if the limit lies in the same line,
and its position moves past them when the read is issued. A line cut short by
the limit is therefore read again once the limit has moved on.

Buffers are unpacked in issue order. A line with a CRC mismatch, or with a
nonzero word whose pointer is 0 or not below ``MRAM_POOL_LINES`` or whose
bits [31:24] are set, or a line read with an error response, is skipped whole
with one ``o_ring_bad`` pulse. Otherwise
one place is examined per cycle, unused places (word zero) are passed over
and each pointer enters the 16-entry prefetch queue with the position after
it. A take copies that position to the head, so the head only moves over
places that were handed out.

``i_head_reset`` empties the queue, marks the reads in flight as stale so
that their data is dropped when it arrives, and sets both the head and the
reader to ``i_head_value``. The controller uses it after an abort, which
gives back every pointer taken since the committed head.

``o_alloc_exhausted`` is high while the queue is empty, the reader position
equals the limit and no read buffer is busy. Every ring line up to the limit
has then been checked and every pointer in it taken, so the pointers taken
from an earlier head position are exactly the usable places from there to
the limit. The exhaustion recovery of the committer relies on this. A full
queue delivers one pointer per cycle.

4 Returns and flushes
=====================

Returned pointers are written into a line register at the tail place, one per
cycle. The fifteenth pointer of a line moves the whole line into the write
register and clears the line register, and the tail moves to the next line.
A flush moves a partly filled line into the write register with its unused
places zero, without moving the tail, and that line is written again whole
when it fills. While a flush is pending ``o_ret_ready`` is low, so the line
written holds exactly the pointers returned before the flush. A return also
waits when it would fill the line while the write register is still busy.

The writer issues the AW, then the four W beats, and frees the write
register after the last beat. The tail never reaches the head, because the
start checks of section 6.3 of the interface specification leave room for
every pool line and every protected line in the ring.

4.1 Tail load
-------------

A resume loads the tail, which may lie inside a ring line, together with the
words of that line before it, so that the next write of the line keeps them.
After a restore the words come with the load. A committer that goes on from
its own chain after a failed restore does not know them, and the line in
MRAM can also hold pointers returned after its superblock, which will be
returned again. With ``i_tail_fetch`` the unit therefore reads the tail line
before it takes any return or flush. The read goes ahead of the reader's
next line and uses a read buffer, which is not unpacked. The places before
the tail are taken from it and the others are zero. A line that fails the
checks of section 3, or whose read gets an error response, is reported with
``o_ring_bad`` and gets zeros before the tail, so its places are lost but
never handed out. A tail at the start of a line needs no read.

4.2 Ring-line hazard
--------------------

A ring line can be read while a rewrite of it lands, when the limit lies in
the tail line. MRAM may then return old and new beats mixed, which fails the
CRC and would lose the whole line. For that reason a read waits while a write
of the same line is queued or in flight, and a write waits while a read of
that line is in flight. At most two ring writes are outstanding, so that the
comparison covers every write in flight.

5 Format
========

``i_format`` clears the head, the reader position, the tail and the line
register, drops the queue and reads in flight, and feeds the pointers 1 to
``MRAM_POOL_LINES`` - 1 through the return path at one per cycle.
``o_ret_ready`` and ``o_alloc_valid`` are low meanwhile. The last pointer is
followed by a flush, and ``o_format_done`` pulses once every ring write has
its B response. The tail then holds the place after the last pointer, and the
controller sets the limit to it.

6 Assertions
============

The module carries the concurrent assertions below under ``FJ_ASSERT``.

.. list-table:: Assertions
   :header-rows: 1

   * - Name
     - Property
   * - ``a_aw_hold``, ``a_w_hold``, ``a_ar_hold``
     - Valid and payload stay stable until ready
   * - ``a_take_valid``
     - A take only while a pointer is offered
   * - ``a_ret_range``
     - A returned pointer is from 1 to ``MRAM_POOL_LINES`` - 1
   * - ``a_tail_not_head``
     - The tail never reaches the head a lap later
   * - ``a_tail_load_idle``
     - The tail is loaded only with no return, flush, tail line read or ring
       write open
   * - ``a_b_expected``, ``a_r_expected``, ``a_r_last``
     - Responses match an outstanding request and its length
   * - ``a_slot_range``
     - Head, tail and reader places never pass 14

7 Verification
==============

The unit testbench (``dv/unit/freelist``) connects the unit to an MRAM model
(``tb_mram.sv``) with a random latency of 20 to 60 cycles, random ready on
AW, W and AR at 70 %, interleaved read data of different IDs, beats that
land one at a time, one-shot error responses and bit flips. The ring has 64
lines and the pool 300 lines. A model in the testbench tracks the MRAM image
of every ring line, the state of every pointer and the head, tail and limit
as absolute place counts.

After the format, every ring line is decoded with a bytewise CRC written in
the testbench. Random takes, returns, superblock cycles (flush, wait for
``o_ret_idle``, decode and compare the image, move the limit one cycle behind
the tail) and aborts then run for 30,000 cycles. Lines ahead of the reader are
spoiled by a bit flip, by a pointer out of range under a valid CRC, or by a
read error, and write errors are placed on the tail line before a flush.
A directed case holds a read of the tail line in MRAM for 150 cycles while
returns fill that line, and the model returns each beat of a ring-line read
either as memory stood at the AR or as it stands at the R beat, chosen at
random, so a write that overlapped the read would tear the line. The case
fails unless the write is seen to wait for the read.

Two directed cases load the tail after a reset, as a committer that goes on
from its own chain does. A superblock cycle leaves the tail inside a line,
returns fill that line and start the next, and the unit is reset with
nothing in flight. Those returns then count as not made, and the tail of the
superblock is loaded with ``i_tail_fetch`` and the head reset to the
committed head. No return may be taken before the line is read back. The
returns are made again, two superblock cycles follow and every line image
must match the model. In the second case the tail line is spoiled by a bit
flip before the load, so it must be reported and its pointers before the
tail are lost.

Every take is checked to lie between the head and the limit, to hold the
pointer the model has at that place, to pass over only unused or spoiled
places, and to hand out no pointer held or lost. Exhaustion is checked
against the model. Every spoiled line must be reported, every error response
must pulse ``o_mram_err``, and after a final drain every pointer must have
been handed out or lost.

The results of ``dv/unit/freelist/run.sh`` are given below.

.. list-table:: Results
   :header-rows: 1

   * - Simulator
     - Seeds
     - Result
     - Queue rate
     - Return rate
   * - Verilator 5.052
     - 1 to 4
     - Pass
     - 16 pointers in 16 cycles
     - 45 returns, no stall
   * - Icarus Verilog 13
     - 1
     - Pass
     - 16 pointers in 16 cycles
     - 45 returns, no stall
