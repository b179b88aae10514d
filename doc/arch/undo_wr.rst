.. ============================================================================
.. undo_wr.rst : undo-log writer datasheet
.. ============================================================================

==========================
fj_undo_wr Undo-Log Writer
==========================

1 Design
========

The undo-log writer turns each log request from the trie walker into an
80-byte record in the DRAM ring and releases the request once the record's
write response has returned. Requests are taken in decision order through a
registered skid stage. A record request is given the next ring position and
sequence number when it leaves the skid stage, so the ring holds records in
decision order even though reads and writes of different records overlap.

The old line is read before the trie has decided. Every filter miss that the
trie walker takes is also seen by the writer, which reads the line into a
64-byte slot of its entry (one slot for each of the 16 write and 4 hint
entries) once every older write on the line has its DRAM B response. The read
therefore overlaps the trie walk and any sector fill it needs, and it still
sees the newest data of the line. When the trie's answer arrives, a log
request takes the line from the slot, and a release by the trie (the line is
already logged) drops it (section 1.2).

Each record request reserves one of eight record buffers when it leaves the
skid stage. The buffer takes the line of its entry from the early slot as soon
as the slot holds all four beats, one beat per cycle. The header CRC is
computed when the buffer is allocated, and every beat advances the buffer's
CRC-32C by one 128-bit step as it arrives. When all four beats are in, the
buffer is written as one 5-beat INCR burst (header beat first, then the old
line in address order). Records are written in allocation order. The write
takes one of eight write trackers (ID = tracker index), which holds the entry
number until the B response. Buffers are freed once their last W beat has
been issued.

The unit is split into the modules below.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``fj_undo_wr``
     - Intake, request decision, record buffers, record writes, aborts and
       events
   * - ``fj_undo_early``
     - Old-line reads issued at the filter miss, early slots, drops and
       errors on dropped data
   * - ``fj_undo_dec``
     - Forward decisions joined to their requests
   * - ``fj_undo_trk``
     - Write trackers and entry release
   * - ``fj_undo_seg``
     - Ring position, sequence number and segment table
   * - ``fj_undo_fwd``
     - Buffer read select and forward of old lines and their tags to MRAM

The ring address of a record is::

   ((ring_base + page) << 12) + slot * 80

where ``slot`` runs from 0 to 50 and the page index wraps to 0 at
``ring_pages``. Slot 50 ends at byte 4,080, so a record never crosses a 4 KB
boundary.

1.1 Record format
-----------------

A record is five 16-byte beats. The header beat is ``rec_hdr_t`` and is laid
out as in the table below.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
     - Content
   * - 29:0
     - ``line``
     - Line address (PA[35:6])
   * - 31:30
     - ``rsvd``
     - Zero
   * - 63:32
     - ``gin``
     - Global interval number of the request
   * - 95:64
     - ``seq``
     - Sequence number
   * - 127:96
     - ``crc``
     - CRC-32C of the record

The CRC is the reflected CRC-32C (polynomial 0x1EDC6F41, initial value and
final XOR 0xFFFFFFFF) over the 80 record bytes in ring order, with the CRC
field taken as zero. Byte *k* of a beat is bits 8k+7 to 8k.

1.2 Early reads
---------------

Each entry's early slot has the states below. A miss of kind ``DEC_MARK``
(entry 0, line 0) changes no slot and no line address, so a read of entry 0
that waits for its line keeps the line of its own miss.

.. list-table:: Early slot states
   :header-rows: 1

   * - State
     - Meaning
     - Left on
   * - Pending
     - Miss seen, read not issued
     - Read issued, or a drop (no read is then made)
   * - Reading
     - 4-beat AR issued (ID = entry number), beats arriving
     - Last beat: held, or discarded if the entry was dropped meanwhile
   * - Held
     - Line complete in the slot
     - Taken by a record buffer, or dropped

A read is issued from a pending slot whose ``i_line_free`` bit is high, by a
round-robin choice among the 20 entries, one AR per cycle. Drops come from
the trie (``i_drop_valid``) and from the writer itself, for a request
released with no record and no forward (logging off, the segment aborted or
overflow).

A dropped read can still be returning when its entry is released, so the
unit reports every entry with a read outstanding on ``o_read_open``. The
interceptor holds the released write (or the retirement of a hint) until its
bit falls, so a write never meets its own discarded read at the DRAM and an
entry is not reused before its read has returned. The slot does not rely on
this: a new miss may arrive while a dropped read of the same entry is still
returning, and its read then waits for the last beat, because both reads
carry the same ID and AXI returns them in order.

