.. ============================================================================
.. synthesis.rst : synthesis and timing estimate on IHP SG13G2
.. ============================================================================

=======================================
Fornjot-CPR Synthesis and Timing
=======================================

1 Flow
======

``make synth`` synthesizes ``fj_cpr_top`` (the ``full`` build) to the IHP
SG13G2 standard cells at the slow corner (1.08 V, 125 C) and times the
netlist with OpenSTA at 96 MHz. ``make synth-noconsol`` and
``make synth-undo`` do the same for the other shipped builds. Results are
written to ``$(BUILD)/syn/<build>/``.

Yosys reads ``rtl/fj_cpr.f`` through ``read_slang`` with ``SYNTHESIS`` and
``FJ_SRAM_MACRO`` defined, so every RAM wrapper instantiates SRAM macros,
which are read as black boxes from their Liberty files. The hierarchy is kept
down to the units and their direct children (``u_trie/u_cache`` for example)
and flattened below, so that timing can be reported per unit. The cluster
modules of the top level (``fj_cpr_undo``, ``fj_cpr_ctl``, ``fj_cpr_write``
and ``fj_cpr_mram``) hold only wiring and glue logic and are flattened, so a
unit's instance name in the netlist carries its cluster path. The two redo
clusters (``fj_cpr_redo`` and ``fj_cpr_redo_mram``) are kept as if they were
units, so the redo units are kept but their children are flattened. Flops are
mapped by ``dfflibmap`` and logic by ABC with a delay target of one clock
period, followed by buffering and gate sizing. FSM extraction is disabled
because it unrolls wide counters. Synthesis stops with an error if an array
of more than 4,096 bits is left without a macro.

The scripts are listed below.

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``syn/synth.tcl``
     - Yosys synthesis, area report, netlist
   * - ``syn/sta.tcl``
     - OpenSTA setup analysis and path reports
   * - ``syn/constraints.sdc``
     - Clock and I/O constraints, shares of the crossings between units
   * - ``syn/fj_ram_macro_sp.sv``
     - Macro tiling behind ``fj_ram_sp``
   * - ``syn/fj_ram_macro_1r1w.sv``
     - Macro tiling behind ``fj_ram_1r1w``
   * - ``syn/config.mk``
     - OpenROAD flow setup shared by every unit
   * - ``syn/pdn.tcl``
     - Power grid for standard cells and SRAM macros
   * - ``syn/macro_place.tcl``
     - SRAM macros fixed in columns along the left core edge
   * - ``syn/pnr_report.tcl``
     - Slow-corner timing report of a placed unit
   * - ``syn/ports.tcl``
     - Unit ports next to a flop, and the crossings between units (3.1)
   * - ``syn/Makefile.synth``
     - ``synth``, ``synth-<build>``, ``pnr``, ``pnr-<unit>`` and ``ports``
       targets

Note that ``make elab`` defines ``SYNTHESIS`` but not ``FJ_SRAM_MACRO``, so
it keeps checking the behavioural arrays without the macro libraries. A layout
run must define ``FJ_SRAM_MACRO`` and add the two tiling files to its sources.

``make pnr`` takes each unit through the stock OpenROAD flow scripts
(``$(FLOW_HOME)``, platform ``ihp-sg13g2``) up to global placement with
repair. The whole block is too large for one run, so every unit top in
``rtl/core`` is run on its own from the same ``syn/config.mk`` and
``syn/constraints.sdc``. The units are listed in ``PNR_UNITS`` and run
``PNR_JOBS`` at a time with ``PNR_CORES`` (2) cores each, and
``make pnr-<unit>`` runs one of them. The flow
writes only below ``$(BUILD)/pnr/<unit>/`` and reads the SRAM views from
``$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram``. The steps are listed below.

.. list-table:: Placement flow steps
   :header-rows: 1

   * - Step
     - Content
   * - Synthesis
     - Yosys through ``slang``, FSM extraction off, ABC area script, flat
   * - Floorplan
     - Core from 35 % utilization, 20 um margin, macros in columns from
       the left core edge with a 20 um halo, ABC buffers removed
   * - Power grid
     - ``syn/pdn.tcl``, TopMetal1 and TopMetal2 ring and stripes, Metal5
       straps over the Metal4 supply pins (``VDD!``, ``VDDARRAY!``,
       ``VSS!``) of every macro
   * - Global placement
     - Density 0.60, routability driven, not timing driven
   * - Design repair
     - ``repair_design`` (slew, capacitance, fanout), then detailed
       placement
   * - Timing repair
     - ``repair_timing`` on every violating endpoint, then detailed
       placement again
   * - Report
     - ``syn/pnr_report.tcl``, slow corner, placement parasitics

The macros are placed by ``syn/macro_place.tcl`` and fixed, so the
hierarchical macro placer of the flow skips them. That placer ran for over
half an hour on ``fj_filter`` and ``fj_icpt``, which hold eight and ten
macros. ``FJ_RTL_F`` may name another file list than ``rtl/fj_cpr.f``, with
paths relative to the repository, for a unit whose new files are not yet in
the shared list.

Two settings of ``syn/config.mk`` serve units that do not finish synthesis.
``FJ_SYNTH_HIER=1`` keeps the module hierarchy through ABC, so that each
module is mapped on its own. ``FJ_LEAF_FRAMES`` and ``FJ_INT_FRAMES`` replace
the frame counts of the node cache (32 and 64) in a copy of the package
written below ``$(BUILD)/pnr/<unit>/``. At 16 and 32 the node cache RAMs and
frame tables are half their size. Both are given on the command line, for
example ``make pnr-fj_trie FJ_SYNTH_HIER=1 FJ_LEAF_FRAMES=16
FJ_INT_FRAMES=32``, and neither changes the sources.

``syn/pnr_report.tcl`` writes ``summary.txt``, the 50 worst endpoints
(``failing.txt``), the five worst paths in full (``paths.txt``), every
failing endpoint with its start point (``failing_start.txt``) and the failing
endpoints grouped by start and end register (``failing_groups.txt``).

Both the slow and the fast corner are loaded. The hold margin of 0.2 ns takes
effect from clock tree synthesis on, which this flow does not reach, and
setup is reported at the slow corner with an ideal clock.

2 SRAM macro mapping
====================

Each wrapper keeps its ECC, init sweep and scrubber in standard cells. Only
the array is replaced. The stored word is the data plus its SECDED bits, and
it is cut into slices of one macro width and, where the depth exceeds the
largest macro, into banks selected by the upper address bits. The bank of a
read is registered, so the read word is multiplexed one cycle later, which
matches the registered read of the behavioural array. The last slice uses the
narrowest macro that holds the remaining bits.

The scrubber registers the word it reads from the array and decodes and
re-encodes it in the next cycle, so no SECDED logic follows a macro access on
the scrub path. A scrub step takes four cycles (read, load, check,
write-back), and a user write to the word during the load or check cycle
cancels its write-back. The ``OUT_REG`` parameter of both wrappers (default
off) does the same for the user read. The read word is registered after the
array and decoded from that register, so the data and the ECC flags appear
two cycles after the read instead of one and are held until the next read
word arrives. The users with ``OUT_REG`` set, all in ``fj_apply``, are listed
below.

