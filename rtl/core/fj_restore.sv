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
    output logic        o_done,
    output logic        o_ok,
    output logic [ 2:0] o_fail_detail,
    output logic        o_chosen_slot,
    output logic [ 2:0] o_prefix_len,
    output logic [63:0] o_chosen_seq,
    output logic        o_other_valid,
    output logic [ 2:0] o_other_prefix_len,
    output logic [63:0] o_other_seq,
    output sb_t         o_new_sb,
    output logic        o_new_slot,
    output logic [31:0] o_lines_restored,
    output logic [31:0] o_apply_cycles,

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
    T_VENT_DONE,
    T_CHOOSE,
    T_ABASE_DONE,
    T_AENT,
    T_AENT_DONE,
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
  // Areas
  // ---------------------------------------------------------------------------
  logic    [     PAGE_W+1:0] protected_pages;
  ma_t                       area_bytes;
  ma_t                       area_tags;
  ma_t                       tag_area0;

  region_t [NUM_REGIONS-1:0] regions;

  assign regions = i_cfg.region;

  always_comb begin
    protected_pages = '0;
    for (int unsigned k = 0; k < NUM_REGIONS; k++) begin
      protected_pages = protected_pages + (PAGE_W + 2)'(regions[k].pages);
    end
  end

  // One area is P lines of 64 bytes and P tags of 16 bytes
  assign area_bytes = ma_t'({protected_pages, 12'd0});
  assign area_tags  = ma_t'({protected_pages, 10'd0});
  assign tag_area0  = i_cfg.mram_tag_base + ma_t'({i_cfg.mram_pool_lines, 4'd0});

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  top_state_e state_r;
  top_state_e ret_r;
  logic       run_trie_r;
  logic       run_write_r;
  logic       run_ok_r;
  chain_ent_t run_entry_r;
  arena_map_t map_r;
  ma_t        base_data_r;
  ma_t        base_tag_r;
  logic       launch;
  logic       stop;

  assign launch = (state_r == T_LAUNCH);
  assign stop   = (state_r == T_STOP) || (state_r == T_ABANDON);

  // Superblocks
  logic         sb_read;
  logic         sb_read_done;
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
      .i_write     (sb_write),
      .i_write_slot(sb_write_slot),
      .i_write_sb  (sb_write_img),
      .o_write_done(sb_write_done),
      .o_write_ok  (sb_write_ok),
      .o_written   (sb_written),
      .o_ar_valid  (sb_ar_valid),
      .i_ar_ready  (sb_ar_ready),
      .o_ar        (sb_ar),
      .i_r_valid   (i_mram_r_valid && (i_mram_r.id == IID_SB)),
      .i_r         (i_mram_r),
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

  // Interior walk
  logic      walk_leaf_valid;
  logic      walk_leaf_ready;
  leaf_req_t walk_leaf;
  logic      walk_ar_valid;
  logic      walk_ar_ready;
  mem_a_t    walk_ar;
  logic      walk_bad;
  logic      walk_busy;
  logic      walk_init_done;

  fj_restore_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (launch && run_trie_r),
      .i_stop      (stop),
      .i_entry     (run_entry_r),
      .i_map       (map_r),
      .o_leaf_valid(walk_leaf_valid),
      .i_leaf_ready(walk_leaf_ready),
      .o_leaf      (walk_leaf),
      .o_ar_valid  (walk_ar_valid),
      .i_ar_ready  (walk_ar_ready),
      .o_ar        (walk_ar),
      .i_r_valid   (i_mram_r_valid && (i_mram_r.id == IID_INT)),
      .i_r         (i_mram_r),
      .o_bad       (walk_bad),
      .o_busy      (walk_busy),
      .o_init_done (walk_init_done)
  );

  // Leaves and base lines
  logic      job_valid;
  logic      job_ready;
  line_job_t job;
  logic      leaf_ar_valid;
  logic      leaf_ar_ready;
  mem_a_t    leaf_ar;
  logic      leaf_bad;
  logic      leaf_busy;
  logic      leaf_init_done;

  fj_restore_leaf u_leaf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_start_trie(launch && run_trie_r),
      .i_start_base(launch && !run_trie_r),
      .i_stop      (stop),
      .i_entry     (run_entry_r),
      .i_map       (map_r),
      .i_base_data (base_data_r),
      .i_base_tag  (base_tag_r),
      .i_leaf_valid(walk_leaf_valid),
      .o_leaf_ready(walk_leaf_ready),
      .i_leaf      (walk_leaf),
      .o_ar_valid  (leaf_ar_valid),
      .i_ar_ready  (leaf_ar_ready),
      .o_ar        (leaf_ar),
      .i_r_valid   (i_mram_r_valid && (i_mram_r.id == IID_LEAF)),
      .i_r         (i_mram_r),
      .o_job_valid (job_valid),
      .i_job_ready (job_ready),
      .o_job       (job),
      .o_bad       (leaf_bad),
      .o_busy      (leaf_busy),
      .o_init_done (leaf_init_done)
  );

  // Line reads, checks and DRAM writes
  logic   line_ar_valid;
  logic   line_ar_ready;
  mem_a_t line_ar;
  logic   line_bad;
  line_t  line_bad_line;
  logic   line_dram_err;
  line_t  line_dram_err_line;
  logic   line_done;
  logic   line_busy;
  logic   line_init_done;

  fj_restore_line u_line (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (launch),
      .i_write        (run_write_r),
      .i_stop         (stop),
      .i_job_valid    (job_valid),
      .o_job_ready    (job_ready),
      .i_job          (job),
      .o_ar_valid     (line_ar_valid),
      .i_ar_ready     (line_ar_ready),
      .o_ar           (line_ar),
      .i_r_valid      (i_mram_r_valid && !i_mram_r.id[IID_STREAM]),
      .i_r            (i_mram_r),
      .o_aw_valid     (o_dram_aw_valid),
      .i_aw_ready     (i_dram_aw_ready),
      .o_aw           (o_dram_aw),
      .o_w_valid      (o_dram_w_valid),
      .i_w_ready      (i_dram_w_ready),
      .o_w            (o_dram_w),
      .i_b_valid      (i_dram_b_valid),
      .i_b            (i_dram_b),
      .o_bad          (line_bad),
      .o_bad_line     (line_bad_line),
      .o_dram_err     (line_dram_err),
      .o_dram_err_line(line_dram_err_line),
      .o_line_done    (line_done),
      .o_busy         (line_busy),
      .o_init_done    (line_init_done)
  );

  logic run_bad;
  logic units_idle;

  assign run_bad    = (run_trie_r && walk_bad) || leaf_bad || line_bad || line_dram_err;
  assign units_idle = !walk_busy && !leaf_busy && !line_busy;

  // ---------------------------------------------------------------------------
  // AR merge, a stalled request keeps its source
  // ---------------------------------------------------------------------------
  logic [3:0] ar_req;
  logic [3:0] ar_pick;
  logic [3:0] ar_sel;
  logic [3:0] ar_lock_sel_r;
  logic       ar_lock_r;

  assign ar_req  = {line_ar_valid, leaf_ar_valid, walk_ar_valid, sb_ar_valid};
  assign ar_pick = ar_req & ~(ar_req - 4'd1);
  assign ar_sel  = ar_lock_r ? ar_lock_sel_r : ar_pick;

  always_comb begin
    o_mram_ar = line_ar;
    if (ar_sel[0]) o_mram_ar = sb_ar;
    else if (ar_sel[1]) o_mram_ar = walk_ar;
    else if (ar_sel[2]) o_mram_ar = leaf_ar;
  end

  assign o_mram_ar_valid = |(ar_req & ar_sel);
  assign sb_ar_ready     = ar_sel[0] && i_mram_ar_ready;
  assign walk_ar_ready   = ar_sel[1] && i_mram_ar_ready;
  assign leaf_ar_ready   = ar_sel[2] && i_mram_ar_ready;
  assign line_ar_ready   = ar_sel[3] && i_mram_ar_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_lock_r     <= 1'b0;
      ar_lock_sel_r <= '0;
    end else begin
      ar_lock_r     <= o_mram_ar_valid && !i_mram_ar_ready;
      ar_lock_sel_r <= ar_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Validate results
  // ---------------------------------------------------------------------------
  logic       [          3:0] pos_r;
  logic                       vs_r;
  logic                       vs_end_r;
  logic       [          2:0] vk_r;
  logic       [          1:0] taken_r;
  logic       [          1:0] base_ok_r;
  logic       [          2:0] vlen_r     [2];
  logic       [CHAIN_MAX-1:0] chk0_r;
  logic       [CHAIN_MAX-1:0] pass0_r;
  sb_t                        vsb;
  chain_ent_t [CHAIN_MAX-1:0] vchain;
  chain_ent_t                 vent;
  logic                       ent_hit;
  logic                       ent_hit_ok;
  logic                       base_hit;

  // Slot images as an unpacked pair, so that both can be indexed by a signal
  sb_t                        sb_of      [2];
  chain_ent_t [CHAIN_MAX-1:0] chain_of   [2];

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign sb_of[s]    = sb_img[s];
    assign chain_of[s] = sb_img[s].chain;
  end

  sb_t sb0;
  sb_t sb1;
  sb_t other;

  assign sb0    = sb_of[0];
  assign sb1    = sb_of[1];
  assign vsb    = sb_of[vs_r];
  assign vchain = chain_of[vs_r];
  assign vent   = vchain[vk_r];

  // The second slot reuses the result of an equal entry, or of the same
  // base area, already checked in the first slot
  chain_ent_t [CHAIN_MAX-1:0] chain0;

  assign chain0 = chain_of[0];

  always_comb begin
    ent_hit    = 1'b0;
    ent_hit_ok = 1'b0;
    for (int unsigned k = 0; k < CHAIN_MAX; k++) begin
      if (vs_r && chk0_r[k] && (chain0[k] == vent)) begin
        ent_hit    = 1'b1;
        ent_hit_ok = pass0_r[k];
      end
    end
  end

  assign base_hit = vs_r && taken_r[0] && sb0.state.base_valid &&
      (sb0.state.base_area == vsb.state.base_area);

  // Arena addresses of an entry
  function automatic arena_map_t arena_map(ma_t arena_base, logic [17:0] arena_pages,
                                           logic [23:0] int_nodes, logic [23:0] slot_pages,
                                           arena_t arena);
    arena_map_t map;
    ma_t        base;
    base = arena_base;
    for (int unsigned k = 0; k < 3; k++) begin
      if (arena[k]) base = base + ma_t'({arena_pages, 12'd0} << k);
    end
    map.int_base      = base;
    map.leaf_base     = base + ma_t'({int_nodes, 10'd0});
    map.int_hdr_base  = base + ma_t'({slot_pages, 12'd0});
    map.leaf_hdr_base = base + ma_t'({slot_pages, 12'd0}) + ma_t'({int_nodes, 4'd0});
    return map;
  endfunction

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------
  logic        has_rp   [2];
  logic [ 2:0] sel_len  [2];
  gen_t        end_gen  [2];
  logic        pick;
  logic [63:0] next_seq;

  // Per slot: the prefix that the position selects, and where it ends
  for (genvar s = 0; s < 2; s++) begin : g_choice
    sb_t                        image;
    sb_state_t                  state;
    chain_ent_t [CHAIN_MAX-1:0] chain;
    logic                       full_seen;
    logic       [          3:0] min_len;
    logic       [          3:0] len;
    chain_ent_t                 last_ent;

    assign image = sb_of[s];
    assign state = image.state;
    assign chain = chain_of[s];

    always_comb begin
      full_seen = 1'b0;
      min_len   = state.base_valid ? 4'd0 : 4'd15;
      for (int unsigned k = 0; k < CHAIN_MAX; k++) begin
        if (!full_seen && (3'(k) < vlen_r[s]) && chain[k].full) begin
          full_seen = 1'b1;
          if (!state.base_valid) min_len = 4'(k + 1);
        end
      end
    end

    assign len = {1'b0, vlen_r[s]} - pos_r;
    assign sel_len[s] = len[2:0];
    assign has_rp[s]  = taken_r[s] && (!state.base_valid || base_ok_r[s]) &&
        ({1'b0, vlen_r[s]} >= pos_r) && (len >= min_len);
    assign last_ent = chain[len[2:0]-1'b1];
    assign end_gen[s] = (len[2:0] == '0) ? state.base_gen : last_ent.last_gen;

    logic unused_fields;

    assign unused_fields = ^{image, state, last_ent};
  end

  // Later redo boundary first, then the higher sequence number
  assign pick = has_rp[1] && (!has_rp[0] || (end_gen[1] > end_gen[0]) ||
      ((end_gen[1] == end_gen[0]) && (sb1.head.seq > sb0.head.seq)));

  // The written superblocks follow the highest valid sequence number
  always_comb begin
    next_seq = '0;
    if (sb_valid[0]) next_seq = sb0.head.seq;
    if (sb_valid[1] && (sb1.head.seq > next_seq)) next_seq = sb1.head.seq;
  end

  logic                       ch_slot_r;
  logic       [          2:0] ch_len_r;
  sb_t                        nsb;
  sb_t                        nsb_r;
  logic       [          2:0] ak_r;

  sb_t                        chosen;
  chain_ent_t [CHAIN_MAX-1:0] chosen_chain;
  chain_ent_t [CHAIN_MAX-1:0] new_chain;

  assign chosen       = sb_of[pick];
  assign other        = sb_of[!pick];
  assign chosen_chain = chain_of[pick];

  always_comb begin
    new_chain = '0;
    for (int unsigned k = 0; k < CHAIN_MAX; k++) begin
      if (3'(k) < sel_len[pick]) new_chain[k] = chosen_chain[k];
    end
  end

  always_comb begin
    nsb                  = '0;
    nsb.head.magic       = SB_MAGIC;
    nsb.head.version     = SB_VERSION;
    nsb.head.seq         = next_seq + 64'd1;
    nsb.free             = chosen.free;
    nsb.region_lo        = chosen.region_lo;
    nsb.region_hi        = chosen.region_hi;
    nsb.state.base_valid = chosen.state.base_valid;
    nsb.state.base_area  = chosen.state.base_area;
    nsb.state.base_gen   = chosen.state.base_gen;
    nsb.state.chain_len  = sel_len[pick];
    nsb.chain            = new_chain;
    // A mark on an entry that stays keeps the unfinished apply visible
    if (chosen.state.apply_mark && (chosen.state.apply_idx < sel_len[pick])) begin
      nsb.state.apply_mark = 1'b1;
      nsb.state.apply_idx  = chosen.state.apply_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic                       ev_push;
  log_ent_t                   ev_in;
  logic                       fail_r;
  logic       [          2:0] detail_r;
  pa_t                        fail_addr_r;
  logic                       apply_r;
  chain_ent_t [CHAIN_MAX-1:0] cur_chain;
  logic                       units_init;

  assign cur_chain  = chain_of[ch_slot_r];
  assign units_init = walk_init_done && leaf_init_done && line_init_done;

  // Run requests: a base area or a chain entry, with or without writes
  logic       go_base;
  logic       go_entry;
  logic       go_write;
  top_state_e go_ret;
  logic       go_area;
  chain_ent_t go_ent;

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
      T_VENT: begin
        go_entry = (vk_r != vsb.state.chain_len) && !ent_hit;
        go_ret   = T_VENT_DONE;
      end
      T_CHOOSE: begin
        go_base  = (has_rp[0] || has_rp[1]) && chosen.state.base_valid;
        go_write = 1'b1;
        go_area  = chosen.state.base_area;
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
    if (go_base) begin
      base_data_r <= i_cfg.mram_base_image + (go_area ? area_bytes : '0);
      base_tag_r  <= tag_area0 + (go_area ? area_tags : '0);
    end
    if (go_entry) begin
      run_entry_r <= go_ent;
      map_r <= arena_map(
          i_cfg.mram_arena_base,
          i_cfg.mram_arena_pages,
          i_cfg.meta_int_nodes,
          i_cfg.meta_slot_pages,
          go_ent.arena
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= T_IDLE;
      ret_r       <= T_IDLE;
      run_trie_r  <= 1'b0;
      run_write_r <= 1'b0;
      run_ok_r    <= 1'b0;
      vs_r        <= 1'b0;
      vs_end_r    <= 1'b0;
      vk_r        <= '0;
      ak_r        <= '0;
      taken_r     <= '0;
      base_ok_r   <= '0;
      chk0_r      <= '0;
      pass0_r     <= '0;
      fail_r      <= 1'b0;
      detail_r    <= RFAIL_NONE;
      apply_r     <= 1'b0;
      o_done      <= 1'b0;
      o_ok        <= 1'b0;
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
              chk0_r    <= '0;
              pass0_r   <= '0;
              fail_r    <= 1'b0;
              detail_r  <= RFAIL_NONE;
              apply_r   <= 1'b0;
              for (int unsigned s = 0; s < 2; s++) vlen_r[s] <= '0;
              state_r <= T_INIT;
            end
          end

          T_INIT: if (units_init) state_r <= T_SB_READ;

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

          T_VENT: begin
            if (vk_r == vsb.state.chain_len) begin
              vlen_r[vs_r] <= vk_r;
              vs_end_r     <= vs_r;
              vs_r         <= 1'b1;
              state_r      <= T_VSLOT;
            end else if (ent_hit) begin
              run_ok_r <= ent_hit_ok;
              state_r  <= T_VENT_DONE;
            end
          end

          T_VENT_DONE: begin
            if (!vs_r) begin
              chk0_r[vk_r]  <= 1'b1;
              pass0_r[vk_r] <= run_ok_r;
            end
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
            ch_len_r  <= sel_len[pick];
            nsb_r     <= nsb;
            ak_r      <= '0;
            if (!has_rp[0] && !has_rp[1]) begin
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
              state_r <= T_SBW1;
            end
          end

          // Superblocks, chosen slot first, each after the previous response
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
            o_ok    <= !fail_r;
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
  assign sb_write      = (state_r == T_SBW1) || (state_r == T_SBW2);
  assign sb_write_slot = (state_r == T_SBW1) ? ch_slot_r : !ch_slot_r;
  assign sb_write_img  = nsb_r;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fail_detail      <= '0;
      o_chosen_slot      <= 1'b0;
      o_prefix_len       <= '0;
      o_chosen_seq       <= '0;
      o_other_valid      <= 1'b0;
      o_other_prefix_len <= '0;
      o_other_seq        <= '0;
      o_new_slot         <= 1'b0;
      o_lines_restored   <= '0;
      o_apply_cycles     <= '0;
    end else begin
      if (state_r == T_IDLE && i_start) begin
        o_fail_detail    <= '0;
        o_other_valid    <= 1'b0;
        o_lines_restored <= '0;
        o_apply_cycles   <= '0;
      end
      if (state_r == T_CHOOSE) begin
        o_chosen_slot      <= pick;
        o_prefix_len       <= sel_len[pick];
        o_chosen_seq       <= chosen.head.seq;
        o_other_valid      <= has_rp[!pick];
        o_other_prefix_len <= sel_len[!pick];
        o_other_seq        <= other.head.seq;
      end
      if (state_r == T_SBW2_WAIT && sb_write_done) o_new_slot <= !ch_slot_r;
      if (state_r == T_FINISH) o_fail_detail <= detail_r;
      if (apply_r) o_apply_cycles <= o_apply_cycles + 1'b1;
      if (line_done) o_lines_restored <= o_lines_restored + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == T_SBW2_WAIT && sb_write_done) o_new_sb <= sb_written;
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_comb begin
    ev_in   = '0;
    ev_push = 1'b0;
    if (state_r == T_CHOOSE && has_rp[0] && has_rp[1]) begin
      ev_push      = 1'b1;
      ev_in.code   = EV_RESTORE_OTHER;
      ev_in.detail = 16'(sel_len[!pick]);
      ev_in.addr   = other.head.seq[PA_W-1:0];
    end else if (state_r == T_FINISH && fail_r) begin
      ev_push      = 1'b1;
      ev_in.code   = EV_RESTORE_FAILED;
      ev_in.detail = 16'(detail_r);
      ev_in.addr   = fail_addr_r;
    end else if (state_r == T_FINISH) begin
      ev_push      = 1'b1;
      ev_in.code   = EV_RESTORE_DONE;
      ev_in.detail = 16'(ch_len_r);
      ev_in.addr   = o_chosen_seq[PA_W-1:0];
    end
  end

  logic [1:0] ev_count;

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(log_ent_t)),
      .DEPTH(2)
  ) u_ev_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ev_push),
      .o_ready(),
      .i_data (ev_in),
      .o_valid(o_ev_valid),
      .i_ready(i_ev_ready),
      .o_data (o_ev),
      .o_count(ev_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_busy = (state_r != T_IDLE) || o_ev_valid;

  // Fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_mram_b.id, ev_count, i_cfg, chosen, vsb, sb0, sb1, other};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("fj_restore: start while busy");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mram_ar_valid && !i_mram_ar_ready) |=> (o_mram_ar_valid && $stable(
      o_mram_ar
  )))
  else $error("fj_restore: MRAM AR changed while stalled");

  a_ev_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_push |-> (ev_count != 2'd2))
  else $error("fj_restore: event queue overflow");

  a_no_dram_in_validate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dram_aw_valid |-> run_write_r)
  else $error("fj_restore: DRAM write outside the apply pass");

  a_sb_write_after_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mram_aw_valid |-> !apply_r)
  else $error("fj_restore: superblock write during the apply pass");

  a_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mram_r_valid |-> (!i_mram_r.id[IID_STREAM] || (i_mram_r.id == IID_SB) ||
      (i_mram_r.id == IID_INT) || (i_mram_r.id == IID_LEAF)))
  else $error("fj_restore: read data with an unknown IID");
`endif

endmodule
