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
`include "periods.svh"
`include "restart.svh"
`include "ordering.svh"
`include "redo.svh"

// -----------------------------------------------------------------------------
// Selection
// -----------------------------------------------------------------------------
// Each test runs from its own initial block, so that Verilator makes one small
// coroutine per test instead of inlining every test into one.
string test_names[$];

function automatic bit test_known(input string name);
  foreach (test_names[i]) if (test_names[i] == name) return 1;
  return 0;
endfunction

initial begin
  test_names.push_back("passthrough");
  test_names.push_back("smoke");
  test_names.push_back("reg_reset");
  test_names.push_back("prog_errors");
  test_names.push_back("fast_path");
  test_names.push_back("first_write_seq");
  test_names.push_back("first_write_page");
  test_names.push_back("rollback_basic");
  test_names.push_back("rollback_random");
  test_names.push_back("hint_then_write");
  test_names.push_back("filter_evict_rewrite");
  test_names.push_back("same_line_collisions");
  test_names.push_back("illegal_bursts");
  test_names.push_back("ring_overflow");
  test_names.push_back("ring_wrap_drop");
  test_names.push_back("axi_err_old_read");
  test_names.push_back("axi_err_record_write");
  test_names.push_back("record_corrupt");
  test_names.push_back("trie_corrupt");
  test_names.push_back("quiesce_timeout");
  test_names.push_back("freeze");
  test_names.push_back("error_intake_order");
  test_names.push_back("error_during_rollback");
  test_names.push_back("reset_mid_traffic");
  test_names.push_back("random_init");
  test_names.push_back("undo_period");
  test_names.push_back("redo_boundary");
  test_names.push_back("policy_redo_refused");
  test_names.push_back("intake_merge");
  test_names.push_back("hint_reset");
  test_names.push_back("stop_restart");
  test_names.push_back("old_read_order");
  test_names.push_back("filter_fill_advance");
  test_names.push_back("hint_alone");
  test_names.push_back("redo_intervals");
  test_names.push_back("redo_first_write_seq");
  test_names.push_back("redo_first_write_page");
  test_names.push_back("redo_copier_rate");
  test_names.push_back("redo_copier_page_race");
  test_names.push_back("redo_mram_err_commit");
  test_names.push_back("redo_reset_before_sb");
  test_names.push_back("redo_sb_err");
  test_names.push_back("redo_exhaustion");
  test_names.push_back("redo_ring_corrupt");
  test_names.push_back("redo_rollback_cross");
  test_names.push_back("redo_lost_trie");
  test_names.push_back("redo_base_apply");
  test_names.push_back("redo_start_twice");
  test_names.push_back("redo_cr_drop_first");
  test_names.push_back("redo_cr_drop_both");
  test_names.push_back("redo_cr_cut_wait");
  test_names.push_back("redo_cr_drain");
  test_names.push_back("redo_cr_src_check");
  test_names.push_back("redo_cr_ring_room");
  test_names.push_back("redo_cr_mark_base");
  test_names.push_back("redo_stop");
  test_names.push_back("redo_checker_selftest");
end

initial begin : run_passthrough
  wait (tests_go);
  if (test_name == "passthrough") begin
    t_passthrough();
    finish_test();
  end
end

initial begin : run_smoke
  wait (tests_go);
  if (test_name == "smoke") begin
    t_smoke();
    finish_test();
  end
end

initial begin : run_reg_reset
  wait (tests_go);
  if (test_name == "reg_reset") begin
    t_reg_reset();
    finish_test();
  end
end

initial begin : run_prog_errors
  wait (tests_go);
  if (test_name == "prog_errors") begin
    t_prog_errors();
    finish_test();
  end
end

initial begin : run_fast_path
  wait (tests_go);
  if (test_name == "fast_path") begin
    t_fast_path();
    finish_test();
  end
end

initial begin : run_first_write_seq
  wait (tests_go);
  if (test_name == "first_write_seq") begin
    t_first_write_seq();
    finish_test();
  end
end

initial begin : run_first_write_page
  wait (tests_go);
  if (test_name == "first_write_page") begin
    t_first_write_page();
    finish_test();
  end
end

initial begin : run_rollback_basic
  wait (tests_go);
  if (test_name == "rollback_basic") begin
    t_rollback_basic();
    finish_test();
  end
end

initial begin : run_rollback_random
  wait (tests_go);
  if (test_name == "rollback_random") begin
    t_rollback_random();
    finish_test();
  end
end

initial begin : run_hint_then_write
  wait (tests_go);
  if (test_name == "hint_then_write") begin
    t_hint_then_write();
    finish_test();
  end
