// =============================================================================
// fj_tests.svh : test bodies and selection by name
// =============================================================================

`include "passthrough.svh"
`include "smoke.svh"
`include "reg_reset.svh"
`include "prog_errors.svh"
`include "fast_path.svh"
`include "first_write.svh"
`include "rollback.svh"
`include "intervals.svh"
`include "aborts.svh"
`include "control.svh"

task automatic run_test();
  if (test_name == "passthrough") t_passthrough();
  else if (test_name == "smoke") t_smoke();
  else if (test_name == "reg_reset") t_reg_reset();
  else if (test_name == "prog_errors") t_prog_errors();
  else if (test_name == "fast_path") t_fast_path();
  else if (test_name == "first_write_seq") t_first_write_seq();
  else if (test_name == "first_write_page") t_first_write_page();
  else if (test_name == "rollback_basic") t_rollback_basic();
  else if (test_name == "rollback_random") t_rollback_random();
  else if (test_name == "hint_then_write") t_hint_then_write();
  else if (test_name == "filter_evict_rewrite") t_filter_evict_rewrite();
  else if (test_name == "same_line_collisions") t_same_line_collisions();
  else if (test_name == "illegal_bursts") t_illegal_bursts();
  else if (test_name == "ring_overflow") t_ring_overflow();
  else if (test_name == "ring_wrap_drop") t_ring_wrap_drop();
  else if (test_name == "axi_err_old_read") t_axi_err_old_read();
  else if (test_name == "axi_err_record_write") t_axi_err_record_write();
  else if (test_name == "record_corrupt") t_record_corrupt();
  else if (test_name == "trie_corrupt") t_trie_corrupt();
  else if (test_name == "quiesce_timeout") t_quiesce_timeout();
  else if (test_name == "freeze") t_freeze();
  else if (test_name == "error_intake_order") t_error_intake_order();
  else if (test_name == "error_during_rollback") t_error_during_rollback();
  else if (test_name == "reset_mid_traffic") t_reset_mid_traffic();
  else if (test_name == "random_init") t_random_init();
  else fail({"unknown test ", test_name});
endtask