The slots are one 80 x 128-bit RAM behind ``fj_ram_1r1w``, written by the
DRAM beats and read by the buffer transfer. An uncorrectable ECC error on a
transferred beat is passed on as an error response on that beat, so no record
is written from bad data.

2 Ports
=======

The unit has the ports listed below, besides ``i_clk`` and ``i_rst_n``. The
DRAM and MRAM clients follow the engine memory client port of the
architecture document.

.. list-table:: fj_undo_wr ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``
     - in
     - ``ring_base``, ``ring_pages``, ``mram_pool_base``, ``mram_tag_base``
       and ``mram_pool_lines`` are used
   * - ``i_enable``
     - in
     - Logging on. When low, record requests are released with no record,
       and no forward is made (4.2)
   * - ``i_start``, ``i_start_epoch``
     - in
     - Clear the table, position {0, 0} and sequence 0, and open segment 0
       with ``i_start_epoch.gin``
   * - ``i_miss_valid``, ``i_miss``
     - in
     - A filter miss taken by the trie walker (``dec_req_t``). Always
       accepted
   * - ``i_line_free[20]``
     - in
     - By entry: every older write on the entry's line has its DRAM B
       response
   * - ``i_drop_valid``, ``i_drop_ent``
     - in
     - The trie released the entry with no log request, so its old line is
       dropped
   * - ``o_read_open[20]``
     - out
     - By entry: an old-line read is issued and has not returned its last
       beat
   * - ``i_log_valid``, ``o_log_ready``, ``i_log``
     - in, out, in
     - ``log_req_t`` stream. ``o_log_ready`` is registered. A request must
       follow the miss of its entry and must wait for its ``i_line_free``
       bit, because buffers are taken in ring order
   * - ``o_rel_valid``, ``o_rel_ent``
     - out
     - One release per record request
   * - ``o_dram_*``, ``i_dram_*``
     - 
     - Old-line reads (ID = entry) and record writes (ID = tracker)
   * - ``o_mram_*``, ``i_mram_*``
     - 
     - Forwarded old lines and their tags. AR is never used
   * - ``i_fwd_valid``, ``i_fwd_ent``, ``i_fwd``, ``i_fwd_ptr``
     - in
     - Forward decision for the request of entry ``i_fwd_ent``: forward to
       pool line ``i_fwd_ptr`` or not. Exactly one for each request with
       ``fwd`` set, before or after the request itself
   * - ``o_seg[RETAINED]``, ``o_seg_count``
     - out
     - Segment table, ``o_seg[0]`` is the current segment
   * - ``o_wr_pos``, ``o_next_seq``
     - out
     - Position and sequence number of the next record
   * - ``i_truncate_valid``, ``i_truncate_depth``
     - in
     - Drop the newest ``depth`` segments (1 to 8)
   * - ``o_abort``, ``o_abort_cause``, ``o_abort_addr``
     - out
     - Pulse when the current segment becomes aborted
   * - ``o_discard_error``
     - out
     - Pulse for an error response on a dropped read, with
       ``o_abort_cause`` = ``UABORT_DISCARD`` and the line in
       ``o_abort_addr``. Never in the cycle of ``o_abort``
   * - ``o_aborted``
     - out
     - The current segment is aborted
   * - ``o_dropped``
     - out
     - Pulse for each segment lost to the ring wrap
   * - ``o_fwd_error``
     - out
     - Pulse when a forward cannot be written correctly
   * - ``o_fwd_idle``
     - out
     - No forward decision held and every decided forward has its MRAM B
       responses. While ``i_enable`` is low, no forward burst open
   * - ``o_idle``
     - out
     - No request held, every early slot, buffer and tracker free, every
       MRAM B received. Low during reset and in the first cycle after it
   * - ``o_cnt_record``
     - out
     - Pulse with the release of a record whose write returned OKAY
   * - ``o_cnt_fwd``
     - out
     - Pulse for each forward issued to MRAM

3 Segments
==========

The segment table holds up to eight ``seg_t`` entries, newest first. A
``DEC_MARK`` opens a new segment at the next position and sequence number,
with the mark's ``epoch.gin``. When the table is full the oldest entry is
retired with no event. A mark whose ``gin`` equals that of the current
segment opens nothing. This happens only after the start that follows a
restore, which opens segment 0 with the interval of the release advance
before that advance is taken.

A retained segment other than the current one is dropped just before a
record would be placed on its start one full lap later, that is when the
record's position equals the segment's start and its sequence number
differs from the segment's. The writer drops one segment per cycle and checks
again before placing the record, so several segments that share a start are
all dropped. An empty segment that shares its start with a newer one is kept
until the ring wraps onto it.

