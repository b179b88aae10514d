.. ============================================================================
.. regs.rst : register block
.. ============================================================================

==========================================
fj_regs Register Block
==========================================

1 Design
========

``fj_regs`` is the APB4 slave of the engine. It holds the register map of
the interface specification, runs the programming checks when the engine
is enabled, raises interrupts, keeps the counters and writes the error log.
It is built from six modules:

* ``fj_regs`` holds the registers, the APB access and the read multiplexer,
* ``fj_regs_cmd`` holds the enable state, decodes the commands and rejects
  writes that are not allowed, with the programming error code,
* ``fj_regs_dec`` decodes the APB address,
* ``fj_regs_check`` runs the start-time checks in sequence,
* ``fj_regs_log`` queues events and writes them into the log RAM,
* ``fj_regs_irq`` holds the interrupt status, the counters and the scrub
  tick.

Parameters are ``REDO_EN`` and ``CONSOLIDATOR_EN`` (both shown in
``BUILD``) and ``N_EV``, the number of event sources wired to the block.

2 Ports
=======

The integrator wires the ports listed below. Pulses are one cycle wide.
Types are from ``fj_cpr_pkg``. The register offsets, the fields that only the
register block decodes and the programming error codes are in
``fj_regs_pkg``.

.. list-table:: fj_regs ports
   :header-rows: 1

   * - Port
     - Dir
     - Type or width
     - Meaning
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_apb_paddr``
     - in
     - 12
     - Byte offset
   * - ``i_apb_pwdata``, ``i_apb_pstrb``, ``i_apb_pprot``
     - in
     - 32, 4, 3
     - Write data, byte strobes, protection (ignored)
   * - ``o_apb_pready``, ``o_apb_prdata``, ``o_apb_pslverr``
     - out
     - 1, 32, 1
     - APB4 response
   * - ``o_irq``
     - out
     - 1
     - Level, OR of ``IRQ_STATUS & IRQ_ENABLE``, one cycle after the registers
   * - ``o_cfg``
     - out
     - ``cfg_t``
     - Live register contents, bases as page numbers
   * - ``o_enable``
     - out
     - 1
     - Engine enabled (``STATUS.ENABLED``)
   * - ``o_start``
     - out
     - 1
     - Pulse once the checks pass
   * - ``i_start_done``
     - in
     - 1
     - Start finished (build slots formatted)
   * - ``o_sw_ckpt``
     - out
     - 1
     - ``CMD.CHECKPOINT`` accepted
   * - ``o_sw_rollback``, ``o_sw_depth``
     - out
     - 1, 4
     - ``CMD.ROLLBACK`` accepted, with its depth
   * - ``o_unfreeze``
     - out
     - 1
     - ``CMD.UNFREEZE``
   * - ``o_sw_restore``, ``o_sw_position``
     - out
     - 1, 4
     - ``CMD.RESTORE`` accepted, with its position
   * - ``o_start_restore``
     - out
     - 1
     - The start in progress was asked for by ``CMD.RESTORE`` and must leave
       MRAM as it is (no steps of 10.4)
   * - ``i_restore``
     - in
     - 1
     - ``STATUS.RESTORE`` (``o_restore`` of ``fj_recov``)
   * - ``i_rs_result``
     - in
     - ``rs_result_t``
     - Result of the last restore, for ``RESTORE_STATUS`` and
       ``RESTORE_SEQ_LO/HI``
   * - ``o_policy``
     - out
     - ``policy_t`` [4]
     - ``POLICY0`` to ``POLICY3``
   * - ``o_err_mask``
     - out
     - 16
     - ``ERR_MASK``
   * - ``o_scrub_tick``
     - out
     - 1
     - One scrub step for every RAM, every ``SCRUB_PERIOD`` cycles
   * - ``i_quiescing``
     - in
     - 1
     - ``STATUS.QUIESCING``
   * - ``i_quiesce_req``, ``i_quiesce_ack``
     - in
     - 1
     - Quiesce handshake, for the first start check
   * - ``i_rollback``
     - in
     - 1
     - ``STATUS.ROLLBACK``
   * - ``i_recov_busy``
     - in
     - 1
     - ``o_busy`` of ``fj_recov``, part of the busy condition of ``CTRL`` and
       ``CMD`` (3.3)
   * - ``i_frozen``, ``i_tracking_lost``, ``i_aborted``
     - in
     - 1
     - ``STATUS`` bits
   * - ``i_retained``
     - in
     - 4
     - ``STATUS.RETAINED`` (``o_retained`` of ``fj_recov``)
   * - ``i_epoch``
     - in
     - ``epoch_t``
     - ``GIN``, ``GEN`` and ``STATUS.STAMP``
   * - ``i_ev_valid``, ``i_ev``
     - in
     - ``N_EV``, ``log_ent_t`` [``N_EV``]
     - Event pulses, one source per index
   * - ``i_cnt``
     - in
     - 16
     - Counter pulses, bit n for ``CNTn``, any number of cycles in a row
   * - ``i_irq_set``
     - in
     - 18
     - Interrupt pulses, bits ``IRQ_*``

