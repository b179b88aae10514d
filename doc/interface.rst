.. ============================================================================
.. interface.rst : ports, registers, formats and protocols
.. ============================================================================

==========================================
Fornjot-CPR Interface Specification
==========================================

1 Description
=============

Fornjot-CPR is a memory-side checkpoint and rollback engine placed between a
shared L2 cache and a DRAM controller. It protects up to four DRAM regions.
Before the first write to each 64-byte line in an undo interval lands in
DRAM, the engine reads the old copy of the line and appends it as a record to
an undo ring in DRAM. A rollback replays the ring backwards, checking every
record, and returns the protected regions to their contents at the start of a
chosen interval. In redo builds the engine also copies the lines changed in
each redo interval to MRAM as a chain of checkpoints (section 10).

The block has one clock ``i_clk`` (96 MHz) and one synchronous active-low
reset ``i_rst_n``. Lines are 64 bytes, four beats of 128 bits. Physical
addresses are 36 bits and MRAM addresses 30 bits.

2 Parameters and ports
======================

2.1 Parameters
--------------

The top level ``fj_cpr_top`` has the parameters below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``REDO_EN``
     - 1
     - 1: full build with the MRAM port. 0: undo-only part, MRAM port idle
   * - ``CONSOLIDATOR_EN``
     - 1
     - Consolidator present (redo builds only)
   * - ``S_ID_W``
     - 6
     - ID width of the L2 slave port

The DRAM and MRAM master ID width is 8 bits. The top two bits name the source
inside the engine (DRAM: 0 L2 traffic, 1 undo writer, 2 trie walker,
3 recovery, and with ID bit 5 set the copier reading protected lines and
build slots and the committer reading build slots; MRAM: 0 forwards,
1 copier, 2 committer and free list, 3 base apply), so
that a monitor can attribute every memory transaction. Every engine master
sends W beats in the order of its AW addresses, one burst at a time. As AXI4
allows, the beats of a burst can be accepted before its AW.

2.2 Ports
---------

Every port group is listed below. AXI signals not listed (lock, cache, prot,
QoS, region, user) are not carried. AxSIZE is always 16 bytes at the masters.

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Notes
   * - Clock, reset
     - ``i_clk``, ``i_rst_n``
     - Synchronous, active low
   * - L2 slave AW
     - ``i_s_axi_awvalid``, ``o_s_axi_awready``, ``i_s_axi_awid[S_ID_W]``,
       ``i_s_axi_awaddr[36]``, ``i_s_axi_awlen[8]``, ``i_s_axi_awsize[3]``,
       ``i_s_axi_awburst[2]``
     - 
   * - L2 slave W
     - ``i_s_axi_wvalid``, ``o_s_axi_wready``, ``i_s_axi_wdata[128]``,
       ``i_s_axi_wstrb[16]``, ``i_s_axi_wlast``
     - 
   * - L2 slave B
     - ``o_s_axi_bvalid``, ``i_s_axi_bready``, ``o_s_axi_bid``,
       ``o_s_axi_bresp[2]``
     - 
   * - L2 slave AR
     - ``i_s_axi_arvalid``, ``o_s_axi_arready``, ``i_s_axi_arid``,
       ``i_s_axi_araddr[36]``, ``i_s_axi_arlen[8]``, ``i_s_axi_arsize[3]``,
       ``i_s_axi_arburst[2]``
     - 
   * - L2 slave R
     - ``o_s_axi_rvalid``, ``i_s_axi_rready``, ``o_s_axi_rid``,
       ``o_s_axi_rdata[128]``, ``o_s_axi_rresp[2]``, ``o_s_axi_rlast``
     - 
   * - DRAM master
     - ``o_m_dram_axi_aw*``, ``o_m_dram_axi_w*``, ``i_m_dram_axi_b*``,
       ``o_m_dram_axi_ar*``, ``i_m_dram_axi_r*`` with the same fields as the
       slave (id 8 bits, address 36 bits); ready inputs are ``i_*ready``,
       ``o_m_dram_axi_bready`` and ``o_m_dram_axi_rready`` are outputs
     - BREADY and RREADY high in every cycle outside reset
   * - MRAM master
     - ``o_m_mram_axi_*`` / ``i_m_mram_axi_*``, as the DRAM master with
       30-bit addresses
     - Every output held low in the undo-only build
   * - Ownership hint
     - ``i_hint_valid``, ``o_hint_ready``, ``i_hint_addr[36]``
     - Valid/ready
   * - Quiesce
     - ``o_quiesce_req``, ``o_quiesce_mode``, ``i_quiesce_ack``
     - Four-phase handshake, mode 0 ``CHECKPOINT``, 1 ``ROLLBACK``
   * - Error intake
     - ``i_err_valid[16]``, ``i_err_class[32]``
     - Class of line k in bits [2k+1:2k]. Synchronous to ``i_clk``, so an
       asynchronous source must be synchronized before the port. The class
       is held from the cycle in which its line rises
   * - APB4 slave
     - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``,
       ``i_apb_paddr[12]``, ``i_apb_pwdata[32]``, ``i_apb_pstrb[4]``,
       ``i_apb_pprot[3]``, ``o_apb_pready``, ``o_apb_prdata[32]``,
       ``o_apb_pslverr``
     - 
   * - Interrupt
     - ``o_irq``
     - Level, OR of enabled interrupt status bits

3 Normal operation
==================

3.1 Start
---------

Software programs the regions, the undo ring, the metadata area, the periods
and the policies, then writes ``CTRL.ENABLE`` = 1. ``STATUS.STARTING`` is
set while the programming checks of section 6.3 run (about 40 cycles) and
``CTRL.ENABLE`` reads 1 meanwhile. If a check fails, both fall.
``PROG_ERR`` holds the outcome of the checks once ``STATUS.STARTING`` has
fallen. If the checks pass, ``STATUS.STARTING`` stays set while the three
trie build slots are formatted, then ``STATUS.ENABLED`` is set and the
``START_DONE`` interrupt is raised. Start takes a new interval number: ``GIN``
increases by one, the stamp is 0 and ``GEN`` increases by one. The undo ring
is empty after a start, and the first record takes slot 0 of the first ring
page with sequence number 0. Writes accepted before ``STATUS.ENABLED`` is
set are not logged.

3.2 Writes
----------

A write is protected when its line lies inside a region with ``PAGES`` not
zero and the engine is enabled. Every other write passes to DRAM unchanged.
Writes and reads reach DRAM with their bytes and strobes unchanged. A WRAP
burst is issued to DRAM as an INCR burst of the same length from the lowest
address it covers.

A write is tagged at its AW handshake with the current undo interval. Before
the first write of an interval to a protected line reaches DRAM, the engine
reads the old line from DRAM and writes an undo record (section 5.1). The
write is issued to DRAM only after that record's B response. The B response
to the L2 follows the DRAM's B response. At most one record is written for a
line in one interval, however many writes and hints that interval makes.
The old line can be read before the engine knows whether the line was
already logged in the interval. The data of such a read is then discarded,
and the write is issued to DRAM only after that data has returned.

Legal bursts have ``AWSIZE`` of 16 bytes and stay inside one 64-byte line:
INCR of one to four beats, or WRAP of two or four beats with the usual AXI
alignment. A FIXED burst, a burst that crosses a line or a narrow transfer is
answered with SLVERR after all its data beats are taken, and nothing is
written. Partial writes use ``WSTRB``. The DRAM's error response to an L2
write or read is passed to the L2 unchanged and has no other effect.

Up to 16 writes and 32 reads are held. Responses keep AXI order per ID and
are returned in completion order across IDs.

3.3 Reads
---------

A read waits for every older write to its line that has not had its DRAM B
response, so it always returns data at least as new as every write that was
accepted before it. Read data is returned with the DRAM's RRESP.

3.4 Ownership hints
-------------------

A hint names a line the L2 is about to make dirty. For a protected line the
engine logs the old line as for a first write, with no data write. A hint
for an unprotected line, or while the engine is not enabled, is accepted and
dropped. A later write to the same line waits behind the hint and is then
already logged. The AW of a hint's record is issued within 6L + 200 cycles of the hint
handshake, where L is the DRAM read latency in cycles, except in the
interval that follows a lost trie, whose first 600 cycles are taken by the
clear of the filter (10.8).

3.5 Intervals and quiesce
-------------------------

The engine counts ``UNDO_PERIOD`` cycles from the end of each interval
advance. At the end of a period, on ``CMD.CHECKPOINT`` or on a forced
checkpoint (section 8) it runs the quiesce handshake in ``CHECKPOINT`` mode:

1. ``o_quiesce_req`` rises with ``o_quiesce_mode`` = 0.
2. The L2 stalls new requests, flushes its dirty lines and raises
   ``i_quiesce_ack`` once every flush write has completed its AW and W
   handshakes. The L2 issues no new request while the request is high.
3. The engine advances the interval in one cycle. Every write whose AW
   handshake completed before or in that cycle belongs to the old interval.
4. ``o_quiesce_req`` falls. The L2 drops ``i_quiesce_ack`` and resumes.

A rollback uses the same handshake with ``o_quiesce_mode`` = 1. The L2 does not
flush when the request rises in ``ROLLBACK`` mode, and it invalidates all its
lines when the request falls while the mode is ``ROLLBACK``. The mode can change
from 0 to 1 while the request is high and the acknowledge is still low, which
happens when a rollback is requested during a checkpoint quiesce; that
checkpoint then takes no advance of its own. The mode never changes while the
acknowledge is high.