4 Errors and special cases
==========================

4.1 Aborts
----------

The current segment is aborted by the three causes below. Once it is
aborted, record requests are released at once with no record until the next
mark, except requests with ``fwd`` set, which still read their old line and
forward it (4.2). ``o_abort`` pulses only on the change to aborted, so later errors in the
same segment are not reported again. An error that arrives after a mark aborts
the new current segment, which makes every rollback through the failed record
impossible.

.. list-table:: Abort causes (``undo_abort_e`` in ``fj_undo_wr_pkg``)
   :header-rows: 1

   * - Code
     - Name
     - Cause
     - ``o_abort_addr``
   * - 0
     - ``UABORT_READ``
     - Error response on an old-line read
     - Line byte address
   * - 1
     - ``UABORT_WRITE``
     - Error response on a record write
     - Line byte address of the record
   * - 2
     - ``UABORT_OVERFLOW``
     - The record would make the next position equal the current segment's
       start
     - Ring address the record would have used
   * - 3
     - ``UABORT_DISCARD``
     - Error response on a dropped read. Reported on ``o_discard_error``
       only, nothing is aborted
     - Line byte address

An error response on an early read acts only where the line is used. If a
record buffer takes the line, the error aborts the segment with
``UABORT_READ`` as the last beat reaches the buffer, as does an error on a
forward-only buffer through ``o_fwd_error`` (4.2). If the line is dropped,
the error is reported once with ``UABORT_DISCARD``, at the drop or at the
last beat, whichever comes later. The report waits in a per-entry flag while
an abort takes the event outputs, and the entry issues no new read until it
has been reported.

A request whose read fails is released after its last read beat, and no
record is written at its position. A request whose write fails is released
after the B response. An interval therefore holds at most
``51 * ring_pages - 1`` records.

4.2 Forwarding
--------------

A request with ``fwd`` set waits for its forward decision, which the trie
walker sends on its own channel because the previous-trie lookup runs in
parallel with the current-trie walk. A decision that arrives before its
request is held in a table by entry and moves into the buffer when the
request is allocated. A later one is matched by entry against the buffers
still waiting. The request's write is released only after its decision is
in, so an entry number is never reused while a decision for it is on the
way. Each write tracker latches that its decision is in, because the record
buffer is freed after its forward, well before the record's B, and may by
then hold a newer request that waits for its own decision.

A decision to forward writes the old line as one 4-beat burst to
``mram_pool_base + ptr * 64`` (ID 0) and then its tag as one beat to
``mram_tag_base + ptr * 16`` (ID 1). The tag holds the line address, the
pointer and a CRC-32C over the 64 line bytes and the tag beat with its CRC
field zero. The line part of that CRC is computed per buffer as the old line
is read, next to the record CRC, and the tag beat is added as the tag is
sent. A request with ``fwd`` set is read and forwarded even when no record
is written (the segment aborted, or overflow), and its write is released once
the old line is buffered. The release does not wait for the MRAM writes, but
``o_fwd_idle`` and ``o_idle`` do. A forward whose old-line read failed is not written, and
``o_fwd_error`` pulses for it and for every MRAM write error response, so
that the redo checkpoint can be aborted.

A stop (``i_enable`` low) cancels every forward that has not started. From
the first cycle of the stop the forwarder starts no line burst, drops the tag
burst of a forward whose line AW is taken from that cycle on, and skips the
buffers whose forward had not started. The forward flags of the buffers and
of the decision table are cleared, and later decisions count as decisions not
to forward. A line burst already started is completed. The last forward AW is
raised in the first cycle of the stop, for a forward started, or a line AW
taken, in the cycle before. ``o_fwd_idle`` then follows the open bursts alone,
so that the redo cluster can wait for them.

4.3 Truncation
--------------

``i_truncate_valid`` may only be asserted while ``o_idle`` is high, with a
depth from 1 to ``o_seg_count``. Segments 0 to depth-1 are removed, the table
moves up by depth entries, and the write position and sequence number take the
start and sequence number of segment depth-1. No record request may arrive
before the next mark.

4.4 Timing structure
--------------------

The choices below keep the unit close to one 96 MHz cycle after placement.

* The position after the write position is held in its own register in
  ``fj_undo_seg``, so the overflow compare is a compare of two registers. It
  is refreshed in every cycle without a ring event, and so settles in the
  cycle after a truncation, as the next request is then a mark.