3 Registers
===========

3.1 Access
----------

Every access completes in its first access cycle except a read of
``ERRLOG_DATA0`` to ``ERRLOG_DATA3``, which takes exactly one wait state.
The address is decoded in the setup phase. One select per register word,
the RW* flag, the PSLVERR decision and the log read flag are registered
there, and read data of every register except the log is captured, so the
access phase starts from flops. This relies on APB holding ``PADDR`` and
``PWRITE`` from the setup phase to the end of the access. An offset
that is not in the map, or whose bits [1:0] are not zero, returns PSLVERR
and reads 0. Writes to read-only registers are ignored without error, and
write-only registers read 0. ``PSTRB`` selects the byte lanes written in
every RW register and the lanes cleared in ``IRQ_STATUS``. ``CMD``,
``PROG_ERR`` and ``ERRLOG_CLEAR`` act on any write and ignore ``PSTRB``.
Reserved bits read 0.

3.2 Enable and start
--------------------

The enable state moves as shown below.

.. list-table:: Enable states
   :header-rows: 1

   * - State
     - ``CTRL.ENABLE``
     - ``STATUS``
     - Leaves on
   * - Off
     - 0
     - 0
     - ``CTRL.ENABLE`` written 1: checks start
   * - Checking
     - 1
     - ``STARTING``
     - Pass: ``o_start`` and Starting. Fail: ``PROG_ERR`` and Off
   * - Starting
     - 1
     - ``STARTING``
     - ``i_start_done``: On and interrupt ``START_DONE``
   * - On
     - 1
     - ``ENABLED``
     - 

Writing ``CTRL.ENABLE`` = 0 returns to Off in the same cycle, from any
state, and ``o_enable`` falls at once. While the engine is busy (3.3) this
write is refused with ``PERR_BUSY``. ``i_start_done`` outside Starting is
ignored. The checks begin in the cycle after the write, from a registered
start. The counters are cleared by ``o_start`` and the log serial number
when the checks begin. Layout (RW*) registers are locked in every state
except Off.

3.3 Commands
------------

The engine is busy while ``i_recov_busy`` is high and in the cycle after
``o_sw_rollback`` or ``o_sw_restore``, so a rollback or restore counts from
the cycle after its command, including one that follows a start. A ``CMD``
write with more than one of bits [3:0] set is refused with ``PERR_BUSY``.
Otherwise the single bit is handled in the order below, and the first rule
that applies decides.

.. list-table:: Command handling
   :header-rows: 1

   * - Command
     - Condition
     - Result
   * - ``CHECKPOINT``
     - Checking or Starting
     - ``PERR_BUSY``
   * - ``CHECKPOINT``
     - Off
     - ``PERR_NOT_ENABLED``
   * - ``CHECKPOINT``
     - Busy
     - ``PERR_BUSY``
   * - ``CHECKPOINT``
     - Otherwise
     - ``o_sw_ckpt``
   * - ``ROLLBACK``
     - Checking or Starting
     - ``PERR_BUSY``
   * - ``ROLLBACK``
     - Off
     - ``PERR_NOT_ENABLED``
   * - ``ROLLBACK``
     - Busy
     - ``PERR_BUSY``
   * - ``ROLLBACK``
     - ``DEPTH`` 0, above 8 or above ``REDO_RATIO``
     - ``PERR_DEPTH_RANGE``
   * - ``ROLLBACK``
     - Otherwise
     - ``o_sw_rollback`` with ``o_sw_depth``
   * - ``RESTORE``
     - ``REDO_EN`` = 0
     - ``PERR_NOT_BUILT``
   * - ``RESTORE``
     - Checking or Starting
     - ``PERR_BUSY``
   * - ``RESTORE``
     - Off and ``i_redo_busy`` high
     - ``PERR_BUSY``
   * - ``RESTORE``
     - Off
     - Checks start, as for ``CTRL.ENABLE``
   * - ``RESTORE``
     - Busy
     - ``PERR_BUSY``
   * - ``RESTORE``
     - Otherwise
     - ``o_sw_restore`` with ``o_sw_position``
   * - ``UNFREEZE``
     - Busy and ``i_frozen`` low
     - ``PERR_BUSY``
   * - ``UNFREEZE``
     - Otherwise
     - ``o_unfreeze``

