// =============================================================================
// fj_restore.sv : restore engine, validate and apply passes
// =============================================================================

module fj_restore
  import fj_cpr_pkg::*;
  import fj_restore_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,

    // Control
    input  logic       i_start,
    input  logic [3:0] i_position,
    input  logic       i_abandon,
    output logic       o_busy,

    // Results, held from o_done to the next start
    output logic                       o_done,
    output rs_result_t                 o_result,
    output sb_t                        o_new_sb,
    output logic                       o_new_slot,
    output gen_t                       o_point_gen,
    output mptr_t      [RING_PTRS-1:0] o_tail_words,
    output logic       [         31:0] o_lines_restored,
    output logic       [         31:0] o_apply_cycles,

    // Events
    output logic     o_ev_valid,
    input  logic     i_ev_ready,
    output log_ent_t o_ev,

    // MRAM client
    output logic   o_mram_ar_valid,
    input  logic   i_mram_ar_ready,
    output mem_a_t o_mram_ar,
    input  logic   i_mram_r_valid,
    input  mem_r_t i_mram_r,
    output logic   o_mram_aw_valid,
    input  logic   i_mram_aw_ready,
    output mem_a_t o_mram_aw,
    output logic   o_mram_w_valid,
    input  logic   i_mram_w_ready,
    output mem_w_t o_mram_w,
    input  logic   i_mram_b_valid,
    input  mem_b_t i_mram_b,

    // DRAM client, restored lines
    output logic   o_dram_aw_valid,
    input  logic   i_dram_aw_ready,
    output mem_a_t o_dram_aw,
    output logic   o_dram_w_valid,
    input  logic   i_dram_w_ready,
    output mem_w_t o_dram_w,
    input  logic   i_dram_b_valid,
    input  mem_b_t i_dram_b
);

  typedef enum logic [4:0] {
    T_IDLE,
    T_INIT,
    T_SB_READ,
    T_SB_WAIT,
    T_VSLOT,
    T_VBASE_DONE,
    T_VENT,
    T_VENT_GO,
    T_VENT_DONE,
    T_CHOOSE,
    T_ABASE_DONE,
    T_AENT,
    T_AENT_DONE,
    T_RING,
    T_RING_WAIT,
    T_SBW1,
    T_SBW1_WAIT,
    T_SBW2,
    T_SBW2_WAIT,
    T_FINISH,
    T_LAUNCH,
    T_RUN,
    T_STOP,
    T_ABANDON
  } top_state_e;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  top_state_e state_r;
  top_state_e ret_r;
  logic       run_trie_r;
  logic       run_write_r;
  logic       run_ok_r;
  logic       launch;
  logic       stop;

  assign launch = (state_r == T_LAUNCH);
  assign stop   = (state_r == T_STOP) || (state_r == T_ABANDON);

  // MRAM read data is registered at the port, because the input budget
  // leaves too little of the cycle for the steering by IID and the wide
  // writes behind it. Read data cannot be refused, so no ready is needed.
  logic   mram_r_valid_r;
  mem_r_t mram_r_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mram_r_valid_r <= 1'b0;
    else mram_r_valid_r <= i_mram_r_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_mram_r_valid) mram_r_r <= i_mram_r;
  end

  // Read data by stream
  logic         r_sb;
  logic         r_int;
  logic         r_leaf;
  logic         r_line;

  // Superblocks
  logic         sb_read;
  logic         sb_read_done;
  logic         sb_ring_read;
  logic         sb_ring_done;
  fpos_t        sb_ring_pos;
  sb_t    [1:0] sb_img;
  logic   [1:0] sb_valid;
  logic   [1:0] sb_match;
  logic         sb_write;
  logic         sb_write_slot;
  sb_t          sb_write_img;
  logic         sb_write_done;
  logic         sb_write_ok;
  sb_t          sb_written;
  logic         sb_busy;
  logic         sb_ar_valid;
  logic         sb_ar_ready;
  mem_a_t       sb_ar;

  fj_restore_sb u_sb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_read      (sb_read),
      .o_read_done (sb_read_done),
      .o_sb        (sb_img),
      .o_valid     (sb_valid),
      .o_match     (sb_match),
      .i_ring_read (sb_ring_read),
      .i_ring_pos  (sb_ring_pos),
      .o_ring_done (sb_ring_done),
      .o_ring_words(o_tail_words),
      .i_write     (sb_write),
      .i_write_slot(sb_write_slot),
      .i_write_sb  (sb_write_img),
      .o_write_done(sb_write_done),
      .o_write_ok  (sb_write_ok),
      .o_written   (sb_written),
      .o_ar_valid  (sb_ar_valid),
      .i_ar_ready  (sb_ar_ready),
      .o_ar        (sb_ar),
      .i_r_valid   (r_sb),
      .i_r         (mram_r_r),
      .o_aw_valid  (o_mram_aw_valid),
      .i_aw_ready  (i_mram_aw_ready),
      .o_aw        (o_mram_aw),
      .o_w_valid   (o_mram_w_valid),
      .i_w_ready   (i_mram_w_ready),
      .o_w         (o_mram_w),
      .i_b_valid   (i_mram_b_valid),
      .i_b         (i_mram_b),
      .o_busy      (sb_busy)
  );

  // Walk, leaf and line units
  logic       walk_ar_valid;
  logic       walk_ar_ready;
  mem_a_t     walk_ar;
  logic       leaf_ar_valid;
  logic       leaf_ar_ready;
  mem_a_t     leaf_ar;
  logic       line_ar_valid;
  logic       line_ar_ready;
  mem_a_t     line_ar;
  logic       line_bad;
  line_t      line_bad_line;
  logic       line_dram_err;
  line_t      line_dram_err_line;
  logic       line_done;
  logic       run_bad;
  logic       units_idle;
  logic       units_init;
  logic       go_base;
  logic       go_entry;
  logic       go_area;
  chain_ent_t go_ent;

  // The run entry is loaded in every cycle of the two entry states, not only
  // when a run starts, so that the entry select alone feeds it. No unit reads
  // it outside a run.
  fj_restore_run u_run (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_load_base    (go_base),
      .i_load_entry   ((state_r == T_VENT_GO) || (state_r == T_AENT)),
      .i_area         (go_area),
      .i_entry        (go_ent),
      .i_launch       (launch),
      .i_trie         (run_trie_r),
      .i_write        (run_write_r),
      .i_stop         (stop),
      .o_bad          (run_bad),
      .o_idle         (units_idle),
      .o_init_done    (units_init),
      .o_line_bad     (line_bad),
      .o_line_bad_line(line_bad_line),
      .o_dram_err     (line_dram_err),
      .o_dram_err_line(line_dram_err_line),
      .o_line_done    (line_done),
      .o_walk_ar_valid(walk_ar_valid),
      .i_walk_ar_ready(walk_ar_ready),
      .o_walk_ar      (walk_ar),
      .o_leaf_ar_valid(leaf_ar_valid),
      .i_leaf_ar_ready(leaf_ar_ready),
      .o_leaf_ar      (leaf_ar),
      .o_line_ar_valid(line_ar_valid),
      .i_line_ar_ready(line_ar_ready),
      .o_line_ar      (line_ar),
      .i_r_int        (r_int),
      .i_r_leaf       (r_leaf),
      .i_r_line       (r_line),
      .i_r            (mram_r_r),
      .o_dram_aw_valid(o_dram_aw_valid),
      .i_dram_aw_ready(i_dram_aw_ready),
      .o_dram_aw      (o_dram_aw),
      .o_dram_w_valid (o_dram_w_valid),
      .i_dram_w_ready (i_dram_w_ready),
      .o_dram_w       (o_dram_w),
      .i_dram_b_valid (i_dram_b_valid),
      .i_dram_b       (i_dram_b)
  );

  // ---------------------------------------------------------------------------
  // MRAM reads
  // ---------------------------------------------------------------------------
  fj_restore_ar u_ar (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     ({line_ar_valid, leaf_ar_valid, walk_ar_valid, sb_ar_valid}),
      .o_grant   ({line_ar_ready, leaf_ar_ready, walk_ar_ready, sb_ar_ready}),
      .i_ar      ({line_ar, leaf_ar, walk_ar, sb_ar}),
      .o_ar_valid(o_mram_ar_valid),
      .i_ar_ready(i_mram_ar_ready),
      .o_ar      (o_mram_ar),
      .i_r_valid (mram_r_valid_r),
      .i_r       (mram_r_r),
      .o_r_sb    (r_sb),
      .o_r_int   (r_int),
      .o_r_leaf  (r_leaf),
      .o_r_line  (r_line)
  );

  // ---------------------------------------------------------------------------
  // Validate results
  // ---------------------------------------------------------------------------
  logic       [          3:0] pos_r;
  logic                       vs_r;
  logic                       vs_end_r;
  logic                       vent_end_r;
  logic                       vent_hit_r;
  logic                       vent_hit_ok_r;
  logic       [          2:0] vk_r;
  logic       [          1:0] taken_r;
  logic       [          1:0] base_ok_r;
  logic       [          2:0] vlen_r        [2];
  sb_t                        vsb;
  sb_t                        psb;
  chain_ent_t [CHAIN_MAX-1:0] vchain;
  chain_ent_t                 vent;
  logic                       ent_hit;
  logic                       ent_hit_ok;
  logic                       base_hit;

  // Slot images as an unpacked pair, so that both can be indexed by a signal
  sb_t                        sb_of         [2];
  chain_ent_t [CHAIN_MAX-1:0] chain_of      [2];

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign sb_of[s]    = sb_img[s];
    assign chain_of[s] = sb_img[s].chain;
  end

  assign vsb    = sb_of[vs_r];
  assign vchain = chain_of[vs_r];
  assign vent   = vchain[vk_r];

  // ---------------------------------------------------------------------------
  // Choice, results and events
  // ---------------------------------------------------------------------------
  logic       any_rp;
  logic       pick;
  logic [2:0] pick_len;
  sb_t        nsb;
  sb_t        nsb_r;
  logic       ch_slot_r;
  logic [2:0] ch_len_r;
  logic [2:0] ak_r;
  logic       choose;
  logic       finish;
  logic       fail_r;
  logic [2:0] detail_r;
  pa_t        fail_addr_r;
  logic       apply_r;

  assign psb    = sb_of[pick];
  assign choose = (state_r == T_CHOOSE);
  assign finish = (state_r == T_FINISH);

  fj_restore_choice u_choice (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sb            (sb_img),
      .i_sb_valid      (sb_valid),
      .i_taken         (taken_r),
      .i_base_ok       (base_ok_r),
      .i_vlen          ({vlen_r[1], vlen_r[0]}),
      .i_position      (pos_r),
      .i_vslot         (vs_r),
      .i_vent          (vent),
      .i_vent_done     (state_r == T_VENT_DONE),
      .i_vent_ok       (run_ok_r),
      .i_vent_index    (vk_r),
      .o_ent_hit       (ent_hit),
      .o_ent_hit_ok    (ent_hit_ok),
      .o_base_hit      (base_hit),
      .o_any           (any_rp),
      .o_pick          (pick),
      .o_len           (pick_len),
      .o_new_sb        (nsb),
      .i_start         ((state_r == T_IDLE) && i_start),
      .i_choose        (choose),
      .i_finish        (finish),
      .i_fail          (fail_r),
      .i_detail        (detail_r),
      .i_fail_addr     (fail_addr_r),
      .i_written       ((state_r == T_SBW2_WAIT) && sb_write_done),
      .i_written_sb    (sb_written),
      .i_apply         (apply_r),
      .i_line_done     (line_done),
      .o_result        (o_result),
      .o_new_written   (o_new_sb),
      .o_new_slot      (o_new_slot),
      .o_point_gen     (o_point_gen),
      .o_lines_restored(o_lines_restored),
      .o_apply_cycles  (o_apply_cycles),
      .o_ev_valid      (o_ev_valid),
      .i_ev_ready      (i_ev_ready),
      .o_ev            (o_ev)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  chain_ent_t [CHAIN_MAX-1:0] cur_chain;

  assign cur_chain = chain_of[ch_slot_r];

  // Run requests: a base area or a chain entry, with or without writes
  logic       go_write;
  top_state_e go_ret;

  always_comb begin
    go_base  = 1'b0;
    go_entry = 1'b0;
    go_write = 1'b0;
    go_ret   = T_IDLE;
    go_area  = vsb.state.base_area;
    go_ent   = vent;
    case (state_r)
      T_VSLOT: begin
        go_base = !vs_end_r && taken_r[vs_r] && vsb.state.base_valid && !base_hit;
        go_ret  = T_VBASE_DONE;
      end
      T_VENT_GO: begin
        go_entry = !vent_end_r && !vent_hit_r;
        go_ret   = T_VENT_DONE;
      end
      T_CHOOSE: begin
        go_base  = any_rp && psb.state.base_valid;
        go_write = 1'b1;
        go_area  = psb.state.base_area;
        go_ret   = T_ABASE_DONE;
      end
      T_AENT: begin
        go_entry = (ak_r != ch_len_r);
        go_write = 1'b1;
        go_ent   = cur_chain[ak_r];
        go_ret   = T_AENT_DONE;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= T_IDLE;
      ret_r       <= T_IDLE;
      pos_r       <= '0;
      run_trie_r  <= 1'b0;
      run_write_r <= 1'b0;
      run_ok_r    <= 1'b0;
      vs_r        <= 1'b0;
      vs_end_r    <= 1'b0;
      vk_r        <= '0;
      ak_r        <= '0;
      taken_r     <= '0;
      base_ok_r   <= '0;
      fail_r      <= 1'b0;
      detail_r    <= RFAIL_NONE;
      apply_r     <= 1'b0;
      o_done      <= 1'b0;
      for (int unsigned s = 0; s < 2; s++) vlen_r[s] <= '0;
    end else begin
      o_done <= 1'b0;

      if (i_abandon && (state_r != T_IDLE)) begin
        apply_r <= 1'b0;
        state_r <= T_ABANDON;
      end else begin
        case (state_r)
          T_IDLE: begin
            if (i_start) begin
              pos_r     <= i_position;
              taken_r   <= '0;
              base_ok_r <= '0;
              fail_r    <= 1'b0;
              detail_r  <= RFAIL_NONE;
              apply_r   <= 1'b0;
              for (int unsigned s = 0; s < 2; s++) vlen_r[s] <= '0;
              state_r <= T_INIT;
            end
          end

          T_INIT: if (units_init && units_idle) state_r <= T_SB_READ;

          T_SB_READ: state_r <= T_SB_WAIT;

          T_SB_WAIT: begin
            if (sb_read_done) begin
              taken_r  <= sb_valid & sb_match;
              vs_r     <= 1'b0;
              vs_end_r <= 1'b0;
              state_r  <= T_VSLOT;
            end
          end

          // Validate pass, slot 0 then slot 1
          T_VSLOT: begin
            vk_r <= '0;
            if (vs_end_r) begin
              state_r <= T_CHOOSE;
            end else if (!taken_r[vs_r]) begin
              vs_end_r <= vs_r;
              vs_r     <= 1'b1;
            end else if (!vsb.state.base_valid) begin
              state_r <= T_VENT;
            end else if (base_hit) begin
              base_ok_r[vs_r] <= base_ok_r[0];
              state_r         <= T_VBASE_DONE;
              run_ok_r        <= base_ok_r[0];
            end
          end

          T_VBASE_DONE: begin
            base_ok_r[vs_r] <= run_ok_r;
            if (run_ok_r) begin
              state_r <= T_VENT;
            end else begin
              vs_end_r <= vs_r;
              vs_r     <= 1'b1;
              state_r  <= T_VSLOT;
            end
          end

          // The end and the hit on an entry already checked are registered
          // before the decision, as the hit compares whole entries
          T_VENT: begin
            vent_end_r    <= (vk_r == vsb.state.chain_len);
            vent_hit_r    <= ent_hit;
            vent_hit_ok_r <= ent_hit_ok;
            state_r       <= T_VENT_GO;
          end

          T_VENT_GO: begin
            if (vent_end_r) begin
              vlen_r[vs_r] <= vk_r;
              vs_end_r     <= vs_r;
              vs_r         <= 1'b1;
              state_r      <= T_VSLOT;
            end else if (vent_hit_r) begin
              run_ok_r <= vent_hit_ok_r;
              state_r  <= T_VENT_DONE;
            end
          end

          T_VENT_DONE: begin
            if (run_ok_r) begin
              vk_r    <= vk_r + 1'b1;
              state_r <= T_VENT;
            end else begin
              vlen_r[vs_r] <= vk_r;
              vs_end_r     <= vs_r;
              vs_r         <= 1'b1;
              state_r      <= T_VSLOT;
            end
          end

          T_CHOOSE: begin
            ch_slot_r <= pick;
            ch_len_r  <= pick_len;
            nsb_r     <= nsb;
            ak_r      <= '0;
            if (!any_rp) begin
              fail_r      <= 1'b1;
              detail_r    <= RFAIL_POINT;
              fail_addr_r <= '0;
              state_r     <= T_FINISH;
            end else begin
              apply_r <= 1'b1;
              state_r <= T_AENT;
            end
          end

          // Apply pass, base image then entries oldest first
          T_ABASE_DONE, T_AENT_DONE: begin
            if (!run_ok_r) begin
              apply_r <= 1'b0;
              fail_r  <= 1'b1;
              state_r <= T_FINISH;
              if (line_dram_err) begin
                detail_r    <= RFAIL_DRAM;
                fail_addr_r <= {line_dram_err_line, 6'd0};
              end else if (line_bad) begin
                detail_r    <= RFAIL_LINE;
                fail_addr_r <= {line_bad_line, 6'd0};
              end else begin
                detail_r    <= RFAIL_LINE;
                fail_addr_r <= '0;
              end
            end else begin
              if (state_r == T_AENT_DONE) ak_r <= ak_r + 1'b1;
              state_r <= T_AENT;
            end
          end

          T_AENT: begin
            if (ak_r == ch_len_r) begin
              apply_r <= 1'b0;
              state_r <= T_RING;
            end
          end

          // The tail ring line goes to the committer, which fills it further
          T_RING: state_r <= T_RING_WAIT;

          T_RING_WAIT: if (sb_ring_done) state_r <= T_SBW1;

          // Superblocks, other slot first, each after the previous response
          T_SBW1: state_r <= T_SBW1_WAIT;

          T_SBW1_WAIT, T_SBW2_WAIT: begin
            if (sb_write_done) begin
              if (!sb_write_ok) begin
                fail_r      <= 1'b1;
                detail_r    <= RFAIL_SB;
                fail_addr_r <= '0;
                state_r     <= T_FINISH;
              end else if (state_r == T_SBW1_WAIT) begin
                nsb_r.head.seq <= nsb_r.head.seq + 64'd1;
                state_r        <= T_SBW2;
              end else begin
                state_r <= T_FINISH;
              end
            end
          end

          T_SBW2: state_r <= T_SBW2_WAIT;

          T_FINISH: begin
            o_done  <= 1'b1;
            state_r <= T_IDLE;
          end

          // A run of the walk, leaf and line units
          T_LAUNCH: state_r <= T_RUN;

          T_RUN: begin
            if (run_bad) begin
              state_r <= T_STOP;
            end else if (units_idle) begin
              run_ok_r <= 1'b1;
              state_r  <= ret_r;
            end
          end

          T_STOP: begin
            if (units_idle) begin
              run_ok_r <= 1'b0;
              state_r  <= ret_r;
            end
          end

          T_ABANDON: begin
            if (units_idle && !sb_busy) state_r <= T_IDLE;
          end

          default: state_r <= T_IDLE;
        endcase

        if (go_base || go_entry) begin
          run_trie_r  <= go_entry;
          run_write_r <= go_write;
          ret_r       <= go_ret;
          state_r     <= T_LAUNCH;
        end
      end
    end
  end

  assign sb_read       = (state_r == T_SB_READ);
  assign sb_ring_read  = (state_r == T_RING);
  assign sb_ring_pos   = nsb_r.free.tail;
  assign sb_write      = (state_r == T_SBW1) || (state_r == T_SBW2);
  assign sb_write_slot = (state_r == T_SBW1) ? !ch_slot_r : ch_slot_r;
  assign sb_write_img  = nsb_r;

  assign o_busy        = (state_r != T_IDLE) || o_ev_valid;

  // Fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_mram_b.id, i_cfg, vsb, psb};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("fj_restore: start while busy");

  a_no_dram_in_validate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dram_aw_valid |-> run_write_r)
  else $error("fj_restore: DRAM write outside the apply pass");

  a_sb_write_after_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mram_aw_valid |-> !apply_r)
  else $error("fj_restore: superblock write during the apply pass");
`endif

endmodule
