rtl/common/fj_cpr_pkg.sv
rtl/core/fj_icpt_pkg.sv
rtl/core/fj_trie_pkg.sv
rtl/core/fj_undo_wr_pkg.sv
rtl/core/fj_recov_pkg.sv
rtl/core/fj_copier_pkg.sv
rtl/core/fj_commit_pkg.sv
rtl/core/fj_regs_pkg.sv
rtl/common/fj_secded_enc.sv
rtl/common/fj_secded_dec.sv
rtl/common/fj_ram_sp.sv
rtl/common/fj_ram_1r1w.sv
rtl/common/fj_fifo.sv
rtl/common/fj_skid.sv
rtl/common/fj_rr_arb.sv
rtl/core/fj_mem_port_wr.sv
rtl/core/fj_mem_port_rd.sv
rtl/core/fj_mem_port.sv
rtl/core/fj_icpt_cam.sv
rtl/core/fj_icpt_wbuf.sv
rtl/core/fj_icpt_wr.sv
rtl/core/fj_icpt_rd.sv
rtl/core/fj_icpt.sv
rtl/core/fj_filter.sv
rtl/core/fj_trie_pool.sv
rtl/core/fj_trie_fill.sv
rtl/core/fj_trie_cache.sv
rtl/core/fj_trie_wb.sv
rtl/core/fj_trie_fmt.sv
rtl/core/fj_trie_walk_step.sv
rtl/core/fj_trie_walk_slots.sv
rtl/core/fj_trie_walk_ctx.sv
rtl/core/fj_trie_walk_pipe.sv
rtl/core/fj_trie_walk.sv
rtl/core/fj_trie.sv
rtl/core/fj_undo_seg.sv
rtl/core/fj_undo_fwd.sv
rtl/core/fj_undo_dec.sv
rtl/core/fj_undo_early.sv
rtl/core/fj_undo_trk.sv
rtl/core/fj_undo_wr.sv
rtl/core/fj_sched.sv
rtl/core/fj_recov_intake.sv
rtl/core/fj_recov_replay.sv
rtl/core/fj_recov_avail.sv
rtl/core/fj_recov_server.sv
rtl/core/fj_recov_restore.sv
rtl/core/fj_recov.sv
rtl/core/fj_regs_check.sv
rtl/core/fj_regs_log.sv
rtl/core/fj_regs_dec.sv
rtl/core/fj_regs_irq.sv
rtl/core/fj_regs_cmd.sv
rtl/core/fj_regs.sv
rtl/core/fj_copier_walk.sv
rtl/core/fj_copier_line.sv
rtl/core/fj_copier_mwr.sv
rtl/core/fj_copier.sv
rtl/core/fj_freelist.sv
rtl/core/fj_commit_mux.sv
rtl/core/fj_commit_ev.sv
rtl/core/fj_commit_sb.sv
rtl/core/fj_commit_node_wr.sv
rtl/core/fj_commit_node.sv
rtl/core/fj_commit_chain.sv
rtl/core/fj_commit_exh.sv
rtl/core/fj_commit_step.sv
rtl/core/fj_commit_meta.sv
rtl/core/fj_commit_ctl.sv
rtl/core/fj_commit_cons.sv
rtl/core/fj_commit.sv
rtl/core/fj_apply_pkg.sv
rtl/core/fj_apply_walk.sv
rtl/core/fj_apply_copy.sv
rtl/core/fj_apply.sv
rtl/core/fj_consol_pkg.sv
rtl/core/fj_consol_rd.sv
rtl/core/fj_consol_chk.sv
rtl/core/fj_consol_wr.sv
rtl/core/fj_consol.sv
rtl/core/fj_restore_pkg.sv
rtl/core/fj_restore_crc.sv
rtl/core/fj_restore_sb.sv
rtl/core/fj_restore_walk.sv
rtl/core/fj_restore_leaf.sv
rtl/core/fj_restore_line.sv
rtl/core/fj_restore_ar.sv
rtl/core/fj_restore_run.sv
rtl/core/fj_restore_choice.sv
rtl/core/fj_restore.sv
rtl/top/fj_cpr_redo.sv
rtl/top/fj_cpr_redo_mram.sv
rtl/top/fj_cpr_mram.sv
rtl/top/fj_cpr_ctl.sv
rtl/top/fj_cpr_write.sv
rtl/top/fj_cpr_undo.sv
rtl/top/fj_cpr_top.sv
