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
