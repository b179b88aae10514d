// =============================================================================
// fj_apply_walk.sv : arena trie reader for the base apply
// =============================================================================

module fj_apply_walk
  import fj_cpr_pkg::*;
  import fj_apply_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t       i_cfg,
    input logic       i_start,
    input chain_ent_t i_entry,
    input logic       i_read_marked,

    // Page descriptors
    output logic       o_desc_valid,
    input  logic       i_desc_ready,
    output page_desc_t o_desc,
    input  logic       i_leaf_release,

    // Leaf buffer read port
    input  logic                        i_leaf_rd_en,
    input  logic       [LEAF_BUF_W+4:0] i_leaf_rd_addr,
    output leaf_pair_t                  o_leaf_rdata,
    output logic                        o_leaf_rd_double,

    // MRAM reads
    output logic   o_ar_valid,
    input  logic   i_ar_ready,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r,

    output logic o_node_bad,
    output logic o_busy,
    output logic o_init_done
);

  localparam logic [1:0] LD_ROOT = 2'd0;
  localparam logic [1:0] LD_L1 = 2'd1;
  localparam logic [1:0] LD_L2 = 2'd2;
  localparam logic [1:0] LD_LEAF = 2'd3;
  localparam logic [7:0] INT_LEN = 8'(INT_SECTORS - 1);
  localparam logic [7:0] LEAF_LEN = 8'(LEAF_SECTORS - 1);
  localparam iid_t NODE_IID = iid_t'(1 << IID_NODE);
  localparam iid_t HDR_IID = iid_t'((1 << IID_NODE) | 1);
  localparam logic [LEAF_BUF_W:0] BUFS_FULL = (LEAF_BUF_W + 1)'(LEAF_BUFS);

  typedef enum logic [3:0] {
    W_IDLE,
    W_REGION,
    W_ROOT,
    W_LK1,
    W_LK2,
    W_LKL,
    W_READ,
    W_LOAD,
    W_HDR,
    W_WAIT,
    W_EMIT
  } walk_state_e;

  // ---------------------------------------------------------------------------
  // Arena addresses
  // ---------------------------------------------------------------------------
  ma_t int_base_r;
  ma_t leaf_base_r;
  ma_t hdr_base_r;
  ma_t leaf_hdr_base_r;
  ma_t arena_base;

  arena_t entry_arena;

  assign entry_arena = i_entry.arena;

  always_comb begin
    arena_base = i_cfg.mram_arena_base;
    for (int unsigned k = 0; k < 3; k++) begin
      if (entry_arena[k]) arena_base = arena_base + ma_t'({i_cfg.mram_arena_pages, 12'd0} << k);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      int_base_r <= arena_base;
      leaf_base_r <= arena_base + ma_t'({i_cfg.meta_int_nodes, 10'd0});
      hdr_base_r <= arena_base + ma_t'({i_cfg.meta_slot_pages, 12'd0});
      leaf_hdr_base_r <= arena_base + ma_t'({i_cfg.meta_slot_pages, 12'd0}) +
          ma_t'({i_cfg.meta_int_nodes, 4'd0});
    end
  end

  // ---------------------------------------------------------------------------
  // Node storage
  // ---------------------------------------------------------------------------
  logic                        int_wr_en;
  logic       [           7:0] int_wr_addr;
  logic                        int_rd_en;
  logic       [           7:0] int_rd_addr;
  logic       [          95:0] int_rdata;
  logic                        int_double;
  logic                        int_init_done;
  logic                        leaf_wr_en;
  logic       [LEAF_BUF_W+4:0] leaf_wr_addr;
  leaf_pair_t                  leaf_wdata;
  logic                        leaf_init_done;
  leaf_sec_t                   r_leaf;

  assign r_leaf = leaf_sec_t'(i_r.data);
  assign leaf_wdata = {r_leaf.odd.ptr, r_leaf.odd.valid, r_leaf.even.ptr, r_leaf.even.valid};

  // The scrubber stays idle, because entries only live for one node visit.
  // Both RAMs register their read word, so a lookup takes two cycles.
  /* verilator lint_off PINCONNECTEMPTY */
  fj_ram_1r1w #(
      .DATA_W (96),
      .DEPTH  (256),
      .OUT_REG(1'b1)
  ) u_int_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (int_wr_en),
      .i_wr_addr     (int_wr_addr),
      .i_wdata       (i_r.data[95:0]),
      .i_rd_en       (int_rd_en),
      .i_rd_addr     (int_rd_addr),
      .o_rdata       (int_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (int_double),
      .o_init_done   (int_init_done),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );

  fj_ram_1r1w #(
      .DATA_W ($bits(leaf_pair_t)),
      .DEPTH  (LEAF_BUFS * LEAF_SECTORS),
      .OUT_REG(1'b1)
  ) u_leaf_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (leaf_wr_en),
      .i_wr_addr     (leaf_wr_addr),
      .i_wdata       (leaf_wdata),
      .i_rd_en       (i_leaf_rd_en),
      .i_rd_addr     (i_leaf_rd_addr),
      .o_rdata       (o_leaf_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (o_leaf_rd_double),
      .o_init_done   (leaf_init_done),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_init_done = int_init_done && leaf_init_done;

  region_t [NUM_REGIONS-1:0] regions;
  region_t                   cur_region;

  assign regions = i_cfg.region;

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------
  walk_state_e                  state_r;
  logic        [           2:0] region_r;
  page_t                        page_r;
  logic        [      PAGE_W:0] page_end_r;
  logic        [           2:0] lv_valid_r;
  logic        [           2:0] lv_ok_r;
  node_t                        lv_node_r   [3];
  page_t                        lv_prefix_r [3];
  logic        [LEAF_BUF_W-1:0] lb_wr_r;
  logic        [  LEAF_BUF_W:0] lb_used_r;
  page_kind_e                   emit_kind_r;
  walk_state_e                  read_next_r;

  assign cur_region = regions[region_r[1:0]];

  // Node load in progress
  logic      [1:0] ld_kind_r;
  node_t           ld_node_r;
  page_t           ld_prefix_r;
  logic      [5:0] ld_beats_r;
  logic            ld_body_done_r;
  logic            ld_hdr_in_r;
  logic            ld_err_r;
  crc_t            ld_crc_r;
  node_hdr_t       ld_hdr_r;

  logic            ar_valid_r;
  mem_a_t          ar_r;

  // Entry picked from the interior read word
  function automatic node_t pick(logic [95:0] word, logic [1:0] pos);
    return word[24*pos+:24];
  endfunction

  node_t       entry;
  logic  [1:0] entry_pos;
  page_t       next_prefix;
  node_t       child_limit;
  logic        lv_hit;
  logic  [1:0] lk_level;

  always_comb begin
    lk_level = LD_ROOT;
    entry_pos = page_r[17:16];
    next_prefix = {page_r[23:16], 16'd0};
    child_limit = i_entry.ints;
    case (state_r)
      W_LK2: begin
        lk_level = LD_L1;
        entry_pos = page_r[9:8];
        next_prefix = {page_r[23:8], 8'd0};
      end
      W_LKL: begin
        lk_level = LD_L2;
        entry_pos = page_r[1:0];
        next_prefix = page_r;
        child_limit = i_entry.leaves;
      end
      default: ;
    endcase
    entry = pick(int_rdata, entry_pos);
    lv_hit = (lk_level != LD_L2) && lv_valid_r[lk_level+1] &&
        (lv_node_r[lk_level+1] == entry) && (lv_prefix_r[lk_level+1] == next_prefix);
  end

  // Node check once the body and header are in
  logic       ld_complete;
  logic       ld_ok;
  logic       ld_crc_ok;
  crc_t       ld_crc_final;
  logic [1:0] ld_level_code;
  logic [5:0] ld_last_beat;

  assign ld_last_beat = (ld_kind_r == LD_LEAF) ? 6'(LEAF_SECTORS - 1) : 6'(INT_SECTORS - 1);
  assign ld_complete  = ld_body_done_r && ld_hdr_in_r;
  assign ld_crc_final = crc32c_beat(ld_crc_r, {32'd0, ld_hdr_r[95:0]}) ^ CRC_XOROUT;

  always_comb begin
    case (ld_kind_r)
      LD_ROOT: ld_level_code = LVL_ROOT;
      LD_L1:   ld_level_code = LVL_L1;
      LD_L2:   ld_level_code = LVL_L2;
      default: ld_level_code = LVL_LEAF;
    endcase
  end

  // A marked root has its CRC inverted. It passes in the return pass only, so
  // the copy pass folds its lines and its pointers still go back to the pool.
  assign ld_crc_ok = (ld_crc_final == ld_hdr_r.crc) ||
      (i_read_marked && (ld_kind_r == LD_ROOT) && (ld_crc_final == ~ld_hdr_r.crc));

  assign ld_ok = !ld_err_r && ld_crc_ok && (ld_hdr_r.level == ld_level_code) &&
      (ld_hdr_r.prefix == ld_prefix_r) && (ld_hdr_r.node == ld_node_r) &&
      (ld_hdr_r.gen == i_entry.last_gen);

  // ---------------------------------------------------------------------------
  // Walk sequencer
  // ---------------------------------------------------------------------------
  logic        emit_fire;
  logic        page_last;
  logic        start_load;
  logic  [1:0] start_kind;
  node_t       start_node;
  page_t       start_prefix;
  logic        bad_now;
  logic        r_hdr;
  logic        r_err;

  assign emit_fire = (state_r == W_EMIT) && i_desc_ready;
  assign page_last = ({1'b0, page_r} + 1'b1) == page_end_r;
  assign r_hdr = i_r.id[0];
  assign r_err = i_r_valid && (i_r.resp != AXI_OKAY) && (i_r.resp != AXI_EXOKAY);

  always_comb begin
    start_load = 1'b0;
    start_kind = LD_ROOT;
    start_node = '0;
    start_prefix = '0;
    bad_now = 1'b0;
    int_rd_en = 1'b0;
    int_rd_addr = '0;
    case (state_r)
      W_ROOT: begin
        if (!lv_valid_r[0]) start_load = 1'b1;
        else if (lv_ok_r[0]) begin
          int_rd_en   = 1'b1;
          int_rd_addr = {LD_ROOT, page_r[23:18]};
        end
      end
      W_LK1, W_LK2, W_LKL: begin
        if (!int_double && entry != '0 && entry < child_limit) begin
          if (state_r == W_LKL) begin
            start_load = (lb_used_r != BUFS_FULL);
            start_kind = LD_LEAF;
          end else if (!lv_hit) begin
            start_load = 1'b1;
            start_kind = lk_level + 1'b1;
          end else if (lv_ok_r[lk_level+1]) begin
            int_rd_en   = 1'b1;
            int_rd_addr = (state_r == W_LK1) ? {LD_L1, page_r[15:10]} : {LD_L2, page_r[7:2]};
          end
          start_node   = entry;
          start_prefix = next_prefix;
        end
        bad_now = int_double || (entry != '0 && entry >= child_limit);
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= W_IDLE;
      read_next_r <= W_IDLE;
      region_r    <= '0;
      lv_valid_r  <= '0;
      lb_wr_r     <= '0;
      lb_used_r   <= '0;
      ar_valid_r  <= 1'b0;
      o_node_bad  <= 1'b0;
    end else begin
      o_node_bad <= 1'b0;

      if (i_leaf_release && !(emit_fire && emit_kind_r == PAGE_LEAF)) lb_used_r <= lb_used_r - 1'b1;
      else if (!i_leaf_release && emit_fire && emit_kind_r == PAGE_LEAF)
        lb_used_r <= lb_used_r + 1'b1;

      if (ar_valid_r && i_ar_ready) ar_valid_r <= 1'b0;

      case (state_r)
        W_IDLE: begin
          if (i_start) begin
            state_r    <= W_REGION;
            region_r   <= '0;
            lv_valid_r <= '0;
          end
        end

        W_REGION: begin
          if (region_r == 3'(NUM_REGIONS)) begin
            emit_kind_r <= PAGE_END;
            state_r     <= W_EMIT;
          end else if (cur_region.pages == '0) begin
            region_r <= region_r + 1'b1;
          end else begin
            page_r <= cur_region.base;
            page_end_r <= {1'b0, cur_region.base} + {1'b0, cur_region.pages};
            state_r <= W_ROOT;
          end
        end

        W_ROOT: begin
          if (start_load) state_r <= W_LOAD;
          else if (!lv_ok_r[0]) begin
            emit_kind_r <= PAGE_BAD;
            state_r     <= W_EMIT;
          end else begin
            read_next_r <= W_LK1;
            state_r     <= W_READ;
          end
        end

        W_LK1, W_LK2, W_LKL: begin
          if (bad_now) begin
            o_node_bad  <= 1'b1;
            emit_kind_r <= PAGE_BAD;
            state_r     <= W_EMIT;
          end else if (entry == '0) begin
            emit_kind_r <= PAGE_ABSENT;
            state_r     <= W_EMIT;
          end else if (start_load) begin
            state_r <= W_LOAD;
          end else if (state_r == W_LKL) begin
            // Every leaf buffer is held, so look the page up again
            state_r <= W_ROOT;
          end else if (!lv_ok_r[lk_level+1]) begin
            emit_kind_r <= PAGE_BAD;
            state_r     <= W_EMIT;
          end else if (state_r == W_LK1) begin
            read_next_r <= W_LK2;
            state_r     <= W_READ;
          end else begin
            read_next_r <= W_LKL;
            state_r     <= W_READ;
          end
        end

        // Interior word on its way through the RAM output register
        W_READ: state_r <= read_next_r;

        W_LOAD: begin
          if (!ar_valid_r || i_ar_ready) begin
            ar_valid_r <= 1'b1;
            state_r    <= W_HDR;
          end
        end

        W_HDR: begin
          if (ar_valid_r && i_ar_ready) begin
            ar_valid_r <= 1'b1;
            state_r    <= W_WAIT;
          end
        end

        W_WAIT: begin
          if (ld_complete) begin
            if (ld_kind_r == LD_LEAF) begin
              if (ld_ok) emit_kind_r <= PAGE_LEAF;
              else emit_kind_r <= PAGE_BAD;
              o_node_bad <= !ld_ok;
              state_r    <= W_EMIT;
            end else begin
              lv_valid_r[ld_kind_r]  <= 1'b1;
              lv_ok_r[ld_kind_r]     <= ld_ok;
              lv_node_r[ld_kind_r]   <= ld_node_r;
              lv_prefix_r[ld_kind_r] <= ld_prefix_r;
              o_node_bad             <= !ld_ok;
              state_r                <= W_ROOT;
            end
          end
        end

        W_EMIT: begin
          if (i_desc_ready) begin
            if (emit_kind_r == PAGE_LEAF) lb_wr_r <= lb_wr_r + 1'b1;
            if (emit_kind_r == PAGE_END) state_r <= W_IDLE;
            else if (page_last) begin
              region_r <= region_r + 1'b1;
              state_r  <= W_REGION;
            end else begin
              page_r  <= page_r + 1'b1;
              state_r <= W_ROOT;
            end
          end
        end

        default: state_r <= W_IDLE;
      endcase
    end
  end

  // Load requests
  always_ff @(posedge i_clk) begin
    if (start_load) begin
      ld_kind_r   <= start_kind;
      ld_node_r   <= start_node;
      ld_prefix_r <= start_prefix;
    end
    if (state_r == W_LOAD && (!ar_valid_r || i_ar_ready)) begin
      ar_r.id <= NODE_IID;
      if (ld_kind_r == LD_LEAF) begin
        ar_r.addr <= PA_W'(leaf_base_r + ma_t'({ld_node_r, 9'd0}));
        ar_r.len  <= LEAF_LEN;
      end else begin
        ar_r.addr <= PA_W'(int_base_r + ma_t'({ld_node_r, 10'd0}));
        ar_r.len  <= INT_LEN;
      end
    end
    if (state_r == W_HDR && ar_valid_r && i_ar_ready) begin
      ar_r.id  <= HDR_IID;
      ar_r.len <= '0;
      if (ld_kind_r == LD_LEAF) ar_r.addr <= PA_W'(leaf_hdr_base_r + ma_t'({ld_node_r, 4'd0}));
      else ar_r.addr <= PA_W'(hdr_base_r + ma_t'({ld_node_r, 4'd0}));
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;

  // ---------------------------------------------------------------------------
  // Node read data
  // ---------------------------------------------------------------------------
  assign int_wr_en = i_r_valid && !r_hdr && (ld_kind_r != LD_LEAF);
  assign int_wr_addr = {ld_kind_r, ld_beats_r};
  assign leaf_wr_en = i_r_valid && !r_hdr && (ld_kind_r == LD_LEAF);
  assign leaf_wr_addr = {lb_wr_r, ld_beats_r[4:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_beats_r     <= '0;
      ld_body_done_r <= 1'b0;
      ld_hdr_in_r    <= 1'b0;
      ld_err_r       <= 1'b0;
      ld_crc_r       <= CRC_INIT;
    end else begin
      if (start_load) begin
        ld_beats_r     <= '0;
        ld_body_done_r <= 1'b0;
        ld_hdr_in_r    <= 1'b0;
        ld_err_r       <= 1'b0;
        ld_crc_r       <= CRC_INIT;
      end else if (i_r_valid) begin
        if (r_err) ld_err_r <= 1'b1;
        if (r_hdr) begin
          ld_hdr_in_r <= 1'b1;
        end else begin
          ld_beats_r <= ld_beats_r + 1'b1;
          ld_crc_r   <= crc32c_beat(ld_crc_r, i_r.data);
          if (ld_beats_r == ld_last_beat) ld_body_done_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid && r_hdr) ld_hdr_r <= node_hdr_t'(i_r.data);
  end

  assign o_desc_valid = (state_r == W_EMIT);
  assign o_desc = {emit_kind_r, lb_wr_r, page_r};
  assign o_busy = (state_r != W_IDLE);

  // Inputs and fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_cfg, i_entry, i_r.last, ld_hdr_r.rsvd, ld_hdr_r.rsvd0,
      ld_hdr_r.rsvd1, r_leaf.crc, r_leaf.odd.rsvd, r_leaf.odd.stamp, r_leaf.odd.folded,
      r_leaf.even.rsvd, r_leaf.even.stamp, r_leaf.even.folded};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar
  )))
  else $error("fj_apply_walk: AR changed while stalled");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (state_r == W_WAIT || state_r == W_HDR))
  else $error("fj_apply_walk: node data outside a load");

  a_read_before_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r inside {W_LK1, W_LK2, W_LKL}) |-> ($past(
      state_r
  ) == W_READ))
  else $error("fj_apply_walk: lookup without its interior read");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_r_valid && !r_hdr) |-> (i_r.last == (ld_beats_r == ld_last_beat)))
  else $error("fj_apply_walk: node burst length mismatch");

  a_leaf_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_leaf_release |-> (lb_used_r != '0))
  else $error("fj_apply_walk: leaf buffer released while none is held");

  a_leaf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start_load && start_kind == LD_LEAF) |-> (lb_used_r != BUFS_FULL))
  else $error("fj_apply_walk: leaf load with every buffer held");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == W_IDLE))
  else $error("fj_apply_walk: start while walking");
`endif

endmodule