.. list-table:: RAMs with a registered read word
   :header-rows: 1

   * - Instance
     - Change in the user for the second read cycle
   * - ``u_walk.u_int_ram``
     - A ``W_READ`` state between each interior read and its lookup
   * - ``u_walk.u_leaf_ram``
     - The copy sequencer reads a leaf word on the even line only and waits
       one cycle (``SQ_ENTRY``) before its decision. The return pass reads
       the next word as the even entry leaves and holds the odd entry.
   * - ``u_copy.u_line_ram``
     - W beats from the direct registers take two stages, like the buffer
       beats. The ECC flag of the last data beat spoils the tag CRC in the
       second stage and raises its fold from there.

``fj_ram_1r1w`` maps to the two-port macros ``RM_IHPSG13_2P_*``. Port A
writes and port B reads, both on ``i_clk``. ``fj_ram_sp`` maps to the
single-port macros ``RM_IHPSG13_1P_*``. Its user reads, scrub reads and
writes never share a cycle, so one port serves them all. The user read word
is held in a register after the cycle of the read, because a later scrub
read changes the macro output. Every ``*_DLY`` pin is tied high and every
BIST input low, as the kit datasheets require.

The mapping of each instance is given below. Areas are those of the slow
corner Liberty files.

.. list-table:: Macro mapping
   :header-rows: 1

   * - Instance
     - Wrapper
     - Words x bits
     - Tiles
     - Macro area (mm2)
   * - ``u_trie.u_cache.u_int.u_ram``
     - 1R1W
     - 4096 x 137
     - 4 banks of 4 x 2P_1024x32 + 1 x 2P_1024x16
     - 4.847
   * - ``u_trie.u_cache.u_leaf.u_ram``
     - 1R1W
     - 1024 x 137
     - 4 x 2P_1024x32 + 1 x 2P_1024x16
     - 1.212
   * - ``u_filter.g_way[0..3].u_ram``
     - 1R1W
     - 512 x 37, four times
     - 2P_512x32 + 2P_512x8 per way
     - 0.832
   * - ``u_icpt.u_rd.u_ram``
     - 1R1W
     - 128 x 139
     - 4 x 2P_256x32 + 1 x 2P_256x16
     - 0.443
   * - ``u_icpt.u_wbuf.u_ram``
     - 1R1W
     - 64 x 153
     - 5 x 2P_64x32
     - 0.263
   * - ``u_regs.u_log.u_ram``
     - SP
     - 64 x 137
     - 3 x 1P_64x64
     - 0.151

In all, 46 macros with 7.75 mm2 are placed. The kit has no two-port macro
deeper than 1,024 words, so the node cache array needs 20 tiles. The two-port
macros have no collision handling. A read and a write of the same address in
one cycle return undefined data, where the behavioural array returns the old
word, so every ``fj_ram_1r1w`` user must either never do this or forward the
written word itself. This has not been checked.

3 Constraints
=============

The same ``syn/constraints.sdc`` serves ``make synth`` and every unit of
``make pnr``, and its values are given below. Unit ports get the budget of the
ports of the top, which is optimistic for a unit input fed by a long path in
its neighbour.

.. list-table:: Timing constraints
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``i_clk``
     - 10.417 ns (96 MHz), ideal, no uncertainty
   * - Input delay, every data input including ``i_rst_n``
     - 3.125 ns maximum, 0.521 ns minimum
   * - Output delay, every output
     - 3.125 ns maximum, 0 ns minimum
   * - Input drive
     - ``sg13g2_buf_4``
   * - Output load
     - 6 fF
   * - Wire model, ``make synth``
     - Liberty wire load ``30k``, mode top
   * - Wire model, ``make pnr``
     - Placement parasitics from ``setRC.tcl`` of the platform
   * - Corner
     - slow, 1.08 V, 125 C, standard cells and macros

The reset net has no buffer tree before placement, so ``make synth`` sets a
false path from ``i_rst_n`` and times data pins only. ``make pnr`` times the
reset like any other input after ``repair_design`` has buffered it.

3.1 Crossings between units
---------------------------

A unit placed by ``make pnr`` sees the budgets of the top at every port, 3.125
ns in and out. A path that leaves one unit through logic and enters another
through logic is therefore checked as two halves of about 7.3 ns, and can take
about 14.6 ns in the block, so units that pass do not show that the block
meets 96 MHz. A crossing is covered by the unit runs when one of its ends is a
flop with no logic on the way, because the budget of that port then holds the
clock-to-output delay or the setup time of the flop, the wire and any logic of
the top.

``make ports`` (``syn/ports.tcl``) finds these ends in the RTL. It elaborates
the full build with Yosys, flattens every cluster module into the top (the two
redo clusters included) and each unit instantiated by them, merges synchronous
resets into the flops but not enables, and classes every
port. An output is a flop when no combinational cell lies between it and the
flops that drive it, and an input is a flop when none lies between it and the
flops it feeds, so a port that reaches a flop only through an enable counts as
logic. The depth of a logic port is the longest path of its cone in RTL cells
(``ltp``), in which an adder or a compare counts as one cell. The ports are
then joined through the nets of the top. A net from a
port of the top counts as a flop end, because the SoC meets the budget of the
top, and a net from logic in the top itself counts as logic.
``$(BUILD)/ports/full/ports.txt`` lists every unit port and
``crossings.txt`` every net from a source port to a sink port, marked ``no``
where both ends are logic.

In the full build ``make ports`` finds 290 crossings between unit ports, 185
of them covered and 105 with logic at both ends. Of these, the 81 below run
from one unit to another, and most are handshakes that are combinational on
both sides, in particular the ready and valid signals between the memory
ports and their clients. Each gets a share of the period in
``constraints.sdc``, taken from the ``budgets.txt`` of the run. The period is
split in proportion to the two depths but at least a quarter period goes to
each side, and a port on several crossings keeps its largest delay. The depth
in RTL cells only ranks the two sides, so the shares are a first split to be
corrected from the placed paths.

These counts, the two tables below and the budgets of ``constraints.sdc`` come
from an earlier design and have not been redrawn. On the current full build
``make ports`` finds 420 crossings, 251 of them covered and 169 with logic at
both ends. Of the 169, 97 run from one unit to another and 72 enter a unit
from logic of the top or of a cluster module. The same script on the design
before the cluster modules finds 416 crossings and 165 open ones (97 and 68),
with the same kind and depth for every unit port and the same budgets. The
four crossings added are the multiplexer through which the committer and the
restore engine share MRAM client 2. It drives ``i_c_aw``, ``i_c_ar``,
``i_c_w`` and ``i_c_w_valid`` of the MRAM port, and it was counted before
under the net of the copier and the base apply engine of the same name.