Every completed handshake advances the interval exactly once, except a freeze
(section 7.3). ``GIN`` increases by one at each advance. The 7-bit stamp
(``STATUS.STAMP``) increases by one, and returns to 0 at a redo boundary,
which happens after ``REDO_RATIO`` intervals. The redo boundary is postponed
one interval at a time while the next build slot is still being formatted
and, in redo builds, while the checkpoint of the previous trie is not
committed or a fold or base apply runs (section 10). An advance that would
take the stamp past 127 waits instead until the redo boundary can be taken.
L2 traffic can lengthen formatting and the checkpoint but never stops them.
From the first advance that postpones the boundary, or that waits for it,
until the boundary is taken, the background writes that it waits for are
served within the bounds of section 9 (10.1). While the boundary is
postponed by fewer than 128 - ``REDO_RATIO`` intervals, the advances keep
``UNDO_PERIOD``.
A redo boundary is also forced at the next advance after a redo abort, and
after a lost trie at the first advance that the postponement allows. Until
then the interval stays aborted and ``STATUS.TRACKING_LOST`` stays high.
``GEN`` increases by one at each redo boundary. If
``i_quiesce_ack`` has not risen ``QUIESCE_TIMEOUT`` cycles after the request,
event ``QUIESCE_TIMEOUT`` is logged, its interrupt is raised and the request
stays high.

3.6 Undo rollback
-----------------

A rollback of depth d returns every protected line to its contents at the
start of the d-th newest interval, where depth 1 is the current interval. It
is started by ``CMD.ROLLBACK`` or by an error line whose policy asks for it.
A depth is available when the ring holds the d newest intervals and none of
them was aborted. In redo builds the d-th newest interval must also have
begun at or after the previous redo boundary, which is the boundary that
began the generation whose trie is T(g) (10.1), or the start before the first
redo boundary. A rollback therefore never crosses more than the current redo
boundary. ``STATUS.RETAINED`` gives the largest available depth, never more
than ``REDO_RATIO``, so it counts only intervals that began at or after the
previous redo boundary. A rollback to an unavailable depth is refused (event
``ROLLBACK_REFUSED`` with detail 1, interrupt ``ROLLBACK_FAILED``) and
nothing else happens.

The engine raises the quiesce in ``ROLLBACK`` mode, waits for the
acknowledge, holds new L2 requests, and waits until every accepted write and
hint has finished and every record write has its B response. It then reads
the records from the newest back to the first of the target interval, with up
to eight reads outstanding, checks each one (section 5.1.2) and writes its
old line back to the line's address. Write-backs of one rollback use one AXI
ID, so two records of one line land in replay order. At the end the ring's
write position returns to the start of the target interval, event
``ROLLBACK_DONE`` (detail d) is logged with its interrupt, and the quiesce ends
with an interval advance. The new interval has a new ``GIN`` and a new stamp,
so no filter entry or trie stamp of a rolled-back interval can match it, and
every line is logged again on its first write. The rolled-back intervals no
longer count in ``STATUS.RETAINED``, and the new interval counts from its
advance. With H intervals held before a rollback of depth d, H - d + 1 are
held after it, and the cap at ``REDO_RATIO`` and the limit at the previous
redo boundary apply to the result. For example, when the advance of a
rollback is itself a redo boundary, the intervals older than the generation
that was current before it are no longer available.

After the rollback every protected line equals its contents at the start of
the target interval, that is at the advance that began it, or at the start
for the first interval.

3.7 Error intake
----------------

An event on line k is a rising edge of ``i_err_valid[k]`` while
``ERR_MASK[k]`` is set, with the class taken from ``i_err_class[2k+1:2k]`` in
that cycle. A line that is high when reset ends gives an event in the first
cycle after reset. Classes are 0 lockstep mismatch, 1 uncorrectable ECC, 2 watchdog
and 3 power warning, in rising order of severity. Each line holds one pending
event with the most severe class seen since it was last served. Pending events
are served one at a time, most severe class first and lowest line next. Every
event is logged (``ERR_INTAKE``, source = line, class) and counted, and the
class's policy then applies:

.. list-table::
   :header-rows: 1

   * - Action
     - Effect
   * - LOG
     - Nothing more
   * - IRQ
     - Interrupt ``ERR_EVENT``
   * - UNDO
     - Interrupt ``ERR_EVENT`` and an undo rollback of the policy's depth
   * - REDO
     - A restore from MRAM (10.12) with ``DEPTH`` as the position. In
       builds with ``REDO_EN`` = 0, event ``ROLLBACK_REFUSED`` (detail 4)
       and interrupt ``ROLLBACK_FAILED``
   * - FREEZE
     - The quiesce is raised in ``CHECKPOINT`` mode and held with no advance
       until ``CMD.UNFREEZE``. ``STATUS.FROZEN``, event ``FREEZE`` and
       interrupt ``FROZEN``

4 Meeting requests
==================

The table below gives the outcome wherever two requests meet on one line or
resource.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Write after write, same line
     - The younger reaches DRAM after the older's DRAM B response. Both are in
       DRAM order of acceptance. One record at most per interval.
   * - Writes to different lines
     - Order is free
   * - Read after write, same line
     - The read is issued to DRAM after the write's DRAM B response
   * - Write after read, same line
     - The write reaches DRAM after the read's data has returned
   * - Read after read
     - Order is free
   * - Write after hint, same line
     - The write waits for the hint's record B response and is not logged
       again in that interval
   * - Hint after write, same line
     - The hint waits for the write; it is dropped if the line is logged
   * - Write and copier claim
     - A write waits while the copier holds a claim on its line, and the
       copier's claim waits for older writes on the line (10.10)
   * - Interval advance with writes in flight
     - Writes accepted up to the advance cycle belong to the old interval,
       are logged in its ring segment and finish normally
   * - Error event during a rollback
     - Logged. A deeper undo policy abandons the running rollback and starts
       the deeper one from the newest record, up to the cycle in which the
       replay ends. One taken after that waits and is judged after the
       release, against the intervals held then. Any other policy lets the
       rollback finish; a freeze is taken after it.
   * - Two error lines in one cycle
     - Both latched; served most severe class first, then lowest line
   * - Software command during a rollback, a restore or a start
     - Refused with ``PERR_BUSY``. A rollback or restore counts from the cycle
       after its command is accepted, or after its error event is taken,
       until its release, including the time its request waits for the
       sequencer. ``CTRL.ENABLE`` = 0 is refused in the same way.
       ``CMD.UNFREEZE`` is refused only while the engine is not frozen,
       because a rollback taken while frozen waits for it

5 Memory formats
================

5.1 Undo ring
-------------

The ring occupies ``RING_PAGES`` 4 KB pages from ``RING_BASE``. Each page
holds 51 records of 80 bytes at offsets 0, 80, ... 4000, and its last 16
bytes are unused, so no record crosses a 4 KB boundary. After the last slot
of a page comes slot 0 of the next page, and the last page is followed by
the first. Each record takes the next position and the next sequence number,
so sequence numbers increase by exactly one from position to position. The
one exception is a record whose old-line read gets an error response: its
position and sequence number stay unused, and its interval is aborted
(section 8), so no rollback ever reads that position. The ring is divided
into one segment per interval, and the engine retains up to eight segments.
Every interval takes a segment when it begins, also one that writes no
record. When a ninth interval begins, the oldest segment leaves the table
with no event. A segment with no record shares its start with the next
segment, and the ring wrap drops it like any other segment, with event
``CKPT_DROPPED``, when a record lands on that start one lap later.

5.1.1 Record
~~~~~~~~~~~~

A record is written as one five-beat INCR burst. The first beat is the
header, bit 0 being the least significant bit of byte 0:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [29:0]
     - Line address (physical address bits [35:6])
   * - [31:30]
     - Zero
   * - [63:32]
     - ``GIN`` of the interval that logged the line
   * - [95:64]
     - Sequence number
   * - [127:96]
     - CRC-32C

Beats 1 to 4 hold the old line in address order. The CRC is CRC-32C
(polynomial 0x1EDC6F41, reflected, initial value and final XOR 0xFFFFFFFF)
over the 80 record bytes in order with bytes 12 to 15 taken as zero.

5.1.2 Record checks
~~~~~~~~~~~~~~~~~~~

A record read during a rollback passes when its CRC matches, its sequence
number is one below the previous record's (the newest must be one below the
next sequence number to be written), its ``GIN`` is that of the interval whose
segment contains it, its line lies inside a protected region, and the read
had an OKAY response. The first record that fails stops the rollback:

* In the full build the lines already written back stay written, event
  ``RECORD_BAD`` (detail bit 0 CRC, 1 sequence, 2 interval, 3 address,
  4 AXI error; address = record address) and event ``ROLLBACK_ESCALATE`` are
  logged with interrupt ``ROLLBACK_FAILED``, and the quiesce ends with an
  advance. The ring is not truncated. In builds with ``REDO_EN`` = 1 the
  restore of 10.12 with p = 0 follows before the quiesce is released.
* In the undo-only build every record of the target intervals is read and
  checked before any line is written. A failure logs ``RECORD_BAD`` and
  ``ROLLBACK_REFUSED`` (detail 2) with interrupt ``ROLLBACK_FAILED``, and
  nothing is written.

5.2 Metadata area
-----------------

The metadata area holds three trie build slots of ``META_SLOT_PAGES`` pages
each from ``META_BASE``. In a slot, interior node n is at offset n x 1024 and
leaf n at ``META_INT_NODES`` x 1024 + n x 512. The root is interior node 0,
indexed by PA[35:28]. Two more interior levels are indexed by PA[27:20] and
PA[19:12], and leaves of 64 entries by PA[11:6].

Nodes are stored as 16-byte sectors of 96 bits of entries followed by a
CRC-32C at bits [127:96]. The CRC is taken over the 16 bytes with the CRC
field replaced by a position word: bits [5:0] the sector number in the node,
[29:6] the node number and [31:30] the pool (0 leaf, 1 interior). An empty
sector has zero entries and the CRC of its position.

