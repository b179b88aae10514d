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
and flattened below, so that timing can be reported per unit. Flops are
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
     - Clock and I/O constraints
   * - ``syn/fj_ram_macro_sp.sv``
     - Macro tiling behind ``fj_ram_sp``
   * - ``syn/fj_ram_macro_1r1w.sv``
     - Macro tiling behind ``fj_ram_1r1w``
   * - ``syn/config.mk``
     - OpenROAD flow setup shared by every unit
   * - ``syn/pdn.tcl``
     - Power grid for standard cells and SRAM macros
   * - ``syn/pnr_report.tcl``
     - Slow-corner timing report of a placed unit
   * - ``syn/Makefile.synth``
     - ``synth``, ``synth-<build>``, ``pnr`` and ``pnr-<unit>`` targets

Note that ``make elab`` defines ``SYNTHESIS`` but not ``FJ_SRAM_MACRO``, so
it keeps checking the behavioural arrays without the macro libraries. A layout
run must define ``FJ_SRAM_MACRO`` and add the two tiling files to its sources.

``make pnr`` takes each unit through the stock OpenROAD flow scripts
(``$(FLOW_HOME)``, platform ``ihp-sg13g2``) up to global placement with
repair. The whole block is too large for one run, so every unit top in
``rtl/core`` is run on its own from the same ``syn/config.mk`` and
``syn/constraints.sdc``. The units are listed in ``PNR_UNITS`` and run
``PNR_JOBS`` at a time, and ``make pnr-<unit>`` runs one of them. The flow
writes only below ``$(BUILD)/pnr/<unit>/`` and reads the SRAM views from
``$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram``. The steps are listed below.

.. list-table:: Placement flow steps
   :header-rows: 1

   * - Step
     - Content
   * - Synthesis
     - Yosys through ``slang``, FSM extraction off, ABC area script, flat
   * - Floorplan
     - Core from 35 % utilization, 20 um margin, macro placement with a
       20 um halo, ABC buffers removed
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

The figures below were measured by ``make pnr`` after ``repair_timing``
(``3_6_place_repair_timing.odb``), unless the stage column says otherwise.
Cells count standard cells, buffers from repair and macros. The units were
run three at a time by ``make pnr-<unit>`` on a shared machine.

.. list-table:: Timing per unit at 96 MHz, slow corner, after global placement and repair
   :header-rows: 1

   * - Unit
     - Stage
     - Cells
     - WNS (ns)
     - TNS (ns)
     - Failing endpoints
   * - ``fj_sched``
     - Timing repair
     - 1,799
     - +3.409
     - 0
     - 0
   * - ``fj_mem_port``
     - Timing repair
     - 13,206
     - -0.358
     - -11.24
     - 89
   * - ``fj_undo_wr``
     - Design repair, before detailed placement
     - 52,582
     - -27.529
     - -30,786
     - 3,650

The runs of ``fj_regs``, ``fj_icpt``, ``fj_trie``, ``fj_filter`` and
``fj_recov`` had not reached timing repair when these figures were taken, so
those units are not measured yet. For ``fj_undo_wr``, ``repair_timing`` had
not finished its first pass after 30 minutes and was stopped, so
``syn/pnr_report.tcl`` was run on the database after design repair instead.
Before timing repair, ``fj_mem_port`` had a WNS of -4.557 ns over 385
endpoints.

A later attempt on ``fj_regs`` and ``fj_undo_wr``, with the CRC-32C step as
XOR trees, was stopped in floorplan and in timing repair on a machine that
was out of memory, so neither unit has a new figure. The stage metrics,
whose power report on the unbuffered netlist ran for over an hour, are now
skipped (``SKIP_REPORT_METRICS``), and ``make pnr-report-<unit>
PNR_ODB=<database>`` reports a stopped run from its last database.

6 Failing paths
===============

The worst path of each failing unit is given below, with the change that
removes it. Neither path lies in ``fj_trie_pool`` or ``fj_trie_cache``.

.. list-table:: Worst paths after placement
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Slack (ns)
     - Logic on the path
   * - ``fj_undo_wr``
     - ``fwd_p_r[1]``
     - ``u_fwd.crc_r[22]``
     - -27.53
     - 67 cells, 48 of them XOR or XNOR, through ``crc32c_beat``
   * - ``fj_mem_port``
     - ``i_c_ar_valid[1]``
     - ``o_m_araddr[4]``
     - -0.36
     - 22 cells from a client valid through the AR arbiter and address
       multiplexer to the controller port, 6 of them fanout buffers

``crc32c_beat`` in ``fj_cpr_pkg`` is written as a loop over the 128 data bits,
and synthesis keeps its serial structure, which is 80 gate levels deep in a
generic mapping. Every output bit is the XOR of a fixed subset of the input
bits, so the function can instead be computed as one XOR reduction per output
bit over a constant mask. The masks can be derived at elaboration by running
``crc32c_beat`` on each unit vector, so no table needs to be generated by
hand. This form is 8 gate levels deep with slightly fewer cells (1,506 against
1,552), and it matched the loop on 20,000 random inputs. ``sector_crc`` uses
the same function, so the fill check and the write port of ``fj_trie_cache``
and every other CRC user would gain from it as well.

Every failing endpoint of ``fj_mem_port`` is an output toward the
controller (``o_m_araddr``, ``o_m_awaddr``, ``o_m_wdata``) or a ready toward a
client, reached combinationally from a client input, so the input and output
budgets add up on one path. Before timing repair the worst such path, from
``i_c_aw_valid[1]`` to ``o_m_wdata[92]``, ran through the W owner select with
a chain of ten buffers. The AR, AW and W channels toward the controller
should leave through ``fj_skid``, and the W owner should be taken from a
register set at the AW grant, with one copy per 32-bit slice of the data.

That change was made and placed. ``make pnr-fj_mem_port`` then gave 15,733
cells and a WNS of +0.047 ns with no failing endpoint, and the unit test
passed on both simulators. It adds one cycle to every AR and AW and up to two
to W, so ``fast_path`` measured an added write latency of 3 cycles against
the limit of 2. The change is therefore not in this release. Meeting both
needs that cycle to be recovered elsewhere on the write path.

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
