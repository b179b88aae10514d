// =============================================================================
// fj_trie_walk_slots.sv : build slot roles, allocators and lost state
// =============================================================================

module fj_trie_walk_slots
  import fj_cpr_pkg::*;
  import fj_trie_pkg::*;
#(
    parameter bit REDO_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Only the metadata area fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic i_start,
    output logic o_start_done,
    output logic o_slot_ready,
    output logic o_running,

    input  logic i_take_op,
    input  gen_t i_op_gen,
    input  logic i_mark_go,
    input  gen_t i_mark_gen,
    output logic o_gen_known,
    output gen_t o_cur_gen,
    output logic o_spare_ready,
    input  logic i_fwd_done,
    input  logic i_prev_drop,
    output logic o_fwd_open,

    input  slot_t                   i_alloc_slot,
    input  logic                    i_alloc_int,
    input  logic                    i_alloc_leaf,
    output node_t [BUILD_SLOTS-1:0] o_int_next,
    output node_t [BUILD_SLOTS-1:0] o_leaf_next,
    input  logic                    i_sc_set,
    input  slot_t                   i_sc_set_slot,
    input  logic  [    SHORT_W-1:0] i_sc_set_prefix,
    input  node_t                   i_sc_set_node,
    input  slot_t                   i_sc_slot,
    input  logic  [    SHORT_W-1:0] i_sc_prefix,
    output logic                    o_sc_hit,
    output node_t                   o_sc_node,
    input  slot_t                   i_pair_slot,
    input  logic  [    SHORT_W-1:0] i_pair_prefix,
    output logic                    o_pair_hit,
    output node_t                   o_pair_node,
    input  logic                    i_prev_write,

    output slot_t o_cur_slot,
    output slot_t o_prev_slot,
    output logic  o_prev_valid,
    output gen_t  o_prev_gen,
    output node_t o_prev_int_count,
    output node_t o_prev_leaf_count,
    output logic  o_prev_synced,
    output logic  o_prev_flushed,

    output logic o_trie_lost,
    output pa_t  o_lost_addr,
    output logic o_lost,
    input  logic i_cache_lost,
    input  pa_t  i_cache_lost_addr,

    output pa_t  [BUILD_SLOTS-1:0] o_leaf_base,
    output pa_t  [BUILD_SLOTS-1:0] o_int_base,
    output logic [BUILD_SLOTS-1:0] o_flush_mask,
    input  logic                   i_flush_busy,
    output logic                   o_inv_all,
    output logic [BUILD_SLOTS-1:0] o_inv_mask,

    output logic         o_fmt_go,
    output pa_t          o_fmt_base,
    output logic  [23:0] o_fmt_pages,
    output node_t        o_fmt_int_nodes,
    input  logic         i_fmt_busy,
    input  logic         i_fmt_done,
    input  logic         i_fmt_err,
    input  pa_t          i_fmt_err_addr
);

  // ---------------------------------------------------------------------------
  // Role and format state
  // ---------------------------------------------------------------------------
  pa_t                     slot_base_r     [BUILD_SLOTS];
  pa_t                     leaf_base_r     [BUILD_SLOTS];
  logic  [           23:0] slot_pages_r;
  node_t                   int_nodes_r;
  // Pool bound for the allocator assertion
  /* verilator lint_off UNUSEDSIGNAL */
  node_t                   leaf_limit_r;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t                   cur_slot_r;
  slot_t                   prev_slot_r;
  slot_t                   spare_slot_r;
  logic                    prev_used_r;
  logic                    prev_walk_r;
  gen_t                    prev_gen_r;
  logic                    spare_ready_r;
  logic                    fwd_open_r;
  logic                    running_r;
  logic                    starting_r;
  logic  [            1:0] start_step_r;
  logic                    fmt_pending_r;
  logic                    fmt_stale_r;
  logic                    fmt_bad_r;
  slot_t                   fmt_slot_r;
  gen_t                    cur_gen_r;
  logic                    gen_known_r;
  logic                    lost_r;
  node_t                   int_next_r      [BUILD_SLOTS];
  node_t                   leaf_next_r     [BUILD_SLOTS];
  logic  [BUILD_SLOTS-1:0] sc_valid_r;
  logic  [    SHORT_W-1:0] sc_prefix_r     [BUILD_SLOTS];
  node_t                   sc_node_r       [BUILD_SLOTS];

  logic                    fmt_start;
  logic                    fmt_done;
  logic                    fmt_err;
  logic  [BUILD_SLOTS-1:0] fmt_start_mask;
  logic                    fwd_close;
  logic                    swap;
  logic                    recover;
  pa_t                     meta_base;
  pa_t                     slot_bytes;
  pa_t                     int_bytes;

  assign meta_base  = {i_cfg.meta_base, 12'h0};
  assign slot_bytes = PA_W'({i_cfg.meta_slot_pages, 12'h0});
  assign int_bytes  = PA_W'({i_cfg.meta_int_nodes, 10'h0});

  // A mark of a new generation swaps the roles. Under a lost trie the same
  // swap is the recovery, and the old current slot holds nothing walkable.
  assign swap       = i_mark_go && gen_known_r && (i_mark_gen != cur_gen_r);
  assign recover    = swap && lost_r;

  // The copier done input is a level and is tied high without a copier, so
  // only an open window is closed by it.
  assign fwd_close  = REDO_EN && i_fwd_done && fwd_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_pages_r    <= '0;
      int_nodes_r     <= '0;
      leaf_limit_r    <= '0;
      cur_slot_r      <= 2'd0;
      prev_slot_r     <= 2'd2;
      spare_slot_r    <= 2'd1;
      prev_used_r     <= 1'b0;
      prev_walk_r     <= 1'b0;
      prev_gen_r      <= '0;
      spare_ready_r   <= 1'b0;
      fwd_open_r      <= 1'b0;
      running_r       <= 1'b0;
      starting_r      <= 1'b0;
      start_step_r    <= '0;
      fmt_pending_r   <= 1'b0;
      fmt_stale_r     <= 1'b0;
      fmt_bad_r       <= 1'b0;
      fmt_slot_r      <= '0;
      cur_gen_r       <= '0;
      gen_known_r     <= 1'b0;
      sc_valid_r      <= '0;
      for (int unsigned s = 0; s < BUILD_SLOTS; s++) begin
        slot_base_r[s] <= '0;
        leaf_base_r[s] <= '0;
        int_next_r[s]  <= '0;
        leaf_next_r[s] <= '0;
        sc_prefix_r[s] <= '0;
        sc_node_r[s]   <= '0;
      end
      o_start_done <= 1'b0;
    end else begin
      o_start_done <= 1'b0;

      // Node allocation and shortcut
      if (i_alloc_int) int_next_r[i_alloc_slot] <= int_next_r[i_alloc_slot] + 1'b1;
      if (i_alloc_leaf) leaf_next_r[i_alloc_slot] <= leaf_next_r[i_alloc_slot] + 1'b1;
      if (i_sc_set) begin
        sc_valid_r[i_sc_set_slot]  <= 1'b1;
        sc_prefix_r[i_sc_set_slot] <= i_sc_set_prefix;
        sc_node_r[i_sc_set_slot]   <= i_sc_set_node;
      end

      // Generation
      if (i_take_op && !gen_known_r) begin
        gen_known_r <= 1'b1;
        cur_gen_r   <= i_op_gen;
      end
      if (i_mark_go) begin
        gen_known_r <= 1'b1;
        cur_gen_r   <= i_mark_gen;
      end

      // Role swap
      if (swap) begin
        prev_slot_r  <= cur_slot_r;
        cur_slot_r   <= spare_slot_r;
        spare_slot_r <= prev_slot_r;
        prev_used_r  <= 1'b1;
        prev_walk_r  <= REDO_EN && !lost_r;
        prev_gen_r   <= cur_gen_r;
        fwd_open_r   <= REDO_EN && !lost_r;
        if (prev_used_r) begin
          spare_ready_r <= 1'b0;
          fmt_pending_r <= 1'b1;
          fmt_slot_r    <= prev_slot_r;
        end
      end
      if (fwd_close) fwd_open_r <= 1'b0;

      // Formatting, repeated after a burst error
      if (fmt_start) begin
        fmt_pending_r <= 1'b0;
        int_next_r[fmt_slot_r] <= node_t'(1);
        leaf_next_r[fmt_slot_r] <= node_t'(1);
        sc_valid_r[fmt_slot_r] <= 1'b0;
      end
      if (fmt_err) fmt_bad_r <= 1'b1;
      if (i_fmt_done) fmt_stale_r <= 1'b0;
      if (fmt_done) begin
        fmt_bad_r <= 1'b0;
        if (fmt_bad_r || fmt_err) begin
          fmt_pending_r <= 1'b1;
        end else if (starting_r) begin
          start_step_r <= start_step_r + 1'b1;
          if (start_step_r == 2'd2) begin
            starting_r    <= 1'b0;
            running_r     <= 1'b1;
            spare_ready_r <= 1'b1;
            o_start_done  <= 1'b1;
          end else begin
            fmt_pending_r <= 1'b1;
            fmt_slot_r    <= fmt_slot_r + 1'b1;
          end
        end else begin
          spare_ready_r <= 1'b1;
        end
      end

      // Start: every slot is formatted in turn
      if (i_start) begin
        slot_base_r[0] <= meta_base;
        slot_base_r[1] <= meta_base + slot_bytes;
        slot_base_r[2] <= meta_base + (slot_bytes << 1);
        leaf_base_r[0] <= meta_base + int_bytes;
        leaf_base_r[1] <= meta_base + slot_bytes + int_bytes;
        leaf_base_r[2] <= meta_base + (slot_bytes << 1) + int_bytes;
        slot_pages_r   <= i_cfg.meta_slot_pages;
        int_nodes_r    <= i_cfg.meta_int_nodes;
        leaf_limit_r   <= {i_cfg.meta_slot_pages[20:0], 3'h0} - {i_cfg.meta_int_nodes[22:0], 1'b0};
        cur_slot_r     <= 2'd0;
        spare_slot_r   <= 2'd1;
        prev_slot_r    <= 2'd2;
        prev_used_r    <= 1'b0;
        prev_walk_r    <= 1'b0;
        spare_ready_r  <= 1'b0;
        fwd_open_r     <= 1'b0;
        running_r      <= 1'b0;
        starting_r     <= 1'b1;
        start_step_r   <= '0;
        fmt_pending_r  <= 1'b1;
        fmt_stale_r    <= i_fmt_busy;
        fmt_bad_r      <= 1'b0;
        fmt_slot_r     <= 2'd0;
        gen_known_r    <= 1'b0;
        sc_valid_r     <= '0;
      end
    end
  end

  // The formatter may still be busy with a background slot when a start
  // arrives, so the first job of the start waits for it.
  assign fmt_start = fmt_pending_r && !i_fmt_busy && !i_start;

  // A job still running at a start belongs to the run before it, so its
  // errors and its done are dropped. Every start job is launched while
  // starting, so a done taken while starting is a step of this start.
  assign fmt_done  = i_fmt_done && !fmt_stale_r && !i_start;
  assign fmt_err   = i_fmt_err && !fmt_stale_r && !i_start;

  always_comb begin
    fmt_start_mask = '0;
    fmt_start_mask[fmt_slot_r] = fmt_start;
  end

  assign o_fmt_go        = fmt_start;
  assign o_fmt_base      = slot_base_r[fmt_slot_r];
  assign o_fmt_pages     = slot_pages_r;
  assign o_fmt_int_nodes = int_nodes_r;

  // ---------------------------------------------------------------------------
  // Frame invalidation and write-back of the previous trie
  // ---------------------------------------------------------------------------
  // The previous slot is flushed at the swap, when the window closes, and
  // whenever it is dirty outside the window. A flush ends when no frame of
  // the slot is dirty and none of its bursts is open, so the slot is in
  // sync from then until the next pointer write.
  logic [BUILD_SLOTS-1:0] drop_mask;
  logic                   flush_r;
  logic                   prev_dirty_r;
  logic                   flush_set;
  logic                   flush_end;
  logic                   swap_flush_r;
  logic                   flushed_r;

  always_comb begin
    drop_mask = '0;
    if (swap && !REDO_EN) drop_mask[cur_slot_r] = 1'b1;
    if (REDO_EN && i_prev_drop) drop_mask[prev_slot_r] = 1'b1;
  end

  assign o_inv_all = i_start || recover;
  assign o_inv_mask = fmt_start_mask | drop_mask;

  assign flush_set  = REDO_EN && ((swap && !lost_r) || fwd_close ||
      (prev_dirty_r && prev_walk_r && !fwd_open_r && !flush_r));
  assign flush_end = flush_r && !i_flush_busy && !flush_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r      <= 1'b0;
      prev_dirty_r <= 1'b0;
      swap_flush_r <= 1'b0;
      flushed_r    <= 1'b0;
    end else if (i_start || recover) begin
      flush_r      <= 1'b0;
      prev_dirty_r <= 1'b0;
      swap_flush_r <= 1'b0;
      flushed_r    <= 1'b0;
    end else begin
      // The flush started by the swap ends the only period in which the
      // valid bits of the previous trie can still be missing from DRAM
      if (swap) begin
        swap_flush_r <= REDO_EN;
        flushed_r    <= 1'b0;
      end else if (swap_flush_r && flush_end) begin
        swap_flush_r <= 1'b0;
        flushed_r    <= 1'b1;
      end

      if (flush_set) flush_r <= 1'b1;
      else if (flush_end) flush_r <= 1'b0;
      if (swap) prev_dirty_r <= 1'b1;
      else if (i_prev_write) prev_dirty_r <= 1'b1;
      else if (flush_end || i_prev_drop) prev_dirty_r <= 1'b0;
    end
  end

  always_comb begin
    o_flush_mask = '0;
    o_flush_mask[prev_slot_r] = flush_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_prev_synced <= 1'b0;
    else o_prev_synced <= REDO_EN && !prev_dirty_r && !i_prev_write && !swap && !i_start;
  end

  // ---------------------------------------------------------------------------
  // Lost trie
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r      <= 1'b0;
      o_trie_lost <= 1'b0;
      o_lost_addr <= '0;
    end else begin
      o_trie_lost <= 1'b0;
      if (i_start || recover) begin
        lost_r <= 1'b0;
      end else if (!lost_r && (i_cache_lost || fmt_err)) begin
        lost_r      <= 1'b1;
        o_trie_lost <= 1'b1;
        o_lost_addr <= i_cache_lost ? i_cache_lost_addr : i_fmt_err_addr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < BUILD_SLOTS; s++) begin : g_slot
    assign o_leaf_base[s] = leaf_base_r[s];
    assign o_int_base[s]  = slot_base_r[s];
    assign o_int_next[s]  = int_next_r[s];
    assign o_leaf_next[s] = leaf_next_r[s];
  end

  assign o_sc_hit          = sc_valid_r[i_sc_slot] && (sc_prefix_r[i_sc_slot] == i_sc_prefix);
  assign o_sc_node         = sc_node_r[i_sc_slot];
  assign o_pair_hit        = sc_valid_r[i_pair_slot] && (sc_prefix_r[i_pair_slot] == i_pair_prefix);
  assign o_pair_node       = sc_node_r[i_pair_slot];

  assign o_slot_ready      = running_r && spare_ready_r;
  assign o_running         = running_r && !starting_r;
  assign o_spare_ready     = spare_ready_r;
  assign o_gen_known       = gen_known_r;
  assign o_cur_gen         = cur_gen_r;
  assign o_fwd_open        = fwd_open_r && !fwd_close;
  assign o_lost            = lost_r;
  assign o_cur_slot        = cur_slot_r;
  assign o_prev_slot       = prev_slot_r;
  assign o_prev_valid      = prev_walk_r;
  assign o_prev_flushed    = prev_walk_r && flushed_r;
  assign o_prev_gen        = prev_gen_r;
  assign o_prev_int_count  = int_next_r[prev_slot_r];
  assign o_prev_leaf_count = leaf_next_r[prev_slot_r];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_int_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_alloc_int && int_next_r[i_alloc_slot] >= int_nodes_r))
  else $error("fj_trie_walk_slots: interior pool overflow");

  a_leaf_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_alloc_leaf && leaf_next_r[i_alloc_slot] >= leaf_limit_r))
  else $error("fj_trie_walk_slots: leaf pool overflow");

  a_format_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fmt_go && i_fmt_busy))
  else $error("fj_trie_walk_slots: format started while the formatter is busy");

  a_fmt_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_fmt_go && (fmt_slot_r >= BUILD_SLOTS)))
  else $error("fj_trie_walk_slots: format of a slot outside the build slots");

  a_start_formatted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_start_done |-> (!i_fmt_busy && !fmt_pending_r && !fmt_stale_r))
  else $error("fj_trie_walk_slots: start done with a slot still to format");

  a_swap_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(swap && !spare_ready_r))
  else $error("fj_trie_walk_slots: swap without a formatted spare");
`endif

endmodule
