// =============================================================================
// fj_trie_wb.sv : node cache write-back engine
// =============================================================================

module fj_trie_wb
  import fj_cpr_pkg::*;
  import fj_trie_pkg::*;
#(
    localparam int unsigned LF_W = $clog2(LEAF_FRAMES),
    localparam int unsigned IF_W = $clog2(INT_FRAMES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input pa_t i_leaf_base[BUILD_SLOTS],
    input pa_t i_int_base [BUILD_SLOTS],

    input logic  [LEAF_FRAMES-1:0] i_leaf_frame_dirty,
    input slot_t                   i_leaf_frame_slot [LEAF_FRAMES],
    input logic  [ INT_FRAMES-1:0] i_int_frame_dirty,
    input slot_t                   i_int_frame_slot  [ INT_FRAMES],
    input logic  [       LF_W-1:0] i_leaf_vic_ptr,
    input logic  [       IF_W-1:0] i_int_vic_ptr,
    input logic  [BUILD_SLOTS-1:0] i_flush_mask,

    input logic i_wp_walks,
    input logic i_req_short,
    input logic i_req_short_int,
    input logic i_req_blocked,
    input logic i_leaf_room,
    input logic i_int_room,

    output logic                     o_cl_busy,
    output logic                     o_cl_int,
    output logic  [             5:0] o_cl_frame,
    input  logic  [LEAF_SECTORS-1:0] i_leaf_cl_dirty,
    input  logic  [ INT_SECTORS-1:0] i_int_cl_dirty,
    input  slot_t                    i_leaf_cl_slot,
    input  slot_t                    i_int_cl_slot,
    input  node_t                    i_leaf_cl_node,
    input  node_t                    i_int_cl_node,
    input  logic                     i_leaf_port_busy,
    input  logic                     i_int_port_busy,
    output logic                     o_cl_rd,
    output logic  [             5:0] o_cl_sector,
    input  beat_t                    i_leaf_rdata,
    input  beat_t                    i_int_rdata,
    input  logic                     i_leaf_double,
    input  logic                     i_int_double,

    input logic       i_wr_valid,
    input logic       i_wr_int,
    input logic [5:0] i_wr_frame,
    input logic [5:0] i_wr_sector,

    input  logic        i_chk_int,
    input  slot_t       i_chk_slot,
    input  node_t       i_chk_node,
    input  logic  [5:0] i_chk_sector,
    input  logic  [5:0] i_chk_last,
    output logic        o_conflict,

    output logic   o_aw_valid,
    input  logic   i_aw_ready,
    output mem_a_t o_aw,
    output logic   o_aw_bg,
    output logic   o_w_valid,
    input  logic   i_w_ready,
    output mem_w_t o_w,
    input  logic   i_b_valid,
    input  mem_b_t i_b,

    output logic o_idle,
    output logic [WB_SLOTS-1:0] o_open,
    output logic o_flush_busy,
    output logic o_b_err,
    output pa_t  o_b_err_addr,
    output logic o_rd_err,
    output pa_t  o_rd_err_addr
);

  localparam int unsigned WFIFO_DEPTH = 2 * WB_MAX_LEN;
  localparam int unsigned LEAF_AHEAD = 12;
  localparam int unsigned INT_AHEAD = 4;

  // Byte offset of a node inside its pool
  function automatic pa_t node_offset(logic is_int, node_t node);
    return is_int ? PA_W'({node, 10'h0}) : PA_W'({node, 9'h0});
  endfunction

  logic       cl_busy_r;
  logic       cl_int_r;
  logic [5:0] cl_frame_r;

  assign o_cl_busy  = cl_busy_r;
  assign o_cl_int   = cl_int_r;
  assign o_cl_frame = cl_frame_r;

  // ---------------------------------------------------------------------------
  // Write-back table
  // ---------------------------------------------------------------------------
  // One entry per node with bursts open. AXI4 orders writes of one ID only,
  // so a burst of a node that already has an entry reuses its ID, and a newer
  // copy of a sector can never land ahead of an older one. The entry covers
  // the span of all its bursts and lives until the last of their B responses.
  localparam int unsigned WB_USES = 7;
  localparam int unsigned USE_W = $clog2(WB_USES + 1);

  logic  [WB_SLOTS-1:0] wb_valid;
  logic  [WB_SLOTS-1:0] wb_int_r;
  slot_t                wb_slot_r   [WB_SLOTS];
  node_t                wb_node_r   [WB_SLOTS];
  logic  [         5:0] wb_start_r  [WB_SLOTS];
  logic  [         6:0] wb_end_r    [WB_SLOTS];
  pa_t                  wb_addr_r   [WB_SLOTS];
  logic  [   USE_W-1:0] wb_uses_r   [WB_SLOTS];
  logic  [    WB_W-1:0] wb_free_idx;

  for (genvar w = 0; w < WB_SLOTS; w++) begin : g_wb_valid
    assign wb_valid[w] = (wb_uses_r[w] != '0);
  end

  // A fill waits for the B of every open write-back of a sector it covers
  always_comb begin
    wb_free_idx = '0;
    o_conflict  = 1'b0;
    for (int w = WB_SLOTS - 1; w >= 0; w--) begin
      if (!wb_valid[w]) wb_free_idx = WB_W'(w);
      if (wb_valid[w] && (wb_int_r[w] == i_chk_int) && (wb_slot_r[w] == i_chk_slot) &&
          (wb_node_r[w] == i_chk_node) && (i_chk_last >= wb_start_r[w]) &&
          ({1'b0, i_chk_sector} < wb_end_r[w])) begin
        o_conflict = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cleaner
  // ---------------------------------------------------------------------------
  // Frames at the victim pointer are cleaned ahead of use, and every frame
  // of a slot under flush is cleaned until none is dirty. The sectors of a
  // burst are read before its AW is raised, so its W beats never stall the
  // DRAM write channel behind the walker's use of the node RAMs.
  typedef enum logic [1:0] {
    CL_IDLE,
    CL_SCAN,
    CL_AW,
    CL_DATA
  } cl_state_e;

  cl_state_e                             cl_state_r;
  logic      [                      5:0] cl_next_r;
  logic      [                      4:0] cl_left_r;
  logic      [                      4:0] cl_issued_r;
  logic                                  cl_bg_r;
  mem_a_t                                cl_aw_r;
  logic                                  aw_q_valid_r;
  logic                                  aw_q_bg_r;
  mem_a_t                                aw_q_r;
  logic                                  aw_q_free;
  logic                                  cl_rd_pending_r;
  logic                                  cl_rd_last_r;
  logic                                  cl_rd_int_r;
  pa_t                                   cl_rd_addr_r;

  logic      [          LEAF_FRAMES-1:0] leaf_need;
  logic      [           INT_FRAMES-1:0] int_need;
  logic      [          LEAF_FRAMES-1:0] leaf_need_first;
  logic      [           INT_FRAMES-1:0] int_need_first;
  logic      [                      5:0] need_frame;
  logic                                  need_any;
  logic      [          INT_SECTORS-1:0] scan_dirty;
  logic      [          INT_SECTORS-1:0] scan_first;
  logic      [                      5:0] scan_start;
  logic      [          INT_SECTORS-1:0] scan_shift;
  logic      [                      4:0] scan_len;
  logic      [                      4:0] scan_max;
  logic                                  scan_open;
  logic      [                 WB_W-1:0] scan_open_idx;
  logic      [                 WB_W-1:0] scan_idx;
  logic                                  scan_go;
  logic      [                      5:0] span_start;
  logic      [                      6:0] span_end;
  slot_t                                 cl_slot;
  node_t                                 cl_node;
  logic                                  cl_rd;
  logic      [$clog2(WFIFO_DEPTH+1)-1:0] wfifo_count;
  // Room is ensured by the read credit, and only the assertion looks at it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  wfifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  pa_t                                   cl_base;

  always_comb begin
    for (int unsigned f = 0; f < LEAF_FRAMES; f++) begin
      leaf_need[f] = i_leaf_frame_dirty[f] && (i_flush_mask[i_leaf_frame_slot[f]] ||
          ((LF_W'(f) - i_leaf_vic_ptr) < LF_W'(LEAF_AHEAD)));
    end
    for (int unsigned f = 0; f < INT_FRAMES; f++) begin
      int_need[f] = i_int_frame_dirty[f] && (i_flush_mask[i_int_frame_slot[f]] ||
          ((IF_W'(f) - i_int_vic_ptr) < IF_W'(INT_AHEAD)));
    end
  end

  assign leaf_need_first = leaf_need & (~leaf_need + 1'b1);
  assign int_need_first  = int_need & (~int_need + 1'b1);
  assign need_any        = (|leaf_need) || (|int_need);

  always_comb begin
    need_frame = '0;
    if (|leaf_need) begin
      for (int unsigned f = 0; f < LEAF_FRAMES; f++) begin
        if (leaf_need_first[f]) need_frame = need_frame | 6'(f);
      end
    end else begin
      for (int unsigned f = 0; f < INT_FRAMES; f++) begin
        if (int_need_first[f]) need_frame = need_frame | 6'(f);
      end
    end
  end

  // Walks waiting on the cleaner
  // A burst is background traffic on the DRAM port unless the write path may
  // wait on the cleaner. That is the case while operations, their forward
  // lookups or a mark are in the walker, because any of their steps can need
  // a clean frame. A claim, fold or scan that is turned away for want of a
  // victim frame, or for a fill that overlaps an open write-back, waits for
  // background bursts at first, so that the copier does not take W beats from
  // a stream of L2 writes. After WAIT_AGE cycles of such waiting the bursts
  // go as write-path traffic, so that these walks are slowed by the L2 but
  // never stopped.
  localparam int unsigned BG_MAX_LEN = 2;
  localparam int unsigned WAIT_AGE = 2048;
  localparam int unsigned AGE_W = $clog2(WAIT_AGE + 1);

  logic             wp_walks_r;
  logic             leaf_wait_r;
  logic             int_wait_r;
  logic             block_wait_r;
  logic             bg_wait;
  logic [AGE_W-1:0] wait_age_r;
  logic             urgent;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wp_walks_r   <= 1'b0;
      leaf_wait_r  <= 1'b0;
      int_wait_r   <= 1'b0;
      block_wait_r <= 1'b0;
      wait_age_r   <= '0;
    end else begin
      wp_walks_r   <= i_wp_walks;
      leaf_wait_r  <= (leaf_wait_r && !i_leaf_room) || (i_req_short && !i_req_short_int);
      int_wait_r   <= (int_wait_r && !i_int_room) || (i_req_short && i_req_short_int);
      block_wait_r <= (block_wait_r && !(o_aw_valid && i_aw_ready)) || i_req_blocked;
      if (!bg_wait) wait_age_r <= '0;
      else if (wait_age_r != AGE_W'(WAIT_AGE)) wait_age_r <= wait_age_r + 1'b1;
    end
  end

  assign bg_wait = leaf_wait_r || int_wait_r || block_wait_r;
  assign urgent  = wp_walks_r || (wait_age_r == AGE_W'(WAIT_AGE));

  // First dirty run of the chosen frame, at most one burst long
  assign scan_dirty = cl_int_r ? i_int_cl_dirty : INT_SECTORS'(i_leaf_cl_dirty);
  assign scan_first = scan_dirty & (~scan_dirty + 1'b1);
  assign cl_slot    = cl_int_r ? i_int_cl_slot : i_leaf_cl_slot;
  assign cl_node    = cl_int_r ? i_int_cl_node : i_leaf_cl_node;

  always_comb begin
    scan_start = '0;
    for (int unsigned s = 0; s < INT_SECTORS; s++) begin
      if (scan_first[s]) scan_start = scan_start | 6'(s);
    end
  end

  assign scan_shift = scan_dirty >> scan_start;

  assign scan_max = urgent ? 5'(WB_MAX_LEN) : 5'(BG_MAX_LEN);

  always_comb begin
    logic run;
    run      = 1'b1;
    scan_len = 5'd1;
    for (int unsigned s = 1; s < WB_MAX_LEN; s++) begin
      run = run && scan_shift[s];
      if (run && 5'(s + 1) <= scan_max) scan_len = 5'(s + 1);
    end
  end

  assign cl_base = cl_int_r ? i_int_base[cl_slot] : i_leaf_base[cl_slot];

  // Open entry of the scanned node
  always_comb begin
    scan_open     = 1'b0;
    scan_open_idx = '0;
    for (int unsigned w = 0; w < WB_SLOTS; w++) begin
      if (wb_valid[w] && (wb_int_r[w] == cl_int_r) && (wb_slot_r[w] == cl_slot) &&
          (wb_node_r[w] == cl_node)) begin
        scan_open     = 1'b1;
        scan_open_idx = WB_W'(w);
      end
    end
  end

  assign scan_idx = scan_open ? scan_open_idx : wb_free_idx;
  assign scan_go = (cl_state_r == CL_SCAN) && (scan_dirty != '0) &&
      !(scan_open && wb_uses_r[scan_open_idx] == USE_W'(WB_USES));

  always_comb begin
    span_start = scan_start;
    span_end   = 7'(scan_start) + 7'(scan_len);
    if (scan_open && wb_start_r[scan_open_idx] < span_start) span_start = wb_start_r[scan_open_idx];
    if (scan_open && wb_end_r[scan_open_idx] > span_end) span_end = wb_end_r[scan_open_idx];
  end

  // Read port: the walker's lookup read wins. A read of the sector that the
  // walker writes in this cycle waits one cycle, because the node RAMs take
  // no read and write of one word together. The sector then goes out with
  // the new data and its dirty bit is cleared by the delayed read.
  logic wr_same;

  assign wr_same = i_wr_valid && (i_wr_int == cl_int_r) && (i_wr_frame == cl_frame_r) &&
      (i_wr_sector == cl_next_r);

  assign cl_rd = (cl_state_r == CL_DATA) && (cl_left_r != '0) &&
      ((5'(wfifo_count) + 5'(cl_rd_pending_r)) < 5'(WFIFO_DEPTH)) &&
      !(cl_int_r ? i_int_port_busy : i_leaf_port_busy) && !wr_same;
  assign o_cl_rd = cl_rd;
  assign o_cl_sector = cl_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cl_state_r      <= CL_IDLE;
      cl_busy_r       <= 1'b0;
      cl_int_r        <= 1'b0;
      cl_frame_r      <= '0;
      cl_next_r       <= '0;
      cl_left_r       <= '0;
      cl_issued_r     <= '0;
      cl_bg_r         <= 1'b0;
      cl_aw_r         <= '0;
      cl_rd_pending_r <= 1'b0;
      cl_rd_last_r    <= 1'b0;
      cl_rd_int_r     <= 1'b0;
      cl_rd_addr_r    <= '0;
    end else begin
      cl_rd_pending_r <= cl_rd;
      if (cl_rd) begin
        cl_rd_last_r <= (cl_left_r == 5'd1);
        cl_rd_int_r  <= cl_int_r;
        cl_rd_addr_r <= cl_aw_r.addr + PA_W'({cl_issued_r, 4'h0});
      end
      unique case (cl_state_r)
        CL_IDLE: begin
          if (need_any && !wb_valid[wb_free_idx]) begin
            cl_state_r <= CL_SCAN;
            cl_busy_r  <= 1'b1;
            cl_int_r   <= !(|leaf_need);
            cl_frame_r <= need_frame;
          end
        end
        // A node whose entry has no use left waits here for a B
        CL_SCAN: begin
          if (scan_dirty == '0) begin
            cl_state_r <= CL_IDLE;
            cl_busy_r  <= 1'b0;
          end else if (scan_go) begin
            cl_state_r   <= CL_DATA;
            cl_next_r    <= scan_start;
            cl_left_r    <= scan_len;
            cl_issued_r  <= '0;
            cl_bg_r      <= !urgent;
            cl_aw_r.addr <= cl_base + node_offset(cl_int_r, cl_node) +
                PA_W'({scan_start, 4'h0});
            cl_aw_r.len  <= 8'(scan_len - 1'b1);
            cl_aw_r.id   <= {IID_WB, (IID_W - 2)'(scan_idx)};
          end
        end
        // The frame is released with the last read
        CL_DATA: begin
          if (cl_rd) begin
            cl_next_r   <= cl_next_r + 1'b1;
            cl_left_r   <= cl_left_r - 1'b1;
            cl_issued_r <= cl_issued_r + 1'b1;
            if (cl_left_r == 5'd1) begin
              cl_state_r <= CL_AW;
              cl_busy_r  <= 1'b0;
            end
          end
        end
        // The AW moves to the output register as soon as that is free, and the
        // next frame is taken at once, so the cleaner does not wait for the port
        CL_AW: begin
          if (aw_q_free) begin
            if (need_any && !wb_valid[wb_free_idx]) begin
              cl_state_r <= CL_SCAN;
              cl_busy_r  <= 1'b1;
              cl_int_r   <= !(|leaf_need);
              cl_frame_r <= need_frame;
            end else begin
              cl_state_r <= CL_IDLE;
            end
          end
        end
        default: cl_state_r <= CL_IDLE;
      endcase
    end
  end

  // Output AW. The last sector of a burst has landed by the time its AW is
  // offered, so a background burst has both beats ready when the port
  // selects it.
  assign aw_q_free = !aw_q_valid_r || i_aw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_q_valid_r <= 1'b0;
      aw_q_bg_r    <= 1'b0;
      aw_q_r       <= '0;
    end else if (aw_q_free) begin
      aw_q_valid_r <= (cl_state_r == CL_AW);
      aw_q_bg_r    <= cl_bg_r;
      aw_q_r       <= cl_aw_r;
    end
  end

  assign o_aw_valid = aw_q_valid_r;
  assign o_aw       = aw_q_r;
  assign o_aw_bg    = aw_q_bg_r && !urgent;

  // Write-back table entries live from the scan to the last B response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_int_r <= '0;
      for (int unsigned w = 0; w < WB_SLOTS; w++) begin
        wb_uses_r[w]  <= '0;
        wb_slot_r[w]  <= '0;
        wb_node_r[w]  <= '0;
        wb_start_r[w] <= '0;
        wb_end_r[w]   <= '0;
        wb_addr_r[w]  <= '0;
      end
    end else begin
      for (int unsigned w = 0; w < WB_SLOTS; w++) begin
        wb_uses_r[w] <= wb_uses_r[w] + USE_W'(scan_go && scan_idx == WB_W'(w)) -
            USE_W'(i_b_valid && i_b.id[WB_W-1:0] == WB_W'(w));
      end
      if (scan_go) begin
        wb_int_r[scan_idx]   <= cl_int_r;
        wb_slot_r[scan_idx]  <= cl_slot;
        wb_node_r[scan_idx]  <= cl_node;
        wb_start_r[scan_idx] <= span_start;
        wb_end_r[scan_idx]   <= span_end;
        wb_addr_r[scan_idx]  <= cl_base + node_offset(cl_int_r, cl_node) + PA_W'({span_start, 4'h0});
      end
    end
  end

  // Sector data to W, kept exactly as stored
  mem_w_t wfifo_in;

  assign wfifo_in.data = cl_rd_int_r ? i_int_rdata : i_leaf_rdata;
  assign wfifo_in.strb = '1;
  assign wfifo_in.last = cl_rd_last_r;

  fj_fifo #(
      .WIDTH($bits(mem_w_t)),
      .DEPTH(WFIFO_DEPTH)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cl_rd_pending_r),
      .o_ready(wfifo_ready),
      .i_data (wfifo_in),
      .o_valid(o_w_valid),
      .i_ready(i_w_ready),
      .o_data (o_w),
      .o_count(wfifo_count)
  );

  assign o_idle = (cl_state_r == CL_IDLE) && !aw_q_valid_r && !cl_rd_pending_r && !o_w_valid &&
      (wb_valid == '0);

  // ---------------------------------------------------------------------------
  // Flush progress
  // ---------------------------------------------------------------------------
  // Busy covers only the flushed slots, so that write-backs of other slots
  // cannot hold it up. A burst keeps its table entry from the scan to its B,
  // and its sectors stay dirty until they are read, so there is no gap.
  logic flush_dirty;
  logic flush_open;

  always_comb begin
    flush_dirty = 1'b0;
    flush_open  = 1'b0;
    for (int unsigned f = 0; f < LEAF_FRAMES; f++) begin
      if (i_leaf_frame_dirty[f] && i_flush_mask[i_leaf_frame_slot[f]]) flush_dirty = 1'b1;
    end
    for (int unsigned f = 0; f < INT_FRAMES; f++) begin
      if (i_int_frame_dirty[f] && i_flush_mask[i_int_frame_slot[f]]) flush_dirty = 1'b1;
    end
    for (int unsigned w = 0; w < WB_SLOTS; w++) begin
      if (wb_valid[w] && i_flush_mask[wb_slot_r[w]]) flush_open = 1'b1;
    end
  end

  assign o_flush_busy  = flush_dirty || flush_open;

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  assign o_open        = wb_valid;
  assign o_b_err       = i_b_valid && (i_b.resp != AXI_OKAY);
  assign o_b_err_addr  = wb_addr_r[i_b.id[WB_W-1:0]];
  assign o_rd_err      = cl_rd_pending_r && (cl_rd_int_r ? i_int_double : i_leaf_double);
  assign o_rd_err_addr = cl_rd_addr_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic   aw_hold_r;
  mem_a_t aw_prev_r;

  always_ff @(posedge i_clk) begin
    aw_hold_r <= i_rst_n && o_aw_valid && !i_aw_ready;
    aw_prev_r <= o_aw;
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !aw_hold_r || (o_aw_valid && o_aw == aw_prev_r))
  else $error("fj_trie_wb: AW changed while stalled");

  logic   w_hold_r;
  mem_w_t w_prev_r;

  always_ff @(posedge i_clk) begin
    w_hold_r <= i_rst_n && o_w_valid && !i_w_ready;
    w_prev_r <= o_w;
  end

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !w_hold_r || (o_w_valid && o_w == w_prev_r))
  else $error("fj_trie_wb: W changed while stalled");

  a_w_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cl_rd_pending_r && !wfifo_ready))
  else $error("fj_trie_wb: write-back data with no room");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_b_valid && !wb_valid[i_b.id[WB_W-1:0]]))
  else $error("fj_trie_wb: write response for no write-back");

  a_bg_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_aw_valid && o_aw_bg && o_aw.len >= 8'(BG_MAX_LEN)))
  else $error("fj_trie_wb: background burst longer than two beats");
`endif

endmodule
