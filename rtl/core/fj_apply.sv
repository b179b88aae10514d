// =============================================================================
// fj_apply.sv : base apply engine
// =============================================================================

module fj_apply
  import fj_cpr_pkg::*;
  import fj_apply_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  cfg_t       i_cfg,
    input  logic       i_start,
    input  logic       i_return_only,
    input  chain_ent_t i_entry,
    input  logic       i_base_valid,
    input  logic       i_base_area,
    output logic       o_done,
    output logic       o_mram_err,
    output logic       o_node_bad,

    // Bad source lines
    output logic      o_fold_valid,
    input  logic      i_fold_ready,
    output fold_req_t o_fold,
    output logic      o_lost,
    output line_t     o_lost_line,

    // Returns
    output logic  o_ret_valid,
    input  logic  i_ret_ready,
    output mptr_t o_ret_ptr,

    // MRAM client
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

  typedef enum logic [2:0] {
    A_IDLE,
    A_SETUP,
    A_COPY,
    A_RETURN,
    A_DONE
  } apply_state_e;

  typedef enum logic [2:0] {
    RG_DESC,
    RG_READ,
    RG_WAIT,
    RG_EVEN,
    RG_ODD
  } ret_state_e;

  // ---------------------------------------------------------------------------
  // Area bases
  // ---------------------------------------------------------------------------
  logic       [     PAGE_W+1:0] protected_pages;
  ma_t                          area_bytes;
  ma_t                          area_tags;
  ma_t                          tag_area0;
  ma_t                          src_data_base_r;
  ma_t                          src_tag_base_r;
  ma_t                          dst_data_base_r;
  ma_t                          dst_tag_base_r;
  chain_ent_t                   entry_r;
  logic                         base_valid_r;

  region_t    [NUM_REGIONS-1:0] regions;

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

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      entry_r         <= i_entry;
      base_valid_r    <= i_base_valid;
      src_data_base_r <= i_cfg.mram_base_image + (i_base_area ? area_bytes : '0);
      src_tag_base_r  <= tag_area0 + (i_base_area ? area_tags : '0);
      dst_data_base_r <= i_cfg.mram_base_image + (i_base_area ? '0 : area_bytes);
      dst_tag_base_r  <= tag_area0 + (i_base_area ? '0 : area_tags);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  apply_state_e state_r;
  logic         walk_start;
  logic         copy_start;
  logic         copy_done;
  logic         copy_err;
  logic         walk_busy;
  logic         walk_bad;
  logic         walk_init_done;
  logic         copy_init_done;
  logic         ret_end;
  logic         node_bad_r;
  logic         return_only_r;

  assign walk_start = ((state_r == A_SETUP) && walk_init_done && copy_init_done) ||
      ((state_r == A_COPY) && copy_done && !copy_err);
  assign copy_start = (state_r == A_SETUP) && walk_init_done && copy_init_done && !return_only_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= A_IDLE;
      node_bad_r    <= 1'b0;
      return_only_r <= 1'b0;
      o_done        <= 1'b0;
      o_mram_err    <= 1'b0;
      o_node_bad    <= 1'b0;
    end else begin
      o_done <= 1'b0;

      if (state_r == A_COPY && walk_bad) node_bad_r <= 1'b1;

      case (state_r)
        A_IDLE: begin
          if (i_start) begin
            state_r       <= A_SETUP;
            node_bad_r    <= 1'b0;
            return_only_r <= i_return_only;
          end
        end
        // A return-only run skips the copy pass
        A_SETUP: begin
          if (walk_start && return_only_r) state_r <= A_RETURN;
          else if (walk_start) state_r <= A_COPY;
        end
        A_COPY: begin
          if (copy_done && copy_err) state_r <= A_DONE;
          else if (copy_done) state_r <= A_RETURN;
        end
        A_RETURN: begin
          if (ret_end) state_r <= A_DONE;
        end
        // A return-only run writes nothing, and the copier's error flag is
        // still the one of the last copy pass
        A_DONE: begin
          if (!walk_busy) begin
            o_done     <= 1'b1;
            o_mram_err <= !return_only_r && copy_err;
            o_node_bad <= node_bad_r;
            state_r    <= A_IDLE;
          end
        end
        default: state_r <= A_IDLE;
      endcase
    end
  end

  assign o_idle = (state_r == A_IDLE);

  // ---------------------------------------------------------------------------
  // Trie walker and page queue
  // ---------------------------------------------------------------------------
  logic                        walk_desc_valid;
  logic                        walk_desc_ready;
  page_desc_t                  walk_desc;
  logic                        desc_valid;
  logic                        desc_pop;
  page_desc_t                  desc;
  logic                        leaf_release;
  logic                        leaf_rd_en;
  logic       [LEAF_BUF_W+4:0] leaf_rd_addr;
  leaf_pair_t                  leaf_rdata;
  logic                        leaf_double;
  logic                        walk_ar_valid;
  logic                        walk_ar_ready;
  mem_a_t                      walk_ar;
  logic                        walk_r_valid;

  assign walk_r_valid = i_mram_r_valid && i_mram_r.id[IID_NODE];

  fj_apply_walk u_walk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_start         (walk_start),
      .i_entry         (entry_r),
      .i_read_marked   (state_r == A_RETURN),
      .o_desc_valid    (walk_desc_valid),
      .i_desc_ready    (walk_desc_ready),
      .o_desc          (walk_desc),
      .i_leaf_release  (leaf_release),
      .i_leaf_rd_en    (leaf_rd_en),
      .i_leaf_rd_addr  (leaf_rd_addr),
      .o_leaf_rdata    (leaf_rdata),
      .o_leaf_rd_double(leaf_double),
      .o_ar_valid      (walk_ar_valid),
      .i_ar_ready      (walk_ar_ready),
      .o_ar            (walk_ar),
      .i_r_valid       (walk_r_valid),
      .i_r             (i_mram_r),
      .o_node_bad      (walk_bad),
      .o_busy          (walk_busy),
      .o_init_done     (walk_init_done)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(page_desc_t)),
      .DEPTH(4)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(walk_desc_valid),
      .o_ready(walk_desc_ready),
      .i_data (walk_desc),
      .o_valid(desc_valid),
      .i_ready(desc_pop),
      .o_data (desc),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Line copy
  // ---------------------------------------------------------------------------
  logic                    copy_desc_ready;
  logic                    copy_release;
  logic                    copy_rd_en;
  logic   [LEAF_BUF_W+4:0] copy_rd_addr;
  logic                    copy_ar_valid;
  logic                    copy_ar_ready;
  mem_a_t                  copy_ar;
  logic                    copy_r_valid;

  assign copy_r_valid = i_mram_r_valid && !i_mram_r.id[IID_NODE];

  fj_apply_copy u_copy (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (copy_start),
      .i_src_data_base (src_data_base_r),
      .i_src_tag_base  (src_tag_base_r),
      .i_dst_data_base (dst_data_base_r),
      .i_dst_tag_base  (dst_tag_base_r),
      .i_pool_base     (i_cfg.mram_pool_base),
      .i_tag_base      (i_cfg.mram_tag_base),
      .i_pool_lines    (i_cfg.mram_pool_lines),
      .i_base_valid    (base_valid_r),
      .i_desc_valid    (desc_valid && (state_r == A_COPY)),
      .o_desc_ready    (copy_desc_ready),
      .i_desc          (desc),
      .o_leaf_release  (copy_release),
      .o_leaf_rd_en    (copy_rd_en),
      .o_leaf_rd_addr  (copy_rd_addr),
      .i_leaf_rdata    (leaf_rdata),
      .i_leaf_rd_double(leaf_double),
      .o_ar_valid      (copy_ar_valid),
      .i_ar_ready      (copy_ar_ready),
      .o_ar            (copy_ar),
      .i_r_valid       (copy_r_valid),
      .i_r             (i_mram_r),
      .o_aw_valid      (o_mram_aw_valid),
      .i_aw_ready      (i_mram_aw_ready),
      .o_aw            (o_mram_aw),
      .o_w_valid       (o_mram_w_valid),
      .i_w_ready       (i_mram_w_ready),
      .o_w             (o_mram_w),
      .i_b_valid       (i_mram_b_valid),
      .i_b             (i_mram_b),
      .o_fold_valid    (o_fold_valid),
      .i_fold_ready    (i_fold_ready),
      .o_fold          (o_fold),
      .o_lost          (o_lost),
      .o_lost_line     (o_lost_line),
      .o_done          (copy_done),
      .o_mram_err      (copy_err),
      .o_init_done     (copy_init_done)
  );

  // ---------------------------------------------------------------------------
  // AR merge
  // ---------------------------------------------------------------------------
  // A presented AR stays selected until taken, so AR stays stable at the port
  logic ar_lock_r;
  logic ar_lock_walk_r;
  logic ar_sel_walk;

  assign ar_sel_walk = ar_lock_r ? ar_lock_walk_r : walk_ar_valid;
  assign o_mram_ar_valid = ar_sel_walk ? walk_ar_valid : copy_ar_valid;
  assign o_mram_ar = ar_sel_walk ? walk_ar : copy_ar;
  assign walk_ar_ready = ar_sel_walk && i_mram_ar_ready;
  assign copy_ar_ready = !ar_sel_walk && i_mram_ar_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_lock_r      <= 1'b0;
      ar_lock_walk_r <= 1'b0;
    end else begin
      ar_lock_r      <= o_mram_ar_valid && !i_mram_ar_ready;
      ar_lock_walk_r <= ar_sel_walk;
    end
  end

  // ---------------------------------------------------------------------------
  // Pointer returns, second pass over the leaves
  // ---------------------------------------------------------------------------
  ret_state_e       rg_state_r;
  logic       [4:0] rg_sector_r;
  logic             rg_pop;
  logic             rg_release;
  logic             rg_rd_en;
  logic             rg_even_ok;
  logic             rg_odd_ok;
  logic             rg_step;
  logic             rg_odd_ok_r;
  mptr_t            rg_odd_ptr_r;

  assign rg_even_ok = !leaf_double && leaf_rdata.even_valid && (leaf_rdata.even_ptr != '0) &&
      (leaf_rdata.even_ptr < i_cfg.mram_pool_lines);
  assign rg_odd_ok = !leaf_double && leaf_rdata.odd_valid && (leaf_rdata.odd_ptr != '0) &&
      (leaf_rdata.odd_ptr < i_cfg.mram_pool_lines);

  assign o_ret_valid = ((rg_state_r == RG_EVEN) && rg_even_ok) ||
      ((rg_state_r == RG_ODD) && rg_odd_ok_r);
  assign o_ret_ptr = (rg_state_r == RG_EVEN) ? leaf_rdata.even_ptr : rg_odd_ptr_r;
  assign rg_step = !o_ret_valid || i_ret_ready;

  // The leaf RAM registers its read word, so the next sector is read as the
  // even entry leaves, and the odd entry is held here meanwhile. A sector
  // takes two cycles.
  assign rg_rd_en = (rg_state_r == RG_READ) ||
      ((rg_state_r == RG_EVEN) && rg_step && (rg_sector_r != '1));

  always_ff @(posedge i_clk) begin
    if ((rg_state_r == RG_EVEN) && rg_step) begin
      rg_odd_ok_r  <= rg_odd_ok;
      rg_odd_ptr_r <= leaf_rdata.odd_ptr;
    end
  end

  assign rg_release = (rg_state_r == RG_ODD) && rg_step && (rg_sector_r == '1);
  assign rg_pop = ((state_r == A_RETURN) && (rg_state_r == RG_DESC) && desc_valid &&
      (desc.kind != PAGE_LEAF)) || rg_release;
  assign ret_end = (state_r == A_RETURN) && (rg_state_r == RG_DESC) && desc_valid &&
      (desc.kind == PAGE_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rg_state_r  <= RG_DESC;
      rg_sector_r <= '0;
    end else begin
      case (rg_state_r)
        RG_DESC: begin
          if (state_r == A_RETURN && desc_valid && desc.kind == PAGE_LEAF) begin
            rg_sector_r <= '0;
            rg_state_r  <= RG_READ;
          end
        end
        RG_READ: rg_state_r <= RG_WAIT;
        RG_WAIT: rg_state_r <= RG_EVEN;
        RG_EVEN: if (rg_step) rg_state_r <= RG_ODD;
        RG_ODD: begin
          if (rg_step) begin
            rg_sector_r <= rg_sector_r + 1'b1;
            if (rg_sector_r == '1) rg_state_r <= RG_DESC;
            else rg_state_r <= RG_EVEN;
          end
        end
        default: rg_state_r <= RG_DESC;
      endcase
    end
  end

  // Leaf buffer port and queue owner
  always_comb begin
    if (state_r == A_RETURN) begin
      desc_pop     = rg_pop;
      leaf_release = rg_release;
      leaf_rd_en   = rg_rd_en;
      leaf_rd_addr = {desc.leaf, (rg_state_r == RG_EVEN) ? rg_sector_r + 1'b1 : rg_sector_r};
    end else begin
      desc_pop     = copy_desc_ready;
      leaf_release = copy_release;
      leaf_rd_en   = copy_rd_en;
      leaf_rd_addr = copy_rd_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle)
  else $error("fj_apply: start while busy");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mram_ar_valid && !i_mram_ar_ready) |=> (o_mram_ar_valid && $stable(
      o_mram_ar
  )))
  else $error("fj_apply: AR changed while stalled");

  a_ret_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ret_valid && !i_ret_ready) |=> (o_ret_valid && $stable(
      o_ret_ptr
  )))
  else $error("fj_apply: return changed while stalled");

  a_ret_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ret_valid |-> ((o_ret_ptr != '0) && (o_ret_ptr < i_cfg.mram_pool_lines)))
  else $error("fj_apply: returned pointer outside the pool");

  a_r_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mram_r_valid |-> (state_r == A_COPY || state_r == A_RETURN || state_r == A_DONE))
  else $error("fj_apply: read data while idle");
`endif

endmodule
