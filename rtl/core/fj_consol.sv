// =============================================================================
// fj_consol.sv : consolidator, merge of two checkpoint tries
// =============================================================================

module fj_consol
  import fj_cpr_pkg::*;
  import fj_consol_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  cfg_t             i_cfg,
    input  logic             i_start,
    input  chain_ent_t       i_entry_a,
    input  chain_ent_t       i_entry_b,
    input  arena_t           i_arena,
    input  logic       [1:0] i_level,
    output logic             o_done,
    output chain_ent_t       o_result,
    output logic             o_mram_err,
    output logic             o_node_bad,

    // Lost lines
    output logic      o_fold_valid,
    input  logic      i_fold_ready,
    output fold_req_t o_fold,
    output logic      o_lost,
    output line_t     o_lost_line,

    // Returns
    output logic  o_ret_valid,
    input  logic  i_ret_ready,
    output mptr_t o_ret_ptr,

    // MRAM client, IID[3:0] only
    output logic   o_mram_aw_valid,
    input  logic   i_mram_aw_ready,
    output mem_a_t o_mram_aw,
    output logic   o_mram_w_valid,
    input  logic   i_mram_w_ready,
    output mem_w_t o_mram_w,
    input  logic   i_mram_b_valid,
    input  mem_b_t i_mram_b,
    output logic   o_mram_ar_valid,
    input  logic   i_mram_ar_ready,
    output mem_a_t o_mram_ar,
    input  logic   i_mram_r_valid,
    input  mem_r_t i_mram_r,

    output logic o_idle
);

  localparam int unsigned READERS = 3;

  typedef enum logic [1:0] {
    C_IDLE,
    C_SETUP,
    C_RUN
  } consol_state_e;

  // ---------------------------------------------------------------------------
  // Arena maps
  // ---------------------------------------------------------------------------
  function automatic arena_map_t arena_map(ma_t arena_base, logic [17:0] arena_pages,
                                           logic [23:0] int_nodes, logic [23:0] slot_pages,
                                           arena_t arena);
    arena_map_t map;
    logic [20:0] stride;
    logic [20:0] page;
    stride = 21'(arena_pages);
    page          = (arena[0] ? stride : '0) + (arena[1] ? {stride[19:0], 1'b0} : '0) +
        (arena[2] ? {stride[18:0], 2'b0} : '0);
    map.int_base = arena_base + ma_t'({page, 12'd0});
    map.leaf_base = map.int_base + ma_t'({int_nodes, 10'd0});
    map.int_hdr = map.int_base + ma_t'({slot_pages, 12'd0});
    map.leaf_hdr = map.int_hdr + ma_t'({int_nodes, 4'd0});
    return map;
  endfunction

  ma_t         arena_base;
  logic [17:0] arena_pages;
  logic [23:0] int_nodes;
  logic [23:0] slot_pages;

  assign arena_base  = i_cfg.mram_arena_base;
  assign arena_pages = i_cfg.mram_arena_pages;
  assign int_nodes   = i_cfg.meta_int_nodes;
  assign slot_pages  = i_cfg.meta_slot_pages;

  consol_state_e       state_r;
  arena_map_t          map_a_r;
  arena_map_t          map_b_r;
  arena_map_t          map_out_r;
  chain_ent_t          entry_a_r;
  chain_ent_t          entry_b_r;
  arena_t              arena_r;
  logic          [1:0] level_r;
  logic                run_start;
  logic                init_done;
  logic                wr_end;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      map_a_r   <= arena_map(arena_base, arena_pages, int_nodes, slot_pages, i_entry_a.arena);
      map_b_r   <= arena_map(arena_base, arena_pages, int_nodes, slot_pages, i_entry_b.arena);
      map_out_r <= arena_map(arena_base, arena_pages, int_nodes, slot_pages, i_arena);
      entry_a_r <= i_entry_a;
      entry_b_r <= i_entry_b;
      arena_r   <= i_arena;
      level_r   <= i_level;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= C_IDLE;
    end else begin
      case (state_r)
        C_IDLE:  if (i_start) state_r <= C_SETUP;
        C_SETUP: state_r <= C_RUN;
        C_RUN:   if (wr_end) state_r <= C_IDLE;
        default: state_r <= C_IDLE;
      endcase
    end
  end

  assign run_start = (state_r == C_SETUP);
  assign o_idle    = (state_r == C_IDLE) && init_done;
  assign o_done    = (state_r == C_RUN) && wr_end;

  // ---------------------------------------------------------------------------
  // Sub-units
  // ---------------------------------------------------------------------------
  logic   [READERS-1:0] ar_valid;
  logic   [READERS-1:0] ar_ready;
  mem_a_t [READERS-1:0] ar;
  logic   [READERS-1:0] r_valid;

  logic                 a_valid;
  logic                 a_ready;
  cline_t               a_line;
  logic                 a_end;
  logic                 a_bad;
  logic                 a_marked;
  logic                 a_init;
  logic                 b_valid;
  logic                 b_ready;
  cline_t               b_line;
  logic                 b_end;
  logic                 b_bad;
  logic                 b_marked;
  logic                 b_init;
  logic                 chk_end;
  logic                 res_valid;
  logic                 res_ready;
  rline_t               res;
  logic                 wr_init;
  logic                 wr_err;
  logic                 wr_ram_bad;
  logic                 poison;
  node_t                int_count;
  node_t                leaf_count;

  fj_consol_rd u_rd_a (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (run_start),
      .i_map        (map_a_r),
      .i_int_count  (entry_a_r.ints),
      .i_leaf_count (entry_a_r.leaves),
      .i_gen        (entry_a_r.last_gen),
      .i_pool_lines (i_cfg.mram_pool_lines),
      .i_id         (4'(CID_READ_A)),
      .o_end        (a_end),
      .o_int_bad    (a_bad),
      .o_root_marked(a_marked),
      .o_init_done  (a_init),
      .o_line_valid (a_valid),
      .i_line_ready (a_ready),
      .o_line       (a_line),
      .o_ar_valid   (ar_valid[0]),
      .i_ar_ready   (ar_ready[0]),
      .o_ar         (ar[0]),
      .i_r_valid    (r_valid[0]),
      .i_r          (i_mram_r)
  );

  fj_consol_rd u_rd_b (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (run_start),
      .i_map        (map_b_r),
      .i_int_count  (entry_b_r.ints),
      .i_leaf_count (entry_b_r.leaves),
      .i_gen        (entry_b_r.last_gen),
      .i_pool_lines (i_cfg.mram_pool_lines),
      .i_id         (4'(CID_READ_B)),
      .o_end        (b_end),
      .o_int_bad    (b_bad),
      .o_root_marked(b_marked),
      .o_init_done  (b_init),
      .o_line_valid (b_valid),
      .i_line_ready (b_ready),
      .o_line       (b_line),
      .o_ar_valid   (ar_valid[1]),
      .i_ar_ready   (ar_ready[1]),
      .o_ar         (ar[1]),
      .i_r_valid    (r_valid[1]),
      .i_r          (i_mram_r)
  );

  fj_consol_chk u_chk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (run_start),
      .i_pool_base (i_cfg.mram_pool_base),
      .i_tag_base  (i_cfg.mram_tag_base),
      .o_end       (chk_end),
      .i_a_valid   (a_valid),
      .o_a_ready   (a_ready),
      .i_a         (a_line),
      .i_a_end     (a_end && (state_r == C_RUN)),
      .i_b_valid   (b_valid),
      .o_b_ready   (b_ready),
      .i_b         (b_line),
      .i_b_end     (b_end && (state_r == C_RUN)),
      .o_res_valid (res_valid),
      .i_res_ready (res_ready),
      .o_res       (res),
      .o_fold_valid(o_fold_valid),
      .i_fold_ready(i_fold_ready),
      .o_fold      (o_fold),
      .o_lost      (o_lost),
      .o_lost_line (o_lost_line),
      .o_ret_valid (o_ret_valid),
      .i_ret_ready (i_ret_ready),
      .o_ret_ptr   (o_ret_ptr),
      .o_ar_valid  (ar_valid[2]),
      .i_ar_ready  (ar_ready[2]),
      .o_ar        (ar[2]),
      .i_r_valid   (r_valid[2]),
      .i_r         (i_mram_r)
  );

  // A failed node or marked root of B, or of A under a B that does not
  // replace every line
  assign poison = b_bad || b_marked || ((a_bad || a_marked) && !entry_b_r.full);

  fj_consol_wr u_wr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (run_start),
      .i_map       (map_out_r),
      .i_gen       (entry_b_r.last_gen),
      .i_in_end    (chk_end && (state_r == C_RUN)),
      .i_poison    (poison),
      .o_end       (wr_end),
      .o_mram_err  (wr_err),
      .o_ram_bad   (wr_ram_bad),
      .o_int_count (int_count),
      .o_leaf_count(leaf_count),
      .o_init_done (wr_init),
      .i_res_valid (res_valid),
      .o_res_ready (res_ready),
      .i_res       (res),
      .o_aw_valid  (o_mram_aw_valid),
      .i_aw_ready  (i_mram_aw_ready),
      .o_aw        (o_mram_aw),
      .o_w_valid   (o_mram_w_valid),
      .i_w_ready   (i_mram_w_ready),
      .o_w         (o_mram_w),
      .i_b_valid   (i_mram_b_valid),
      .i_b         (i_mram_b)
  );

  assign init_done = a_init && b_init && wr_init;

  // ---------------------------------------------------------------------------
  // AR merge: a presented request stays with its reader until taken
  // ---------------------------------------------------------------------------
  logic [READERS-1:0] ar_req;
  logic [READERS-1:0] ar_grant;
  logic [        1:0] ar_sel;
  logic [        1:0] ar_lock_idx_r;
  logic               ar_lock_r;

  assign ar_req = ar_lock_r ? (READERS'(1) << ar_lock_idx_r) : ar_valid;

  fj_rr_arb #(
      .N(READERS)
  ) u_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ar_req),
      .i_take     (o_mram_ar_valid && i_mram_ar_ready),
      .o_grant    (ar_grant),
      .o_grant_idx(ar_sel)
  );

  assign o_mram_ar_valid = ar_req != '0;
  assign o_mram_ar       = ar[ar_sel];
  assign ar_ready        = i_mram_ar_ready ? ar_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_lock_r     <= 1'b0;
      ar_lock_idx_r <= '0;
    end else begin
      ar_lock_r <= o_mram_ar_valid && !i_mram_ar_ready;
      if (o_mram_ar_valid) ar_lock_idx_r <= ar_sel;
    end
  end

  // Responses by IID[3:0]
  assign r_valid[0] = i_mram_r_valid && (i_mram_r.id[3:0] == 4'(CID_READ_A));
  assign r_valid[1] = i_mram_r_valid && (i_mram_r.id[3:0] == 4'(CID_READ_B));
  assign r_valid[2] = i_mram_r_valid && (i_mram_r.id[3:0] == 4'(CID_CHECK));

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  always_comb begin
    o_result           = '0;
    o_result.valid     = 1'b1;
    o_result.level     = level_r;
    o_result.full      = entry_a_r.full || entry_b_r.full;
    o_result.arena     = arena_r;
    o_result.first_gen = entry_a_r.first_gen;
    o_result.last_gen  = entry_b_r.last_gen;
    o_result.ints      = int_count;
    o_result.leaves    = leaf_count;
  end

  assign o_mram_err = wr_err;
  assign o_node_bad = poison || wr_ram_bad;

  // Only the routing bits and fields above are used here
  logic unused_inputs;

  assign unused_inputs = ^{i_mram_b.id, i_entry_a, i_entry_b, entry_a_r.valid, entry_a_r.level,
      entry_a_r.arena, entry_a_r.last_gen, entry_a_r.rsvd0, entry_a_r.rsvd1, entry_b_r.valid,
      entry_b_r.level, entry_b_r.arena, entry_b_r.first_gen, entry_b_r.rsvd0, entry_b_r.rsvd1,
      i_cfg};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  gen_t gen_gap;

  assign gen_gap = i_entry_b.first_gen - i_entry_a.last_gen;

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle)
  else $error("fj_consol: start while not idle");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mram_ar_valid && !i_mram_ar_ready) |=> (o_mram_ar_valid && $stable(
      o_mram_ar
  )))
  else $error("fj_consol: AR changed while stalled");

  a_r_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mram_r_valid |-> (i_mram_r.id[3:0] <= 4'(CID_CHECK)))
  else $error("fj_consol: R for no reader");

  a_b_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mram_b_valid |-> (i_mram_b.id[3:0] == 4'(CID_WRITE)))
  else $error("fj_consol: B for no writer");

  // Generations wrap, so B is newer when the gap is below half the range
  a_input_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> ((gen_gap != '0) && !gen_gap[15]))
  else $error("fj_consol: trie A is not older than trie B");
`endif

endmodule
