// =============================================================================
// fj_copier_walk.sv : read-ahead walk of a build slot trie
// =============================================================================

module fj_copier_walk
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic  i_start,
    input  pa_t   i_int_base,
    input  pa_t   i_leaf_base,
    input  node_t i_int_count,
    input  node_t i_leaf_count,
    input  logic  i_scan_mode,
    input  logic  i_stop,
    output logic  o_bad,
    output logic  o_idle,

    // Sector reads
    output logic   o_ar_valid,
    input  logic   i_ar_take,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r,

    // Leaf sectors in address order
    output logic       o_leaf_valid,
    input  logic       i_leaf_ready,
    output leaf_item_t o_leaf,

    // Leaves in address order, in scan mode
    output logic  o_scan_valid,
    input  logic  i_scan_take,
    output page_t o_scan_page
);

  localparam int unsigned WALK_LEVELS = 4;
  localparam int unsigned LEAF_LEVEL = 3;
  localparam int unsigned INT_CHUNK = 8;
  localparam int unsigned INT_DEPTH = 16;
  localparam int unsigned LEAF_CHUNK = 16;
  localparam int unsigned LEAF_DEPTH = 64;
  localparam int unsigned LEAF_W = 51;
  localparam int unsigned SPACE_W = $clog2(LEAF_DEPTH + 1);
  localparam int unsigned SEC_W = 96;

  typedef struct packed {
    logic             bad;
    logic [SEC_W-1:0] payload;
  } sec_ent_t;

  typedef struct packed {
    node_t      node;
    logic [2:0] chunk;
  } burst_t;

  // ---------------------------------------------------------------------------
  // Queues per level
  // ---------------------------------------------------------------------------
  logic       [WALK_LEVELS-1:0] nq_push;
  logic       [WALK_LEVELS-1:0] nq_ready;
  walk_node_t [WALK_LEVELS-1:0] nq_in;
  logic       [WALK_LEVELS-1:0] nq_valid;
  logic       [WALK_LEVELS-1:0] nq_pop;
  walk_node_t [WALK_LEVELS-1:0] nq_head;

  logic       [WALK_LEVELS-1:0] bq_ready;
  logic       [WALK_LEVELS-1:0] bq_valid;
  logic       [WALK_LEVELS-1:0] bq_pop;
  burst_t     [WALK_LEVELS-1:0] bq_head;

  logic       [WALK_LEVELS-1:0] iq_ready;
  logic       [WALK_LEVELS-1:0] iq_valid;
  logic       [WALK_LEVELS-1:0] iq_pop;
  page_t      [WALK_LEVELS-1:0] iq_head;

  logic       [WALK_LEVELS-1:0] dq_push;
  sec_ent_t                     dq_in;
  logic       [WALK_LEVELS-1:0] dq_valid;
  logic       [WALK_LEVELS-1:0] dq_pop;
  sec_ent_t   [WALK_LEVELS-1:0] dq_head;

  logic       [WALK_LEVELS-1:0] take;
  logic       [WALK_LEVELS-1:0] fetch_ok;
  logic       [WALK_LEVELS-1:0] req;
  logic       [WALK_LEVELS-1:0] last_chunk;
  logic       [WALK_LEVELS-1:0] level_bad;

  logic       [            2:0] chunk_r     [WALK_LEVELS];
  logic       [    SPACE_W-1:0] space_r     [WALK_LEVELS];
  logic       [WALK_LEVELS-1:0] grant;
  logic       [            1:0] grant_idx;

  logic                         queue_rst_n;
  logic                         root_push_r;
  logic                         active_r;
  logic                         bad_r;
  logic                         halt;

  // Queues restart empty with every job
  assign queue_rst_n = i_rst_n && !i_start;
  assign halt = i_stop || bad_r;

  for (genvar lv = 0; lv < WALK_LEVELS; lv++) begin : g_queue
    localparam int unsigned DEPTH = (lv == LEAF_LEVEL) ? LEAF_DEPTH : INT_DEPTH;

    /* verilator lint_off PINCONNECTEMPTY */
    fj_fifo #(
        .WIDTH($bits(walk_node_t)),
        .DEPTH(4)
    ) u_node_q (
        .i_clk  (i_clk),
        .i_rst_n(queue_rst_n),
        .i_valid(nq_push[lv]),
        .o_ready(nq_ready[lv]),
        .i_data (nq_in[lv]),
        .o_valid(nq_valid[lv]),
        .i_ready(nq_pop[lv]),
        .o_data (nq_head[lv]),
        .o_count()
    );

    fj_fifo #(
        .WIDTH($bits(burst_t)),
        .DEPTH(DEPTH / (lv == LEAF_LEVEL ? LEAF_CHUNK : INT_CHUNK))
    ) u_burst_q (
        .i_clk  (i_clk),
        .i_rst_n(queue_rst_n),
        .i_valid(take[lv]),
        .o_ready(bq_ready[lv]),
        .i_data ({nq_head[lv].node, chunk_r[lv]}),
        .o_valid(bq_valid[lv]),
        .i_ready(bq_pop[lv]),
        .o_data (bq_head[lv]),
        .o_count()
    );

    fj_fifo #(
        .WIDTH($bits(page_t)),
        .DEPTH(4)
    ) u_info_q (
        .i_clk  (i_clk),
        .i_rst_n(queue_rst_n),
        .i_valid(take[lv] && (chunk_r[lv] == '0)),
        .o_ready(iq_ready[lv]),
        .i_data (nq_head[lv].prefix),
        .o_valid(iq_valid[lv]),
        .i_ready(iq_pop[lv]),
        .o_data (iq_head[lv]),
        .o_count()
    );

    if (lv == LEAF_LEVEL) begin : g_leaf_data
      // Leaf sectors keep only the valid bits and pointers, so the deeper
      // read-ahead of the leaf level still fits in flops.
      logic     [LEAF_W-1:0] leaf_in;
      logic     [LEAF_W-1:0] leaf_out;
      sec_ent_t              leaf_head;

      assign leaf_in = {
        dq_in.bad, dq_in.payload[80:57], dq_in.payload[48], dq_in.payload[32:9], dq_in.payload[0]
      };

      // Icarus rejects field writes from a process into a vector that also
      // has a port driver, so the leaf head is built apart and assigned whole.
      always_comb begin
        leaf_head                = '0;
        leaf_head.bad            = leaf_out[LEAF_W-1];
        leaf_head.payload[80:57] = leaf_out[49:26];
        leaf_head.payload[48]    = leaf_out[25];
        leaf_head.payload[32:9]  = leaf_out[24:1];
        leaf_head.payload[0]     = leaf_out[0];
      end

      assign dq_head[lv] = leaf_head;

      fj_fifo #(
          .WIDTH(LEAF_W),
          .DEPTH(DEPTH)
      ) u_data_q (
          .i_clk  (i_clk),
          .i_rst_n(queue_rst_n),
          .i_valid(dq_push[lv]),
          .o_ready(),
          .i_data (leaf_in),
          .o_valid(dq_valid[lv]),
          .i_ready(dq_pop[lv]),
          .o_data (leaf_out),
          .o_count()
      );
    end else begin : g_int_data
      fj_fifo #(
          .WIDTH($bits(sec_ent_t)),
          .DEPTH(DEPTH)
      ) u_data_q (
          .i_clk  (i_clk),
          .i_rst_n(queue_rst_n),
          .i_valid(dq_push[lv]),
          .o_ready(),
          .i_data (dq_in),
          .o_valid(dq_valid[lv]),
          .i_ready(dq_pop[lv]),
          .o_data (dq_head[lv]),
          .o_count()
      );
    end
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // ---------------------------------------------------------------------------
  // Fetchers
  // ---------------------------------------------------------------------------
  for (genvar lv = 0; lv < WALK_LEVELS; lv++) begin : g_fetch
    localparam int unsigned CHUNK = (lv == LEAF_LEVEL) ? LEAF_CHUNK : INT_CHUNK;
    localparam int unsigned DEPTH = (lv == LEAF_LEVEL) ? LEAF_DEPTH : INT_DEPTH;
    localparam logic [2:0] LAST = (lv == LEAF_LEVEL) ? 3'd1 : 3'd7;

    assign last_chunk[lv] = (chunk_r[lv] == LAST);
    assign fetch_ok[lv] = active_r && nq_valid[lv] && !halt && (space_r[lv] >= SPACE_W'(CHUNK)) &&
        bq_ready[lv] && ((chunk_r[lv] != '0) || iq_ready[lv]);
    assign take[lv] = i_ar_take && grant[lv];

    // In scan mode the leaves are handed on instead of read
    if (lv == LEAF_LEVEL) begin : g_leaf_fetch
      assign req[lv] = fetch_ok[lv] && !i_scan_mode;
      assign nq_pop[lv] = i_scan_mode ? i_scan_take : (take[lv] && last_chunk[lv]);
    end else begin : g_int_fetch
      assign req[lv] = fetch_ok[lv];
      assign nq_pop[lv] = take[lv] && last_chunk[lv];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_start) begin
        chunk_r[lv] <= '0;
        space_r[lv] <= SPACE_W'(DEPTH);
      end else begin
        if (take[lv]) chunk_r[lv] <= last_chunk[lv] ? '0 : chunk_r[lv] + 1'b1;
        space_r[lv] <= space_r[lv] - (take[lv] ? SPACE_W'(CHUNK) : '0) + SPACE_W'(dq_pop[lv]);
      end
    end
  end

  fj_rr_arb #(
      .N(WALK_LEVELS)
  ) u_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (req),
      .i_take     (i_ar_take),
      .o_grant    (grant),
      .o_grant_idx(grant_idx)
  );

  // Burst address from the winning level
  node_t       ar_node;
  logic  [2:0] ar_chunk;
  pa_t         ar_offset;

  assign ar_node  = nq_head[grant_idx].node;
  assign ar_chunk = chunk_r[grant_idx];

  always_comb begin
    if (grant_idx == level_t'(LEAF_LEVEL)) begin
      ar_offset = PA_W'({ar_node, ar_chunk[0], 8'h00});
    end else begin
      ar_offset = PA_W'({ar_node, ar_chunk, 7'h00});
    end
  end

  assign o_ar_valid = (req != '0);
  assign o_ar.addr = ((grant_idx == level_t'(LEAF_LEVEL)) ? i_leaf_base : i_int_base) + ar_offset;
  assign o_ar.len = (grant_idx == level_t'(LEAF_LEVEL)) ? 8'(LEAF_CHUNK - 1) : 8'(INT_CHUNK - 1);
  assign o_ar.id = {DRAM_IID_HI, 2'b00, grant_idx};

  // ---------------------------------------------------------------------------
  // Sector intake and CRC check
  // ---------------------------------------------------------------------------
  logic           rin_valid_r;
  mem_r_t         rin_r;
  level_t         rin_level;
  logic     [3:0] beat_r      [WALK_LEVELS];
  burst_t         rin_burst;
  sec_pos_t       rin_pos;
  logic           rin_crc_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rin_valid_r <= 1'b0;
    else rin_valid_r <= i_r_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid) rin_r <= i_r;
  end

  assign rin_level = rin_r.id[1:0];
  assign rin_burst = bq_head[rin_level];

  always_comb begin
    rin_pos.node = rin_burst.node;
    if (rin_level == level_t'(LEAF_LEVEL)) begin
      rin_pos.pool   = POOL_LEAF;
      rin_pos.sector = {1'b0, rin_burst.chunk[0], beat_r[rin_level]};
    end else begin
      rin_pos.pool   = POOL_INT;
      rin_pos.sector = {rin_burst.chunk, beat_r[rin_level][2:0]};
    end
  end

  assign rin_crc_ok = (sector_crc(rin_r.data[SEC_W-1:0], rin_pos) == rin_r.data[127:96]);
  assign dq_in.bad = !rin_crc_ok || (rin_r.resp != AXI_OKAY && rin_r.resp != AXI_EXOKAY);
  assign dq_in.payload = rin_r.data[SEC_W-1:0];

  for (genvar lv = 0; lv < WALK_LEVELS; lv++) begin : g_intake
    assign dq_push[lv] = rin_valid_r && (rin_level == level_t'(lv));
    assign bq_pop[lv]  = dq_push[lv] && rin_r.last;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_start) beat_r[lv] <= '0;
      else if (dq_push[lv]) beat_r[lv] <= rin_r.last ? '0 : beat_r[lv] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Interior levels
  // ---------------------------------------------------------------------------
  logic [5:0] int_sec_r[LEAF_LEVEL];

  for (genvar lv = 0; lv < LEAF_LEVEL; lv++) begin : g_interior
    node_t       entry     [4];
    logic  [3:0] done_r;
    logic  [3:0] pending;
    logic  [3:0] pick;
    logic  [1:0] pick_idx;
    logic  [7:0] index;
    node_t       limit;
    logic        range_bad;
    logic        live;
    page_t       prefix;

    for (genvar k = 0; k < 4; k++) begin : g_entry
      assign entry[k]   = dq_head[lv].payload[24*k+:24];
      assign pending[k] = (entry[k] != '0) && !done_r[k];
    end

    assign pick = pending & (~pending + 1'b1);

    always_comb begin
      pick_idx = '0;
      for (int k = 0; k < 4; k++) begin
        if (pick[k]) pick_idx = 2'(k);
      end
    end

    // Leaves hang below level 2, interior nodes below the others
    assign limit = (lv == LEAF_LEVEL - 1) ? i_leaf_count : i_int_count;

    always_comb begin
      range_bad = 1'b0;
      for (int k = 0; k < 4; k++) begin
        if (pending[k] && (entry[k] >= limit)) range_bad = 1'b1;
      end
    end

    assign live = dq_valid[lv] && !halt;
    assign level_bad[lv] = live && (dq_head[lv].bad || range_bad);
    assign index = {int_sec_r[lv], pick_idx};

    always_comb begin
      prefix = iq_head[lv];
      case (lv)
        0:       prefix = {index, 16'h0000};
        1:       prefix[15:8] = index;
        default: prefix[7:0] = index;
      endcase
    end

    assign nq_push[lv+1] = live && !level_bad[lv] && (pending != '0);
    assign nq_in[lv+1] = {entry[pick_idx], prefix};
    assign dq_pop[lv]    = dq_valid[lv] && (halt || level_bad[lv] || (pending == '0) ||
        (nq_ready[lv+1] && (pending == pick)));
    assign iq_pop[lv] = dq_pop[lv] && (int_sec_r[lv] == 6'd63);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_start) begin
        done_r        <= '0;
        int_sec_r[lv] <= '0;
      end else if (dq_pop[lv]) begin
        done_r        <= '0;
        int_sec_r[lv] <= int_sec_r[lv] + 1'b1;
      end else if (nq_push[lv+1] && nq_ready[lv+1]) begin
        done_r <= done_r | pick;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Leaf level
  // ---------------------------------------------------------------------------
  logic      [4:0] leaf_sec_r;
  leaf_ent_t       leaf_even;
  leaf_ent_t       leaf_odd;
  logic            leaf_live;
  logic            leaf_used;

  assign leaf_even = dq_head[LEAF_LEVEL].payload[47:0];
  assign leaf_odd = dq_head[LEAF_LEVEL].payload[95:48];
  assign leaf_used = leaf_even.valid || leaf_odd.valid || (leaf_even.ptr != '0) ||
      (leaf_odd.ptr != '0);
  assign leaf_live = dq_valid[LEAF_LEVEL] && !halt;
  assign level_bad[LEAF_LEVEL] = leaf_live && dq_head[LEAF_LEVEL].bad;

  assign o_leaf_valid = leaf_live && !level_bad[LEAF_LEVEL] && leaf_used;
  assign o_leaf.page = iq_head[LEAF_LEVEL];
  assign o_leaf.sector = leaf_sec_r;
  assign o_leaf.valid = {leaf_odd.valid, leaf_even.valid};
  assign o_leaf.ptr = {leaf_odd.ptr, leaf_even.ptr};

  assign dq_pop[LEAF_LEVEL] = dq_valid[LEAF_LEVEL] && (halt || level_bad[LEAF_LEVEL] || !leaf_used ||
      i_leaf_ready);

  assign o_scan_valid = i_scan_mode && active_r && nq_valid[LEAF_LEVEL] && !halt;
  assign o_scan_page  = nq_head[LEAF_LEVEL].prefix;
  assign iq_pop[LEAF_LEVEL] = dq_pop[LEAF_LEVEL] && (leaf_sec_r == 5'd31);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) leaf_sec_r <= '0;
    else if (dq_pop[LEAF_LEVEL]) leaf_sec_r <= leaf_sec_r + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Root, bad node and idle
  // ---------------------------------------------------------------------------
  assign nq_push[0] = root_push_r;
  assign nq_in[0]   = '0;

  // Queues left by a halted walk keep their entries until the next start,
  // so nothing is fetched outside a job.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_push_r <= 1'b0;
      bad_r       <= 1'b0;
      active_r    <= 1'b0;
    end else begin
      root_push_r <= i_start && (i_int_count != '0);
      if (i_start) active_r <= 1'b1;
      else if (o_idle) active_r <= 1'b0;
      if (i_start) bad_r <= 1'b0;
      else if (level_bad != '0) bad_r <= 1'b1;
    end
  end

  assign o_bad = bad_r;
  assign o_idle = !root_push_r && !rin_valid_r && (bq_valid == '0) && (dq_valid == '0) &&
      (halt || (nq_valid == '0));

  // Unused fields of the leaf entries and read beats
  logic unused_fields;
  assign unused_fields = ^{leaf_even.rsvd, leaf_even.stamp, leaf_even.folded, leaf_odd.rsvd,
      leaf_odd.stamp, leaf_odd.folded, rin_r.id[5:2], iq_valid, nq_ready[0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  for (genvar lv = 0; lv < WALK_LEVELS; lv++) begin : g_assert
    localparam int unsigned DEPTH = (lv == LEAF_LEVEL) ? LEAF_DEPTH : INT_DEPTH;

    a_beat_has_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dq_push[lv] && !bq_valid[lv]))
    else $error("fj_copier_walk: sector beat without an open burst");

    a_space_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) space_r[lv] <= SPACE_W'(DEPTH))
    else $error("fj_copier_walk: level space above its depth");

    a_info_with_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dq_valid[lv] && !iq_valid[lv] && !halt))
    else $error("fj_copier_walk: sector without its node prefix");
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ar_take && !o_ar_valid))
  else $error("fj_copier_walk: read taken without a request");

  a_scan_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_scan_take && !o_scan_valid))
  else $error("fj_copier_walk: leaf taken without a request");

  a_scan_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_scan_mode && i_ar_take && grant[LEAF_LEVEL]))
  else $error("fj_copier_walk: leaf sectors read in scan mode");
`endif

endmodule
