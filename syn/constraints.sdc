# =============================================================================
# constraints.sdc : clock and I/O constraints for fj_cpr_top and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 10.417
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# -----------------------------------------------------------------------------
# I/O
# -----------------------------------------------------------------------------
# i_rst_n is timed as a data input, because the reset is synchronous and
# reaches the flops through logic. Unit ports get the same budget as the
# ports of the top.
set in_max  [expr {0.30 * $clk_period}]
set in_min  [expr {0.05 * $clk_period}]
set out_max [expr {0.30 * $clk_period}]
set out_min 0.0
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  -max $in_max  -clock i_clk $data_inputs
set_input_delay  -min $in_min  -clock i_clk $data_inputs
set_output_delay -max $out_max -clock i_clk [all_outputs]
set_output_delay -min $out_min -clock i_clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load         0.006 [all_outputs]

# -----------------------------------------------------------------------------
# Crossings between units
# -----------------------------------------------------------------------------
# make pnr places each unit on its own, with the budgets above at every port.
# A net that leaves logic in one unit and enters logic in another (make
# ports) gets one period in all, split between the output delay of its
# source port and the input delay of its sink port in proportion to the
# depth on each side, but at least a quarter period each. The table is the
# budgets.txt of make ports, except o_rel_valid and o_rel_ent of fj_filter,
# which only flops read and which get their setup margin instead. The delays
# replace the default for the named ports of the unit being placed.
set unit_budgets {
  fj_filter {
    o_rel_valid              out 0.50
    o_rel_ent                out 0.50
    i_dec                    in  5.85
    i_dec_valid              in  5.85
    i_miss_ready             in  7.81
    o_cnt_hit                out 4.08
    o_ecc_uncorr             out 7.81
    o_miss_valid             out 7.81
  }
  fj_icpt {
    o_dec                    out 4.57
    o_dec_valid              out 4.57
    i_block                  in  2.60
    i_dram_ar_ready          in  6.94
    i_dram_aw_ready          in  7.81
    i_dram_b                 in  2.60
    i_dram_b_valid           in  3.47
    i_dram_r_valid           in  2.60
    i_dram_w_ready           in  2.60
    i_enable                 in  2.60
    o_dram_ar                out 2.60
    o_dram_ar_valid          out 6.94
    o_dram_aw                out 3.27
    o_dram_aw_valid          out 6.74
    o_dram_w                 out 5.89
    o_dram_w_valid           out 2.95
    o_line_free              out 7.81
  }
  fj_mem_port {
    o_c_ar_ready             out 7.81
    o_c_aw_ready             out 6.74
    o_c_b                    out 7.81
    o_c_b_valid              out 7.81
    o_c_r_valid              out 7.81
    o_c_w_ready              out 7.81
    i_c_ar                   in  7.81
    i_c_ar_valid             in  4.17
    i_c_aw                   in  7.15
    i_c_aw_valid             in  3.87
    i_c_w                    in  4.53
    i_c_w_valid              in  7.47
  }
  fj_recov {
    o_block                  out 7.81
    o_dram_aw                out 7.81
    o_dram_aw_valid          out 7.81
    o_dram_w                 out 7.81
    o_dram_w_valid           out 7.81
    i_dram_aw_ready          in  3.68
    i_dram_b                 in  2.60
    i_dram_b_valid           in  4.01
    i_dram_w_ready           in  5.79
    i_enable                 in  2.60
    i_rs_busy                in  2.60
    i_rs_dram_w_valid        in  6.94
    i_trie_idle              in  7.81
    o_cnt_restored           out 7.21
    o_restore                out 7.81
    o_active                 out 7.81
    o_rs_dram_aw_ready       out 7.81
    o_rs_dram_b_valid        out 7.81
    o_rs_dram_w_ready        out 7.81
    o_rb_req                 out 7.81
  }
  fj_regs {
    o_enable                 out 7.81
    i_cnt                    in  6.34
    i_ev                     in  2.60
    i_ev_valid               in  2.60
    i_quiesce_req            in  2.60
    i_quiescing              in  2.60
    i_restore                in  2.60
    i_rollback               in  2.60
  }
  fj_restore {
    o_mram_ar                out 2.60
    o_mram_ar_valid          out 6.25
    o_mram_aw                out 7.81
    o_mram_aw_valid          out 7.81
    o_mram_w                 out 7.81
    o_mram_w_valid           out 7.81
    o_busy                   out 7.81
    o_dram_w_valid           out 3.47
    o_ev_valid               out 7.81
    i_dram_aw_ready          in  2.60
    i_dram_b                 in  2.60
    i_dram_b_valid           in  2.60
    i_dram_w_ready           in  2.60
    i_mram_ar_ready          in  2.60
    i_mram_aw_ready          in  5.68
    i_mram_b                 in  2.60
    i_mram_b_valid           in  5.21
    i_mram_r_valid           in  2.60
    i_mram_w_ready           in  5.79
  }
  fj_sched {
    o_quiesce_req            out 7.81
    o_quiescing              out 7.81
    i_enable                 in  2.60
    i_rb_req                 in  2.60
    i_slot_ready             in  2.60
  }
  fj_trie {
    o_op_ready               out 2.60
    o_dram_ar_valid          out 7.81
    o_dram_aw                out 5.95
    o_dram_aw_valid          out 6.55
    o_dram_w                 out 7.52
    o_dram_w_valid           out 7.81
    o_idle                   out 2.60
    o_slot_ready             out 7.81
    i_dram_ar_ready          in  3.79
    i_dram_aw_ready          in  3.91
    i_dram_b                 in  2.60
    i_dram_b_valid           in  2.60
    i_dram_r_valid           in  4.17
    i_dram_w_ready           in  4.34
    i_enable                 in  2.60
    i_op_valid               in  2.60
  }
  fj_undo_wr {
    i_dram_ar_ready          in  3.79
    i_dram_aw_ready          in  3.68
    i_dram_b                 in  5.21
    i_dram_b_valid           in  7.81
    i_dram_r_valid           in  6.94
    i_dram_w_ready           in  5.21
    i_enable                 in  2.60
    i_line_free              in  2.60
    i_mram_aw_ready          in  5.21
    i_mram_b                 in  2.60
    i_mram_b_valid           in  6.51
    i_mram_w_ready           in  4.96
  }
}

if {[info exists ::env(DESIGN_NAME)] && [dict exists $unit_budgets $::env(DESIGN_NAME)]} {
  foreach {port dir delay} [dict get $unit_budgets $::env(DESIGN_NAME)] {
    set pins [get_ports -quiet $port]
    if {[llength $pins] == 0} {
      continue
    }
    if {$dir eq "in"} {
      set_input_delay -max $delay -clock i_clk $pins
    } else {
      set_output_delay -max $delay -clock i_clk $pins
    }
  }
}