.. list-table::
   :header-rows: 1

   * - Node
     - Sector contents
   * - Interior (64 sectors)
     - Four 24-bit child node numbers at bits [23:0], [47:24], [71:48],
       [95:72]; entry k is in sector k/4 at position k mod 4; 0 means none
   * - Leaf (32 sectors)
     - Two 48-bit entries at bits [47:0] (even line) and [95:48] (odd line);
       entry bits [0] valid, [1] folded, [8:2] stamp, [32:9] MRAM line
       pointer, [47:33] zero

A slot is formatted (every sector written empty) at start and in the
background after it is retired, so new nodes need no read. Every sector the
engine reads is checked against its CRC. A failure, or an error response,
loses the trie (section 8).

6 Registers
===========

6.1 Access
----------

The registers are 32 bits wide on APB4. Every access completes with PREADY
high in its access phase, except a read of ``ERRLOG_DATA0`` to
``ERRLOG_DATA3``, which takes one wait state. An access to an offset not
listed gets PSLVERR and reads zero. A write to a read-only register is
ignored without an error. PSTRB selects byte lanes of read-write registers.
PPROT is ignored.

6.2 Register map
----------------

The registers are listed below. Registers marked RW* are configuration: a
write while ``CTRL.ENABLE`` is 1 or the start is running is ignored and sets
``PROG_ERR`` to ``CHANGE_ENABLED`` with interrupt ``PROG_ERR``.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x464A4350
     - 
   * - 0x004
     - BUILD
     - RO
     - build
     - [0] REDO_EN, [1] CONSOLIDATOR_EN, [15:8] VERSION = 1,
       [19:16] regions = 4, [27:24] retained intervals = 8. Bit 1 is the
       parameter as built, and a consolidator is present only when bit 0
       is also 1
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE. Writing 1 from 0 runs the checks and starts (3.1). It
       reads 1 while the checks run and falls when a check fails. Writing 0
       stops logging at once, discards the retained intervals, and is
       refused with ``BUSY`` during a rollback, a restore or a start
   * - 0x00C
     - CMD
     - WO
     - 
     - [0] CHECKPOINT, [1] ROLLBACK with [11:8] DEPTH, [2] RESTORE with
       [15:12] POSITION, [3] UNFREEZE. More than one command bit gives
       ``BUSY``, and a write with none is ignored
   * - 0x010
     - STATUS
     - RO
     - 0
     - [0] ENABLED, [1] STARTING, [2] QUIESCING, [3] ROLLBACK, [4] FROZEN,
       [5] TRACKING_LOST, [6] ABORTED, [7] RESTORE, [11:8] RETAINED,
       [22:16] STAMP. QUIESCING is high from the request until the
       acknowledge falls. ABORTED is high while the current interval is
       aborted and while TRACKING_LOST is high. After an advance it shows
       the previous interval until the advance reaches the undo-log writer,
       which after a lost trie takes up to the 600 cycles of the filter
       clear (3.4)
   * - 0x014
     - PROG_ERR
     - RO
     - 0
     - [7:0] code of the last rejected write or command; any write clears it
   * - 0x018
     - GIN
     - RO
     - 0
     - Current global interval number
   * - 0x01C
     - GEN
     - RO
     - 0
     - [15:0] current redo generation
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt bits (6.4)
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits
   * - 0x028
     - UNDO_PERIOD
     - RW*
     - 960000
     - Cycles per undo interval, at least 1024
   * - 0x02C
     - REDO_RATIO
     - RW*
     - 100
     - [6:0] undo intervals per redo interval, 1 to 127
   * - 0x030
     - QUIESCE_TIMEOUT
     - RW
     - 65536
     - Cycles
   * - 0x034
     - SCRUB_PERIOD
     - RW
     - 1024
     - Cycles between scrub steps of every internal RAM, 0 = off
   * - 0x03C
     - CONSOL_RATIO
     - RW*
     - 0x0202
     - [7:0] MINUTE_RATIO, seconds per minute, and [15:8] HOUR_RATIO,
       minutes per hour, each 1 to 255 (10.13)
   * - 0x040 + 4c
     - POLICY0 to POLICY3
     - RW
     - IRQ (c = 0..2), FREEZE (c = 3)
     - [2:0] ACTION (0 LOG, 1 IRQ, 2 UNDO, 3 REDO, 4 FREEZE), [11:8] DEPTH
   * - 0x050
     - ERR_MASK
     - RW
     - 0xFFFF
     - [15:0] 1 enables an error line
   * - 0x060
     - ERRLOG_STATUS
     - RO
     - 0
     - [6:0] COUNT (0 to 64), [13:8] NEXT, [16] OVERFLOW
   * - 0x064
     - ERRLOG_INDEX
     - RW
     - 0
     - [5:0] entry shown in the data registers
   * - 0x068 to 0x074
     - ERRLOG_DATA0 to 3
     - RO
     - 
     - Entry at ERRLOG_INDEX (6.5)
   * - 0x078
     - ERRLOG_CLEAR
     - WO
     - 
     - Any write empties the log and clears OVERFLOW
   * - 0x080 + 16r
     - REGIONr_BASE_LO
     - RW*
     - 0
     - Byte address [31:0] of region r (0 to 3)
   * - 0x084 + 16r
     - REGIONr_BASE_HI
     - RW*
     - 0
     - [3:0] byte address [35:32]
   * - 0x088 + 16r
     - REGIONr_PAGES
     - RW*
     - 0
     - [23:0] size in 4 KB pages, 0 = unused
   * - 0x0C0, 0x0C4
     - RING_BASE_LO, RING_BASE_HI
     - RW*
     - 0
     - Ring byte address
   * - 0x0C8
     - RING_PAGES
     - RW*
     - 0
     - [23:0] ring size in pages, at least 16
   * - 0x0D0, 0x0D4
     - META_BASE_LO, META_BASE_HI
     - RW*
     - 0
     - Metadata area byte address
   * - 0x0D8
     - META_SLOT_PAGES
     - RW*
     - 0
     - [23:0] pages per build slot
   * - 0x0DC
     - META_INT_NODES
     - RW*
     - 0
     - [23:0] interior nodes per slot
   * - 0x0E0 to 0x0FC
     - MRAM_BASE_IMAGE, MRAM_ARENA_BASE, MRAM_ARENA_PAGES, MRAM_RING_BASE,
       MRAM_RING_PAGES, MRAM_POOL_BASE, MRAM_POOL_LINES, MRAM_TAG_BASE
     - RW*
     - 0
     - MRAM layout (10.2): bases are byte addresses [29:0],
       ``MRAM_ARENA_PAGES`` and ``MRAM_RING_PAGES`` [17:0] pages,
       ``MRAM_POOL_LINES`` [23:0] lines
   * - 0x100 + 4n
     - CNT0 to CNT15
     - RO
     - 0
     - Counters (6.6)
   * - 0x140
     - REDO_STATUS
     - RO
     - 0
     - [2:0] chain length, [3] base valid, [4] base area in use, [5] apply
       mark, [6] forwarding window open, [7] copying, [8] committing,
       [9] applying, [10] folding, [11] full capture running, [12] slot of
       the newest superblock written
   * - 0x144, 0x148
     - SB_SEQ_LO, SB_SEQ_HI
     - RO
     - 0
     - Sequence number of the newest superblock that completed without error
   * - 0x14C
     - REDO_GEN
     - RO
     - 0
     - [15:0] last generation of the newest chain entry, [31:16] base
       generation
   * - 0x150
     - FREE_PLACES
     - RO
     - 0
     - Ring places from the head to the limit (10.6)
   * - 0x160
     - RESTORE_STATUS
     - RO
     - 0
     - Last restore (10.12): [1:0] STATE (0 none, 1 running, 2 done,
       3 failed), [2] SLOT chosen, [5:3] PREFIX length, [8:6] CHAIN length
       of the chosen superblock, [11:9] VALID prefix of it, [12] OTHER slot
       gave a recovery point, [15:13] its prefix length, [18:16] failure
       DETAIL, [23:20] POSITION p. After a restore that chose no superblock
       only STATE, DETAIL and POSITION are defined. [15:13] is defined only
       when OTHER is 1
   * - 0x164, 0x168
     - RESTORE_SEQ_LO, RESTORE_SEQ_HI
     - RO
     - 0
     - Sequence number of the chosen superblock

6.3 Programming checks
----------------------

Writing ``CTRL.ENABLE`` = 1 runs the checks below in order. The first failure
sets ``PROG_ERR``, logs event ``PROG_ERR`` with the code as detail and raises
interrupt ``PROG_ERR``.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Condition
   * - 8
     - START_QUIESCING
     - The quiesce request or acknowledge is high
   * - 11
     - NO_REGION
     - No region has ``PAGES`` other than zero
   * - 2
     - UNALIGNED
     - A used region, the ring or the metadata area has a base with bits
       [11:0] not zero
   * - 1
     - OVERLAP
     - Two of the used regions, the ring and the metadata area (three slots)
       overlap, or one passes the top of the 36-bit space
   * - 4
     - RING_TOO_SMALL
     - ``RING_PAGES`` below 16
   * - 3
     - META_TOO_SMALL
     - A slot cannot hold the worst-case trie: ``META_INT_NODES`` below
       1 + the sum over used regions of (ceil(pages / 65536) + 1) and
       (ceil(pages / 256) + 1), or fewer leaves per slot than 1 + the sum of
       the regions' pages
   * - 5
     - PERIOD_RANGE
     - ``UNDO_PERIOD`` below 1024
   * - 6
     - RATIO_RANGE
     - ``REDO_RATIO`` of 0 or above 127, or in builds with the
       consolidator a ``MINUTE_RATIO`` or ``HOUR_RATIO`` of 0
   * - 7
     - DEPTH_RANGE
     - A policy with action UNDO and a depth of 0, above 8 or above
       ``REDO_RATIO``
   * - 15
     - MRAM_LAYOUT
     - Redo builds: an MRAM area base with bits [11:0] not zero, or two
       areas of 10.2 overlapping or passing the top of the 30-bit space
   * - 10
     - MRAM_TOO_SMALL
     - Redo builds: the pool holds fewer than 2P + 1 lines, an arena holds
       fewer than ``META_SLOT_PAGES`` + ceil(N / 256) pages, where N is
       ``META_INT_NODES`` plus the leaves per slot, or the ring holds fewer
       than ``MRAM_POOL_LINES`` + P places

