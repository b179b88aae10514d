.. ============================================================================
.. icpt.rst : write interceptor datasheet
.. ============================================================================

=========================
fj_icpt Write Interceptor
=========================

1 Design
========

``fj_icpt`` is the AXI4 slave that faces the L2. It holds every L2 write
until the write is released by the decision pipeline and every older entry on
its line has finished, and it orders reads behind older writes. It is built
from five modules.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``fj_icpt``
     - AW, hint and claim acceptance, decision stream, mark, release registers
   * - ``fj_icpt_cam``
     - Line and wait set of every entry (16 writes, 4 hints, 8 claims, 32 reads)
   * - ``fj_icpt_wr``
     - Write table, DRAM AW selection, B ordering
   * - ``fj_icpt_wbuf``
     - L2 W intake, write data buffer (``fj_ram_1r1w``, 64 x 144 bits), DRAM W stream
   * - ``fj_icpt_rd``
     - Read table, DRAM AR, data slots (``fj_ram_1r1w``, 128 x 130 bits), R ordering

Each entry of the CAM stores its line and, as a bit vector, the set of older
entries it waits for. The set is computed once, when the entry is allocated,
by comparing the new line with every held entry. It then only loses bits as
entries retire, so no search is made after allocation. An entry is clear when
its set is empty.

2 Normal operation
==================

2.1 Writes
----------

An AW is accepted when a write entry is free, both buffers have finished
their initialization, ``i_block`` is low and no mark is pending. While
``i_enable`` is high every AW also needs ``i_dec_ready``, so that
``o_s_axi_awready`` does not depend on the address. The decision
``{DEC_WRITE, entry, line, i_epoch}`` of a protected write is presented in
the AW handshake cycle. Entry numbers 0 to 15 are write table indices. Other
legal writes count as released at once. The region compare uses the end page
of each region (base plus pages), which is registered from ``i_cfg``.

A write is sent to DRAM once it is released and clear and its bit of
``i_read_open`` is low. The undo-log writer raises that bit while an
old-line read it issued for the entry is returning, which can outlast the
release when the trie finds the line already logged. The write therefore
never meets its own discarded read at the DRAM, and an entry is never reused
with such a read open. ``o_line_free`` is the clear state alone. The DRAM AW
carries the entry index as its ID. An INCR burst is sent as received and its W beats
are streamed as they arrive from the L2. A WRAP burst is sent as a
line-aligned INCR over the beats it covers, after all of its data is
buffered. The entry leaves the CAM at its DRAM B and leaves the table when the
L2 accepts its B.

The three release ports are registered before use. A release seen in cycle
t+1 therefore lets the DRAM AW leave in cycle t+2, where t is the AW handshake.
The DRAM W beat leaves from a presentation register that is loaded with the
decoded buffer word, so no SECDED logic lies between the macro and the port.
A word read in cycle n is loaded in cycle n+1 and presented from n+2, and the
buffer is read one beat ahead of the beat being loaded. The word written in
the cycle before is loaded from its own register instead of the RAM. With no
write known to be next, the word written in cycle t is loaded in cycle t+1 on
the guess that it belongs to the next write to be sent, which keeps the W
stream two cycles behind the L2. A write whose data is all in the buffer when
it is sent presents its first beat two cycles after the DRAM AW.

2.2 Hazard rules
----------------

The table below gives, for each kind of new entry, the older entries it
waits for and the event that retires each kind. In one cycle an accepted AW
counts as older than a hint, claim or read accepted in the same cycle.

.. list-table:: Hazard rules
   :header-rows: 1

   * - Kind
     - Waits for older
     - Retires at
   * - Write
     - Writes, hints, claims and reads on its line
     - DRAM B
   * - Hint
     - Writes and hints on its line
     - Release, once clear and its ``i_read_open`` bit is low
   * - Claim
     - Writes on its line
     - ``i_claim_drop_valid``
   * - Read
     - Writes on its line
     - Last DRAM R beat in its slot