end

initial begin : run_filter_evict_rewrite
  wait (tests_go);
  if (test_name == "filter_evict_rewrite") begin
    t_filter_evict_rewrite();
    finish_test();
  end
end

initial begin : run_same_line_collisions
  wait (tests_go);
  if (test_name == "same_line_collisions") begin
    t_same_line_collisions();
    finish_test();
  end
end

initial begin : run_illegal_bursts
  wait (tests_go);
  if (test_name == "illegal_bursts") begin
    t_illegal_bursts();
    finish_test();
  end
end

initial begin : run_ring_overflow
  wait (tests_go);
  if (test_name == "ring_overflow") begin
    t_ring_overflow();
    finish_test();
  end
end

initial begin : run_ring_wrap_drop
  wait (tests_go);
  if (test_name == "ring_wrap_drop") begin
    t_ring_wrap_drop();
    finish_test();
  end
end

initial begin : run_axi_err_old_read
  wait (tests_go);
  if (test_name == "axi_err_old_read") begin
    t_axi_err_old_read();
    finish_test();
  end
end

initial begin : run_axi_err_record_write
  wait (tests_go);
  if (test_name == "axi_err_record_write") begin
    t_axi_err_record_write();
    finish_test();
  end
end

initial begin : run_record_corrupt
  wait (tests_go);
  if (test_name == "record_corrupt") begin
    t_record_corrupt();
    finish_test();
  end
end

initial begin : run_trie_corrupt
  wait (tests_go);
  if (test_name == "trie_corrupt") begin
    t_trie_corrupt();
    finish_test();
  end
end

initial begin : run_quiesce_timeout
  wait (tests_go);
  if (test_name == "quiesce_timeout") begin
    t_quiesce_timeout();
    finish_test();
  end
end

initial begin : run_freeze
  wait (tests_go);
  if (test_name == "freeze") begin
    t_freeze();
    finish_test();
  end
end

initial begin : run_error_intake_order
  wait (tests_go);
  if (test_name == "error_intake_order") begin
    t_error_intake_order();
    finish_test();
  end
end

initial begin : run_error_during_rollback
  wait (tests_go);
  if (test_name == "error_during_rollback") begin
    t_error_during_rollback();
    finish_test();
  end
end

initial begin : run_reset_mid_traffic
  wait (tests_go);
  if (test_name == "reset_mid_traffic") begin
    t_reset_mid_traffic();
    finish_test();
  end
end

initial begin : run_random_init
  wait (tests_go);
  if (test_name == "random_init") begin
    t_random_init();
    finish_test();
  end
end

initial begin : run_undo_period
  wait (tests_go);
  if (test_name == "undo_period") begin
    t_undo_period();
    finish_test();
  end
end

initial begin : run_redo_boundary
  wait (tests_go);
  if (test_name == "redo_boundary") begin
    t_redo_boundary();
    finish_test();
  end
end

initial begin : run_policy_redo_refused
  wait (tests_go);
  if (test_name == "policy_redo_refused") begin
    t_policy_redo_refused();
    finish_test();
  end
end

initial begin : run_intake_merge
  wait (tests_go);
  if (test_name == "intake_merge") begin
    t_intake_merge();
    finish_test();
  end
end

initial begin : run_hint_reset
  wait (tests_go);
  if (test_name == "hint_reset") begin
    t_hint_reset();
    finish_test();
  end
end

initial begin : run_stop_restart
  wait (tests_go);
  if (test_name == "stop_restart") begin
    t_stop_restart();
    finish_test();
  end
end

initial begin : run_old_read_order
  wait (tests_go);
  if (test_name == "old_read_order") begin
    t_old_read_order();
    finish_test();
  end
end

initial begin : run_filter_fill_advance
  wait (tests_go);
  if (test_name == "filter_fill_advance") begin
    t_filter_fill_advance();
    finish_test();
  end
end


initial begin : run_hint_alone
  wait (tests_go);
  if (test_name == "hint_alone") begin
    t_hint_alone();
    finish_test();
  end
end