.. list-table:: Open crossings between units
   :header-rows: 1

   * - Net
     - Source (depth)
     - Sink (depth)
     - Output delay (ns)
     - Input delay (ns)
   * - ``dec``
     - ``u_icpt.o_dec`` (32)
     - ``u_filter.i_dec`` (25)
     - 4.57
     - 5.85
   * - ``dec_valid``
     - ``u_icpt.o_dec_valid`` (32)
     - ``u_filter.i_dec_valid`` (25)
     - 4.57
     - 5.85
   * - ``miss_ready``
     - ``u_trie.o_op_ready`` (72)
     - ``u_filter.i_miss_ready`` (7)
     - 2.60
     - 7.81
   * - ``block``
     - ``u_recov.o_block`` (2)
     - ``u_icpt.i_block`` (30)
     - 7.81
     - 2.60
   * - ``d_ar_ready``
     - ``u_dram_port.o_c_ar_ready`` (4)
     - ``u_icpt.i_dram_ar_ready`` (2)
     - 3.47
     - 6.94
   * - ``d_aw_ready``
     - ``u_dram_port.o_c_aw_ready`` (6)
     - ``u_icpt.i_dram_aw_ready`` (2)
     - 2.60
     - 7.81
   * - ``d_b``
     - ``u_dram_port.o_c_b`` (1)
     - ``u_icpt.i_dram_b`` (10)
     - 7.81
     - 2.60
   * - ``d_b_valid``
     - ``u_dram_port.o_c_b_valid`` (5)
     - ``u_icpt.i_dram_b_valid`` (10)
     - 6.94
     - 3.47
   * - ``d_r_valid``
     - ``u_dram_port.o_c_r_valid`` (2)
     - ``u_icpt.i_dram_r_valid`` (13)
     - 7.81
     - 2.60
   * - ``d_w_ready``
     - ``u_dram_port.o_c_w_ready`` (10)
     - ``u_icpt.i_dram_w_ready`` (32)
     - 7.81
     - 2.60
   * - ``enable``
     - ``u_regs.o_enable`` (1)
     - ``u_icpt.i_enable`` (30)
     - 7.81
     - 2.60
   * - ``g_redo.rs_m_ar``
     - ``g_redo.u_restore.o_mram_ar`` (9)
     - ``g_redo.u_mram_port.i_c_ar`` (1)
     - 2.60
     - 7.81
   * - ``g_redo.rs_m_ar_valid``
     - ``g_redo.u_restore.o_mram_ar_valid`` (8)
     - ``g_redo.u_mram_port.i_c_ar_valid`` (12)
     - 6.25
     - 4.17
   * - ``g_redo.rs_m_aw``
     - ``g_redo.u_restore.o_mram_aw`` (1)
     - ``g_redo.u_mram_port.i_c_aw`` (16)
     - 7.81
     - 2.60
   * - ``g_redo.rs_m_aw_valid``
     - ``g_redo.u_restore.o_mram_aw_valid`` (1)
     - ``g_redo.u_mram_port.i_c_aw_valid`` (22)
     - 7.81
     - 2.60
   * - ``g_redo.rs_m_w``
     - ``g_redo.u_restore.o_mram_w`` (1)
     - ``g_redo.u_mram_port.i_c_w`` (13)
     - 7.81
     - 2.60
   * - ``g_redo.rs_m_w_valid``
     - ``g_redo.u_restore.o_mram_w_valid`` (1)
     - ``g_redo.u_mram_port.i_c_w_valid`` (15)
     - 7.81
     - 2.60
   * - ``d_ar``
     - ``u_icpt.o_dram_ar`` (45)
     - ``u_dram_port.i_c_ar`` (1)
     - 2.60
     - 7.81
   * - ``d_ar_valid``
     - ``u_icpt.o_dram_ar_valid`` (6)
     - ``u_dram_port.i_c_ar_valid`` (12)
     - 6.94
     - 3.47
   * - ``d_ar_valid``
     - ``u_trie.o_dram_ar_valid`` (1)
     - ``u_dram_port.i_c_ar_valid`` (12)
     - 7.81
     - 2.60
   * - ``d_aw``
     - ``u_icpt.o_dram_aw`` (35)
     - ``u_dram_port.i_c_aw`` (16)
     - 3.27
     - 7.15
   * - ``d_aw``
     - ``u_recov.o_dram_aw`` (2)
     - ``u_dram_port.i_c_aw`` (16)
     - 7.81
     - 2.60
   * - ``d_aw``
     - ``u_trie.o_dram_aw`` (12)
     - ``u_dram_port.i_c_aw`` (16)
     - 5.95
     - 4.46
   * - ``d_aw_valid``
     - ``u_icpt.o_dram_aw_valid`` (12)
     - ``u_dram_port.i_c_aw_valid`` (22)
     - 6.74
     - 3.68
   * - ``d_aw_valid``
     - ``u_recov.o_dram_aw_valid`` (2)
     - ``u_dram_port.i_c_aw_valid`` (22)
     - 7.81
     - 2.60
   * - ``d_aw_valid``
     - ``u_trie.o_dram_aw_valid`` (13)
     - ``u_dram_port.i_c_aw_valid`` (22)
     - 6.55
     - 3.87
   * - ``d_w``
     - ``u_icpt.o_dram_w`` (10)
     - ``u_dram_port.i_c_w`` (13)
     - 5.89
     - 4.53
   * - ``d_w``
     - ``u_recov.o_dram_w`` (2)
     - ``u_dram_port.i_c_w`` (13)
     - 7.81
     - 2.60
   * - ``d_w``
     - ``u_trie.o_dram_w`` (5)
     - ``u_dram_port.i_c_w`` (13)
     - 7.52
     - 2.89
   * - ``d_w_valid``
     - ``u_icpt.o_dram_w_valid`` (38)
     - ``u_dram_port.i_c_w_valid`` (15)
     - 2.95
     - 7.47
   * - ``d_w_valid``
     - ``u_recov.o_dram_w_valid`` (2)
     - ``u_dram_port.i_c_w_valid`` (15)
     - 7.81
     - 2.60
   * - ``d_w_valid``
     - ``u_trie.o_dram_w_valid`` (4)
     - ``u_dram_port.i_c_w_valid`` (15)
     - 7.81
     - 2.60
   * - ``d_aw_ready``
     - ``u_dram_port.o_c_aw_ready`` (6)
     - ``u_recov.i_dram_aw_ready`` (11)
     - 6.74
     - 3.68
   * - ``d_b``
     - ``u_dram_port.o_c_b`` (1)
     - ``u_recov.i_dram_b`` (6)
     - 7.81
     - 2.60
   * - ``d_b_valid``
     - ``u_dram_port.o_c_b_valid`` (5)
     - ``u_recov.i_dram_b_valid`` (8)
     - 6.41
     - 4.01
   * - ``d_w_ready``
     - ``u_dram_port.o_c_w_ready`` (10)
     - ``u_recov.i_dram_w_ready`` (8)
     - 4.63
     - 5.79
   * - ``enable``
     - ``u_regs.o_enable`` (1)
     - ``u_recov.i_enable`` (17)
     - 7.81
     - 2.60
   * - ``rs_busy``
     - ``g_redo.u_restore.o_busy`` (2)
     - ``u_recov.i_rs_busy`` (8)
     - 7.81
     - 2.60
   * - ``rs_w_valid``
     - ``g_redo.u_restore.o_dram_w_valid`` (2)
     - ``u_recov.i_rs_dram_w_valid`` (1)
     - 3.47
     - 6.94
   * - ``trie_idle``
     - ``u_trie.o_idle`` (103)
     - ``u_recov.i_trie_idle`` (6)
     - 2.60
     - 7.81
   * - ``cnt_hit``
     - ``u_filter.o_cnt_hit`` (14)
     - ``u_regs.i_cnt`` (9)
     - 4.08
     - 6.34
   * - ``cnt_restored``
     - ``u_recov.o_cnt_restored`` (4)
     - ``u_regs.i_cnt`` (9)
     - 7.21
     - 3.21
   * - ``flt_ecc_uncorr``
     - ``u_filter.o_ecc_uncorr`` (1)
     - ``u_regs.i_ev`` (12)
     - 7.81
     - 2.60
   * - ``rs_ev_valid``
     - ``g_redo.u_restore.o_ev_valid`` (1)
     - ``u_regs.i_ev_valid`` (14)
     - 7.81
     - 2.60
   * - ``quiesce_req``
     - ``u_sched.o_quiesce_req`` (2)
     - ``u_regs.i_quiesce_req`` (6)
     - 7.81
     - 2.60
   * - ``quiescing``
     - ``u_sched.o_quiescing`` (3)
     - ``u_regs.i_quiescing`` (12)
     - 7.81
     - 2.60
   * - ``restore_active``
     - ``u_recov.o_restore`` (2)
     - ``u_regs.i_restore`` (28)
     - 7.81
     - 2.60
   * - ``recov_active``
     - ``u_recov.o_active`` (1)
     - ``u_regs.i_rollback`` (64)
     - 7.81
     - 2.60
   * - ``rs_aw_ready``
     - ``u_recov.o_rs_dram_aw_ready`` (2)
     - ``g_redo.u_restore.i_dram_aw_ready`` (16)
     - 7.81
     - 2.60
   * - ``d_b``
     - ``u_dram_port.o_c_b`` (1)
     - ``g_redo.u_restore.i_dram_b`` (8)
     - 7.81
     - 2.60
   * - ``rs_b_valid``
     - ``u_recov.o_rs_dram_b_valid`` (2)
     - ``g_redo.u_restore.i_dram_b_valid`` (6)
     - 7.81
     - 2.60
   * - ``rs_w_ready``
     - ``u_recov.o_rs_dram_w_ready`` (2)
     - ``g_redo.u_restore.i_dram_w_ready`` (8)
     - 7.81
     - 2.60
   * - ``m_ar_ready``
     - ``g_redo.u_mram_port.o_c_ar_ready`` (4)
     - ``g_redo.u_restore.i_mram_ar_ready`` (49)
     - 7.81
     - 2.60
   * - ``m_aw_ready``
     - ``g_redo.u_mram_port.o_c_aw_ready`` (6)
     - ``g_redo.u_restore.i_mram_aw_ready`` (5)
     - 4.74
     - 5.68
   * - ``m_b``
     - ``g_redo.u_mram_port.o_c_b`` (1)
     - ``g_redo.u_restore.i_mram_b`` (5)
     - 7.81
     - 2.60
   * - ``m_b_valid``
     - ``g_redo.u_mram_port.o_c_b_valid`` (5)
     - ``g_redo.u_restore.i_mram_b_valid`` (5)
     - 5.21
     - 5.21
   * - ``m_r_valid``
     - ``g_redo.u_mram_port.o_c_r_valid`` (2)
     - ``g_redo.u_restore.i_mram_r_valid`` (15)
     - 7.81
     - 2.60
   * - ``m_w_ready``
     - ``g_redo.u_mram_port.o_c_w_ready`` (10)
     - ``g_redo.u_restore.i_mram_w_ready`` (8)
     - 4.63
     - 5.79
   * - ``enable``
     - ``u_regs.o_enable`` (1)
     - ``u_sched.i_enable`` (27)
     - 7.81
     - 2.60
   * - ``rb_req``
     - ``u_recov.o_rb_req`` (2)
     - ``u_sched.i_rb_req`` (24)
     - 7.81
     - 2.60
   * - ``slot_ready``
     - ``u_trie.o_slot_ready`` (1)
     - ``u_sched.i_slot_ready`` (28)
     - 7.81
     - 2.60
   * - ``d_ar_ready``
     - ``u_dram_port.o_c_ar_ready`` (4)
     - ``u_trie.i_dram_ar_ready`` (7)
     - 6.63
     - 3.79
   * - ``d_aw_ready``
     - ``u_dram_port.o_c_aw_ready`` (6)
     - ``u_trie.i_dram_aw_ready`` (10)
     - 6.51
     - 3.91
   * - ``d_b``
     - ``u_dram_port.o_c_b`` (1)
     - ``u_trie.i_dram_b`` (20)
     - 7.81
     - 2.60
   * - ``d_b_valid``
     - ``u_dram_port.o_c_b_valid`` (5)
     - ``u_trie.i_dram_b_valid`` (19)
     - 7.81
     - 2.60
   * - ``d_r_valid``
     - ``u_dram_port.o_c_r_valid`` (2)
     - ``u_trie.i_dram_r_valid`` (3)
     - 6.25
     - 4.17
   * - ``d_w_ready``
     - ``u_dram_port.o_c_w_ready`` (10)
     - ``u_trie.i_dram_w_ready`` (14)
     - 6.08
     - 4.34
   * - ``enable``
     - ``u_regs.o_enable`` (1)
     - ``u_trie.i_enable`` (125)
     - 7.81
     - 2.60
   * - ``miss_valid``
     - ``u_filter.o_miss_valid`` (1)
     - ``u_trie.i_op_valid`` (57)
     - 7.81
     - 2.60
   * - ``d_ar_ready``
     - ``u_dram_port.o_c_ar_ready`` (4)
     - ``u_undo_wr.i_dram_ar_ready`` (7)
     - 6.63
     - 3.79
   * - ``d_aw_ready``
     - ``u_dram_port.o_c_aw_ready`` (6)
     - ``u_undo_wr.i_dram_aw_ready`` (11)
     - 6.74
     - 3.68
   * - ``d_b``
     - ``u_dram_port.o_c_b`` (1)
     - ``u_undo_wr.i_dram_b`` (1)
     - 5.21
     - 5.21
   * - ``d_b_valid``
     - ``u_dram_port.o_c_b_valid`` (5)
     - ``u_undo_wr.i_dram_b_valid`` (1)
     - 2.60
     - 7.81
   * - ``d_r_valid``
     - ``u_dram_port.o_c_r_valid`` (2)
     - ``u_undo_wr.i_dram_r_valid`` (1)
     - 3.47
     - 6.94
   * - ``d_w_ready``
     - ``u_dram_port.o_c_w_ready`` (10)
     - ``u_undo_wr.i_dram_w_ready`` (10)
     - 5.21
     - 5.21
   * - ``enable``
     - ``u_regs.o_enable`` (1)
     - ``u_undo_wr.i_enable`` (44)
     - 7.81
     - 2.60
   * - ``line_free``
     - ``u_icpt.o_line_free`` (4)
     - ``u_undo_wr.i_line_free`` (30)
     - 7.81
     - 2.60
   * - ``m_aw_ready``
     - ``g_redo.u_mram_port.o_c_aw_ready`` (6)
     - ``u_undo_wr.i_mram_aw_ready`` (6)
     - 5.21
     - 5.21
   * - ``m_b``
     - ``g_redo.u_mram_port.o_c_b`` (1)
     - ``u_undo_wr.i_mram_b`` (4)
     - 7.81
     - 2.60
   * - ``m_b_valid``
     - ``g_redo.u_mram_port.o_c_b_valid`` (5)
     - ``u_undo_wr.i_mram_b_valid`` (3)
     - 3.91
     - 6.51
   * - ``m_w_ready``
     - ``g_redo.u_mram_port.o_c_w_ready`` (10)
     - ``u_undo_wr.i_mram_w_ready`` (11)
     - 5.46
     - 4.96

