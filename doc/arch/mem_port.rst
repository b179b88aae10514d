.. ============================================================================
.. mem_port.rst : memory master port
.. ============================================================================

==================
Memory Master Port
==================

1 Design
========

``fj_mem_port`` joins up to four engine clients onto one AXI4 master. The DRAM
port uses ``ADDR_W`` = 36 and the MRAM port ``ADDR_W`` = 30. Every request
belongs to the write path or to the background. AW and AR serve the write
path first, round robin among its clients, and background requests take what
is left within the limits of section 3. A background read that has waited
too long is taken as write-path traffic for one burst (section 3.3). A
client that must escalate a background write offers it as write-path
traffic itself. The master ID is ``{client, iid}``,
with the client index in the top ``SRC_W`` (2) bits and the client's own
6-bit ID below, so ``M_ID_W`` is 8. Every burst is INCR with 16-byte beats
(``AWSIZE`` = ``ARSIZE`` = 3'd4).

The port is built from two modules. ``fj_mem_port_wr`` holds the region
guard, the AW select, the W order queue and the B routing with the guard
errors. ``fj_mem_port_rd`` holds the AR select, the read classes in flight,
the background read share and the R routing. Each holds its own copy of the
run flag that gates its valid and ready outputs for the first cycle after
reset, and ``fj_mem_port`` drives the response readies and connects the two.

The client on each master channel is chosen one cycle ahead and held in a
register, so a client input reaches the master only through the payload
multiplexer, and the input and output budgets of a unit port never add up
over arbitration logic. With nothing else waiting, the AW and AR selects rest
on client 0, the L2 path on the DRAM port. A request from client 0 then
reaches the master in the cycle it is raised, and every other client is
presented one cycle after it asks. The latencies are given below.

.. list-table:: Cycles from a client request to the master
   :header-rows: 1

   * - Case
     - Cycles
   * - Client 0, select at rest
     - 0
   * - Any other client, guarded or not, master idle
     - 1
   * - AR of client 0 whose AR was taken in the cycle before
     - 0
   * - AR of another client whose AR was taken in the cycle before
     - 1
   * - Client 0 raised in a cycle in which another client's request is taken,
       or for AR in the cycle after
     - 1
   * - Any client behind other requests
     - Its round-robin turn, then 1
   * - Background AR, master idle, also on client 0
     - 1
   * - Background AW, master idle and hold low for two cycles
     - 1

Each client marks the request it presents as write path or background with
``i_c_aw_bg[c]`` and ``i_c_ar_bg[c]``, held with the request, and
``i_bg_aw_hold`` is high while an L2 write may be in the fast path. The class
signals are listed below. On the MRAM port every class input is tied low, so
that port arbitrates plain round robin.

.. list-table:: Class signals
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_c_aw_bg``
     - in
     - ``N_CLIENTS``
     - The AW presented by client ``c`` is background
   * - ``i_c_ar_bg``
     - in
     - ``N_CLIENTS``
     - The AR presented by client ``c`` is background
   * - ``i_bg_aw_hold``
     - in
     - 1
     - No background AW may start
   * - ``o_c_aw_sel``
     - out
     - ``N_CLIENTS``
     - The AW select names client ``c`` (``aw_sel_r``)

2 Channels
==========

2.1 Write Address and Read Address
----------------------------------

``aw_sel_r`` names the client presented on the master AW. The master valid is
that client's ``i_c_aw_valid``, gated by the run flag, by room in the W-order
FIFO and, for a guarded client, by a guard result registered for the AW now
held (``aw_checked_r``). A background AW also needs the background check of
section 3.2 (``aw_bg_ok_r``). The select is updated as follows:

* while the AW is shown on the master and not taken, the select is locked,
  so the master valid and payload stay stable,
* while the selected client still asks with a write-path AW and is not
  taken, the select stays and its guard result is registered again,
* otherwise the next client after the current one in round-robin order with
  a write-path AW is selected with its guard result,
* with no write-path AW asking, a background AW that passes the check is
  selected in the same order, the current client last,
* with nothing eligible, the select returns to client 0.

``ar_sel_r`` is chosen in the same way without a guard, a due background
read first, and after a take with nothing else eligible it returns to
client 0. The request being taken on
the master is no candidate. The AR select is open, and the selected client
ready, only for a client selected with its own request (``ar_picked_r``) or
for a write-path request of client 0 at rest. The ready of clients 1 to 3 is
then ``ar_picked_r`` and ``i_m_arready`` of the selected client and depends
on no client input, so a client's AR valid and class never reach its own
ready. A background request raised at a select that rests waits one cycle, as
does the next AR of a client other than client 0.

A client is told its request was taken by ``o_c_aw_ready`` or
``o_c_ar_ready`` in the handshake cycle. Every client must hold its AW and AR
valid, payload and class until taken, because the select is chosen from the
requests of the cycle before. A background AW is the one exception. It is
only a request until the select names its client, and in any cycle in which
``o_c_aw_sel[c]`` is low the client may withdraw it or replace it with
another AW of either class. A client can thus put a write-path AW ahead of a
background one that the hold keeps back. No W beat of a background AW is
taken before it is shown on the master, which is never before
``o_c_aw_sel[c]`` is high. The select rests on client 0, so client 0 cannot
use this exception.

2.2 Write Data
--------------

A W-order FIFO of eight entries records the client of every accepted AW. W
beats are taken only from the client at its head until the beat with
``last``. When the FIFO is empty the client whose AW is currently shown on
the master may send W at once, to avoid a cycle of delay on the write path.
If that burst ends before its AW is taken, the AW is not queued, and
``early_done_r`` stops the client's next burst from following early. The W
owner is thus either the FIFO head or ``aw_sel_r``, both registers, so the W
data multiplexer is selected from flops only. A client must send the W beats
of every accepted AW without waiting for a later AW.

2.3 Responses
-------------

``o_m_bready`` and ``o_m_rready`` are high in every cycle outside reset. A B or
R beat goes to the client named by the top ``SRC_W`` bits of its ID in the
same cycle, on the shared ``o_c_b`` or ``o_c_r`` bus with the client ID
restored. Clients must always accept B and R.

3 Traffic Classes
=================

3.1 Read Channel
----------------

On the DRAM port the write-path reads are the interceptor reads, the
old-line reads, the walker's sector fills and the recovery reads. The copier,
committer, consolidator and base-apply reads are background. Because the DRAM
returns reads in order, a write-path read issued behind background reads
waits for their data, and the port therefore limits the background beats in
flight rather than only the order of the ARs.

The class of every master ID is stored in a 256-bit table when its AR is
taken and read back for each R beat, so reads of different IDs may return in
any order. A client must not have reads of both classes outstanding on one
ID. Two counters hold the write-path and background beats outstanding. R
beats are registered before they are counted, which delays each decrement by
one cycle and only overstates the counts. The rules are given below.

.. list-table:: Read rules
   :header-rows: 1

   * - Rule
     - Value
   * - Background beats outstanding after a background AR while a
       write-path read waits or is outstanding
     - At most 8 (``BG_READ_BEATS``)
   * - Background share of the read beats while both classes wait
     - At least 2 of every 12
   * - Background AR with no write-path read waiting or outstanding
     - No limit

The limit is checked when the select is made, with the AR on the master
counted as taken, because the select moves only once it is taken. A
write-path read therefore waits behind at most 8 background beats, unless it
arrives while background reads issued in a quiet period are still
returning.

The share is kept by a credit (``share_r``). It rises by the length of each
write-path burst taken while a background AR waits, saturating at 40, and
falls by five for each background beat taken, never below 0. While the
credit, counted with the AR on the master as taken, is 10 or more, a waiting
background AR that fits the limit is selected ahead of the write path. A
write-path run while background waits therefore ends within one burst after
10 beats, and background receives one beat for every five of the write path.

3.2 Write Channel
-----------------

AXI4 does not interleave write data, so a background burst on the W channel
delays any write behind it. A background AW must therefore be at most two
beats long (``AWLEN`` of 0 or 1), and it is selected only in a cycle in which
the following all hold:

* no write-path AW asks,
* no AW is on the master, and the W-order FIFO is empty or holds one
  background burst whose last beat is leaving,
* ``i_bg_aw_hold`` is low, and was low in the cycle before (``bg_hold_r``).

The selected AW is presented in the next cycle with the W-order FIFO empty,
so its client may send W at once, and it stays until taken, as AXI4
requires. The hold reaches only the select registers, so there is no
combinational path from ``i_bg_aw_hold`` to the master. A background client
must send the first beat of a burst with its AW and the second in the next
cycle. Background bursts can then follow each other every two cycles while
the L2 is quiet. Under a saturated write channel, background writes wait
until their client offers them as write-path traffic.

On the DRAM port the hold is the OR of the slave AW valid and the DRAM AW and
W valids of the interceptor. The background writers are the slot formatter
and the node cache write-back of the trie walker, which share client 2 and
use the exception of section 2.1 to let a write-back pass a formatter burst. An L2 AW taken at the slave in cycle *t* sends
its DRAM AW and first W beat in cycle *t* + 2 at the earliest. A background
AW presented in cycle *s* saw the hold low in *s* - 1 and *s* - 2, so every L2
write taken at the slave before *s* has already passed its DRAM AW. An L2
AW taken at the slave in *s* or later sends its first DRAM W beat in *s* + 2
at the earliest, after the two background beats of *s* and *s* + 1.

3.3 Background Read Age
-----------------------

Every client has an age on the read channel. It counts the cycles in which
the client offers a background AR and restarts when any AR of the client is
taken. A read of B beats is due once the age reaches 16 x max(B, 2) cycles
(``BG_BEAT_AGE`` per beat), and a due read is selected ahead of the write
path and without the read limit of section 3.1. Once it is taken the age
starts again, so background reads take at most 1 R beat in 16 cycles from a
write path that never pauses, and a read waits at most 16 x max(B, 2) + 8
cycles, not counting cycles in which the master AR is stalled. The age is a
register, the due compare is registered as well, and neither reaches a
client ready or a master output except through the select registers. On the
DRAM port the only background read client is the redo source (copier and
committer), whose reads the checkpoint in progress always waits for.

The write channel has no age. Its only background client on the DRAM port
is the trie, which knows when a redo boundary, a start or a restore waits
for its bursts and then offers them as write-path traffic (trie
architecture, section on the slot formatter). A background AW is therefore
taken only in the free cycles of section 3.2.

4 Region Guard
==============

Each client has an enable ``i_guard_en[c]`` and four windows
``i_guard_win[c][k]`` of ``region_t`` (base page, page count). A window with
zero pages is unused. With the guard enabled, a write is allowed only if its
page lies inside one window and the burst stays inside that page. Reads are
not guarded.

A blocked write is handled as follows:

* its AW is taken from the client in the first cycle it is selected with its
  guard result, and no master AW is issued,
* its W beats are taken in W order and dropped,
* after the last beat the client receives B with SLVERR and its own ID,
* ``o_guard_hit`` pulses the cycle after the AW is taken, with
  ``o_guard_client`` and ``o_guard_addr`` (the burst start address).

A master B response always has the shared B bus. A guard SLVERR waits for a
cycle without one, in a two-entry queue. The window check is registered in
every cycle in which a selected AW waits, and is frozen once the AW is shown
on the master, so a presented AW is not withdrawn if the windows change.

5 Reset
=======

Every valid and ready output, including ``o_m_bready`` and ``o_m_rready``, is
low during reset. They are gated by a flop that is set on the first clock
edge after reset, so no transfer takes place in the first cycle after reset.
A request held through reset is presented in the second cycle.

6 Assertions
============

The concurrent assertions, compiled with ``FJ_ASSERT``, are listed below.

.. list-table:: Assertions
   :header-rows: 1

   * - Name
     - Property
   * - ``a_aw_stable``, ``a_w_stable``, ``a_ar_stable``
     - Master valid held until ready, payload stable
   * - ``a_w_len``
     - Master ``wlast`` exactly on beat ``awlen`` of the matching AW
   * - ``a_aw_no_4k_cross``, ``a_ar_no_4k_cross``
     - No client burst crosses a 4 KB boundary
   * - ``a_client_aw_held``, ``a_client_ar_held``
     - A client AW or AR is held until taken, except a background AW in a
       cycle in which its client is not selected
   * - ``a_guard_checked``
     - No guarded AW is taken before its guard result is registered
   * - ``a_ready_out_of_reset``
     - Every valid and ready output low in the cycle after reset
   * - ``a_order_room``
     - No push into a full W-order FIFO
   * - ``a_bg_aw_len``
     - No client background AW longer than two beats
   * - ``a_bg_aw_hold``
     - A background AW starts only with the hold low in the two cycles
       before
   * - ``a_bg_aw_alone``
     - A background AW starts only with no write-path AW asking in the cycle
       before and with the W-order FIFO empty
   * - ``a_wp_aw_bound``
     - A client write-path AW waits at most 8 cycles, not counting cycles
       with the master AW stalled or the W-order FIFO full
   * - ``a_bg_ar_limit``
     - A background AR that is not due, started while write-path reads
       waited or were outstanding, leaves at most 8 background beats
       outstanding
   * - ``a_bg_ar_bound``
     - A background AR of B beats waits at most 16 x max(B, 2) + 8 cycles,
       not counting cycles with the master AR stalled
   * - ``a_read_count``, ``a_read_count_room``
     - Every R beat has a read of its class outstanding, and no count
       overflows
   * - ``a_client_aw_class_held``, ``a_client_ar_class_held``
     - A client holds the class of a request until it is taken, with the
       same exception

7 Verification
==============

The testbench ``dv/unit/mem_port/tb_mem_port.sv`` drives 120 writes and 120
reads on each of the four clients with random timing against an AXI slave
model with random ready. The slave checks every AW field, W beat, strobe and
``wlast`` against the client's plan, and the clients check B and R routing,
IDs, data and ``last``. Client 2 is guarded and about one write in five falls
outside its window. Each must give SLVERR, no master write and one guard
report. Half of client 2's writes are background bursts of one or two beats,
half of the reads of clients 0 and 3 are background, and the hold toggles in
runs of about eight cycles. A monitor counts the beats in flight per class
from the master handshakes and checks every background start against the
hold of the two cycles before, the write-path AWs, write data still owed
(none is allowed), the two-beat limit and the read limit. A background
read whose client has offered background reads for more than the due age
since its last take is counted as due and is exempt from the read limit.

A share phase then runs write-path reads of four beats on clients 0 and 1
against one-beat background reads on client 3, with the slave taking few
ARs. It checks that no more than 13 write-path beats are issued in a row
while background waits and that background receives at least 2 of every 12
beats. Directed checks cover the same-cycle path of client 0, the one-cycle
path of an unguarded AR and a guarded AW with its W beat, client 0 taken in
four consecutive cycles, two clients alternating with no idle master cycle,
B and R routing in the same cycle, outputs in reset, a request held
through reset, a background AR on client 0 at rest, a background AW
under the hold, behind a write-path AW and two cycles after the hold falls,
and a background AW under the hold that its client replaces with a
write-path AW, which must go out in the next cycle while the withdrawn AW
never reaches the master.

Two directed cases cover the background classes under lasting load. In the
first, the hold stays high for 3,000 cycles while clients 0 and 1 keep
four-beat write-path AWs up in every cycle and client 2 offers a two-beat
background burst. No background burst may start and at most 8 cycles may
pass without a W beat. Once the hold falls the burst on offer must go. In
the second, clients 0 and 1 keep four-beat write-path
reads waiting and outstanding while client 3 offers background reads of 32
beats, which never fit the read limit. Each must be taken after 512 to 520
cycles, and background must take at most 1 of every 16 read beats.

The proof ``dv/formal/mem_port.sby`` (bounded, depth 10) carries the same
background rules with a per-client class fixed at reset, a free hold and a
slave assumed to return R only for reads in flight. It models the read age
and exempts due reads from the read limit, but a depth of 10 does not reach
a due read, which only the random Verilator twin of the proof and the unit
testbench exercise. Its clients hold every request until taken, so the
withdrawal of a background AW is covered by the unit testbench only.

8 Timing
========

The unit was placed by ``make pnr-fj_mem_port`` with the flow and constraints
of the synthesis document. The figures after timing repair, at 96 MHz and the
slow corner, are given below.

.. list-table:: Placed timing
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 12,344
   * - WNS, every path
     - +0.336 ns
   * - TNS
     - 0
   * - Worst input to output path
     - +1.20 ns, ``i_c_aw`` to ``o_m_awaddr`` through the payload multiplexer
   * - Worst input to register path
     - +1.62 ns, ``i_c_aw`` to ``aw_block_r`` through the window compare

The worst path runs from the read pointer of the W-order FIFO through the
owner select to ``o_m_wstrb`` and ``o_m_wdata``. A register holding the
client at the FIFO head would shorten it if more margin is needed. The
figures above were taken before the traffic classes were added. The class
logic adds, towards the select registers, the hold and the beat-limit adders
and compares per client. No class input reaches a master output.
