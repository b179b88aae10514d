# =============================================================================
# constraints.sdc : clock and I/O constraints for fj_cpr_top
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
# reaches the flops through logic.
set io_delay    [expr {0.3 * $clk_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  $io_delay -clock i_clk $data_inputs
set_output_delay $io_delay -clock i_clk [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load         0.006 [all_outputs]