The other 24 enter a unit from logic of the top itself, which no unit run
contains, and are listed below. Their paths are not covered by ``make pnr``
and are checked only by ``make synth``. Some of them only gather unit outputs
into one vector (``ev``, ``cnt``, ``irq_set``), which the script cannot trace
through the top, so their sources may still be flops.

.. list-table:: Unit inputs driven by logic of the top
   :header-rows: 1

   * - Net
     - Sink (depth)
   * - Unnamed
     - ``u_filter.i_clear`` (23)
   * - ``g_redo.base_tag_addr``
     - ``g_redo.u_mram_port.i_guard_win`` (16)
   * - ``g_redo.m_guard_win``
     - ``g_redo.u_mram_port.i_guard_win`` (16)
   * - ``d_guard_win``
     - ``u_dram_port.i_guard_win`` (16)
   * - ``recov_ar_ready``
     - ``u_recov.i_dram_ar_ready`` (11)
   * - Unnamed
     - ``u_recov.i_dram_r_valid`` (1)
   * - ``rs_clear_done``
     - ``u_recov.i_rs_clear_done`` (5)
   * - Unnamed
     - ``u_recov.i_seg_count`` (22)
   * - Unnamed
     - ``u_regs.i_aborted`` (12)
   * - ``ecc_uncorr``
     - ``u_regs.i_cnt`` (9)
   * - ``cnt``
     - ``u_regs.i_cnt`` (9)
   * - ``ev``
     - ``u_regs.i_ev`` (12)
   * - ``ecc_uncorr``
     - ``u_regs.i_ev_valid`` (14)
   * - ``ev_valid``
     - ``u_regs.i_ev_valid`` (14)
   * - ``irq_set``
     - ``u_regs.i_irq_set`` (3)
   * - ``start_done_sw``
     - ``u_regs.i_start_done`` (11)
   * - ``start_done_sw``
     - ``u_sched.i_start_done`` (5)
   * - ``d_bg_hold``
     - ``u_trie.i_dram_bg_hold`` (10)
   * - Unnamed
     - ``u_trie.i_log_ready`` (8)
   * - ``unit_start``
     - ``u_trie.i_start`` (20)
   * - ``log_valid_free``
     - ``u_undo_wr.i_log_valid`` (7)
   * - Unnamed
     - ``u_undo_wr.i_miss_valid`` (3)
   * - ``unit_start``
     - ``u_undo_wr.i_start`` (41)
   * - ``start_epoch``
     - ``u_undo_wr.i_start_epoch`` (7)

