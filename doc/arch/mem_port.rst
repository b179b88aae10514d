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

Client 0 is the L2 path on the DRAM port. Its AW, W, B and R pass through the
port without a register stage, so a request from client 0 reaches the master
in the cycle it is raised when the master is idle. Only the arbitration
state, the W order and the guard report are registered.

2 Channels
==========

2.1 Write Address and Read Address
----------------------------------

The arbiter picks among the clients that have ``i_c_aw_valid`` set. Once an
AW has been shown on the master it is locked until ``i_m_awready``, so the
master valid and payload stay stable even when other clients raise requests.
AR works in the same way with its own arbiter. A client is told its request
was taken by ``o_c_aw_ready`` or ``o_c_ar_ready`` in the handshake cycle.

2.2 Write Data
--------------

A W-order FIFO of eight entries records the client of every accepted AW. W
beats are taken only from the client at its head until the beat with
``last``. When the FIFO is empty the client whose AW is currently shown on
the master may send W at once, to avoid a cycle of delay on the write path.
If that burst ends before its AW is taken, the AW is not queued. A client
must send the W beats of every accepted AW without waiting for a later AW.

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

* its AW is taken from the client in the cycle it wins arbitration and no
  master AW is issued,
* its W beats are taken in W order and dropped,
* after the last beat the client receives B with SLVERR and its own ID,
* ``o_guard_hit`` pulses the cycle after the AW is taken, with
  ``o_guard_client`` and ``o_guard_addr`` (the burst start address).

A master B response always has the shared B bus. A guard SLVERR waits for a
cycle without one, in a two-entry queue. The window check is made only when
an AW first wins arbitration. A locked AW is not rechecked if the windows
change.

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
   * - ``a_client_aw_held``
     - A client AW is held until taken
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
report. Directed checks cover the same-cycle path of client 0, B and R
routing in the same cycle, outputs in reset, and a request held through
reset.
