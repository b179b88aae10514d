.. ============================================================================
.. mem_port.rst : memory master port
.. ============================================================================

==================
Memory Master Port
==================

1 Design
========

``fj_mem_port`` joins up to four engine clients onto one AXI4 master. The DRAM
port uses ``ADDR_W`` = 36 and the MRAM port ``ADDR_W`` = 30. AW and AR are
each arbitrated round robin. The master ID is ``{client, iid}``, with the
client index in the top ``SRC_W`` (2) bits and the client's own 6-bit ID
below, so ``M_ID_W`` is 8. Every burst is INCR with 16-byte beats
(``AWSIZE`` = ``ARSIZE`` = 3'd4).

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
   * - AR of the client whose AR was taken in the cycle before
     - 0
   * - Client 0 raised in a cycle in which another client's request is taken,
       or for AR in the cycle after
     - 1
   * - Any client behind other requests
     - Its round-robin turn, then 1

Each client marks the request it presents as write path or background with
``i_c_aw_bg[c]`` and ``i_c_ar_bg[c]``, held with the request, and
``i_bg_aw_hold`` is high while an L2 write may be in the fast path. The class
inputs are listed below. On the MRAM port every class input is tied low.

.. list-table:: Class inputs
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_c_aw_bg``
     - ``N_CLIENTS``
     - The AW presented by client ``c`` is background
   * - ``i_c_ar_bg``
     - ``N_CLIENTS``
     - The AR presented by client ``c`` is background
   * - ``i_bg_aw_hold``
     - 1
     - No background AW may start

2 Channels
==========

2.1 Write Address and Read Address
----------------------------------

``aw_sel_r`` names the client presented on the master AW. The master valid is
that client's ``i_c_aw_valid``, gated by the run flag, by room in the W-order
FIFO and, for a guarded client, by a guard result registered for the AW now
held (``aw_checked_r``). The select is updated as follows:

* while the AW is shown on the master and not taken, the select is locked,
  so the master valid and payload stay stable,
* while the selected client still asks and is not taken, the select stays
  and its guard result is registered again,
* otherwise the next asking client after the current one, in round-robin
  order, is selected with its guard result,
* with no other client asking, the select returns to client 0.

AR works in the same way with ``ar_sel_r`` and no guard, except that after a
take with no other client asking the select stays one cycle longer before it
returns to client 0, so that one client can issue reads back to back.

A client is told its request was taken by ``o_c_aw_ready`` or
``o_c_ar_ready`` in the handshake cycle. Every client must hold its AW and AR
valid and payload until taken, because the select is chosen from the
requests of the cycle before.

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

3 Region Guard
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

4 Reset
=======

Every valid and ready output, including ``o_m_bready`` and ``o_m_rready``, is
low during reset. They are gated by a flop that is set on the first clock
edge after reset, so no transfer takes place in the first cycle after reset.
A request held through reset is presented in the second cycle.

5 Assertions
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
     - A client AW or AR is held until taken
   * - ``a_guard_checked``
     - No guarded AW is taken before its guard result is registered
   * - ``a_ready_out_of_reset``
     - Every valid and ready output low in the cycle after reset
   * - ``a_order_room``
     - No push into a full W-order FIFO

6 Verification
==============

The testbench ``dv/unit/mem_port/tb_mem_port.sv`` drives 120 writes and 120
reads on each of the four clients with random timing against an AXI slave
model with random ready. The slave checks every AW field, W beat, strobe and
``wlast`` against the client's plan, and the clients check B and R routing,
IDs, data and ``last``. Client 2 is guarded and about one write in five falls
outside its window. Each must give SLVERR, no master write and one guard
report. Directed checks cover the same-cycle path of client 0, the one-cycle
path of an unguarded AR and a guarded AW with its W beat, client 0 taken in
four consecutive cycles, two clients alternating with no idle master cycle,
B and R routing in the same cycle, outputs in reset, and a request held
through reset.

7 Timing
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
client at the FIFO head would shorten it if more margin is needed.