``o_claim_granted[tag]`` is high while claim ``tag`` is held and clear.

2.3 Hints and marks
-------------------

A protected hint while ``i_enable`` is high takes a hint entry and presents
``{DEC_HINT, 16 + index, line, i_epoch}``. It is accepted only in a cycle
with no protected AW, because the decision stream carries one item a cycle.
Any other hint is accepted and dropped.

An AW or hint accepted in the cycle of ``i_advance`` belongs to the old epoch.
From the next cycle a mark ``{DEC_MARK, 0, 0, i_epoch}`` is presented and
held until ``i_dec_ready``, and no AW or hint is accepted until it is taken.
A pending mark is dropped while ``i_enable`` is low. ``o_mark_pend`` is high
while a mark waits, and the scheduler raises no new quiesce request then, so
``i_advance`` never comes with a mark still pending.

2.4 Reads
---------

An AR is accepted when a read entry is free, both buffers are initialized
and ``i_block`` is low. Each read owns a four-beat slot from AR on, so DRAM R
is always taken. A read is sent to DRAM when clear, with the read index as
its ID. A WRAP read is sent as a line-aligned INCR and returned in wrap order.
The R stream sends a read once its data is complete and every older read of
the same ID has sent its last beat. The entry is freed when its last beat
moves to the R output register, so up to 33 reads can be outstanding at the
L2 port.

Neither buffer reads a word in the cycle it is written, as the SRAM macros
require. A slot is read only after its last DRAM R beat has been written,
so the slot RAM cannot collide. The write buffer reads the next W beat
ahead, and a read of the word being written in that cycle is dropped, as that
word is loaded from the write register in the next cycle.

2.5 Responses
-------------

B and R keep AXI order per ID and leave in completion order across IDs.
BRESP and RRESP are the DRAM responses. A DRAM B that is next in order for
its ID, with no completed B waiting, goes to the L2 in the same cycle.
A presented B or R is held until the L2 takes it.

3 Special cases
===============

.. list-table:: Bursts and errors
   :header-rows: 1

   * - Case
     - Response
   * - AWSIZE or ARSIZE other than 16 bytes, FIXED, INCR crossing a line,
       WRAP other than 2 or 4 beats or unaligned
     - Write: data drained, nothing written, no decision, BRESP SLVERR.
       Read: len + 1 beats of zero data with RRESP SLVERR. Both take a table
       entry so that per-ID order holds.
   * - Uncorrectable error on a write buffer word
     - The beat goes to DRAM with all strobes low, BRESP SLVERR,
       ``o_ecc_uncorr`` pulses
   * - Uncorrectable error on a read slot word
     - RRESP SLVERR for that beat, ``o_ecc_uncorr`` pulses
   * - Reset or buffer initialization
     - Every ready and valid output is low

``o_idle`` is high when no write, hint or claim entry is held. It is
registered, so it falls in the cycle after an acceptance and rises one cycle
after the last entry leaves. ``o_cnt_write`` and ``o_cnt_hint`` pulse one
cycle after each decided write and hint.

4 Verification
==============

The unit testbench (``dv/unit/icpt``) drives random legal and illegal bursts
on 16 IDs over 128 lines with a hot set of four lines, hints, claims, interval
advances, ``i_block`` and random backpressure. A release model answers every
decision on a random port after a random delay, and a DRAM model with random
latency, interleaved R and error responses on two lines stands for the memory
port. A reference memory applies writes in AW order, so DRAM must match it at
the end and every read must return the reference at its AR handshake.

The fast-path figures below are measured against a second DRAM model wired
straight to the same L2 traffic, with a release in the cycle after each
decision and a fixed DRAM latency of 20 cycles.

.. list-table:: Fast path
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - Added cycles, AW handshake to B handshake
     - 2 or fewer
     - 2 (direct 24, interceptor 26)
   * - Back-to-back full-line writes
     - 1 line every 4 cycles
     - 4.00 cycles per line over 128 lines

Icarus runs a shorter random phase than Verilator and does not evaluate the
concurrent assertions.
