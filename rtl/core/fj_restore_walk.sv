// =============================================================================
// fj_restore_walk.sv : interior node walk of one arena trie
// =============================================================================

module fj_restore_walk
  import fj_cpr_pkg::*;
  import fj_restore_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_start,
    input logic       i_stop,
    input chain_ent_t i_entry,
    input arena_map_t i_map,

    // Leaves found under level 2 nodes
    output logic      o_leaf_valid,
    input  logic      i_leaf_ready,
    output leaf_req_t o_leaf,

    // MRAM reads
    output logic   o_ar_valid,
    input  logic   i_ar_ready,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r,

    output logic o_bad,
    output logic o_busy,
    output logic o_init_done
);

  localparam logic [7:0] INT_LEN = 8'(INT_SECTORS - 1);

  typedef enum logic [3:0] {
    W_IDLE,
    W_AR_HDR,
    W_AR_BODY,
    W_WAIT,
    W_RD,
    W_RD_WAIT,
    W_EX,
    W_LEAF,
    W_DRAIN
  } walk_state_e;

  // The top bit of four is never read, as it is the answer whenever the
  // lower three are clear
  function automatic logic [1:0] lowest4(input logic [2:0] bits);
    return bits[0] ? 2'd0 : (bits[1] ? 2'd1 : (bits[2] ? 2'd2 : 2'd3));
  endfunction

  // Index of the lowest set bit, built as a tree of four
  function automatic logic [3:0] lowest16(input logic [15:0] bits);
    logic [2:0]      quad_any;
    logic [3:0][1:0] quad_low;
    logic [1:0]      quad;
    for (int q = 0; q < 4; q++) quad_low[q] = lowest4(bits[q*4+:3]);
    for (int q = 0; q < 3; q++) quad_any[q] = |bits[q*4+:4];
    quad = lowest4(quad_any);
    return {quad, quad_low[quad]};
  endfunction

  // ---------------------------------------------------------------------------
  // Node image RAM, one node per level
  // ---------------------------------------------------------------------------
  // The read word is registered after the macro and decoded from there, so
  // an entry is examined two cycles after its read (W_RD_WAIT)
  logic        ram_wr_en;
  logic [ 7:0] ram_wr_addr;
  logic        ram_rd_en;
  logic [ 7:0] ram_rd_addr;
  logic [95:0] ram_rdata;
  logic        ram_double;

  /* verilator lint_off PINCONNECTEMPTY */
  fj_ram_1r1w #(
      .DATA_W (96),
      .DEPTH  (256),
      .OUT_REG(1'b1)
  ) u_node_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (ram_wr_en),
      .i_wr_addr     (ram_wr_addr),
      .i_wdata       (i_r.data[95:0]),
      .i_rd_en       (ram_rd_en),
      .i_rd_addr     (ram_rd_addr),
      .o_rdata       (ram_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (ram_double),
      .o_init_done   (o_init_done),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------
  // Each level keeps a mask of its nonzero entries, filled as the node
  // arrives, so the next child comes from a priority encoder, not a scan
  walk_state_e         state_r;
  logic        [  1:0] lv_r;
  logic        [255:0] mask_r      [NODE_LEVELS];
  page_t               pfx_r       [NODE_LEVELS];
  logic        [  7:0] idx_r;
  logic        [  1:0] ld_lv_r;
  node_t               ld_node_r;
  page_t               ld_pfx_r;
  logic                bad_r;
  logic        [  3:0] out_r;
  logic                ar_valid_r;
  mem_a_t              ar_r;
  leaf_req_t           leaf_r;

  logic        [255:0] mask;
  logic                mask_any;
  logic        [  7:0] mask_first;
  node_t               entry;
  page_t               child_pfx;
  node_t               child_limit;

  assign mask     = mask_r[lv_r];
  assign mask_any = (mask != '0);
  assign entry    = ram_rdata[24*idx_r[1:0]+:24];

  // The lowest child is found in two levels of 16, because a chain of 256
  // priority steps does not fit in one cycle
  logic [15:0] group_any;
  logic [ 3:0] first_group;
  logic [15:0] group_bits;

  always_comb begin
    for (int g = 0; g < 16; g++) group_any[g] = |mask[g*16+:16];
  end

  assign first_group = lowest16(group_any);
  assign group_bits  = mask[{first_group, 4'd0}+:16];
  assign mask_first  = mask_any ? {first_group, lowest16(group_bits)} : '0;

  always_comb begin
    child_pfx   = {idx_r, 16'd0};
    child_limit = i_entry.ints;
    if (lv_r == 2'd1) child_pfx = {pfx_r[1][23:16], idx_r, 8'd0};
    if (lv_r == 2'd2) begin
      child_pfx   = {pfx_r[2][23:8], idx_r};
      child_limit = i_entry.leaves;
    end
  end

  // ---------------------------------------------------------------------------
  // Node load checks
  // ---------------------------------------------------------------------------
  logic            ld_hdr_in_r;
  logic            ld_err_r;
  logic      [6:0] ld_beats_r;
  crc_t            ld_crc_r;
  node_hdr_t       ld_hdr_r;
  logic            ld_complete;
  logic            ld_ok;
  crc_t            ld_crc_final;
  crc_t            ld_crc_hdr;
  crc_t            ld_crc_next;
  logic      [1:0] ld_level_code;
  logic            r_bad_resp;

  assign r_bad_resp  = (i_r.resp == AXI_SLVERR) || (i_r.resp == AXI_DECERR);
  assign ld_complete = ld_hdr_in_r && (ld_beats_r == 7'(INT_SECTORS));

  fj_restore_crc u_body_crc (
      .i_crc (ld_crc_r),
      .i_data(i_r.data),
      .o_crc (ld_crc_next)
  );

  fj_restore_crc u_hdr_crc (
      .i_crc (ld_crc_r),
      .i_data({32'd0, ld_hdr_r[95:0]}),
      .o_crc (ld_crc_hdr)
  );

  assign ld_crc_final = ld_crc_hdr ^ CRC_XOROUT;

  always_comb begin
    case (ld_lv_r)
      2'd0:    ld_level_code = LVL_ROOT;
      2'd1:    ld_level_code = LVL_L1;
      default: ld_level_code = LVL_L2;
    endcase
  end

  assign ld_ok = !ld_err_r && (ld_crc_final == ld_hdr_r.crc) && (ld_hdr_r.level == ld_level_code) &&
      (ld_hdr_r.prefix == ld_pfx_r) && (ld_hdr_r.node == ld_node_r) &&
      (ld_hdr_r.gen >= i_entry.first_gen) && (ld_hdr_r.gen <= i_entry.last_gen);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic ar_free;
  logic ar_fire;
  logic r_done;
  logic ex_bad;
  logic ex_done;

  assign ar_free = !ar_valid_r || i_ar_ready;
  assign ar_fire = ar_valid_r && i_ar_ready;
  assign r_done = i_r_valid && i_r.last;
  assign ex_bad = ram_double || (entry == '0) || (entry >= child_limit);
  assign ex_done = ((state_r == W_EX) && !ex_bad) || ((state_r == W_LEAF) && i_leaf_ready);

  assign ram_rd_en = (state_r == W_RD) && mask_any && !i_stop;
  assign ram_rd_addr = {lv_r, mask_first[7:2]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= W_IDLE;
      lv_r       <= '0;
      bad_r      <= 1'b0;
      out_r      <= '0;
      ar_valid_r <= 1'b0;
    end else begin
      if (ar_fire && !r_done) out_r <= out_r + 1'b1;
      else if (!ar_fire && r_done) out_r <= out_r - 1'b1;

      if (ar_fire) ar_valid_r <= 1'b0;

      if (i_start) begin
        state_r   <= W_AR_HDR;
        bad_r     <= 1'b0;
        lv_r      <= '0;
        ld_lv_r   <= '0;
        ld_node_r <= '0;
        ld_pfx_r  <= '0;
      end else if (i_stop && (state_r != W_IDLE) && (state_r != W_DRAIN)) begin
        state_r <= W_DRAIN;
      end else begin
        case (state_r)
          W_AR_HDR: begin
            if (ar_free) begin
              ar_valid_r <= 1'b1;
              state_r    <= W_AR_BODY;
            end
          end

          W_AR_BODY: begin
            if (ar_fire) begin
              ar_valid_r <= 1'b1;
              state_r    <= W_WAIT;
            end
          end

          W_WAIT: begin
            if (ld_complete) begin
              if (!ld_ok) begin
                bad_r   <= 1'b1;
                state_r <= W_DRAIN;
              end else begin
                lv_r           <= ld_lv_r;
                pfx_r[ld_lv_r] <= ld_pfx_r;
                state_r        <= W_RD;
              end
            end
          end

          // A level with no child left returns to its parent
          W_RD: begin
            idx_r <= mask_first;
            if (mask_any) state_r <= W_RD_WAIT;
            else if (lv_r == '0) state_r <= W_DRAIN;
            else lv_r <= lv_r - 1'b1;
          end

          W_RD_WAIT: state_r <= W_EX;

          W_EX: begin
            if (ex_bad) begin
              bad_r   <= 1'b1;
              state_r <= W_DRAIN;
            end else if (lv_r != 2'd2) begin
              ld_lv_r   <= lv_r + 1'b1;
              ld_node_r <= entry;
              ld_pfx_r  <= child_pfx;
              state_r   <= W_AR_HDR;
            end else begin
              leaf_r.leaf <= entry;
              leaf_r.page <= child_pfx;
              state_r     <= W_LEAF;
            end
          end

          W_LEAF: if (i_leaf_ready) state_r <= W_RD;

          W_DRAIN: begin
            if ((out_r == '0) && !ar_valid_r) state_r <= W_IDLE;
          end

          default: ;
        endcase
      end
    end
  end

  // Masks: set from the body beats, a bit cleared when its child is taken
  always_ff @(posedge i_clk) begin
    if (ram_wr_en) begin
      mask_r[ld_lv_r][{ld_beats_r[5:0], 2'd0}] <= (i_r.data[23:0] != '0);
      mask_r[ld_lv_r][{ld_beats_r[5:0], 2'd1}] <= (i_r.data[47:24] != '0);
      mask_r[ld_lv_r][{ld_beats_r[5:0], 2'd2}] <= (i_r.data[71:48] != '0);
      mask_r[ld_lv_r][{ld_beats_r[5:0], 2'd3}] <= (i_r.data[95:72] != '0);
    end
    if (ex_done) mask_r[lv_r][idx_r] <= 1'b0;
  end

  // Header first, then the body under the same IID, so the header is in
  // hand when the body CRC completes
  always_ff @(posedge i_clk) begin
    if (state_r == W_AR_HDR && ar_free) begin
      ar_r.id   <= IID_INT;
      ar_r.len  <= '0;
      ar_r.addr <= PA_W'(i_map.int_hdr_base + ma_t'({ld_node_r, 4'd0}));
    end else if (state_r == W_AR_BODY && ar_fire) begin
      ar_r.len  <= INT_LEN;
      ar_r.addr <= PA_W'(i_map.int_base + ma_t'({ld_node_r, 10'd0}));
    end
  end

  assign o_ar_valid  = ar_valid_r;
  assign o_ar        = ar_r;

  // ---------------------------------------------------------------------------
  // Node read data
  // ---------------------------------------------------------------------------
  assign ram_wr_en   = i_r_valid && ld_hdr_in_r;
  assign ram_wr_addr = {ld_lv_r, ld_beats_r[5:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_hdr_in_r <= 1'b0;
      ld_err_r    <= 1'b0;
      ld_beats_r  <= '0;
      ld_crc_r    <= CRC_INIT;
    end else begin
      if (state_r == W_AR_HDR) begin
        ld_hdr_in_r <= 1'b0;
        ld_err_r    <= 1'b0;
        ld_beats_r  <= '0;
        ld_crc_r    <= CRC_INIT;
      end else if (i_r_valid) begin
        if (r_bad_resp) ld_err_r <= 1'b1;
        if (!ld_hdr_in_r) begin
          ld_hdr_in_r <= 1'b1;
        end else begin
          ld_beats_r <= ld_beats_r + 1'b1;
          ld_crc_r   <= ld_crc_next;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid && !ld_hdr_in_r) ld_hdr_r <= node_hdr_t'(i_r.data);
  end

  assign o_leaf_valid = (state_r == W_LEAF);
  assign o_leaf       = leaf_r;
  assign o_bad        = bad_r;
  assign o_busy       = (state_r != W_IDLE);

  // Fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_entry, i_map, ld_hdr_r.rsvd, ld_hdr_r.rsvd0, ld_hdr_r.rsvd1, i_r.id};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar
  )))
  else $error("fj_restore_walk: AR changed while stalled");

  a_leaf_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_leaf_valid && !i_leaf_ready && !i_stop) |=> (o_leaf_valid && $stable(
      o_leaf
  )))
  else $error("fj_restore_walk: leaf request changed while stalled");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> (out_r != '0))
  else $error("fj_restore_walk: node data with no read open");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_r_valid && ld_hdr_in_r) |-> (i_r.last == (ld_beats_r[5:0] == 6'(INT_SECTORS - 1))))
  else $error("fj_restore_walk: node burst length mismatch");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == W_IDLE))
  else $error("fj_restore_walk: start while walking");
`endif

endmodule