Other codes: 9 ``CHANGE_ENABLED`` (6.2), 12 ``BUSY`` (a command during a
rollback, a restore or a start, or more than one command bit),
13 ``NOT_ENABLED`` (``CHECKPOINT`` or ``ROLLBACK`` while not enabled),
7 ``DEPTH_RANGE`` (a rollback command with depth 0, above 8 or above
``REDO_RATIO``) and 14 ``NOT_BUILT`` (``RESTORE`` in builds with
``REDO_EN`` = 0).

6.4 Interrupts
--------------

The interrupt status bits are set by the events below and cleared by writing
1. ``o_irq`` is high while any enabled bit is set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ROLLBACK_DONE
     - A rollback finished
   * - 1
     - ROLLBACK_FAILED
     - A rollback refused or stopped by a failed record
   * - 2
     - INTERVAL_ABORTED
     - An interval aborted (section 8)
   * - 3
     - CKPT_DROPPED
     - The ring wrap dropped the oldest retained interval
   * - 4
     - QUIESCE_TIMEOUT
     - Quiesce acknowledge late
   * - 5
     - ERR_EVENT
     - An error event with policy IRQ or UNDO
   * - 6
     - PROG_ERR
     - A programming error
   * - 7
     - ECC_UNCORR
     - An uncorrectable error in an internal RAM
   * - 8
     - GUARD
     - The region guard blocked an engine write
   * - 9
     - TRACKING_LOST
     - The trie was lost
   * - 10
     - FROZEN
     - A freeze began
   * - 11
     - START_DONE
     - The start finished
   * - 12
     - REDO_COMMIT
     - A redo checkpoint was committed
   * - 13
     - REDO_ABORT
     - A redo checkpoint was aborted, or a superblock write failed
   * - 14
     - RESTORE_DONE
     - A restore finished (10.12)
   * - 15
     - RESTORE_FAILED
     - A restore found no recovery point or stopped on an error
   * - 16
     - LOG_OVERFLOW
     - The error log lost an entry
   * - 17
     - POINT_LOST
     - A recovery point was lost (10.7, 10.8)

6.5 Error log
-------------

The error log holds the 64 newest events in a ring. ``COUNT`` gives the
entries held and ``NEXT`` the index the next entry goes to, so the newest is
at ``NEXT`` - 1. ``OVERFLOW`` is set when an entry is lost or overwritten.
Events wait in a 16-entry queue and enter the log in arrival
order, events of one cycle in source order. An event is lost, and
``OVERFLOW`` set, only when the queue has no room for it, so a burst of up to
16 events is never lost. Each entry has four words:

.. list-table::
   :header-rows: 1

   * - Word
     - Contents
   * - DATA0
     - [7:0] CODE, [11:8] SOURCE (error line or unit), [13:12] CLASS,
       [31:16] DETAIL
   * - DATA1
     - ``GIN`` at the event
   * - DATA2
     - Address [31:0]
   * - DATA3
     - [3:0] address [35:32], [31:16] serial number of the entry, which
       counts entries from the last start request that ran the checks
       (``CTRL.ENABLE`` = 1, or ``CMD.RESTORE`` written while disabled),
       whether or not its checks passed

The event codes are listed below.

.. list-table::
   :header-rows: 1

   * - Code
     - Event
     - Detail and address
   * - 0x01
     - ERR_INTAKE
     - Source = line, class. Detail is the policy applied, [2:0] ACTION
       and [11:8] DEPTH
   * - 0x02
     - UNDO_AXI_ERR
     - 0 old-line read, 1 record write, 2 old-line read whose data was
       discarded; line address
   * - 0x03
     - RING_OVERFLOW
     - 
   * - 0x04
     - CKPT_DROPPED
     - 
   * - 0x05
     - QUIESCE_TIMEOUT
     - 
   * - 0x06
     - RECORD_BAD
     - Check bits (5.1.2); record address
   * - 0x07
     - ROLLBACK_DONE
     - Depth
   * - 0x08
     - ROLLBACK_REFUSED
     - 1 depth not available, 2 record failed, 4 not built
   * - 0x09
     - ROLLBACK_ESCALATE
     - 
   * - 0x0A
     - GUARD_BLOCK
     - Source unit; address
   * - 0x0B
     - ECC_UNCORR
     - Unit
   * - 0x0C
     - TRIE_LOST
     - Sector address
   * - 0x0D
     - FREEZE
     - 
   * - 0x0E
     - PROG_ERR
     - Code
   * - 0x0F
     - ROLLBACK_ABANDON
     - Depth of the abandoned rollback
   * - 0x10
     - REDO_ABORT
     - Cause (10.8); address 0
   * - 0x11
     - REDO_COMMIT
     - Generation of the committed trie; address = superblock sequence
       number [35:0]
   * - 0x12
     - RESTORE_DONE
     - Prefix length; address = chosen sequence number [35:0]
   * - 0x13
     - RESTORE_FAILED
     - 1 no recovery point, 2 line failed in the apply pass, 3 error
       response on a superblock write, 4 error response on a DRAM write;
       address 0 or line address
   * - 0x14
     - RING_LINE_BAD
     - MRAM address of the ring line
   * - 0x15
     - POINT_LOST
     - 1 bad source line in an apply or a merge (address = line address),
       2 apply forced by exhaustion (address 0), 3 merged trie lost
       (address 0)
   * - 0x16
     - BASE_APPLIED
     - Base generation after the apply
   * - 0x17
     - RESTORE_OTHER
     - Prefix length of the superblock not chosen; address = its sequence
       number [35:0]

6.6 Counters
------------

The counters are 32 bits, saturate, and are cleared at start.

.. list-table::
   :header-rows: 1

   * - n
     - Counter
   * - 0
     - Protected writes decided
   * - 1
     - Filter hits
   * - 2
     - Undo records acknowledged
   * - 3
     - Trie hits (logged before, evicted from the filter)
   * - 4
     - Hints decided
   * - 5
     - Rollbacks that end with ``ROLLBACK_DONE``. A rollback stopped by a
       failed record, refused or abandoned is not counted
   * - 6
     - Lines written back by rollbacks and restores, including the
       write-backs of an abandoned rollback
   * - 7
     - Corrected ECC errors
   * - 8
     - Uncorrectable ECC errors
   * - 9
     - Intervals dropped by the ring wrap
   * - 10
     - Error-line events
   * - 11
     - Lines forwarded to MRAM, counted when the line's MRAM burst is
       started, also when it later gets an error response or the
       checkpoint is aborted
   * - 12
     - Lines copied to MRAM by the copier, counted at their OKAY MRAM B
       response, also when the checkpoint is later aborted
   * - 13
     - Redo checkpoints committed
   * - 14
     - ``REDO_ABORT`` events that end a checkpoint in progress (not
       detail 7, nor a merge or apply write error)
   * - 15
     - Free-ring lines skipped

7 Reset and special states
==========================

7.1 Reset
---------

``i_rst_n`` resets the whole block. While it is low every valid and ready
output is low, ``o_quiesce_req`` and ``o_irq`` are low, and the registers take
their reset values. The AXI peers must be reset with the block, because
transactions in flight across a reset are lost. DRAM and MRAM contents are not
touched. After reset the engine is disabled and holds no checkpoint.

In the first cycle after reset ends, an APB access completes normally. The
L2 slave and the hint port accept nothing until the internal RAMs are
initialized, at most 256 cycles after reset. Writes accepted then pass to
DRAM unlogged, because the engine is disabled.

7.2 Stop
--------

Writing ``CTRL.ENABLE`` = 0 stops logging at once. Writes already decided
finish normally, and the retained intervals are discarded.

In builds with ``REDO_EN`` = 1 a stop also abandons the redo checkpoint in
progress, a base apply in progress and the forwarding window. The engine
issues no new MRAM burst after the stop, waits for the responses of every
burst in flight, and then leaves the MRAM port idle. From the third cycle
after the access phase of the APB write of ``CTRL.ENABLE`` = 0, no new MRAM
AW or AR is raised, except for a burst requested earlier that still waits for
its turn at the MRAM port. A superblock whose write was issued before the
stop completes, and its ``REDO_COMMIT`` is logged. No other superblock is
written, so the newest committed checkpoint stays a recovery point, and no
``REDO_ABORT`` is logged for the abandoned checkpoint. ``REDO_STATUS`` bits [11:6] stay high
until the MRAM responses are in, and a start written before they fall is
refused with ``BUSY``.

7.3 Freeze
----------

While frozen, the quiesce request stays high in ``CHECKPOINT`` mode with no
advance. ``CMD.UNFREEZE`` drops it, again with no advance. A freeze that
arrives during a checkpoint quiesce holds that quiesce with no advance.
After ``CMD.UNFREEZE`` the request falls and a new checkpoint quiesce
follows.

8 Aborts and errors
===================

