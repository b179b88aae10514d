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
   * - ``syn/Makefile.synth``
     - ``synth`` and ``synth-<build>`` targets

Note that ``make elab`` defines ``SYNTHESIS`` but not ``FJ_SRAM_MACRO``, so
it keeps checking the behavioural arrays without the macro libraries. A layout
run must define ``FJ_SRAM_MACRO`` and add the two tiling files to its sources.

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

The constraints are given below.

.. list-table:: Timing constraints
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``i_clk``
     - 10.417 ns (96 MHz), ideal, no uncertainty
   * - Input delay, every data input including ``i_rst_n``
     - 3.125 ns (30 % of the period)
   * - Output delay, every output
     - 3.125 ns
   * - Input drive
     - ``sg13g2_buf_4``
   * - Output load
     - 6 fF
   * - Wire model
     - Liberty wire load ``30k``, mode top
   * - Corner
     - slow, 1.08 V, 125 C, standard cells and macros

4 Results
=========

The figures below were measured by ``make synth`` on the ``full`` build. The
run took 12 minutes on a shared machine.

.. list-table:: Synthesis and timing results
   :header-rows: 1

   * - Figure
     - Value
     - Target
   * - Cells (standard cells and macros)
     - 298,305
     - ``make synth``
   * - Total area
     - 13.37 mm2
     - ``make synth``
   * - Macro area
     - 7.75 mm2
     - ``make synth``
   * - Standard cell area
     - 5.62 mm2
     - ``make synth``
   * - Sequential area
     - 2.61 mm2
     - ``make synth``
   * - Timed endpoints
     - 56,123
     - ``make synth``
   * - Failing endpoints
     - 52,546
     - ``make synth``
   * - WNS at 96 MHz
     - -358.9 ns
     - ``make synth``
   * - TNS at 96 MHz
     - -9,357,125 ns
     - ``make synth``

These timing figures do not measure logic depth. Neither ABC nor OpenSTA
buffers a net that crosses a kept hierarchy boundary, and ABC did not buffer
the flop outputs either, so nets with thousands of loads remain. A single
``sg13g2_dfrbpq_1`` driving 5,221 inputs takes 237 ns, which accounts for
nearly the whole WNS. The worst paths per unit all start at such a net and
have a logic depth of 1 to 7. The figures become meaningful only after fanout
repair, which the placement stage of the OpenROAD flow performs. An
OpenROAD ``repair_design`` run on the unplaced netlist halved WNS to -175 ns
but left the 5,221-load net unbuffered.

The largest share of the standard cell area is ``u_trie/u_cache`` with
2.34 mm2, followed by ``u_undo_wr`` with 0.81 mm2. In the node cache, the
frame tables of ``fj_trie_pool`` (``sec_valid_r``,
``sec_zero_r``, ``sec_dirty_r``, ``tag_key_r``, ``tag_node_r``) are written
per bit from several sources and read by loops over every frame. Yosys infers
them as arrays with up to 131 write ports and 65 read ports and maps each port
to its own decoder and multiplexer tree.

5 Failing paths
===============

The worst paths are listed below, one per unit. Slack and arrival are in
nanoseconds and depth counts the cells between the launching and the
capturing point.

.. list-table:: Worst path per unit
   :header-rows: 1

   * - Unit
     - Slack
     - Depth
     - Start
     - End
   * - ``u_trie/u_cache``
     - -358.9
     - 3
     - ``u_trie/u_walk/o_req_new``
     - ``u_int.sec_valid_r[63][3]``
   * - ``u_trie/u_walk``
     - -264.0
     - 4
     - ``u_trie/u_walk/o_req_new``
     - ``t_new_r[0]``
   * - ``u_icpt/u_wr``
     - -201.0
     - 3
     - ``i_rst_n``
     - ``resp_r[15][1]``
   * - ``u_icpt/u_cam``
     - -199.3
     - 7
     - ``i_rst_n``
     - ``wr_on_rd_r[0][16]``
   * - ``u_regs``
     - -198.0
     - 5
     - ``i_rst_n``
     - ``o_cfg[477]``
   * - ``u_filter``
     - -194.0
     - 2
     - ``i_rst_n``
     - ``walk_left_r[3]``
   * - ``g_mram.u_mram_port``
     - -192.2
     - 2
     - ``i_rst_n``
     - ``ar_lock_r``
   * - ``u_sched``
     - -190.2
     - 2
     - ``i_rst_n``
     - ``o_epoch[21]``
   * - ``u_recov/u_intake``
     - -184.2
     - 4
     - ``i_rst_n``
     - ``class_r[0][2]``
   * - ``u_undo_wr``
     - -180.0
     - 4
     - ``i_rst_n``
     - ``u_undo_wr`` flop

The nets with the largest fanout are given below. Each of them needs a buffer
tree or, better, a register copy per consumer group.

.. list-table:: High-fanout nets
   :header-rows: 1

   * - Driver
     - Loads
     - Suggested change
   * - ``i_rst_n``
     - 11,623
     - Register the reset once per unit and drive that unit's flops from the
       copy. Datapath registers without a reset need no reset at all.
   * - ``u_trie/u_walk/o_req_new``
     - 5,221
     - Register the request in ``fj_trie_cache`` and fan it out from there,
       or decode the target frame in ``fj_trie_walk`` and send one enable
       per frame group.
   * - Two flops in ``u_trie/u_cache``
     - 1,904 each
     - Part of the frame table update. Rewriting the tables as below removes
       most of these loads.
   * - Flops in ``u_recov``, ``u_recov/u_replay``, ``u_undo_wr``
     - 1,027 to 1,280
     - Duplicate the select or enable register per 64-bit slice of the
       datapath it steers.

Apart from the fanout, one RTL change is needed in ``fj_trie_pool``. The frame
tables should be packed vectors (``logic [FRAMES-1:0][SECTORS-1:0]``) updated
in one ``always_ff`` with an explicit per-frame enable decoded once from
``i_wr_frame``, ``i_ins_frame`` and ``i_cl_frame``, so that each flop gets a
small next-state function instead of a share of a 131-port array.