Every rejection sets ``PROG_ERR``, raises interrupt ``PROG_ERR`` and logs
``EV_PROG_ERR`` with the code as ``DETAIL``. A rejection in the same cycle
as a write to ``PROG_ERR`` wins over the clear.

A ``RESTORE`` written in Off runs the checks and the start like a write of
``CTRL.ENABLE``, with ``o_start_restore`` high from the command until the
start has ended. When ``i_start_done`` arrives, ``o_sw_restore`` pulses
with the position of the command. A failed check or start leaves the state
Off and no restore follows.

``RESTORE_STATUS`` is built from ``i_restore`` and ``i_rs_result`` by the
package function ``rs_status_word``. Its state reads running while
``i_restore`` is high, and otherwise done or failed once the engine has
reported a result.

3.4 Policies
------------

``POLICYc.ACTION`` stores any 3-bit value. Values 5 to 7 act as ``LOG`` in
``fj_recov``. Policies are plain RW registers, so a policy written while
enabled is not checked, and an unavailable depth is refused at run time.

4 Programming checks
====================

``fj_regs_check`` runs when ``CTRL.ENABLE`` is written 1 in Off. It
samples the quiesce handshake in its first cycle, adds up the region sizes
one region a cycle, checks the metadata slot, and then compares the 30
range pairs (15 DRAM, 15 MRAM) one a cycle. The result is ready within 39
cycles of the write.
No divider is used. Ceilings are taken as ``(pages + 65535) >> 16`` and
``(pages + 255) >> 8``, and the leaf count of a slot as
``META_SLOT_PAGES * 8 - META_INT_NODES * 2``.

Ranges are compared as byte ranges. The DRAM ranges are the used regions,
the ring (``RING_PAGES`` pages) and the metadata area
(3 x ``META_SLOT_PAGES`` pages). Each must end at or below 2^36. In redo
builds the MRAM ranges are the base image (all protected pages), the arena
area (``MRAM_ARENA_PAGES`` pages), the free-list ring
(``MRAM_RING_PAGES`` pages) and the line pool (``MRAM_POOL_LINES`` lines of
64 bytes). Each must end at or below 2^30. A range of size zero overlaps
nothing. The tag area has no size register and is not checked. The pool
is too small when ``MRAM_POOL_LINES`` is below 128 x the protected pages,
which is twice the protected lines.

``RATIO_RANGE`` covers ``REDO_RATIO`` = 0 and, where the parameter
``CONSOL_BUILT`` is 1 (``REDO_EN`` and ``CONSOLIDATOR_EN`` both 1), a
``CONSOL_RATIO`` field of 0. In other builds ``CONSOL_RATIO`` is stored and
read back but not checked. Both fields reset to 2, which lets the
consolidation steps run within a few commits in short tests.

5 Error log
===========

The events of a cycle are packed in source order and registered, and then
enter a 16-entry queue together, which writes one entry a cycle into a
64 x 128-bit ``fj_ram_sp``. The register adds one cycle from an event to its
queue slot, and keeps every input off the enables of the queue slots. Two more sources inside the block carry its own
``EV_PROG_ERR`` events, one for the start checks and one for APB
rejections, and take the two highest source numbers. Every source can post
an event in every cycle. All events of a cycle enter the queue together,
lowest source number first, so the log holds events in arrival order across
all sources. The queue room in a cycle does not count the entry written to
the RAM in that cycle, because that write depends on the APB inputs. When a
cycle brings more events than there is room for, the
events beyond the room are lost and ``ERRLOG_STATUS.OVERFLOW`` is set.
A burst of up to 16 events into an empty queue is therefore never lost,
whatever its spread over sources and cycles.

Every APB setup phase reads the RAM at ``ERRLOG_INDEX``, whatever the
address, and the queue waits for that cycle. Only a read of ``ERRLOG_DATA``
uses the word and counts its ECC result, and the entry is registered in the
first access cycle. An entry is held from its write until ``ERRLOG_CLEAR``.
When 64 entries are held, the next entry overwrites the oldest, ``COUNT``
stays 64 and ``OVERFLOW`` is set. Interrupt ``LOG_OVERFLOW`` is raised
whenever ``OVERFLOW`` is set. ``ERRLOG_CLEAR`` empties the log and clears
``OVERFLOW`` but leaves ``NEXT``. An index that holds no entry reads 0 in
all four data words. The serial number in ``ERRLOG_DATA3`` counts entries
written since the last start.