* The data fields of the next free buffer, of the next free tracker and of
  the early pointer table are written in every cycle in which their slot is
  unused, so their write enables do not depend on the request decision.
* DRAM read beats are registered before they are written to the early slot
  RAM, and the slot RAM's decoded output is registered again in the writer
  before the CRC step.
* The forward read of the buffer array is selected by a one-hot register
  loaded from the next buffer and beat, and the forward path adds only the
  tag beat to a line CRC that was computed as the line was read.

5 Assertions
============

The module carries the concurrent assertions below under ``FJ_ASSERT``.

.. list-table:: Assertions
   :header-rows: 1

   * - Name
     - Property
   * - ``a_log_hold``, ``a_*_hold``
     - Valid and payload stay stable until ready on every channel
   * - ``a_record_in_page``
     - A record AW never starts past byte 4,000 of a page
   * - ``a_slot_range`` (``fj_undo_seg``)
     - The write slot never exceeds 50
   * - ``a_release_once``, ``a_request_unique``
     - Exactly one release per record request
   * - ``a_seq_step`` (``fj_undo_seg``)
     - The sequence number steps by one per record
   * - ``a_next_pos`` (``fj_undo_seg``)
     - The registered next position follows the write position when a
       record is written
   * - ``a_select`` (``fj_undo_fwd``)
     - The forward read select matches the forward buffer and beat, from
       the second cycle after reset (the select is not reset)
   * - ``a_r_expected``, ``a_r_last``, ``a_b_expected`` (also in
       ``fj_undo_early``, ``fj_undo_trk`` and ``fj_undo_fwd``)
     - Responses match an outstanding request
   * - ``a_issue_free`` (``fj_undo_early``)
     - No read is issued for an entry whose line is not free
   * - ``a_miss_idle``, ``a_take_known``, ``a_drop_known``, ``a_one_drop``
       (``fj_undo_early``)
     - A miss finds its slot free, and every take or drop finds a miss
   * - ``a_one_buffer``, ``a_early_once`` (``fj_undo_dec``)
     - A decision matches at most one buffer, and at most one is held per
       entry
   * - ``a_alloc_room``, ``a_imm_alone`` (``fj_undo_trk``)
     - Trackers are taken only when free, and an immediate release never
       meets a tracker release
   * - ``a_pointer_in_pool`` (``fj_undo_fwd``)
     - A forward pointer lies inside the pool
   * - ``a_truncate_idle``
     - Truncation only while idle and within the table
   * - ``a_gin_matches``
     - A record's interval equals the current segment's

6 Verification
==============

The unit testbench (``dv/unit/undo_wr``) drives filter misses, log requests,
trie releases and marks into a DRAM model with a latency of 40 cycles,
optional latency jitter of up to 23 cycles (bursts of one ID stay in order),
random ready backpressure and error responses on chosen reads and writes.
Each miss's line is freed after a random hazard wait, and the read model
checks that every old-line read carries the line of its entry's miss and is
issued only after that wait. Trie releases are sent while the line is still
busy (no read may then be made), while the read is returning and after it is
held, and the entry is given a new miss at once. Every record written is decoded and checked against a reference model
in the testbench for address, header fields, CRC (computed bytewise in the
testbench), old data and sequence number. The model also checks the segment
table, drops on wrap, overflow, the read and write error aborts, truncation,
forwards and their tags (CRC computed bytewise in the testbench), forward
decisions sent at random times before and after their requests, including
decisions not to forward, requests to forward while logging is off (none is
made), that every release
follows its record's B response and its forward decision, and that
``o_idle`` is low during reset. Marks are sent on the miss stream with entry 0
and line 0 as well as on the request stream, and a case holds the read of
entry 0 behind an older write on its line while a mark passes, so the read
and the record must keep the line of the miss. Another case stops logging
while forwards wait behind a stalled MRAM, and checks that no MRAM AW is
raised after the first cycle of the stop, that forwards not started are not
written and that ``o_fwd_idle`` rises once no burst is open, while decisions
are still outstanding. A read error on a dropped line, whether
dropped by the trie or released with no record, must give exactly one
``o_discard_error`` with its line and no abort, and a read error on a line
that is logged must still abort the interval.

The measured record rate with back-to-back first writes, a fixed latency of
40 cycles and no backpressure is given below.

.. list-table:: Record rate
   :header-rows: 1

   * - Simulator
     - Records
     - Cycles per record
   * - Verilator 5.052
     - 400
     - 6.96
   * - Icarus Verilog 13
     - 400
     - 6.94
