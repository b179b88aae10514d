// =============================================================================
// fj_consol_rd.sv : arena trie reader, lines in address order
// =============================================================================

module fj_consol_rd
  import fj_cpr_pkg::*;
  import fj_consol_pkg::*;
#(
    parameter int unsigned FLIGHT = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Walk
    input  logic             i_start,
    input  arena_map_t       i_map,
    input  node_t            i_int_count,
    input  node_t            i_leaf_count,
    input  gen_t             i_gen,
    input  mptr_t            i_pool_lines,
    input  logic       [3:0] i_id,
    output logic             o_end,
    output logic             o_int_bad,
    output logic             o_root_marked,
    output logic             o_init_done,

    // Lines
    output logic   o_line_valid,
    input  logic   i_line_ready,
    output cline_t o_line,

    // MRAM reads
    output logic   o_ar_valid,
    input  logic   i_ar_ready,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r
);

  localparam int unsigned FLIGHT_W = $clog2(FLIGHT + 1);
  localparam int unsigned INT_ADDR_W = $clog2(INT_DEPTHS * INT_SECTORS);
  localparam int unsigned LEAF_ADDR_W = $clog2(LEAF_BUFS * LEAF_SECTORS);
  localparam int unsigned OUT_DEPTH = 2;

  // Node read in flight: interior depth 0 to 2, or a leaf buffer
  typedef struct packed {
    logic                  leaf;
    logic [1:0]            depth;
    logic [LEAF_BUF_W-1:0] buf_idx;
    node_t                 node;
    page_t                 prefix;
  } flight_t;

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------
  logic                            active_r;
  logic    [INT_DEPTHS-1:0]        busy_r;
  logic    [INT_DEPTHS-1:0]        pend_r;
  logic    [INT_DEPTHS-1:0][255:0] rem_r;
  page_t   [INT_DEPTHS-1:0]        prefix_r;
  logic                            root_due_r;
  logic                            int_bad_r;
  logic                            root_marked_r;

  logic    [ LEAF_BUFS-1:0]        leaf_full_r;
  logic    [ LEAF_BUFS-1:0]        leaf_ok_r;
  logic    [ LEAF_BUFS-1:0][ 63:0] leaf_mask_r;
  page_t   [ LEAF_BUFS-1:0]        leaf_page_r;
  logic    [LEAF_BUF_W-1:0]        leaf_alloc_r;
  logic    [  LEAF_BUF_W:0]        leaf_used_r;

  // Pick stage: one child chosen per cycle at the deepest level that can go
  logic                            pick_go;
  logic    [           1:0]        pick_depth;
  logic    [           7:0]        pick_idx;
  page_t                           pick_prefix;
  logic                            pick_r;
  logic    [           1:0]        pick_depth_r;
  logic    [           7:0]        pick_idx_r;
  logic    [          15:0]        pick_prefix_r;
  logic                            issue_room;

  // Issue stage: body then header AR of one node
  logic                            iss_valid_r;
  logic                            iss_hdr_r;
  flight_t                         iss_r;
  logic                            flight_room;
  logic    [  FLIGHT_W-1:0]        flight_count;

  logic                            int_rd_en;
  logic    [INT_ADDR_W-1:0]        int_rd_addr;
  logic    [          95:0]        int_rdata;
  logic                            int_double;
  node_t                           child;

  function automatic logic [7:0] first_one(logic [255:0] mask);
    logic [7:0] idx;
    idx = '0;
    for (int k = 255; k >= 0; k--) begin
      if (mask[k]) idx = 8'(k);
    end
    return idx;
  endfunction

  always_comb begin
    pick_go    = 1'b0;
    pick_depth = '0;
    if (active_r && issue_room) begin
      if (busy_r[2] && (rem_r[2] != '0) && (leaf_used_r < (LEAF_BUF_W + 1)'(LEAF_BUFS))) begin
        pick_go    = 1'b1;
        pick_depth = 2'd2;
      end else if (busy_r[1] && (rem_r[1] != '0) && !busy_r[2] && !pend_r[2]) begin
        pick_go    = 1'b1;
        pick_depth = 2'd1;
      end else if (busy_r[0] && (rem_r[0] != '0) && !busy_r[1] && !pend_r[1]) begin
        pick_go    = 1'b1;
        pick_depth = 2'd0;
      end
    end
  end

  assign pick_idx    = first_one(rem_r[pick_depth]);
  assign pick_prefix = prefix_r[pick_depth];
  assign int_rd_en   = pick_go;
  assign int_rd_addr = INT_ADDR_W'({pick_depth, pick_idx[7:2]});

  // The pick and issue registers hold at most one node between them
  assign issue_room  = !pick_r && !iss_valid_r && flight_room;

  always_comb begin
    case (pick_idx_r[1:0])
      2'd0: child = int_rdata[23:0];
      2'd1: child = int_rdata[47:24];
      2'd2: child = int_rdata[71:48];
      default: child = int_rdata[95:72];
    endcase
  end

  // ---------------------------------------------------------------------------
  // AR issue
  // ---------------------------------------------------------------------------
  flight_t pick_node;
  logic    ar_take;
  logic    flight_push;
  flight_t flight_head;
  logic    flight_head_valid;
  logic    flight_pop;

  always_comb begin
    pick_node         = '0;
    pick_node.node    = child;
    pick_node.leaf    = (pick_depth_r == 2'd2);
    pick_node.depth   = pick_depth_r + 2'd1;
    pick_node.buf_idx = leaf_alloc_r;
    case (pick_depth_r)
      2'd0: pick_node.prefix = {pick_idx_r, 16'd0};
      2'd1: pick_node.prefix = {pick_prefix_r[15:8], pick_idx_r, 8'd0};
      default: pick_node.prefix = {pick_prefix_r, pick_idx_r};
    endcase
  end

  assign ar_take = o_ar_valid && i_ar_ready;
  assign flight_push = ar_take && !iss_hdr_r;

  ma_t node_base;
  ma_t hdr_base;
  ma_t node_addr;
  ma_t hdr_addr;

  assign node_base = iss_r.leaf ? i_map.leaf_base : i_map.int_base;
  assign hdr_base = iss_r.leaf ? i_map.leaf_hdr : i_map.int_hdr;
  assign node_addr = node_base + (iss_r.leaf ? ma_t'({iss_r.node, 9'd0}) :
      ma_t'({iss_r.node, 10'd0}));
  assign hdr_addr = hdr_base + ma_t'({iss_r.node, 4'd0});

  always_comb begin
    o_ar_valid = iss_valid_r;
    o_ar       = '0;
    o_ar.id    = IID_W'(i_id);
    o_ar.addr  = iss_hdr_r ? pa_t'(hdr_addr) : pa_t'(node_addr);
    if (iss_hdr_r) o_ar.len = 8'd0;
    else if (iss_r.leaf) o_ar.len = 8'(LEAF_SECTORS - 1);
    else o_ar.len = 8'(INT_SECTORS - 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r      <= 1'b0;
      iss_valid_r <= 1'b0;
      iss_hdr_r   <= 1'b0;
    end else begin
      pick_r <= pick_go;
      if (i_start) begin
        iss_valid_r <= 1'b1;
        iss_hdr_r   <= 1'b0;
      end else if (pick_r) begin
        // A child lost to an uncorrectable RAM error is skipped
        iss_valid_r <= !int_double;
        iss_hdr_r   <= 1'b0;
      end else if (ar_take) begin
        iss_valid_r <= !iss_hdr_r;
        iss_hdr_r   <= !iss_hdr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_go) begin
      pick_depth_r  <= pick_depth;
      pick_idx_r    <= pick_idx;
      pick_prefix_r <= pick_prefix[23:8];
    end
    if (i_start) begin
      iss_r <= '0;
    end else if (pick_r) begin
      iss_r <= pick_node;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(flight_t)),
      .DEPTH(FLIGHT)
  ) u_flight (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(flight_push),
      .o_ready(),
      .i_data (iss_r),
      .o_valid(flight_head_valid),
      .i_ready(flight_pop),
      .o_data (flight_head),
      .o_count(flight_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Room is counted from the pick, so that a pushed node always fits
  assign flight_room = (flight_count < FLIGHT_W'(FLIGHT - 1));

  // ---------------------------------------------------------------------------
  // R path: node body into its RAM, header check
  // ---------------------------------------------------------------------------
  logic      [            6:0] beat_r;
  crc_t                        crc_r;
  logic                        bad_r;
  logic      [          255:0] mask_acc_r;
  logic      [           63:0] leaf_acc_r;
  logic                        body_beat;
  logic                        hdr_beat;
  logic      [            6:0] body_beats;
  node_t                       child_limit;
  logic      [            3:0] beat_nonzero;
  logic      [            3:0] beat_over;
  node_hdr_t                   hdr;
  crc_t                        hdr_crc;
  logic                        hdr_ok;
  logic                        hdr_fields_ok;
  logic                        hdr_root;
  logic                        hdr_marked;
  logic      [            1:0] want_level;
  pair_t                       r_pair;
  node_t     [            3:0] r_child;
  logic                        int_wr_en;
  logic      [ INT_ADDR_W-1:0] int_wr_addr;
  logic                        leaf_wr_en;
  logic      [LEAF_ADDR_W-1:0] leaf_wr_addr;

  assign body_beats        = flight_head.leaf ? 7'(LEAF_SECTORS) : 7'(INT_SECTORS);
  assign body_beat         = i_r_valid && (beat_r < body_beats);
  assign hdr_beat          = i_r_valid && (beat_r == body_beats);
  assign flight_pop        = hdr_beat;
  assign child_limit       = (flight_head.depth == 2'd2) ? i_leaf_count : i_int_count;

  assign r_child           = i_r.data[95:0];
  assign r_pair.even_valid = i_r.data[0];
  assign r_pair.even_ptr   = i_r.data[32:9];
  assign r_pair.odd_valid  = i_r.data[48];
  assign r_pair.odd_ptr    = i_r.data[80:57];

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      beat_nonzero[k] = (r_child[k] != '0);
      beat_over[k]    = beat_nonzero[k] && (r_child[k] >= child_limit);
    end
  end

  assign int_wr_en = body_beat && !flight_head.leaf;
  assign int_wr_addr = INT_ADDR_W'({flight_head.depth, beat_r[5:0]});
  assign leaf_wr_en = body_beat && flight_head.leaf;
  assign leaf_wr_addr = LEAF_ADDR_W'({flight_head.buf_idx, beat_r[4:0]});

  // Level code of the header: leaf 0, level 2 node 1, level 1 node 2, root 3
  assign want_level = flight_head.leaf ? LVL_LEAF : 2'(3 - flight_head.depth);
  assign hdr = node_hdr_t'(i_r.data);
  assign hdr_crc = crc32c_beat(crc_r, {32'd0, i_r.data[95:0]}) ^ CRC_XOROUT;
  assign hdr_fields_ok = !bad_r && (i_r.resp == AXI_OKAY) && (hdr.level == want_level) &&
      (hdr.prefix == flight_head.prefix) && (hdr.node == flight_head.node) && (hdr.gen == i_gen);

  // A marked root, CRC inverted, is read below as if it passed
  assign hdr_root = !flight_head.leaf && (flight_head.depth == 2'd0);
  assign hdr_marked = hdr_root && (hdr_crc == ~hdr.crc);
  assign hdr_ok = hdr_fields_ok && ((hdr_crc == hdr.crc) || hdr_marked);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (hdr_beat) begin
      beat_r <= '0;
    end else if (body_beat) begin
      beat_r <= beat_r + 7'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (body_beat) begin
      crc_r <= crc32c_beat((beat_r == '0) ? CRC_INIT : crc_r, i_r.data);
      bad_r <= ((beat_r == '0) ? 1'b0 : bad_r) || (i_r.resp != AXI_OKAY) ||
          (!flight_head.leaf && (beat_over != '0));
      mask_acc_r[{beat_r[5:0], 2'b00}+:4] <= beat_nonzero;
      leaf_acc_r[{beat_r[4:0], 1'b0}+:2] <= {r_pair.odd_valid, r_pair.even_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Level and leaf state
  // ---------------------------------------------------------------------------
  logic                  out_pick;
  logic                  leaf_release;
  logic [LEAF_BUF_W-1:0] out_buf_r;
  logic [          63:0] out_clear;
  logic                  pick_leaf;
  logic                  walk_end;

  assign pick_leaf = pick_r && (pick_depth_r == 2'd2) && !int_double;
  assign walk_end = active_r && !root_due_r && (busy_r == '0) && (pend_r == '0) && !pick_r &&
      !iss_valid_r && !flight_head_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r      <= 1'b0;
      busy_r        <= '0;
      pend_r        <= '0;
      root_due_r    <= 1'b0;
      int_bad_r     <= 1'b0;
      root_marked_r <= 1'b0;
      leaf_full_r   <= '0;
      leaf_alloc_r  <= '0;
      leaf_used_r   <= '0;
    end else if (i_start) begin
      active_r      <= 1'b1;
      busy_r        <= '0;
      pend_r        <= 3'b001;
      root_due_r    <= 1'b1;
      int_bad_r     <= 1'b0;
      root_marked_r <= 1'b0;
      leaf_full_r   <= '0;
      leaf_alloc_r  <= '0;
      leaf_used_r   <= '0;
    end else begin
      if (flight_push) root_due_r <= 1'b0;

      // Pick
      if (pick_go) begin
        rem_r[pick_depth] <= rem_r[pick_depth] & ~(256'd1 << pick_idx);
        if (rem_r[pick_depth] == (256'd1 << pick_idx)) busy_r[pick_depth] <= 1'b0;
        if (pick_depth != 2'd2) pend_r[pick_depth+2'd1] <= 1'b1;
      end
      if (pick_r && int_double) begin
        int_bad_r <= 1'b1;
        if (pick_depth_r != 2'd2) pend_r[pick_depth_r+2'd1] <= 1'b0;
      end
      if (pick_leaf) leaf_alloc_r <= leaf_alloc_r + 1'b1;

      // Header arrival
      if (hdr_beat && !flight_head.leaf) begin
        pend_r[flight_head.depth] <= 1'b0;
        if (hdr_ok) begin
          busy_r[flight_head.depth]   <= (mask_acc_r != '0);
          rem_r[flight_head.depth]    <= mask_acc_r;
          prefix_r[flight_head.depth] <= flight_head.prefix;
          root_marked_r               <= root_marked_r || hdr_marked;
        end else begin
          int_bad_r <= 1'b1;
        end
      end
      if (hdr_beat && flight_head.leaf) begin
        leaf_full_r[flight_head.buf_idx] <= 1'b1;
        leaf_ok_r[flight_head.buf_idx]   <= hdr_ok;
        leaf_mask_r[flight_head.buf_idx] <= hdr_ok ? leaf_acc_r : '1;
        leaf_page_r[flight_head.buf_idx] <= flight_head.prefix;
      end

      // Output drain
      if (out_pick) leaf_mask_r[out_buf_r] <= leaf_mask_r[out_buf_r] & out_clear;
      if (leaf_release) leaf_full_r[out_buf_r] <= 1'b0;
      leaf_used_r <= leaf_used_r + (LEAF_BUF_W + 1)'(pick_leaf) - (LEAF_BUF_W + 1)'(leaf_release);
    end
  end

  assign o_int_bad     = int_bad_r;
  assign o_root_marked = root_marked_r;

  // ---------------------------------------------------------------------------
  // Line output: valid entries of the head leaf, or every line of a bad leaf
  // ---------------------------------------------------------------------------
  logic                       leaf_rd_en;
  logic   [  LEAF_ADDR_W-1:0] leaf_rd_addr;
  logic   [$bits(pair_t)-1:0] leaf_rdata;
  logic                       leaf_double;
  logic   [              5:0] out_idx;
  logic                       s1_valid_r;
  logic   [              5:0] s1_idx_r;
  logic                       s1_ok_r;
  page_t                      s1_page_r;
  logic   [              1:0] out_count;
  logic                       out_push;
  cline_t                     s1_line;
  pair_t                      s1_pair;
  mptr_t                      s1_ptr;
  logic                       s1_valid_bit;
  logic                       out_room;
  logic   [             63:0] head_mask;

  function automatic logic [5:0] first_one64(logic [63:0] mask);
    logic [5:0] idx;
    idx = '0;
    for (int k = 63; k >= 0; k--) begin
      if (mask[k]) idx = 6'(k);
    end
    return idx;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      out_buf_r <= '0;
    end else if (leaf_release) begin
      out_buf_r <= out_buf_r + 1'b1;
    end
  end

  assign head_mask    = leaf_mask_r[out_buf_r];
  assign out_room     = (32'(out_count) + 32'(s1_valid_r)) < OUT_DEPTH;
  assign out_pick     = leaf_full_r[out_buf_r] && (head_mask != '0) && out_room;
  assign leaf_release = leaf_full_r[out_buf_r] && (head_mask == '0);
  assign out_idx      = first_one64(head_mask);
  assign out_clear    = ~(64'd1 << out_idx);
  assign leaf_rd_en   = out_pick && leaf_ok_r[out_buf_r];
  assign leaf_rd_addr = LEAF_ADDR_W'({out_buf_r, out_idx[5:1]});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= out_pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_pick) begin
      s1_idx_r  <= out_idx;
      s1_ok_r   <= leaf_ok_r[out_buf_r];
      s1_page_r <= leaf_page_r[out_buf_r];
    end
  end

  assign s1_pair      = pair_t'(leaf_rdata);
  assign s1_ptr       = s1_idx_r[0] ? s1_pair.odd_ptr : s1_pair.even_ptr;
  assign s1_valid_bit = s1_idx_r[0] ? s1_pair.odd_valid : s1_pair.even_valid;

  always_comb begin
    s1_line.line = {s1_page_r, s1_idx_r};
    s1_line.ptr  = '0;
    s1_line.kind = LK_UNKNOWN;
    if (s1_ok_r && !leaf_double && s1_valid_bit) begin
      s1_line.ptr = s1_ptr;
      if (s1_ptr == '0) s1_line.kind = LK_MARK;
      else if (s1_ptr < i_pool_lines) s1_line.kind = LK_VALID;
    end
  end

  assign out_push = s1_valid_r;

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(cline_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(),
      .i_data (s1_line),
      .o_valid(o_line_valid),
      .i_ready(i_line_ready),
      .o_data (o_line),
      .o_count(out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_end = walk_end && (leaf_used_r == '0) && !s1_valid_r && !o_line_valid;

  // ---------------------------------------------------------------------------
  // Node RAMs
  // ---------------------------------------------------------------------------
  logic int_init_done;
  logic leaf_init_done;

  // The scrubber stays idle, because entries only live for one node visit
  /* verilator lint_off PINCONNECTEMPTY */
  fj_ram_1r1w #(
      .DATA_W(96),
      .DEPTH (INT_DEPTHS * INT_SECTORS)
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
      .DATA_W($bits(pair_t)),
      .DEPTH (LEAF_BUFS * LEAF_SECTORS)
  ) u_leaf_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (leaf_wr_en),
      .i_wr_addr     (leaf_wr_addr),
      .i_wdata       (r_pair),
      .i_rd_en       (leaf_rd_en),
      .i_rd_addr     (leaf_rd_addr),
      .o_rdata       (leaf_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (leaf_double),
      .o_init_done   (leaf_init_done),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_init_done = int_init_done && leaf_init_done;

  // Only the routing and payload bits of a beat are used here
  logic unused_inputs;

  assign unused_inputs = ^{i_r.id, i_r.last, i_r.data[127:96], hdr.rsvd, hdr.rsvd0, hdr.rsvd1,
      pick_prefix[7:0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar
  )))
  else $error("fj_consol_rd: AR changed while stalled");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> flight_head_valid)
  else $error("fj_consol_rd: R beat with no read in flight");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (i_r.last == (hdr_beat || (beat_r == body_beats - 7'd1))))
  else $error("fj_consol_rd: R last does not match the burst length");

  a_leaf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_leaf |-> !leaf_full_r[leaf_alloc_r])
  else $error("fj_consol_rd: leaf buffer taken while full");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (!active_r || o_end))
  else $error("fj_consol_rd: start while a walk runs");
`endif

endmodule