Budgets also err the other way. The worst path of ``fj_filter`` (-3.95 ns,
section 6) ends at ``o_rel_valid``, which the interceptor registers at once.
In the block that path is the macro access, the compare and the setup of one
flop, about 9 ns, so the output budget of 3.125 ns makes the unit fail by a
margin that the block does not have. ``constraints.sdc`` gives
``o_rel_valid`` and ``o_rel_ent`` the setup margin of those flops instead
(0.5 ns). ``make pnr-fj_filter`` has not been run again with these budgets,
and the figures of section 5 were all measured with the budget of the top at
every port.

The paths of the block are covered as listed below.

.. list-table:: Coverage of paths by method
   :header-rows: 1

   * - Paths
     - Method
   * - Inside a unit
     - ``make pnr-<unit>``
   * - Between units, a flop at one end
     - ``make pnr-<unit>`` of the logic end, with the budget of the top
   * - Between units, logic at both ends
     - ``make pnr-<unit>`` of both ends, with the shares of
       ``constraints.sdc``
   * - Through logic of ``fj_cpr_top`` and its cluster modules
     - ``make synth`` only, with a wire-load model and no placement
   * - In units without a ``make pnr`` figure (section 5)
     - ``make synth`` only

4 Synthesis results
===================

The figures below were measured by ``make synth`` on the ``full`` build. The
two columns differ only in ``rtl/core/fj_trie_pool.sv``.

.. list-table:: Synthesis results
   :header-rows: 1

   * - Figure
     - Frame tables as arrays
     - Packed frame tables
   * - Cells (standard cells and macros)
     - 298,500
     - 290,025
   * - Cells in ``u_trie/u_cache``
     - 130,573
     - 122,103
   * - Flops in ``u_trie/u_cache``
     - 22,828
     - 22,822
   * - Total area (mm2)
     - 13.370
     - 13.339

The frame tables of ``fj_trie_pool`` are packed vectors with one decoded
enable per frame. Install and invalidation act per frame rather than per
sector, and the lookup selects sector bits and node through the one-hot hit
vector. This saves 8,470 cells in the node cache (6.5 %). The saving is
modest, because Yosys had already mapped the many-port arrays to flops with
shared decoders. The cost lies in the state itself, about 18,700 flops of
sector bits and tags in the two pools, and in its per-bit next-state logic.
The keys and nodes of the frame tags are no longer reset, since they are only
read behind ``tag_valid_r`` or a dirty sector. A further cut needs the sector
bits in SRAM, which in turn needs invalidation by slot without a flash clear,
for example a generation number per slot stored with each frame.

These ``make synth`` slack figures do not measure logic depth. Neither ABC nor
OpenSTA buffers a net that crosses a kept hierarchy boundary, so nets with
thousands of loads remain. Timing is taken from ``make pnr`` below.

5 Placement and timing
======================

The figures below were measured by the make target in the second column
after ``repair_timing`` (``3_6_place_repair_timing.odb``), unless the stage
column says otherwise. The units were run one at a time. Cells count standard
cells, buffers from repair and macros. Each run took its unit from the tree
as it stood when the run began, so a unit that was still being changed may
differ from the released sources, and section 6 names those cases.
``fj_undo_wr`` is listed before and after each change of section 6.

.. list-table:: Timing per unit at 96 MHz, slow corner, after global placement and repair
   :header-rows: 1

   * - Unit
     - Target
     - Stage
     - Cells
     - WNS (ns)
     - TNS (ns)
     - Failing endpoints
   * - ``fj_undo_wr``, before the changes
     - ``make pnr-fj_undo_wr``
     - Timing repair
     - 71,442
     - -0.181
     - -17.812
     - 297
   * - ``fj_undo_wr``, first change
     - ``make pnr-fj_undo_wr``
     - Timing repair
     - 75,920
     - -0.178
     - -0.287
     - 12
   * - ``fj_undo_wr``, second change
     - ``make pnr-fj_undo_wr``
     - Timing repair
     - 73,810
     - -0.079
     - -0.351
     - 14
   * - ``fj_filter``
     - ``make pnr-fj_filter``
     - Timing repair
     - 19,033
     - -3.946
     - -2,615.731
     - 1,135
   * - ``fj_regs``, before the changes
     - ``make pnr-fj_regs``, then ``make pnr-report-fj_regs PNR_ODB=3_5_place_dp.odb``
     - Detailed placement, before timing repair
     - 62,257
     - -21.664
     - -30,385.904
     - 3,401
   * - ``fj_regs``, first change
     - ``make pnr-fj_regs``, then ``make pnr-report-fj_regs PNR_ODB=3_5_place_dp.odb``
     - Detailed placement, before timing repair
     - 65,334
     - -16.233
     - -16,789.656
     - 3,259
   * - ``fj_regs``, second change
     - ``make pnr-fj_regs``
     - Timing repair
     - 53,461
     - -2.353
     - -1,077.896
     - 1,489
   * - ``fj_recov``
     - ``make pnr-fj_recov``
     - Timing repair
     - 65,827
     - -0.265
     - -0.607
     - 4
   * - ``fj_sched``
     - ``make pnr-fj_sched``
     - Timing repair
     - 1,794
     - +3.455
     - 0
     - 0
   * - ``fj_freelist``
     - ``make pnr-fj_freelist``
     - Timing repair
     - 29,837
     - +0.024
     - 0
     - 0
   * - ``fj_apply``
     - ``make pnr-fj_apply``
     - Timing repair
     - 53,313
     - -5.568
     - -7,029.349
     - 3,475
   * - ``fj_mem_port``, earlier sources
     - ``make pnr-fj_mem_port``
     - Timing repair
     - 13,206
     - -0.358
     - -11.24
     - 89
   * - ``fj_mem_port``, registered selects
     - ``make pnr-fj_mem_port``
     - Timing repair
     - 12,344
     - +0.336
     - 0
     - 0
   * - ``fj_copier``
     - ``make pnr-fj_copier``
     - Timing repair
     - 97,993
     - -0.867
     - -194.109
     - 459
   * - ``fj_commit``, one-level child scan
     - ``make pnr-fj_commit``, stopped, then ``make pnr-report-fj_commit PNR_ODB=3_5_place_dp.odb``
     - Detailed placement, before timing repair
     - 96,317
     - -21.755
     - -55,267.641
     - 8,022
   * - ``fj_commit``, two-level child search
     - ``make pnr-fj_commit``
     - Timing repair
     - 105,525
     - -1.103
     - -1,123.911
     - 2,471
   * - ``fj_icpt``
     - ``make pnr-fj_icpt``, stopped, then ``make pnr-report-fj_icpt PNR_ODB=3_5_place_dp.odb``
     - Detailed placement, before timing repair
     - 67,103
     - -13.703
     - -51,057.415
     - 6,480