A single-bit error in a log read is corrected and counted in
``CNT_ECC_CORR``. An uncorrectable one is counted in ``CNT_ECC_UNCORR`` and
raises interrupt ``ECC_UNCORR``. The log RAM is scrubbed on
``o_scrub_tick``.

6 Counters and scrub tick
=========================

Each ``CNTn`` adds its pulse every cycle and stops at 2^32 - 1. The ECC
counters can take a log RAM event and an input pulse in the same cycle.
``o_scrub_tick`` pulses once every ``SCRUB_PERIOD`` cycles and never when
it is 0. A new period takes effect from the next tick.

7 Assertions
============

The assertions below are compiled with ``FJ_ASSERT``.

.. list-table:: Assertions
   :header-rows: 1

   * - Module
     - Property
   * - ``fj_regs``
     - At most one wait state, APB request stable during it
   * - ``fj_regs``
     - ``o_enable`` only in On, at most one command outcome a write
   * - ``fj_regs_log``
     - Count and queue bounds, no event lost while the queue has room for
       every source, no log read before the RAM is initialised
   * - ``fj_regs_check``
     - No start while checking, pair table in range

8 Verification
==============

``dv/unit/regs/run.sh`` runs ``tb_regs`` on Verilator and Icarus for the
three builds (``REDO_EN`` and ``CONSOLIDATOR_EN`` 1 and 1, 1 and 0, 0 and
1). Expected values come from a register table written in the
testbench. The cases are listed below.

.. list-table:: Testbench cases
   :header-rows: 1

   * - Case
     - Expected result
   * - Reset value of all 72 registers
     - Table values, no wait state
   * - Full and single-lane writes to every register
     - RW bits follow the lanes, RO and reserved bits unchanged
   * - 14 unmapped or misaligned offsets
     - PSLVERR and read 0, read and write
   * - Status inputs
     - ``STATUS``, ``GIN``, ``GEN`` fields
   * - Every ``PROG_ERR`` code of the start checks by a directed case, with
       boundary cases that pass and four cases of check order, including
       ``CONSOL_RATIO`` fields of 0, 1 and 255
     - Code, ``CTRL.ENABLE`` 0, interrupt and log entry, or a start pulse.
       A ``CONSOL_RATIO`` field of 0 passes where the register is not
       checked
   * - Layout writes while starting and enabled
     - Value kept, ``PERR_CHANGE_ENABLED``
   * - Commands in each state, commands and a disable right after an
       accepted rollback or restore, an unfreeze while frozen
     - Pulses or the codes of 3.3
   * - ``RESTORE`` in Off with a failing check, with passing checks, then
       a plain start
     - Code 11 and no start, or a start with ``o_start_restore`` and the
       restore pulse after ``i_start_done``, then no restore mark
   * - ``RESTORE_STATUS`` and ``RESTORE_SEQ`` for running, failed, done and
       no result
     - Field values of 6.2
   * - Three sources in one cycle, each source eight cycles back to back,
       all sources five cycles back to back
     - Entry fields and serial numbers in arrival order, then source order,
       ``COUNT``, ``OVERFLOW`` clear
   * - One source every cycle for 60 cycles with a start check failure and
       an APB rejection
     - 60 entries in order, both ``EV_PROG_ERR`` entries with their codes,
       ``OVERFLOW`` clear
   * - Wrap, clear, all sources every cycle for 12 cycles
     - ``COUNT``, ``NEXT``, ``OVERFLOW``, the kept entries named by a queue
       model of this section
   * - Counters, back-to-back pulses, saturation, clear at start
     - Exact counts
   * - Interrupt set, enable, W1C by lane
     - ``o_irq`` level
   * - Scrub period 5 and 0
     - 20 ticks in 100 cycles, none

``dv/unit/regmap/run.sh`` builds ``tb_regmap`` with Verilator. A C file
includes ``sw/fj_cpr_regs.h`` and returns its values over DPI-C by package
name. The testbench compares all 189 ``REG_*`` offsets, field positions,
interrupt bits, counter indices and codes of ``fj_cpr_pkg`` and
``fj_regs_pkg`` with the C side
and checks that the C table holds no other name.