Each abort affects only its own interval and is reported by an event and an
interrupt.

.. list-table::
   :header-rows: 1

   * - Cause
     - Effect
   * - Error response on an old-line read or a record write
     - Current interval aborted: no more records in it, depths reaching its
       start or earlier unavailable, a checkpoint is forced. Writes continue
       and are released unlogged. After a read error the record's position
       and sequence number stay unused. A record write error aborts the
       interval in which the undo-log writer is when its B response
       arrives. That is the record's own interval until the writer has
       taken every record decided before the advance, and the next one
       after that. An error in an interval already aborted aborts nothing
       more. Either way no depth then reaches the record's interval.
       Event ``UNDO_AXI_ERR``, for the first error of
       an interval only. A read error on a line that is being forwarded also
       aborts the redo checkpoint in progress (10.8)
   * - Error response on an old-line read whose data is discarded (the line
       was already logged, or the write is released with no record)
     - Nothing is aborted, no ring position or sequence number is used or
       skipped, and no interrupt is raised. Event ``UNDO_AXI_ERR`` with
       detail 2 and the line address
   * - Ring overflow (the current interval alone fills the ring)
     - As above, event ``RING_OVERFLOW``
   * - Ring wrap into the oldest retained interval
     - That interval is dropped, event ``CKPT_DROPPED``. The drop is judged
       when the record is written, against the segments retained then, also
       for a record decided before a stop or an advance. A record of the old
       interval written after an advance is judged against the segments held
       before that advance, and it can therefore drop the segment that the
       advance releases
   * - Error response or CRC failure on a trie sector read, an error
       response on a trie write, or an uncorrectable error in the node cache
     - Trie lost: the current interval is aborted and a checkpoint that is
       also a redo boundary is forced (10.8). ``STATUS.TRACKING_LOST`` is
       high until that boundary. Event ``TRIE_LOST``. An error on a trie
       read or write issued before the last start, before the formatting
       that follows a restore, or before the recovery of a lost trie (10.8)
       loses nothing, because the trie it served is no longer in use
   * - Uncorrectable error in the write data buffer
     - That beat is written with no strobes and the write gets SLVERR
   * - Uncorrectable error in the filter
     - Counted as a miss, so the trie decides
   * - Region guard
     - An engine write outside its own area is not issued. Event
       ``GUARD_BLOCK``

9 Performance
=============

The targets below are measured by the top-level tests with the DRAM model
at a fixed latency and random backpressure off.

.. list-table::
   :header-rows: 1

   * - Target
     - Value
     - Measurement
   * - Added write latency, line already logged
     - At most 2 cycles
     - AW handshake to B handshake at the slave, minus the same write on a
       direct connection to the same DRAM model
   * - Logged-write throughput
     - One line every 4 cycles
     - Back-to-back full-line writes
   * - First writes
     - One line every 12 cycles at DRAM latency 40
     - Every write a first write, on sequential lines and on a new page per
       write
   * - Undo replay
     - One line every 10 cycles
     - Lines restored per cycle during replay, at a fixed DRAM latency of
       10 cycles (test ``rollback_basic``)

Background traffic is the slot formatter, the walker write-backs that no
walk waits for, and the DRAM reads of the redo copier and committer. It uses
the cycles that the write path leaves free. Background writes are waited for
only while a redo boundary is postponed (section 3.5) and while a start or a
restore formats the build slots. In those periods a background write burst
that has waited long enough is taken as write-path traffic, and the wait
then starts again. At all other times background writes take only free
cycles and cost the write path nothing. Background reads are always waited
for by the checkpoint in progress, so a read that has waited long enough is
taken as write-path traffic at any time. The bounds below hold for any legal
L2 traffic. Cycles in which the DRAM holds ``AWREADY``, ``WREADY`` or
``ARREADY`` low are not counted.

.. list-table::
   :header-rows: 1

   * - Background request
     - Taken as write-path traffic after
     - Longest wait
     - Share taken as write-path traffic
   * - Write burst of at most 2 beats (formatter or write-back), while a
       redo boundary, a start or a restore waits
     - 16 cycles
     - 28 cycles
     - 2 W beats in 16 cycles
   * - Read of B beats
     - 16 x max(B, 2) cycles
     - 16 x max(B, 2) + 8 cycles
     - 1 R beat in 16 cycles

The formatter and the write-backs share one wait, and a formatter burst goes
first, so together they take at most 2 W beats in 16 cycles (12.5 %). The
longest wait of a write-back counts only the cycles in which no formatter
burst waits. A write that meets such a burst at the DRAM port waits for its 2 beats. The
copier and the committer share one read share. Besides it, background reads
that leave at most 8 background beats outstanding receive 2 of every 12
read beats while reads of both kinds wait.

10 Redo checkpoints
===================

10.1 Operation
--------------

Redo checkpoints exist in builds with ``REDO_EN`` = 1. Redo interval g
(``GEN`` = g) builds trie T(g) in the current build slot. Every line that is
logged in interval g, and every line folded into T(g) (10.8), is a valid
entry of T(g). At the redo boundary into g+1, T(g) becomes the previous trie
and a checkpoint of T(g) starts. It holds every line of T(g) with its
contents at that boundary, and it proceeds as follows:

1. Forwarding. From the first write decision of generation g+1 until the
   copier has finished T(g), a first write (or hint) in g+1 to a line that
   is valid in T(g) with pointer 0 takes a pool line from the free list. The
   pointer is written into T(g), and the old line is written to that pool
   line and its tag, besides the undo record. The write is released only
   after the record's B response, as for every first write. The forward's
   MRAM writes need not be complete when the write is released.
2. Copying. After ``floor(REDO_RATIO / 2)`` undo advances of g+1 (at once
   for a ratio of 1) the copier walks T(g) in address order. For every
   valid entry with pointer 0 it claims the line, takes a pool line, reads
   the line from DRAM and writes it and its tag to MRAM. Entries that a
   forward has reached first are skipped. The forwarding window closes when
   the copier has finished.
3. Commit. When every pool line written for T(g) has its MRAM B response,
   T(g) is copied from its build slot to a free arena (10.5), and a
   superblock that appends T(g) to the chain is written (10.6). Event
   ``REDO_COMMIT`` and its interrupt follow the superblock's B response.

Every pool line of a committed checkpoint of T(g) holds the contents of its
line at the boundary into g+1, and no other pool line carries that line in
that checkpoint. A line written again in g+1 before being copied or
forwarded is forwarded with its old contents, so the copier never copies a
line that has changed since the boundary.

A slot retired at a redo boundary is formatted once no walker write-back
is open, in cycles that the write path leaves free. While the next redo
boundary is postponed, every write-back and formatter burst goes within
the bounds of section 9, so the slot is formatted within 3,584 x
``META_SLOT_PAGES`` cycles of the later of the first postponement and the
last write-back landing, under any L2 traffic. A boundary postponed only
for that format is taken at the first advance after it. Each DRAM read of the
checkpoint waits at most its bound of section 9, which is 72 cycles for a
line that the copier reads, 520 for a leaf and 1,032 for each of the two
reads of an interior node that the committer makes.

The chain in the newest superblock is the base image followed by up to four
committed checkpoints, oldest first. When a commit makes it five, the oldest
is applied to the base image (10.7). In builds with ``CONSOLIDATOR_EN`` = 1
the chain is kept short by the steps of 10.13 instead.

10.2 MRAM map
-------------