``fj_regs`` and ``fj_recov`` first stopped in synthesis, because the shared
file list did not yet name their new modules, and were then run with
``FJ_RTL_F`` naming a copy of the list with those files added. An earlier run of ``fj_filter``
spent over 30 minutes in the hierarchical macro placer without finishing and
was stopped, which led to ``syn/macro_place.tcl``. The ``fj_sched`` row was
measured again on the current sources. The first ``fj_mem_port`` row is
carried over from the earlier release and the second is the released unit
(6.5).

The ``fj_copier``, ``fj_commit`` and ``fj_icpt`` rows were run with two
cores each on a shared machine, on the sources of that day before the
changes of the copy path (section 7 of the design review), so they describe
the earlier copier and interceptor. ``fj_commit`` and ``fj_icpt`` were
stopped in timing repair and are reported from detailed placement. The worst
``fj_copier`` paths (256 endpoints) run from the line-buffer macro through
the SECDED decoder of ``fj_ram_1r1w`` into the W queue, the class of 6.2. The
first ``fj_commit`` run describes the one-level child scan that section 6.6
replaces. The
worst ``fj_icpt`` paths run from the read-buffer macro through its SECDED
decoder into the scrubber's write-back register, and from
``i_s_axi_awaddr`` through the unit to ``o_dec``, which spends both port
budgets. ``fj_restore`` was stopped in global placement with its nets still
unbuffered, so it has no meaningful figure. A run of ``fj_trie``
(``make pnr-fj_trie``) spent over two and a half hours in the ABC mapping of
synthesis on the shared machine and was stopped, so it has no figure either.

The clock-to-output delay of the SRAM macros at the slow corner is 6.56 ns
for 512 x 32, 6.42 ns for the single-port 512 x 64 and 7.41 ns for
1024 x 32, which leaves about 3.5 ns for the logic between a macro output
and a flop. Section 6 gives its effect on ``fj_filter`` and ``fj_regs``.

6 Failing paths
===============

The worst path of each failing unit is given below.

.. list-table:: Worst paths after placement
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Slack (ns)
     - Logic on the path
   * - ``fj_undo_wr``
     - ``wr_beat_r[0]``
     - ``o_dram_w[106]``
     - -0.08
     - Record beat select through the 32-to-1 buffer multiplexer into the
       W register, 21 cells, 14 of them fanout buffers
   * - ``fj_filter``
     - ``g_way[2].u_ram`` macro, ``B_DOUT[3]``
     - ``o_rel_valid``
     - -3.95
     - Macro access of 6.68 ns, SECDED syndrome, tag compare and hit, then
       the output budget of 3.125 ns
   * - ``fj_regs``
     - ``u_log.u_ram`` macro, ``A_DOUT``
     - ``u_log.u_ram.wb_word_r[111]``
     - -2.35
     - Macro access, the SECDED decoder and encoder of the scrubber in
       ``fj_ram_sp``, then its write-back register
   * - ``fj_apply``
     - ``u_copy.u_line_ram`` macro output
     - ``u_copy.o_lost_line``
     - -5.57
     - Macro access, then the tag check of the source line and the lost
       decision in the same cycle; the interior-node RAM of ``u_walk``
       fails the same way at -5.23 ns
   * - ``fj_recov``
     - ``u_replay.chk_ptr_r[0]``
     - ``u_replay.flags_r[3]``
     - -0.27
     - Check pointer through the reorder-buffer header multiplexer, the line
       page and the per-region range compare into the address flag, 34
       cells, 8 of them buffers

6.1 Undo-log writer
-------------------

Before the changes, the 297 failing endpoints of ``fj_undo_wr`` fell into
three groups. The largest ran from ``i_cfg.ring_pages`` through the page
increment and wrap of the next ring position, the overflow compare and the
request decision into the enables of the segment table, the buffer fields
and the early pointer table (-0.18 ns, 245 endpoints). The second ran from
the forward beat counter and pointer through the buffer multiplexer into the
MRAM registers and the forward CRC (-0.18 ns, 15 endpoints). The third ran
from the write pointer into the tracker fields (-0.15 ns, 31 endpoints). The
other 6 ran from the truncation inputs and into the DRAM W register.

The first change moved the next ring position into a register, wrote the
fields of the next free buffer and tracker and of the early pointer table
whenever their slot is unused, and selected the forward read by a one-hot
register loaded from the next buffer and beat. This left 12 endpoints, the
worst on the forward CRC (-0.18 ns). The select had been written with one
copy per 32-bit slice, but synthesis merged the copies into one register
with a fanout of 128. The second change computes the line CRC of each
forward tag as the old line is read, next to the record CRC, so the forward
path holds only the multiplexer, and drops the duplicate selects. The unit
test passed on both simulators after each change, and the top-level tests
``smoke``, ``fast_path``, ``first_write_seq``, ``first_write_page``,
``rollback_basic``, ``rollback_random`` (seeds 1 to 3), ``ring_overflow``,
``ring_wrap_drop``, ``error_during_rollback`` and ``hint_bound`` gave the
same results and figures as before (added write latency 2 cycles, 12.74
cycles per line in ``first_write_page`` and 544 cycles in ``hint_bound``,
both known failures).

The sources placed in the second change differ from the released ones only
in how ``fj_undo_seg`` writes the successor of the write position, which
computes the same function. The
14 endpoints left after the second change, which is the recorded figure, are
listed below.

.. list-table:: Remaining failing paths of fj_undo_wr
   :header-rows: 1

   * - Start
     - End
     - Endpoints
     - Worst slack (ns)
     - Proposed change
   * - ``wr_beat_r``
     - ``o_dram_w``
     - 1
     - -0.08
     - One-hot select of the record beat loaded from the next write
       pointer and beat, as on the forward path
   * - ``i_dram_w_ready``
     - ``o_dram_w``
     - 8
     - -0.04
     - W register loaded through ``fj_skid``, so that the ready input
       no longer enables 146 flops
   * - ``fwd_p_r``
     - ``u_fwd.o_mram_aw``
     - 3
     - -0.02
     - MRAM pool address added when the forward decision is stored
   * - ``i_start``
     - ``u_seg.o_cur_seg``
     - 2
     - -0.004
     - Not examined, as the slack is -4 ps