`include "mutant_kill.svh"

initial begin : run_redo_intervals
  wait (tests_go);
  if (test_name == "redo_intervals") begin
    t_redo_intervals();
    finish_test();
  end
end

initial begin : run_redo_first_write_seq
  wait (tests_go);
  if (test_name == "redo_first_write_seq") begin
    t_redo_first_write_seq();
    finish_test();
  end
end

initial begin : run_redo_first_write_page
  wait (tests_go);
  if (test_name == "redo_first_write_page") begin
    t_redo_first_write_page();
    finish_test();
  end
end

initial begin : run_redo_copier_rate
  wait (tests_go);
  if (test_name == "redo_copier_rate") begin
    t_redo_copier_rate();
    finish_test();
  end
end

initial begin : run_redo_copier_page_race
  wait (tests_go);
  if (test_name == "redo_copier_page_race") begin
    t_redo_copier_page_race();
    finish_test();
  end
end

initial begin : run_redo_mram_err_commit
  wait (tests_go);
  if (test_name == "redo_mram_err_commit") begin
    t_redo_mram_err_commit();
    finish_test();
  end
end

initial begin : run_redo_reset_before_sb
  wait (tests_go);
  if (test_name == "redo_reset_before_sb") begin
    t_redo_reset_before_sb();
    finish_test();
  end
end

initial begin : run_redo_sb_err
  wait (tests_go);
  if (test_name == "redo_sb_err") begin
    t_redo_sb_err();
    finish_test();
  end
end

initial begin : run_redo_exhaustion
  wait (tests_go);
  if (test_name == "redo_exhaustion") begin
    t_redo_exhaustion();
    finish_test();
  end
end

initial begin : run_redo_ring_corrupt
  wait (tests_go);
  if (test_name == "redo_ring_corrupt") begin
    t_redo_ring_corrupt();
    finish_test();
  end
end

initial begin : run_redo_rollback_cross
  wait (tests_go);
  if (test_name == "redo_rollback_cross") begin
    t_redo_rollback_cross();
    finish_test();
  end
end

initial begin : run_redo_lost_trie
  wait (tests_go);
  if (test_name == "redo_lost_trie") begin
    t_redo_lost_trie();
    finish_test();
  end
end

initial begin : run_redo_base_apply
  wait (tests_go);
  if (test_name == "redo_base_apply") begin
    t_redo_base_apply();
    finish_test();
  end
end

initial begin : run_redo_start_twice
  wait (tests_go);
  if (test_name == "redo_start_twice") begin
    t_redo_start_twice();
    finish_test();
  end
end

initial begin : run_redo_cr_drop_first
  wait (tests_go);
  if (test_name == "redo_cr_drop_first") begin
    t_redo_cr_drop_first();
    finish_test();
  end
end

initial begin : run_redo_cr_drop_both
  wait (tests_go);
  if (test_name == "redo_cr_drop_both") begin
    t_redo_cr_drop_both();
    finish_test();
  end
end

initial begin : run_redo_cr_cut_wait
  wait (tests_go);
  if (test_name == "redo_cr_cut_wait") begin
    t_redo_cr_cut_wait();
    finish_test();
  end
end

initial begin : run_redo_cr_drain
  wait (tests_go);
  if (test_name == "redo_cr_drain") begin
    t_redo_cr_drain();
    finish_test();
  end
end

initial begin : run_redo_cr_src_check
  wait (tests_go);
  if (test_name == "redo_cr_src_check") begin
    t_redo_cr_src_check();
    finish_test();
  end
end

initial begin : run_redo_cr_ring_room
  wait (tests_go);
  if (test_name == "redo_cr_ring_room") begin
    t_redo_cr_ring_room();
    finish_test();
  end
end

initial begin : run_redo_cr_mark_base
  wait (tests_go);
  if (test_name == "redo_cr_mark_base") begin
    t_redo_cr_mark_base();
    finish_test();
  end
end

initial begin : run_redo_stop
  wait (tests_go);
  if (test_name == "redo_stop") begin
    t_redo_stop();
    finish_test();
  end
end

initial begin : run_redo_checker_selftest
  wait (tests_go);
  if (test_name == "redo_checker_selftest") begin
    t_redo_checker_selftest();
    finish_test();
  end
end

// The hint-bound test keeps its samples in associative arrays, which Icarus
// does not build; it runs on Verilator only
`ifdef VERILATOR
`include "review.svh"
`endif
`include "restore.svh"
`include "redo_top.svh"
`include "redo_abort.svh"
`include "resets.svh"
`include "ring_sample.svh"
`include "corner.svh"
// The mixed random test runs on Verilator only
`ifdef VERILATOR
`include "mixed.svh"
`endif
`include "cases_write.svh"
`include "cases_redo.svh"
`include "cases_return.svh"
`include "cases_window.svh"
`include "cases_apply.svh"
`include "cases_stream.svh"
`include "cases_pool.svh"
`include "cases_pool_restore.svh"
`include "cases_merge_loss.svh"