MRAM holds the areas below. Every base is a byte address and a multiple of
4 KB, and P is the number of protected lines (64 times the sum of the used
regions' ``PAGES``). No two areas may overlap, and none may pass the top of
the 30-bit space (6.3).

.. list-table::
   :header-rows: 1

   * - Area
     - Base
     - Size
   * - Superblock slots 0 and 1
     - 0x0000 and 0x1000
     - 8 KB in all; each superblock uses the first 256 bytes of its slot
   * - Base-image areas 0 and 1
     - ``MRAM_BASE_IMAGE`` and ``MRAM_BASE_IMAGE`` + P x 64
     - P x 64 bytes each. Protected line j (regions in order 0 to 3, lines in
       address order) is at offset j x 64
   * - Trie arenas 0 to 7
     - ``MRAM_ARENA_BASE`` + a x ``MRAM_ARENA_PAGES`` x 4 KB
     - ``MRAM_ARENA_PAGES`` pages each
   * - Free-list ring
     - ``MRAM_RING_BASE``
     - ``MRAM_RING_PAGES`` pages of 64 ring lines
   * - Data-line pool
     - ``MRAM_POOL_BASE``
     - ``MRAM_POOL_LINES`` lines; pool line p is at p x 64, and line 0 is
       never used
   * - Line tags
     - ``MRAM_TAG_BASE``
     - (``MRAM_POOL_LINES`` + 2P) x 16 bytes. The tag of pool line p is at
       p x 16, and that of base line j of area a at
       (``MRAM_POOL_LINES`` + a x P + j) x 16

10.3 Formats
------------

Every CRC in this section is the CRC-32C of section 5.1.1, taken over the
bytes named, in address order, with the CRC field itself read as zero.

10.3.1 Line tag
~~~~~~~~~~~~~~~

Each pool line and base-image line has a 16-byte tag. Its CRC is taken over
the 64 bytes of the line followed by the 16 tag bytes.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [29:0]
     - Line address of the data (PA[35:6])
   * - [31:30]
     - Zero
   * - [55:32]
     - Pool pointer p of the tagged line (0 for a base-image line)
   * - [95:56]
     - Zero
   * - [127:96]
     - CRC

10.3.2 Free-ring line
~~~~~~~~~~~~~~~~~~~~~

A ring line holds sixteen 32-bit words. Words 0 to 14 each hold a pool
pointer in bits [23:0] with bits [31:24] zero, and a word of zero is an
unused place. Word 15 is the CRC over bytes 0 to 63. Ring line k of the ring
is at ``MRAM_RING_BASE`` + k x 64, and place s of it (0 to 14) is ring
position (k, s).

10.3.3 Arena node
~~~~~~~~~~~~~~~~~

An arena is laid out as a build slot (5.2): interior node n at n x 1024 and
leaf n at ``META_INT_NODES`` x 1024 + n x 512, each copied sector for sector
with its sector CRC. After the slot image, at offset ``META_SLOT_PAGES`` x
4 KB, is an array of 16-byte node headers: interior node n at n x 16 and
leaf n at (``META_INT_NODES`` + n) x 16. The header CRC is taken over the
node's bytes (1024 or 512) followed by the 16 header bytes.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [1:0]
     - Level: 0 leaf, 1 level 2 (PA[19:12]), 2 level 1 (PA[27:20]), 3 root
   * - [7:2]
     - Zero
   * - [31:8]
     - Prefix PA[35:12] that the node covers, with the bits below its level
       zero (all zero for the root)
   * - [55:32]
     - Node number in its pool
   * - [63:56]
     - Zero
   * - [79:64]
     - Generation g of the trie
   * - [95:80]
     - Zero
   * - [127:96]
     - CRC

In a committed arena every valid leaf entry has a pointer from 1 to
``MRAM_POOL_LINES`` - 1, and every interior entry that is not zero is below
the trie's node count for its pool.

10.3.4 Superblock
~~~~~~~~~~~~~~~~~

A superblock is 256 bytes, written as one 16-beat burst. Its CRC is taken
over the 256 bytes.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [63:0]
     - Sequence number
   * - 0
     - [95:64], [103:96]
     - Magic 0x464A5342, version 1
   * - 1
     - [31:0], [63:32], [95:64]
     - Free-list head, tail and limit, each a ring position: [3:0] place,
       [30:4] ring line, [31] lap (flips at each wrap of the ring)
   * - 2, 3
     - [47:0], [95:48]
     - Regions 0 and 1 (beat 2), 2 and 3 (beat 3): [23:0] ``PAGES``,
       [47:24] base page
   * - 4
     - [0], [1]
     - Base image valid, base-image area in use
   * - 4
     - [2], [5:3]
     - Apply mark, and the chain entry being applied
   * - 4
     - [8:6]
     - Chain length, 0 to 6
   * - 4
     - [31:16]
     - Base generation: the base image holds memory at the boundary that
       ends this generation
   * - 4
     - [39:32], [47:40]
     - Seconds merged into the current minute and minutes merged into the
       current hour (10.13), or 0 when there is no such entry
   * - 5 to 10
     - [127:0]
     - Chain entries 0 (oldest) to 5
   * - 15
     - [127:96]
     - CRC

A chain entry has the fields below.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - Valid (entries below the chain length)
   * - [2:1]
     - Level: 0 second, 1 minute, 2 hour
   * - [3]
     - Full: the trie holds every protected line
   * - [6:4]
     - Arena
   * - [31:16], [47:32]
     - First and last generation merged into the trie (both g for a second
       checkpoint of T(g))
   * - [71:48], [95:72]
     - Interior node count and leaf count of the trie (one past the highest
       node number used)

Other bits of every beat are zero. A superblock is valid when its CRC,
magic and version match and its fields are in range. The valid superblock
with the higher sequence number is the current one.

10.4 Start
----------

In a redo build the start (3.1) also runs the steps below before
``STATUS.ENABLED`` is set.

1. Both superblock slots are read. S is the highest sequence number of a
   valid one, or 0 if neither is valid.
2. The free-list ring is written with the pointers 1 to ``MRAM_POOL_LINES``
   - 1 in order, fifteen to a ring line, the unused places of the last line
   zero. The head is (0, 0) and the tail and limit are the place after the
   last pointer.
3. A superblock with an empty chain, the base image not valid and the new
   free list is written with sequence S + 1 to the slot that does not hold
   superblock S (slot 1 when neither is valid), and the same with sequence
   S + 2 to the other slot. Both must complete without
   error, otherwise the start fails (event ``REDO_ABORT``, detail 7) and
   ``CTRL.ENABLE`` returns to 0.

The new current trie then has every protected line folded into it (10.8),
so its checkpoint is marked full. Until that checkpoint is committed no
recovery point exists. The first redo boundary after a start waits until
this capture is finished (3.5).

10.5 Commit order
-----------------

The committer takes the lowest free arena and copies T(g) into it in
post-order. Below each interior node the child subtrees are copied in
address order, followed by the node itself, so every node is written after
all of its children and the root is written last. A leaf is read from the
build slot once and an interior node twice, once to find its children and
once to copy it. Every sector is checked against its sector CRC, every valid
leaf entry must have a pointer inside the pool, every interior entry that is
not zero must be below the trie's node count for its pool, and the node and
then its header are written to the arena. When every arena write has its B
response, the superblock is written. A check that fails, or an error
response, aborts the checkpoint (10.8).

Superblock k (sequence number k) is written to the slot that does not hold
superblock k - 1, except after a superblock write that got an error response
(below). Slots therefore alternate across commits, starts and restores. It records the chain
with T(g) appended, and the free list as it stands after the return of every
line freed by it. Before it is written, a partly filled tail ring line is
written with its unused places zero, so every place before the tail is in
MRAM. Later returns fill the same ring line and write it whole again.

A superblock write with an error response is treated as possibly written,
because the data may have landed. The next superblock takes the next
sequence number and is written to the same slot, and it is issued at once
with the same contents. The chain state is kept as if the write had
succeeded. Event ``REDO_ABORT`` (detail 7) is logged for each such error.

After three consecutive errors no further superblock is issued until the
next commit or the next redo boundary, whichever comes first. The commit, or
the first superblock needed after that boundary, again uses that slot.
Meanwhile a drop (10.8) and every consolidation step other than an hour
apply (10.13) still run, and each takes effect in the chain without its
superblock. The next superblock written records their result. A base apply
(10.7), an hour apply included, waits until the stop has ended and does not
hold the redo boundary meanwhile.

10.6 Free list
--------------

Pool lines are taken at the head and returned at the tail. The allocator
reads ring lines ahead of the head, checks each line's CRC and each word for
a pointer from 1 to ``MRAM_POOL_LINES`` - 1. A ring line that fails its CRC
or holds a pointer out of range is skipped whole, its pointers are lost to
the pool, and event ``RING_LINE_BAD`` (address = ring line) is logged.
Unused places are skipped.

The limit is the tail recorded by the older of the two slots' newest
superblocks that completed without error, so a line returned before
superblock k becomes allocatable only once superblocks k and k+1, or later
ones, have completed in both slots. The allocator never passes the limit,
and meeting it while a line is needed is exhaustion (10.8). An arena left
by a superblock follows the same rule. The limit does not move while
superblocks are stopped after write errors (10.5). The head that a
superblock records is the position after the last pointer taken for a
committed checkpoint, and an aborted checkpoint returns the head to it,
which returns every line taken for it.

A checkpoint aborted for exhaustion has had every ring line read from the
committed head up to the limit, so the count U of pointers taken for it is
the number of usable places before that limit, L0. Ring lines skipped whole
are not among them. The usable places of the recovery that follows (10.8)
are U plus every place from L0 to the current tail. Lines returned at the
tail, including those returned before the abort that still lie beyond the
limit, count as usable at once, because the recovery publishes them.

10.7 Base apply
---------------

A commit that makes the chain five entries long is followed by an apply of
entry 0:

1. A superblock with the apply mark set on entry 0 is written.
2. Every protected line j is copied in order into base line j of the area
   not in use: from the pool line that entry 0 points to if it holds the
   line, otherwise from base line j of the area in use. Every source line's
   tag is checked (CRC, line address and pointer) before it is copied, and
   the new tag is written with it.
3. Every pool line of entry 0 is returned at the tail, and a superblock is
   written with the other area in use, the base valid, the base generation
   set to entry 0's last generation, entry 0 removed and the mark cleared.

The area that was in use is not written again before the superblock after
this one has completed, because an older superblock may still use it. A
source line that fails its check is folded into the current trie so that
the next checkpoint takes it again, event ``POINT_LOST`` (detail 1, line
address) is logged, and the apply goes on. An error response on the read of
a source line or of a node of entry 0 counts as a failed check, so every
line below a failed node is folded as well, and step 3, which reads the
nodes again, returns no pointer below a node that fails there. Step 2 treats
a marked root (10.13.1) as a failed node, while step 3 reads below it, so
the lines of such an entry are folded and its pointers are returned. The
chain is never such that the base image is not valid and entry 0 is not
full.

An error response on an MRAM write during an apply leaves the marked
superblock current and stops the redo path until the next start (event
``REDO_ABORT``, detail 1), because the lines already returned at the tail
cannot be taken back while entry 0 still uses them. Undo logging goes on.

10.8 Aborts, folds and lost tries
---------------------------------

A fold sets every line of a trie as a valid folded entry of the current
trie where the current trie has no valid entry for it, so the next
checkpoint copies it again. A full capture folds every protected line. A
node of the folded trie that fails its sector CRC or cannot be read turns
the fold into a full capture.

The redo checkpoint in progress is aborted by the causes below. Each abort
logs ``REDO_ABORT`` with the cause as detail and raises interrupt
``REDO_ABORT``, waits for every MRAM B response of the checkpoint, returns
the free-list head to the committed head, closes the forwarding window,
folds T(g) into the current trie and then ends the current redo interval at
the next undo boundary, which waits until the fold is finished.

No pool line of the aborted checkpoint is written or taken after the head is
returned. A forward whose decision has not reached the undo-log writer by
then is not made, even if it had already taken a pool line, and it takes
none afterwards. A copier claim still open at that point fails.

.. list-table::
   :header-rows: 1

   * - Detail
     - Cause
     - Further effect
   * - 1
     - Error response on an MRAM write of the checkpoint, or on the old-line
       read of a line forwarded to it
     - 
   * - 2
     - Free-list exhaustion
     - Exhaustion recovery (below)
   * - 3
     - A sector CRC, pointer or node-count check failed during commit
     - The fold is a full capture
   * - 4
     - Overrun: the next redo boundary came due with T(g) not committed
       (7-bit stamp at 127, 3.5)
     - 
   * - 5
     - An undo rollback crossing the boundary into g+1 (3.6)
     - 
   * - 6
     - Lost trie
     - No fold; the new trie takes a full capture
   * - 7
     - Error response on a superblock write
     - 10.5; no fold

The exhaustion recovery runs after the fold of an abort with detail 2, in
the steps below. The usable places are counted as in 10.6.

1. While the chain is not empty and fewer than P usable places lie before
   the tail, entry 0 is applied (10.7) and removed. Each such apply logs
   ``POINT_LOST`` (detail 2).
2. If the tail then lies beyond the limit, one superblock with the
   unchanged chain and the current tail is written to both slots. Both
   copies are the same apart from the sequence number. The limit moves to
   the tail, so the returned lines can be taken without waiting for a
   commit.

The next redo boundary waits until both steps are done. While superblocks
are stopped after write errors (10.5), the recovery instead waits for the
next redo boundary and does not hold it. When the chain runs empty before P
usable places are reached, the recovery ends after step 2. The next
checkpoint can then be aborted for exhaustion again, and its recovery counts
afresh.

A forwarded line whose old-line read gets an error response cannot reach
the pool line that its write took, so the checkpoint is aborted with detail
1, whether or not the write has an undo record. A first write or hint to a
line that is valid in T(g) with pointer 0 is forwarded when it is decided
before the copier starts on T(g) and its allocation does not meet
exhaustion. It is not forwarded when the copier has claimed the line first
or the forwarding window has closed, so its read error then leaves the
checkpoint alone. While the copier walks T(g) either may reach the line
first (10.10), so either outcome is allowed: the checkpoint is aborted with
detail 1, or it goes on with the line copied by the copier.

A lost trie (section 8) forces a checkpoint that is also a redo boundary.
The interval in which it is lost is aborted as in section 8, the
checkpoint in progress is aborted, the new trie starts in a formatted slot
with a full capture, the filter is cleared, and undo logging goes on from
the new interval. ``STATUS.TRACKING_LOST`` is high from the loss to that
boundary.

An undo rollback whose target lies before the current redo boundary first
aborts a checkpoint of T(g) in progress, or, if T(g) is committed, writes a
superblock that drops it from the chain to both slots. Replay starts only
after those B responses, and T(g) is folded into the current trie after the
replay. Its pool lines are returned at the tail with that fold, and a
superblock with the same chain is then written to both slots, from which
they are free. When a restore or a lost trie comes before that fold, the
committer returns them instead from the committed arena of the dropped
entry, in the same way as the entries beyond a restored prefix (10.12). No
rollback reaches before the previous redo boundary (3.6), so every other
committed entry ends at a boundary no later than the start of the target
interval, and its recovery point still matches memory as it was at that
boundary.

After a rollback that aborts or drops T(g), the forced redo boundary is the
first advance after the rollback's own.

10.9 Power loss
---------------

A power loss is a reset with DRAM contents lost and MRAM contents kept.
MRAM then holds what the table below gives. In every case one of the two
slots decodes to a chain whose every trie, pool line and base line passes
its checks.

.. list-table::
   :header-rows: 1

   * - Loss during
     - Left in MRAM
   * - Forwarding, copying or arena writes of T(g)
     - Both superblocks as before. Lines and arenas written are not yet
       referenced by any superblock
   * - The superblock write of T(g)
     - The other slot's superblock is valid and current if the write did
       not complete; otherwise the new one is current
   * - A base apply, step 2
     - The marked superblock is current. The area in use and the chain are
       intact, and the other area is partly written
   * - Returning lines at the tail
     - The returned lines are beyond the limit of both superblocks
   * - The start's superblock writes
     - The slot written first holds an empty chain; the other holds either
       the new empty chain or the old superblock, which no longer has a
       valid free list behind it. Software must run a start again

10.10 Meeting requests
----------------------

The table below gives the outcome wherever requests of the redo path meet on
one line, trie entry, MRAM line or superblock.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - First write and copier, same line of T(g)
     - Whichever reaches the trie walker first takes the pool line. A write
       that arrives while the copier holds its line claim waits until the
       copier's DRAM read data is buffered. The pool line always holds the
       contents at the boundary
   * - Two first writes in g+1, same line
     - The first forwards; the second is not a first write
   * - Write in g+1 to a line not valid in T(g)
     - No forward; the line is logged in T(g+1) only
   * - Fold and write, same line of the current trie
     - If the write's entry is valid first, the fold leaves it. If the fold
       is first, the write finds a folded entry, is logged and sets its stamp
   * - Forward and abort
     - A forward whose allocation meets exhaustion is not made, and its
       write is logged normally
   * - Two superblocks
     - Written one at a time, each after the previous one's B response
   * - Pool line returned and allocated
     - A returned line is allocated only after the limit passes it (10.6)
   * - Base apply and commit
     - Run one at a time. The next redo boundary waits for an apply in
       progress
   * - Rollback and checkpoint of T(g)
     - 10.8

10.11 Recovery points
---------------------

A superblock with chain entries 0 to L-1 gives the recovery points below.
Prefix i (0 to L) is the base image followed by entries 0 to i-1 applied
oldest first, where applying an entry writes each of its lines' pool lines.
Prefix i is a recovery point when the base image is valid or i is at least
1 and some entry below i is full. It restores memory as it was at the redo
boundary that ends the last generation of entry i-1 (or the base
generation for prefix 0), that is at the advance at which ``GEN`` became that
generation plus one.

10.12 Restore
-------------

A restore writes the protected regions back to one recovery point (10.11)
from MRAM. It is started by ``CMD.RESTORE`` with ``POSITION`` p, by the REDO
policy of an error class with its ``DEPTH`` field as p, and by a record that
fails its check during an undo rollback in a redo build (p = 0). p = 0 asks
for the newest recovery point of a superblock and p = k for the one k
entries shorter. A restore runs under a ``ROLLBACK`` quiesce once every
accepted write and every MRAM write has completed. Written while
``CTRL.ENABLE`` is 0, for example after a power loss, ``CMD.RESTORE`` first
runs the programming checks of 6.3 and leaves the engine enabled. A start
(3.1) without the steps of 10.4 follows the checks, so MRAM keeps its
superblocks, and the restore begins when that start has finished. A REDO
policy while ``CTRL.ENABLE`` is 0 is refused with ``ROLLBACK_REFUSED``
(detail 1). In builds with ``REDO_EN`` = 0, ``CMD.RESTORE`` returns
``NOT_BUILT`` and the REDO policy is refused with detail 4.

The validate pass writes nothing. Both slots are read, and a superblock is
taken further only when it is valid (10.3.4), its levels and counts can
occur under 10.13 and its regions equal the programmed regions. Levels and
counts can occur when the levels do not rise from the oldest entry to the
newest, there are at most two hour and two minute entries, a count that is
not zero has an entry of its level, and a level with two entries has a
count that is not zero. Its chain entries are then checked oldest first. An
entry passes when every node reachable from its root has a header whose
CRC matches and whose level, prefix and generation agree with its place in
the trie and the entry (generation from the entry's first to its last), every
child number is below the entry's node count, and every valid leaf entry
points to a pool line whose tag passes (CRC, line address equal to the
entry's line, pointer equal to p). A node or tag whose read gets an error
response fails. If the base image is valid, the tag of
every base line of the area in use must pass as well, or the superblock
gives no recovery point. The valid prefix of a superblock ends before its
first entry that fails. In each superblock the recovery point that p selects
within the valid prefix is taken, and of the two the one ending at the later
redo boundary (higher last generation, then higher sequence number) is
chosen. The other one, if it exists, is reported with event
``RESTORE_OTHER``. If neither superblock gives a recovery point, the restore
fails with ``RESTORE_FAILED`` and DRAM is not written.

The apply pass copies the base image of the area in use, if valid, line j
to protected line j, and then writes every valid leaf entry of each chosen
trie, oldest first, from its pool line to its line. Several MRAM reads are
outstanding at any time. A line read again in this pass is checked against
its tag again, and a failure there ends the restore with
``RESTORE_FAILED`` (detail 2) after the lines written so far. Then a
superblock holding the chosen prefix and the chosen superblock's free list is
written twice, first with sequence number S + 1 to the slot that does not
hold the chosen superblock and then with S + 2 to the chosen superblock's
slot, where S is the higher sequence number of the valid superblocks. The
chosen superblock stays intact until a copy of the prefix is written, and
superblock writes keep alternating between the two slots.
Its seconds count is the chosen superblock's when the prefix holds every
minute entry of the chosen chain, and its minutes count when the prefix
holds every hour entry. Otherwise the count is 0, because a remaining entry
of that level is a previous one.
``RESTORE_DONE`` (detail: prefix length, address: chosen sequence number)
is logged when the second write has completed. The build slots are then
formatted, the undo ring and the filter are cleared, and a new redo
generation starts with an empty current trie. Interrupt ``RESTORE_DONE``
ends the restore, and the quiesce is released. The advance of that release
begins the new generation, so after it ``STATUS.STAMP`` reads 0 and
``STATUS.RETAINED`` reads 1. The new ``GEN`` is one more than the larger of
``GEN`` before the release and the last generation of the chosen prefix (its
base generation for prefix 0), so generations in MRAM keep rising across a
power loss. Every line written counts in counter 6.

Once the second write has completed, no superblock refers to the entries of
the chosen superblock beyond the chosen prefix, including those that failed
the validate pass. When the restore has ended, the committer walks each of
these entries, oldest first, and returns at the tail the pool line of every
valid leaf entry. Pointers that are 0 or lie outside the pool, and those
under a node that fails the checks of 10.13.1, are not returned. A marked
root (10.13.1) does not fail here, so the pointers below it are returned.
The committer then writes a superblock with the restored chain and the new
tail to both slots, with sequence numbers S + 3 and S + 4 (10.5), and logs
no event for them. These two superblocks have the apply mark clear. The returned
lines are allocatable from then on, and the arenas of those entries are free.
A later restore, good or failed, that begins before the first of these
superblocks is taken returns every such entry again from the tail that the
committer resumes with, after the entries beyond its own prefix, except an
entry that its restored chain holds again.
With no entry beyond the prefix nothing is returned and these two superblocks
are not written. An apply whose mark the restore kept is run again from step 1
of 10.7 at the redo boundary that ends the generation begun by the release,
after the returns above and before the trie of that generation is copied or
any consolidation step runs.

A restore that fails raises ``RESTORE_FAILED`` and releases the quiesce.
The undo ring, the build slots and the filter are then left as they were,
and no superblock is written. An error response on a superblock write
(detail 3) or on a DRAM write (detail 4) also ends the restore. After a
failed restore that was started while ``CTRL.ENABLE`` was 0, redo
checkpoints need a new start. After one started while ``CTRL.ENABLE`` was
1, checkpoints go on from the chain, head and tail of the newest superblock
that the committer took, also when its write failed (10.5), so
``REDO_STATUS`` and ``REDO_GEN`` read as before the restore, and the next
checkpoint is a full capture. Every return made after that superblock is
made again from its tail. The places before the tail are read back from its
ring line first, and a line that fails its check is written again with zeros
there, so its pointers are lost as in 10.6.

The last result is held in ``RESTORE_STATUS`` and ``RESTORE_SEQ_LO/HI``
until the next restore begins. Entries of the chosen superblock from
``VALID`` to ``CHAIN`` - 1 failed a check of the validate pass, and those
from ``PREFIX`` to ``VALID`` - 1 were dropped because of p.

A restore that chooses a superblock with its apply mark set keeps the mark
when the marked entry lies in the chosen prefix, and the apply is run again.
Otherwise the mark is cleared. ``RESTORE_OTHER`` follows the validate pass,
and the lines written count in counter 6 also when the apply pass then
fails.

A REDO request during an undo rollback, from the rollback's quiesce up to
the end of its replay, abandons the rollback, logs ``ROLLBACK_ABANDON`` and
runs the restore under the same quiesce. A REDO request taken after the
replay has ended waits and is served after the release. A record
that fails its check during an undo rollback in a redo build logs
``RECORD_BAD`` and ``ROLLBACK_ESCALATE`` and raises ``ROLLBACK_FAILED`` as in
3.6, and the restore with p = 0 follows before the quiesce is released.

An error event during a restore is logged. A REDO request with a larger p
abandons the restore and starts it again from the validate pass. Once the
restore engine has finished, after the second superblock write has
completed or the restore has failed, a larger p no longer restarts it. A
larger p taken shortly before, whose abandon reaches the engine only after
it has finished, waits as well, and the restore ends with the engine's
result. Any other request waits for the restore to end. Waiting requests are merged
into one, a REDO request before an UNDO request and then the larger value,
which is served after the release. An UNDO request served then is refused with
detail 1, because the restore has emptied the ring.

10.13 Consolidation
-------------------

In builds with ``CONSOLIDATOR_EN`` = 1 the chain holds, oldest first, at
most a previous and a current hour (level 2), a previous and a current
minute (level 1), a previous second and the newest second (level 0), so it
never has more than ``CHAIN_MAX`` = 6 entries. Of two entries of one level
the newer is the current one. A level has a current entry exactly when its
count in superblock beat 4 is not zero. ``MINUTE_RATIO`` and
``HOUR_RATIO``, the two fields of ``CONSOL_RATIO`` (6.2), give the seconds
in a minute and the minutes in an hour, each from 1 to 255. Both reset to 2,
so that every step below is reached within a few commits of a short test.
In builds without the consolidator the register still holds and reads back
what was written, as the MRAM layout registers do in builds with
``REDO_EN`` = 0, and its fields are not checked at the start.

After the superblock of each commit has completed, the committer takes the
first step below that applies, runs it and writes one superblock that
replaces its inputs by its result. This is repeated until no step applies,
and the next commit waits for it.

1. A previous second exists. It is merged into the current minute, or it
   becomes the current minute if there is none. The seconds count
   increases by one.
2. The current minute holds ``MINUTE_RATIO`` seconds. An older previous
   minute is merged into the current hour, or becomes the current hour if
   there is none, and the minutes count increases by one. The current
   minute becomes the previous minute and the seconds count returns to 0.
3. The current hour holds ``HOUR_RATIO`` minutes. An older previous hour is
   applied to the base image (10.7), the current hour becomes the previous
   hour and the minutes count returns to 0.

The newest second is never an input, so a rollback that drops T(g) (10.8)
always finds it as an entry of its own.

10.13.1 Merge
~~~~~~~~~~~~~

A merge of an older trie A into a newer trie B walks both arenas in address
order and writes their union to the lowest free arena in the format of
10.3.3. Leaves are written first and the root last, each interior node after
all of its children. The root is interior node 0, the other interior nodes
are numbered from 1 in the order they are written, and leaves from 1 in
address order. Every node header carries B's last generation. The result
entry has the level of its place in the chain, A's first generation, B's
last generation, the node counts of the result, and the full flag set when
either input is full.

A full input is read like any other, from its root through its interior
nodes to its leaves. Every node read is checked as in the base apply:
header CRC, level, prefix,
node number, a generation equal to the last generation of its entry, child
numbers below the entry's node counts, and an OKAY response. A valid leaf
entry whose pointer lies outside the pool, and every line of a leaf that
fails, are unknown on that side. The line kept from each input is read with
its tag and checked as in 10.7 (CRC, line address and pointer). Each line
has one of the outcomes below. A valid leaf entry with pointer 0 is a lost
mark (below).

.. list-table::
   :header-rows: 1

   * - Line in B
     - Line in A
     - Result
     - Returned at the tail
   * - Valid, tag passes
     - Any
     - B's pointer
     - A's pointer, if valid
   * - Lost mark
     - Any
     - Lost mark
     - A's pointer, if valid
   * - Unknown, or its tag fails
     - Any
     - Lost line
     - A's pointer, if valid, and B's, if its tag failed
   * - Not valid
     - Valid, tag passes
     - A's pointer
     - 
   * - Not valid
     - Lost mark
     - Lost mark
     - 
   * - Not valid
     - Unknown, or its tag fails
     - Lost line
     - A's pointer, if its tag failed
   * - Not valid
     - Not valid
     - Not in the result
     - 

A lost line is written as a lost mark: a valid entry with pointer 0 and the
folded flag and stamp zero. It is folded into the current trie so that the
next checkpoint takes it again, and event ``POINT_LOST`` (detail 1, line
address) is logged. Every other result entry has its folded flag and stamp
zero as well. A lost mark fails the restore's validate pass, so the recovery
points that include the merged entry are given up until a newer trie that
holds the line is merged over it. A base apply treats a lost mark as a bad
source line. A lost mark taken over from an input is not reported again.

An interior node that fails leaves its whole range unknown on that side.
Unless the node is in A and B is full, the root header of the result is
written with its CRC inverted. Such a root is called a marked root. Its
stored CRC is the bitwise inverse of the CRC computed over the node and its
header, and its level, prefix, node number and generation are those of a
root that passes. A marked root fails the validate pass of a restore (10.12)
and step 2 of a base apply (10.7), so the merged entry gives no recovery
point and a base apply of it folds every line. The readers that return or
keep pointers read the trie below a marked root as if the root passed, with
every other check unchanged. These readers are step 3 of a base apply, the
returns after a restore (10.12) and a merge that takes the entry as A or B.
In a merge, an input with a marked root counts as an input with a failed
node, so the result root is marked unless the marked input is A and B is
full. Whenever the result root is marked, the committer logs ``POINT_LOST``
(detail 3, address 0) and runs a full capture, whose checkpoint is full and
replaces the lost range when it is merged over the entry. Pointers under a
failed node, and pointers outside the pool, are not returned.

A merge whose own node buffers had an uncorrectable ECC error may have
written wrong pointers. Its root header is written with bit 0 of the correct
CRC inverted, which is neither the correct nor the marked value, so every
reader finds the root failed and returns nothing under it. The committer
logs ``POINT_LOST`` (detail 3) and runs a full capture as for a marked
result. Only a failed node or a marked root of an input gives a marked
result. A random corruption of a root header yields the marked value with a
probability of 2^-32, the same as for the correct value.

10.13.2 Errors and power loss
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A merge writes only to a free arena, and its returned lines lie beyond the
limit of both superblocks, so a power loss during a merge leaves the
previous superblock current with its chain intact. The superblock of a step
is written after every arena write of the merge has its B response. An
error response on an arena write is handled as during an apply (10.7). No
further superblock is written and the redo path stops until the next start
(``REDO_ABORT``, detail 1), because the returned lines cannot be taken back.
An error response on a read makes the node fail or the line lost.