6.2 First-write filter
----------------------

Of the 1,135 failing endpoints of ``fj_filter``, 935 start at an SRAM macro
output, whose access time is given in section 5 (3.90 ns for 512 x 32 at the
typical corner). The filter compares tags, checks the SECDED
syndrome and decides its walk write-back in the cycle in which the read word
leaves the macro, and the scrubber inside ``fj_ram_1r1w`` does the same, so
these paths need about 4 ns after an access of 6.7 ns. The failing groups
are listed below.

.. list-table:: Failing paths of fj_filter
   :header-rows: 1

   * - Start
     - End
     - Endpoints
     - Worst slack (ns)
   * - Macro output
     - ``o_rel_valid``, ``o_cnt_hit``
     - 2
     - -3.95
   * - Macro output
     - Scrub and write-back registers in ``fj_ram_1r1w``
     - 224
     - -3.70
   * - Macro output
     - Macro write port (walk write-back)
     - 222
     - -3.66
   * - Macro output
     - Miss queue, forwarding registers, walk position, ready
     - 487
     - -3.60
   * - ``i_fill``
     - Macro write port, registers in ``fj_ram_1r1w``, forwarding
       registers
     - 157
     - -3.32
   * - ``i_fill``
     - ``fill_ptr_r``
     - 43
     - -0.12

No change was made to ``fj_filter``. No change within the unit closes the
macro output paths without adding a cycle to the lookup. A register on the macro
output, in ``fj_ram_1r1w`` under ``FJ_SRAM_MACRO``, would leave the whole
cycle after it for the compare and the write-back decision, and it is the
change proposed. It adds one cycle to every lookup, which breaks the added
write latency of 2 cycles in ``fast_path`` unless the lookup starts a cycle
earlier, for example from the AW address as the interceptor registers it
rather than from the decision stream. The fill path from ``i_fill`` through
the 512-entry way pointer can be closed within the unit by registering the
fill and its way choice, which delays a fill by two cycles and must drop a
fill still in flight when a mark or a clear is taken. This was not attempted,
as the testbench model sees a fill in the cycle it arrives and would change
with it. The same
access time applies to every macro user (``fj_icpt``, ``fj_regs``,
``fj_apply`` and ``fj_trie_cache``).

The scrubber of ``fj_ram_1r1w`` now registers its word before the check
(section 2), which removes the second group above. The lookup itself was not
changed. Its read cannot start a cycle earlier, because ``fj_icpt`` already
presents the decision combinationally in the cycle of the AW handshake, so no
earlier address exists. The register on the macro output can instead take
the place of the register in ``fj_icpt`` that holds ``i_rel_flt_valid`` and
``i_rel_flt_ent`` as they arrive. The compare then runs from flops in the
second cycle and ``fj_icpt`` takes the release in the same cycle, which keeps
the added write latency at 2 cycles. That change needs the items below, and
it was not built.

* Forwarding of fills and walk write-backs over two cycles instead of one,
  and a walk that skips the ways filled in either cycle and rewinds past both
  stages.
* One more request in the room of the miss queue, so ``o_dec_ready`` falls
  a cycle earlier under backpressure, and a miss reaches the trie one cycle
  later.
* A split budget in ``syn/constraints.sdc`` for the release crossing, which
  is then registered at neither end.
* The unit test of the filter expects a release one cycle after the
  handshake, and the unit datasheet states it, so both change with it.

6.3 Register file
-----------------

Before the change, ``fj_regs`` decoded the APB address in the access cycle,
and of its 3,401 failing endpoints 1,568 ran from ``i_apb_paddr`` through the
decode and the bus read of the log RAM into the error-log queue
(``u_log.q_slot_r``), most of the others from the same address into the log
macro, the read data register and the configuration registers (-21.66 ns
before repair). The changes below were made.

* The address is decoded in the setup phase. One select per register word,
  the RW* flag, the PSLVERR decision and the log read flag are registered,
  so every write enable of the access phase starts from a flop.
* The events of a cycle are packed in source order and registered before
  the queue, and the queue room leaves out the entry written to the RAM in
  the same cycle. A queue slot is then written from flops through a compare
  of its offset from the tail with the count taken.
* The log RAM is read in every setup phase, whatever the address, so the
  queue and the RAM port depend on ``PSEL`` and ``PENABLE`` only. The entry
  is registered after the macro in the first access cycle, and the word is
  selected after the register.
* The start of the programming checks is registered.

The register map, the single wait state of ``ERRLOG_DATA``, PSLVERR and the
reset behaviour are unchanged at the ports, so the specification needed no
change. An event reaches the log one cycle later than before.

The first run held only the registered decode, the event register and the
new queue room. It reached -16.23 ns before repair (3,259 endpoints), the
worst paths running from ``u_log.q_count_r`` (799 endpoints) and from the
registered event valids (709 endpoints) through the rank of each event into
``u_log.q_slot_r``, and it was stopped in timing repair. The second run added
the packing, the read in the setup phase and the registered start. Its timing
repair took 20 minutes and left the 1,489 endpoints of section 5, whose
groups are listed below.

.. list-table:: Remaining failing paths of fj_regs
   :header-rows: 1

   * - Start
     - End
     - Endpoints
     - Worst slack (ns)
     - Proposed change
   * - Log macro
     - ``u_log.u_ram.wb_word_r``, ``log_entry_r``
     - 174
     - -2.35
     - Register on the macro output in ``fj_ram_sp``, as proposed for
       ``fj_ram_1r1w`` in 6.2
   * - ``i_apb_paddr``
     - ``read_r``, ``mapped_r``, ``rw_star_r``
     - 34
     - -2.01
     - Read data selected in the access cycle from the registered word
       selects, so that the setup phase only registers the decode
   * - ``i_ev_valid``, ``i_apb_pwdata``
     - ``u_log.ev_r``, ``u_log.ev_count_r``
     - 826
     - -1.57
     - Events registered as they arrive and packed from the register, one
       cycle more from an event to the log
   * - ``u_log.q_tail_r``
     - ``u_log.q_slot_r``
     - 300
     - -1.48
     - Offset of every slot from the tail kept as a one-hot register
   * - ``i_apb_psel``, a flop renamed in synthesis
     - Log macro pins
     - 100
     - -1.58
     - The queue head and the read request pass the SECDED encoder and
       the port multiplexer of ``fj_ram_sp``. The head entry can be
       registered one cycle ahead of its RAM write.
   * - ``i_apb_pstrb``, ``i_apb_penable``, ``i_rst_n`` and others
     - Configuration registers, ``o_apb_pready``, ``o_apb_pslverr``,
       pair compare of ``fj_regs_check``, scrub counter
     - 55
     - -0.91
     - Not examined

No third run was made, because a run took over an hour on the shared
machine. The paths left start at the log macro and run through the SECDED
decoder of ``fj_ram_sp`` into the write-back register of its scrubber and
into ``log_entry_r``. They lie in the shared RAM wrapper and need the
register on the macro output proposed in 6.2.

6.4 Recovery
------------

