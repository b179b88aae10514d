// =============================================================================
// fj_regs_check.sv : start-time programming checks
// =============================================================================

module fj_regs_check
  import fj_cpr_pkg::*;
  import fj_regs_pkg::*;
#(
    parameter bit REDO_EN      = 1'b1,
    parameter bit CONSOL_BUILT = 1'b1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_quiesce_busy,
    input  logic                      i_unaligned,
    // verilator lint_off UNUSEDSIGNAL
    // Timeouts and the scrub period are not checked.
    input  cfg_t                      i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  policy_t [ERR_CLASSES-1:0] i_policy,
    output logic                      o_done,
    output perr_e                     o_code
);

  localparam int unsigned RANGES = 12;
  localparam int unsigned DRAM_RANGES = 6;
  localparam int unsigned PAIRS = 30;
  localparam int unsigned ADDR_X = 40;
  localparam int unsigned SUM_W = 32;

  typedef logic [ADDR_X-1:0] addr_x_t;

  typedef enum logic [2:0] {
    CK_IDLE,
    CK_SUM,
    CK_META,
    CK_PAIRS,
    CK_FINAL
  } ck_state_e;

  // Pairs of ranges that must not overlap: DRAM ranges 0..5, MRAM ranges 6..11
  function automatic logic [PAIRS*8-1:0] pair_table();
    logic [PAIRS*8-1:0] table_bits;
    int unsigned k;
    table_bits = '0;
    k = 0;
    for (int unsigned a = 0; a < RANGES; a++) begin
      for (int unsigned b = a + 1; b < RANGES; b++) begin
        if ((a < DRAM_RANGES) == (b < DRAM_RANGES)) begin
          table_bits[8*k+:8] = {4'(a), 4'(b)};
          k++;
        end
      end
    end
    return table_bits;
  endfunction

  localparam logic [PAIRS*8-1:0] PAIR_TABLE = pair_table();

  // ---------------------------------------------------------------------------
  // Range table
  // ---------------------------------------------------------------------------
  addr_x_t                   range_start [RANGES];
  addr_x_t                   range_end   [RANGES];
  addr_x_t                   range_top   [RANGES];
  logic    [     RANGES-1:0] range_used;
  logic    [      SUM_W-1:0] sum_pages_r;
  logic    [      SUM_W-1:0] sum_upper_r;
  logic    [      SUM_W-1:0] sum_lower_r;
  region_t [NUM_REGIONS-1:0] regions;

  assign regions = i_cfg.region;

  function automatic addr_x_t page_addr(logic [25:0] pages);
    return {2'b0, pages, 12'b0};
  endfunction

  always_comb begin
    logic [25:0] meta_pages;
    meta_pages = {1'b0, i_cfg.meta_slot_pages, 1'b0} + {2'b0, i_cfg.meta_slot_pages};

    for (int r = 0; r < NUM_REGIONS; r++) begin
      region_t region;
      region         = regions[r];
      range_start[r] = page_addr({2'b0, region.base});
      range_end[r]   = range_start[r] + page_addr({2'b0, region.pages});
      range_used[r]  = (region.pages != '0);
    end
    range_start[4] = page_addr({2'b0, i_cfg.ring_base});
    range_end[4] = range_start[4] + page_addr({2'b0, i_cfg.ring_pages});
    range_used[4] = (i_cfg.ring_pages != '0);
    range_start[5] = page_addr({2'b0, i_cfg.meta_base});
    range_end[5] = range_start[5] + page_addr(meta_pages);
    range_used[5] = (meta_pages != '0);

    // MRAM: superblocks, two base images, eight arenas, free ring, line
    // pool and tag array (byte addresses)
    range_start[6] = '0;
    range_end[6] = ADDR_X'(SB_AREA_END);
    range_used[6] = 1'b1;
    range_start[7] = ADDR_X'(i_cfg.mram_base_image);
    range_end[7] = range_start[7] + {sum_pages_r[ADDR_X-14:0], 13'b0};
    range_used[7] = (sum_pages_r != '0);
    range_start[8] = ADDR_X'(i_cfg.mram_arena_base);
    range_end[8] = range_start[8] + {7'b0, i_cfg.mram_arena_pages, 15'b0};
    range_used[8] = (i_cfg.mram_arena_pages != '0);
    range_start[9] = ADDR_X'(i_cfg.mram_ring_base);
    range_end[9] = range_start[9] + {10'b0, i_cfg.mram_ring_pages, 12'b0};
    range_used[9] = (i_cfg.mram_ring_pages != '0);
    range_start[10] = ADDR_X'(i_cfg.mram_pool_base);
    range_end[10] = range_start[10] + {10'b0, i_cfg.mram_pool_lines, 6'b0};
    range_used[10] = (i_cfg.mram_pool_lines != '0);
    range_start[11] = ADDR_X'(i_cfg.mram_tag_base);
    range_end[11]   = range_start[11] + {12'b0, i_cfg.mram_pool_lines, 4'b0} +
        {sum_pages_r[ADDR_X-12:0], 11'b0};
    range_used[11] = 1'b1;

    for (int k = 0; k < RANGES; k++) begin
      range_top[k] = (k < DRAM_RANGES) ? (ADDR_X'(1) << PA_W) : (ADDR_X'(1) << MA_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  ck_state_e                       state_r;
  logic      [                1:0] region_idx_r;
  logic      [$clog2(PAIRS+1)-1:0] pair_idx_r;
  logic                            quiesce_r;
  logic                            meta_bad_r;
  logic                            dram_overlap_r;
  logic                            mram_overlap_r;
  logic                            mram_small_r;
  logic                            done_r;
  perr_e                           code_r;

  // Current region for the sums
  logic      [               23:0] sum_region_pages;
  logic      [               23:0] upper_nodes;
  logic      [               23:0] lower_nodes;

  assign sum_region_pages = regions[region_idx_r].pages;
  assign upper_nodes = 24'(({8'b0, sum_region_pages} + 32'hFFFF) >> 16) + 24'd1;
  assign lower_nodes = 24'(({8'b0, sum_region_pages} + 32'hFF) >> 8) + 24'd1;

  // Current pair
  logic [7:0] pair;
  logic [3:0] pair_a;
  logic [3:0] pair_b;
  logic       pair_overlap;
  logic       pair_past_top;

  assign pair = PAIR_TABLE[8*pair_idx_r+:8];
  assign pair_a = pair[7:4];
  assign pair_b = pair[3:0];
  assign pair_overlap  = range_used[pair_a] && range_used[pair_b] &&
      (range_start[pair_a] < range_end[pair_b]) && (range_start[pair_b] < range_end[pair_a]);
  assign pair_past_top = (range_used[pair_a] && (range_end[pair_a] > range_top[pair_a])) ||
      (range_used[pair_b] && (range_end[pair_b] > range_top[pair_b]));

  // Metadata slot against the worst-case trie
  logic [SUM_W-1:0] int_needed;
  logic [SUM_W-1:0] int_room;
  logic [SUM_W-1:0] leaf_room;

  assign int_needed = 32'd1 + sum_upper_r + sum_lower_r;
  assign int_room   = {6'b0, i_cfg.meta_slot_pages, 2'b0};
  assign leaf_room  = {5'b0, i_cfg.meta_slot_pages, 3'b0} - {7'b0, i_cfg.meta_int_nodes, 1'b0};

  // Remaining single-cycle checks
  logic depth_bad;
  logic ratio_bad;
  logic pool_small;

  assign ratio_bad = (i_cfg.redo_ratio == '0) ||
      (CONSOL_BUILT && ((i_cfg.minute_ratio == '0) || (i_cfg.hour_ratio == '0)));

  always_comb begin
    depth_bad = 1'b0;
    for (int c = 0; c < ERR_CLASSES; c++) begin
      policy_t policy;
      policy = i_policy[c];
      if ((policy.action == ACT_UNDO) && ((policy.depth == '0) || (policy.depth > 4'd8) ||
                                          ({3'b0, policy.depth} > i_cfg.redo_ratio))) begin
        depth_bad = 1'b1;
      end
    end
  end

  // MRAM sizes: pool of 2P + 1 lines, arenas holding the worst-case trie
  // with its headers, ring places for the pool and the protected lines
  logic             mram_unaligned;
  logic [SUM_W-1:0] slot_nodes;
  logic [SUM_W-1:0] arena_needed;
  logic [SUM_W-1:0] ring_places;
  logic [SUM_W-1:0] ring_needed;

  assign mram_unaligned = (i_cfg.mram_base_image[11:0] != '0) ||
      (i_cfg.mram_arena_base[11:0] != '0) || (i_cfg.mram_ring_base[11:0] != '0) ||
      (i_cfg.mram_pool_base[11:0] != '0) || (i_cfg.mram_tag_base[11:0] != '0);
  assign pool_small = ({8'b0, i_cfg.mram_pool_lines} < {sum_pages_r[SUM_W-8:0], 7'b0} + 32'd1);
  assign slot_nodes = leaf_room + {8'b0, i_cfg.meta_int_nodes};
  assign arena_needed = {8'b0, i_cfg.meta_slot_pages} + ((slot_nodes + 32'd255) >> 8);
  assign ring_places = ({14'b0, i_cfg.mram_ring_pages} << 10) -
      ({14'b0, i_cfg.mram_ring_pages} << 6);
  assign ring_needed = {8'b0, i_cfg.mram_pool_lines} + {sum_pages_r[SUM_W-7:0], 6'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= CK_IDLE;
      region_idx_r   <= '0;
      pair_idx_r     <= '0;
      quiesce_r      <= 1'b0;
      meta_bad_r     <= 1'b0;
      dram_overlap_r <= 1'b0;
      mram_overlap_r <= 1'b0;
      mram_small_r   <= 1'b0;
      sum_pages_r    <= '0;
      sum_upper_r    <= '0;
      sum_lower_r    <= '0;
      done_r         <= 1'b0;
      code_r         <= PERR_NONE;
    end else begin
      done_r <= 1'b0;
      unique case (state_r)
        CK_IDLE: begin
          if (i_start) begin
            quiesce_r      <= i_quiesce_busy;
            region_idx_r   <= '0;
            pair_idx_r     <= '0;
            dram_overlap_r <= 1'b0;
            mram_overlap_r <= 1'b0;
            sum_pages_r    <= '0;
            sum_upper_r    <= '0;
            sum_lower_r    <= '0;
            state_r        <= CK_SUM;
          end
        end

        CK_SUM: begin
          if (sum_region_pages != '0) begin
            sum_pages_r <= sum_pages_r + SUM_W'(sum_region_pages);
            sum_upper_r <= sum_upper_r + SUM_W'(upper_nodes);
            sum_lower_r <= sum_lower_r + SUM_W'(lower_nodes);
          end
          region_idx_r <= region_idx_r + 1'b1;
          if (region_idx_r == 2'(NUM_REGIONS - 1)) state_r <= CK_META;
        end

        CK_META: begin
          meta_bad_r <= ({8'b0, i_cfg.meta_int_nodes} > int_room) ||
              ({8'b0, i_cfg.meta_int_nodes} < int_needed) || (leaf_room < 32'd1 + sum_pages_r);
          mram_small_r <= pool_small || ({14'b0, i_cfg.mram_arena_pages} < arena_needed) ||
              (ring_places < ring_needed);
          state_r <= CK_PAIRS;
        end

        CK_PAIRS: begin
          if (pair_a < 4'(DRAM_RANGES)) begin
            if (pair_overlap || pair_past_top) dram_overlap_r <= 1'b1;
          end else if (pair_overlap || pair_past_top) begin
            mram_overlap_r <= 1'b1;
          end
          pair_idx_r <= pair_idx_r + 1'b1;
          if (pair_idx_r == ($clog2(PAIRS + 1))'(PAIRS - 1)) state_r <= CK_FINAL;
        end

        CK_FINAL: begin
          done_r  <= 1'b1;
          state_r <= CK_IDLE;
          if (quiesce_r) code_r <= PERR_START_QUIESCING;
          else if (sum_pages_r == '0) code_r <= PERR_NO_REGION;
          else if (i_unaligned) code_r <= PERR_UNALIGNED;
          else if (dram_overlap_r) code_r <= PERR_OVERLAP;
          else if (i_cfg.ring_pages < 24'(MIN_RING_PAGES)) code_r <= PERR_RING_TOO_SMALL;
          else if (meta_bad_r) code_r <= PERR_META_TOO_SMALL;
          else if (i_cfg.undo_period < MIN_UNDO_PERIOD) code_r <= PERR_PERIOD_RANGE;
          else if (ratio_bad) code_r <= PERR_RATIO_RANGE;
          else if (depth_bad) code_r <= PERR_DEPTH_RANGE;
          else if (REDO_EN && (mram_unaligned || mram_overlap_r)) code_r <= PERR_MRAM_LAYOUT;
          else if (REDO_EN && mram_small_r) code_r <= PERR_MRAM_TOO_SMALL;
          else code_r <= PERR_NONE;
        end

        default: state_r <= CK_IDLE;
      endcase
    end
  end

  assign o_done = done_r;
  assign o_code = code_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start && (state_r != CK_IDLE)))
  else $error("fj_regs_check: start while checking");

  a_pair_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != CK_PAIRS) || ((pair_a < pair_b) && (pair_b < 4'(RANGES))))
  else $error("fj_regs_check: pair table out of range");
`endif

endmodule
