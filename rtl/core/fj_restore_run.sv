// =============================================================================
// fj_restore_run.sv : restore run of the walk, leaf and line units
// =============================================================================

module fj_restore_run
  import fj_cpr_pkg::*;
  import fj_restore_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,

    // Run request, a base area or a chain entry
    input logic       i_load_base,
    input logic       i_load_entry,
    input logic       i_area,
    input chain_ent_t i_entry,

    // Run control
    input  logic i_launch,
    input  logic i_trie,
    input  logic i_write,
    input  logic i_stop,
    output logic o_bad,
    output logic o_idle,
    output logic o_init_done,

    // Line results
    output logic  o_line_bad,
    output line_t o_line_bad_line,
    output logic  o_dram_err,
    output line_t o_dram_err_line,
    output logic  o_line_done,

    // MRAM reads, one stream per unit
    output logic   o_walk_ar_valid,
    input  logic   i_walk_ar_ready,
    output mem_a_t o_walk_ar,
    output logic   o_leaf_ar_valid,
    input  logic   i_leaf_ar_ready,
    output mem_a_t o_leaf_ar,
    output logic   o_line_ar_valid,
    input  logic   i_line_ar_ready,
    output mem_a_t o_line_ar,
    input  logic   i_r_int,
    input  logic   i_r_leaf,
    input  logic   i_r_line,
    input  mem_r_t i_r,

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

  // ---------------------------------------------------------------------------
  // Run entry
  // ---------------------------------------------------------------------------
  chain_ent_t entry_r;
  arena_map_t map_r;
  logic       base_area_r;

  // The arena map follows the entry by one cycle, in the launch cycle, which
  // is before the first address is taken from it
  always_ff @(posedge i_clk) begin
    if (i_load_base) base_area_r <= i_area;
    if (i_load_entry) entry_r <= i_entry;
    map_r <= arena_map(
        i_cfg.mram_arena_base,
        i_cfg.mram_arena_pages,
        i_cfg.meta_int_nodes,
        i_cfg.meta_slot_pages,
        entry_r.arena
    );
  end

  // ---------------------------------------------------------------------------
  // Interior walk
  // ---------------------------------------------------------------------------
  logic      walk_leaf_valid;
  logic      walk_leaf_ready;
  leaf_req_t walk_leaf;
  logic      walk_bad;
  logic      walk_busy;
  logic      walk_init_done;

  fj_restore_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_launch && i_trie),
      .i_stop      (i_stop),
      .i_entry     (entry_r),
      .i_map       (map_r),
      .o_leaf_valid(walk_leaf_valid),
      .i_leaf_ready(walk_leaf_ready),
      .o_leaf      (walk_leaf),
      .o_ar_valid  (o_walk_ar_valid),
      .i_ar_ready  (i_walk_ar_ready),
      .o_ar        (o_walk_ar),
      .i_r_valid   (i_r_int),
      .i_r         (i_r),
      .o_bad       (walk_bad),
      .o_busy      (walk_busy),
      .o_init_done (walk_init_done)
  );

  // ---------------------------------------------------------------------------
  // Leaves and base lines
  // ---------------------------------------------------------------------------
  logic      job_valid;
  logic      job_ready;
  line_job_t job;
  logic      leaf_bad;
  logic      leaf_busy;
  logic      leaf_init_done;

  fj_restore_leaf u_leaf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_start_trie(i_launch && i_trie),
      .i_start_base(i_launch && !i_trie),
      .i_stop      (i_stop),
      .i_entry     (entry_r),
      .i_map       (map_r),
      .i_base_area (base_area_r),
      .i_leaf_valid(walk_leaf_valid),
      .o_leaf_ready(walk_leaf_ready),
      .i_leaf      (walk_leaf),
      .o_ar_valid  (o_leaf_ar_valid),
      .i_ar_ready  (i_leaf_ar_ready),
      .o_ar        (o_leaf_ar),
      .i_r_valid   (i_r_leaf),
      .i_r         (i_r),
      .o_job_valid (job_valid),
      .i_job_ready (job_ready),
      .o_job       (job),
      .o_bad       (leaf_bad),
      .o_busy      (leaf_busy),
      .o_init_done (leaf_init_done)
  );

  // ---------------------------------------------------------------------------
  // Line reads, checks and DRAM writes
  // ---------------------------------------------------------------------------
  logic line_busy;
  logic line_init_done;

  fj_restore_line u_line (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_launch),
      .i_write        (i_write),
      .i_stop         (i_stop),
      .i_job_valid    (job_valid),
      .o_job_ready    (job_ready),
      .i_job          (job),
      .o_ar_valid     (o_line_ar_valid),
      .i_ar_ready     (i_line_ar_ready),
      .o_ar           (o_line_ar),
      .i_r_valid      (i_r_line),
      .i_r            (i_r),
      .o_aw_valid     (o_dram_aw_valid),
      .i_aw_ready     (i_dram_aw_ready),
      .o_aw           (o_dram_aw),
      .o_w_valid      (o_dram_w_valid),
      .i_w_ready      (i_dram_w_ready),
      .o_w            (o_dram_w),
      .i_b_valid      (i_dram_b_valid),
      .i_b            (i_dram_b),
      .o_bad          (o_line_bad),
      .o_bad_line     (o_line_bad_line),
      .o_dram_err     (o_dram_err),
      .o_dram_err_line(o_dram_err_line),
      .o_line_done    (o_line_done),
      .o_busy         (line_busy),
      .o_init_done    (line_init_done)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign o_bad       = (i_trie && walk_bad) || leaf_bad || o_line_bad || o_dram_err;
  assign o_idle      = !walk_busy && !leaf_busy && !line_busy;
  assign o_init_done = walk_init_done && leaf_init_done && line_init_done;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_launch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> o_idle)
  else $error("fj_restore_run: run launched while a unit is busy");
`endif

endmodule