``fj_recov`` was timed as it stood with its new modules (``fj_recov_avail``,
``fj_recov_restore``, ``fj_recov_server``), which the shared file list did
not yet name. Three of its four failing endpoints are the check flags of the
replay (``u_replay.flags_r``), reached from the check pointer through the
header multiplexer of the reorder buffer, and the fourth ends in
``rp_count_r`` at -6 ps. The region check should be made on each header as
it enters the reorder buffer and kept there as one flag, so that the check
stage selects a flag instead of comparing the selected header with every
region.

6.5 Memory port
---------------

In the earlier sources every failing endpoint of ``fj_mem_port`` was an
output toward the controller (``o_m_araddr``, ``o_m_awaddr``,
``o_m_wdata``) or a ready toward a client, reached combinationally from a
client input through the arbiter (-0.36 ns, 89 endpoints), so the input and
output budgets added up on one path. Skid buffers on the controller side met
timing (+0.047 ns) but added a cycle to the write path, so ``fast_path``
measured 3 cycles of added write latency against the limit of 2.

In the released unit the AW and AR selects are registers chosen one cycle
ahead, and the W owner is the head of the order FIFO or the AW select, so a
client input reaches the controller only through the payload multiplexer.
With nothing else waiting the selects rest on client 0, so an L2 request
still leaves in the cycle it is raised, and other clients take one more
cycle. The unit meets timing with a WNS of +0.336 ns, its worst path running
from the read pointer of the W order FIFO to ``o_m_wdata``. ``fast_path``
measures 2 cycles of added latency and 4.00 cycles per line, while
``first_write_page`` moved from 12.74 to 12.80 cycles per line.

6.6 Commit
----------

``fj_commit_node`` found the lowest non-zero child of the list being
scanned with one 256-way priority scan, which the ABC area script maps as a
chain of about 250 gates (-21.755 ns before repair). The search now works in
two levels of 16. A registered summary holds one bit per group of 16
children, the lowest group is found from it by a tree of four-way encoders,
and the mask bits of that group are encoded the same way. The leaf pool bases
of the slot reads and of the arena and header writes are held in registers,
so every address takes one adder. The cycle count per node is unchanged.
After ``abc -g`` on the unit alone, the longest path of ``fj_commit_node``
fell from 266 to 52 generic gates (Yosys ``ltp``), with 17,062 cells
instead of 16,891. The unit test (``dv/unit/commit``, 78 runs without the
consolidator) and the top-level tests ``redo_copier_rate`` (7.59 cycles per
line), ``redo_reset_before_sb``, ``redo_exhaustion`` (both builds),
``redo_boundary`` and ``redo_cr_drain`` passed.

Timing repair took 39 minutes and left the groups below. Before repair the
worst path was the synchronous reset into ``u_chain`` (-16.530 ns), and the
child search stood at -9.755 ns.

.. list-table:: Failing paths of fj_commit after timing repair
   :header-rows: 1

   * - Start
     - End
     - Endpoints
     - Worst slack (ns)
   * - Beat store macro
     - ``u_node.u_outq``, ``u_node.fail_r``
     - 388
     - -1.103
   * - List RAM macro
     - ``u_node.child_r``
     - 24
     - -0.959
   * - ``u_sb.beat_r``
     - ``o_mram_w``
     - 83
     - -0.874
   * - ``i_resume``, ``i_cfg``
     - ``u_free`` registers, ``u_chain.o_sb_seq``
     - 1,024
     - -0.822
   * - ``i_dram_r``
     - ``u_node.nonzero_r``, ``u_node.group_any_r``, beat store macro
     - 100
     - -0.818
   * - ``u_node.seq_r``
     - ``o_dram_ar``
     - 9
     - -0.803
   * - ``u_node.list_r``
     - ``u_node.nonzero_r``
     - 549
     - -0.486

Before repair the worst node path had 52 cells, 20 of them fanout buffers. The list
select feeds the group summary encoder, whose encoded group index fans out
to the selection of 16 out of 768 mask bits, and the picked child is then
decoded into the clear of all 768 mask flops in the same cycle. Two changes
shorten it without a cycle more per child. The picked bit can be cleared in
``S_PICK`` from ``pick_idx_r``, which is one cycle after the search and one
before the summary is next read, and the group bits can be selected by a
one-hot group vector, so that no encoded select drives the whole mask. The
list RAM path holds an access of 5.33 ns (``2P_256x32``) and the SECDED
decoder of ``fj_ram_1r1w``, the class of 6.2, as does the beat store path.
The ``i_resume``, ``i_cfg`` and superblock paths lie in ``fj_freelist``,
``fj_commit_chain`` and ``fj_commit_sb``.

6.7 Base apply
--------------

Every failing path of ``fj_apply`` in section 5 (first row) starts at a macro
output. The line buffer of ``u_copy`` feeds its SECDED decoder, the ECC flag
of the W beat, the fold decision and ``o_lost_line`` in one cycle, and the
interior-node RAM of ``u_walk`` feeds the entry pick, the node compare and the
next read address. The three RAMs of the unit now set ``OUT_REG``, with the
changes of section 2. The unit test (``dv/unit/apply/run.sh``, Verilator,
seeds 1 to 3) measured the rates below. A new scenario of that test (buffer
ECC) flips two bits of a buffered beat and checks that the line is folded and
lost and that its destination tag carries the inverted CRC.

.. list-table:: Base apply rates, MRAM latency 40, 2,048 lines
   :header-rows: 1

   * - Sources
     - Copy pass (cycles per line)
     - With the return pass (cycles per line)
   * - Before the change
     - 6.05 to 6.13
     - 7.51 to 7.59
   * - Registered RAM reads
     - 6.11 to 6.16
     - 7.62 to 7.67

The test fails above 8 cycles per line with the return pass. A first version
held the tag step until the last data beat had left the RAM and read the
next leaf word after the odd entry, and it measured 6.81 and 8.55.

7 Flop arrays with many write ports
===================================

Yosys reports the arrays below as memories with many write ports before
mapping them to flops. Each comes from per-element writes at a computed
index in several places of one ``always_ff``. They should be rewritten as
packed vectors with one next-state expression and one enable per element, as
was done in ``fj_trie_pool``.

.. list-table:: Arrays written from many places
   :header-rows: 1

   * - Unit
     - Array
     - Write ports
   * - ``u_icpt/u_rd``
     - ``order_r``, ``rcvd_r``
     - 96, 65
   * - ``u_icpt/u_cam``
     - ``rd_on_wr_r``, ``wr_on_wr_r``, ``wr_on_rd_r``, ``wr_on_hint_r``,
       ``wr_on_claim_r``, ``rd_line_r``
     - 96, 48, 48, 48, 48, 32
   * - ``u_icpt/u_wr``
     - ``order_r``, ``resp_r``, ``start_r``, ``len_r``, ``id_r``
     - 48, 34, 16, 16, 16
   * - ``u_icpt/u_wbuf``
     - ``rcvd_r``
     - 48
   * - ``u_regs``
     - ``cnt_r``
     - 44
   * - ``u_recov/u_intake``
     - ``class_r``
     - 32
   * - ``u_icpt/u_rd``
     - ``start_r``, ``len_r``, ``id_r``
     - 32 each
   * - ``u_trie/u_walk``
     - ``t_state_r``
     - 28
   * - ``u_recov/u_replay``
     - ``rob_beats_r``
     - 10
   * - ``u_trie/u_cache/u_wb``
     - ``wb_start_r``, ``wb_slot_r``, ``wb_node_r``, ``wb_end_r``
     - 9 each
