// =============================================================================
// fj_freelist.sv : MRAM free-list ring, allocator and return packer
// =============================================================================

module fj_freelist
  import fj_cpr_pkg::*;
#(
    parameter  int unsigned PREFETCH = 16,
    parameter  int unsigned WR_TRACK = 2,
    localparam int unsigned PF_W     = $clog2(PREFETCH),
    localparam int unsigned PF_CNT_W = $clog2(PREFETCH + 1),
    localparam int unsigned WT_W     = $clog2(WR_TRACK + 1),
    localparam int unsigned WT_IDX_W = (WR_TRACK > 1) ? $clog2(WR_TRACK) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  cfg_t i_cfg,
    input  logic i_format,
    output logic o_format_done,

    // Allocation
    output logic  o_alloc_valid,
    output mptr_t o_alloc_ptr,
    output logic  o_alloc_exhausted,
    input  logic  i_alloc_take,

    // Head and limit
    output fpos_t                 o_head,
    input  logic                  i_head_reset,
    input  fpos_t                 i_head_value,
    input  logic                  i_tail_load,
    input  fpos_t                 i_tail_value,
    input  mptr_t [RING_PTRS-1:0] i_tail_words,
    input  logic                  i_tail_fetch,
    input  fpos_t                 i_limit,
    output logic  [         31:0] o_free_places,

    // Returns
    input  logic  i_ret_valid,
    output logic  o_ret_ready,
    input  mptr_t i_ret_ptr,
    input  logic  i_ret_flush,
    output fpos_t o_tail,
    output logic  o_ret_idle,

    // Events
    output logic o_ring_bad,
    output ma_t  o_ring_bad_addr,
    output logic o_mram_err,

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
    input  mem_r_t i_mram_r
);

  localparam int unsigned READ_BUFS = 2;
  localparam logic [3:0] LAST_SLOT = 4'(RING_PTRS - 1);
  localparam logic [3:0] END_SLOT = 4'(RING_PTRS);
  localparam logic [7:0] LINE_LEN = 8'(LINE_BEATS - 1);
  localparam iid_t WRITE_IID = 6'h00;
  localparam iid_t READ_IID = 6'h08;
  localparam logic [PF_CNT_W-1:0] PF_FULL = PF_CNT_W'(PREFETCH);
  localparam logic [WT_W-1:0] WT_FULL = WT_W'(WR_TRACK);

  typedef logic [26:0] rline_t;
  typedef logic [RING_PTRS-1:0][23:0] words_t;

  // ---------------------------------------------------------------------------
  // Ring geometry
  // ---------------------------------------------------------------------------
  rline_t        ring_lines;
  rline_t        last_line;
  logic   [31:0] ring_places;

  assign ring_lines  = rline_t'({i_cfg.mram_ring_pages, 6'd0});
  assign last_line   = ring_lines - 1'b1;
  assign ring_places = (32'(ring_lines) << 4) - 32'(ring_lines);

  function automatic fpos_t line_start_next(logic lap, rline_t line, rline_t last);
    fpos_t next;
    next.slot = '0;
    if (line == last) begin
      next.lap  = !lap;
      next.line = '0;
    end else begin
      next.lap  = lap;
      next.line = line + 1'b1;
    end
    return next;
  endfunction

  function automatic fpos_t pos_next(fpos_t pos, rline_t last);
    fpos_t next;
    next = pos;
    if (pos.slot == LAST_SLOT) next = line_start_next(pos.lap, pos.line, last);
    else next.slot = pos.slot + 1'b1;
    return next;
  endfunction

  // Ring order, valid while the two positions are less than a lap apart
  function automatic logic pos_before(fpos_t a, fpos_t b);
    if (a.lap == b.lap) return {a.line, a.slot} < {b.line, b.slot};
    return {a.line, a.slot} >= {b.line, b.slot};
  endfunction

  function automatic logic [31:0] place_index(rline_t line, logic [3:0] slot);
    return (32'(line) << 4) - 32'(line) + 32'(slot);
  endfunction

  function automatic ma_t ring_addr(ma_t base, rline_t line);
    return base + ma_t'({line, 6'd0});
  endfunction

  function automatic logic resp_bad(logic [1:0] resp);
    return (resp == AXI_SLVERR) || (resp == AXI_DECERR);
  endfunction

  // ---------------------------------------------------------------------------
  // Format sequencer
  // ---------------------------------------------------------------------------
  logic fmt_active_r;
  logic fmt_fed_r;
  mptr_t fmt_ptr_r;
  logic fmt_feed;
  logic fmt_last;
  logic fmt_done;
  logic pk_accept;
  logic flush_pend_r;
  logic snap_valid_r;
  logic [WT_W-1:0] wt_count_r;

  assign fmt_feed = fmt_active_r && !fmt_fed_r;
  assign fmt_last = (fmt_ptr_r + 1'b1) >= i_cfg.mram_pool_lines;
  assign fmt_done = fmt_active_r && fmt_fed_r && !flush_pend_r && !snap_valid_r &&
      (wt_count_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fmt_active_r  <= 1'b0;
      fmt_fed_r     <= 1'b0;
      fmt_ptr_r     <= '0;
      o_format_done <= 1'b0;
    end else begin
      o_format_done <= fmt_done;

      if (i_format) begin
        fmt_active_r <= 1'b1;
        fmt_fed_r    <= (i_cfg.mram_pool_lines <= 24'd1);
        fmt_ptr_r    <= 24'd1;
      end else if (fmt_done) begin
        fmt_active_r <= 1'b0;
      end else if (fmt_feed && pk_accept) begin
        fmt_ptr_r <= fmt_ptr_r + 1'b1;
        if (fmt_last) fmt_fed_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Return packer
  // ---------------------------------------------------------------------------
  fpos_t  tail_r;
  words_t pk_word_r;
  logic   pk_dirty_r;
  logic   pk_valid;
  mptr_t  pk_ptr;
  logic   pk_fills;
  logic   flush_take;
  logic   snap_free;
  rline_t snap_line_r;
  words_t snap_word_r;
  logic   snap_done;
  logic   fetch_pend_r;
  logic   fetch_take;
  logic   fetch_ok;
  words_t fetch_words;

  assign pk_valid = fmt_active_r ? fmt_feed : i_ret_valid;
  assign pk_ptr = fmt_active_r ? fmt_ptr_r : i_ret_ptr;
  assign pk_fills = (tail_r.slot == LAST_SLOT);
  assign snap_free = !snap_valid_r || snap_done;

  // Returns wait while a flush is pending, so that the flushed line holds
  // exactly the pointers returned before the flush request.
  assign pk_accept = pk_valid && !flush_pend_r && !fetch_pend_r && (!pk_fills || snap_free);
  assign flush_take = flush_pend_r && !fetch_pend_r && snap_free;
  assign o_ret_ready = !fmt_active_r && !flush_pend_r && !fetch_pend_r && (!pk_fills || snap_free);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r       <= '0;
      pk_word_r    <= '0;
      pk_dirty_r   <= 1'b0;
      flush_pend_r <= 1'b0;
      snap_valid_r <= 1'b0;
      fetch_pend_r <= 1'b0;
    end else if (i_format) begin
      tail_r       <= '0;
      pk_word_r    <= '0;
      pk_dirty_r   <= 1'b0;
      flush_pend_r <= 1'b0;
      fetch_pend_r <= 1'b0;
    end else if (i_tail_load) begin
      // The places before a loaded tail come with it, because the next write
      // of its ring line must leave them as they are. Without them they are
      // read back from MRAM first.
      tail_r       <= i_tail_value;
      pk_word_r    <= i_tail_words;
      pk_dirty_r   <= 1'b0;
      flush_pend_r <= 1'b0;
      fetch_pend_r <= i_tail_fetch && (i_tail_value.slot != '0);
    end else begin
      if (snap_done) snap_valid_r <= 1'b0;

      // A tail line that fails its check is written again with zeros before
      // the tail, so its lost places can never be read as free
      if (fetch_take) begin
        fetch_pend_r <= 1'b0;
        if (fetch_ok) pk_word_r <= fetch_words;
      end

      if (pk_accept) begin
        tail_r <= pos_next(tail_r, last_line);
        if (pk_fills) begin
          pk_word_r    <= '0;
          pk_dirty_r   <= 1'b0;
          snap_valid_r <= 1'b1;
        end else begin
          pk_word_r[tail_r.slot] <= pk_ptr;
          pk_dirty_r             <= 1'b1;
        end
      end

      if (flush_take) begin
        flush_pend_r <= 1'b0;
        pk_dirty_r   <= 1'b0;
        if (tail_r.slot != '0) snap_valid_r <= 1'b1;
      end else if (i_ret_flush || (fmt_feed && pk_accept && fmt_last)) begin
        flush_pend_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pk_accept && pk_fills) begin
      snap_line_r            <= tail_r.line;
      snap_word_r            <= pk_word_r;
      snap_word_r[LAST_SLOT] <= pk_ptr;
    end else if (flush_take && tail_r.slot != '0) begin
      snap_line_r <= tail_r.line;
      snap_word_r <= pk_word_r;
    end
  end

  assign o_tail = tail_r;

  // ---------------------------------------------------------------------------
  // Ring-line writer
  // ---------------------------------------------------------------------------
  logic         aw_sent_r;
  logic         maw_valid_r;
  mem_a_t       maw_r;
  logic         mw_valid_r;
  mem_w_t       mw_r;
  logic   [1:0] w_beat_r;
  logic         w_busy_r;
  crc_t         w_crc_r;
  logic         w_last_sent;
  logic         aw_start;
  logic         w_load;
  beat_t        w_beat;
  crc_t         w_crc_next;
  rline_t       wt_line_r    [WR_TRACK];
  logic         rd_hazard_wr;
  logic         b_err;
  logic         aw_fire;

  assign aw_fire = maw_valid_r && i_mram_aw_ready;
  assign w_last_sent = mw_valid_r && i_mram_w_ready && mw_r.last;
  assign snap_done = w_last_sent;

  assign aw_start = snap_valid_r && !aw_sent_r && !rd_hazard_wr && (wt_count_r != WT_FULL) &&
      (!maw_valid_r || i_mram_aw_ready);
  assign w_load = w_busy_r && (!mw_valid_r || i_mram_w_ready);

  always_comb begin
    w_beat = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      if (4 * w_beat_r + k < RING_PTRS) w_beat[32*k+:24] = snap_word_r[4*w_beat_r+k];
    end
  end

  assign w_crc_next = crc32c_beat(w_crc_r, w_beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_sent_r   <= 1'b0;
      maw_valid_r <= 1'b0;
      mw_valid_r  <= 1'b0;
      w_busy_r    <= 1'b0;
      w_beat_r    <= '0;
      w_crc_r     <= CRC_INIT;
    end else begin
      if (aw_start) maw_valid_r <= 1'b1;
      else if (i_mram_aw_ready) maw_valid_r <= 1'b0;

      if (aw_start) aw_sent_r <= 1'b1;
      else if (w_last_sent) aw_sent_r <= 1'b0;

      // W follows the AW handshake, so the snapshot outlives its AW
      if (aw_fire) begin
        w_busy_r <= 1'b1;
        w_beat_r <= '0;
        w_crc_r  <= CRC_INIT;
      end

      if (w_load) begin
        mw_valid_r <= 1'b1;
        w_beat_r   <= w_beat_r + 1'b1;
        w_crc_r    <= w_crc_next;
        if (w_beat_r == 2'd3) w_busy_r <= 1'b0;
      end else if (i_mram_w_ready) begin
        mw_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_start) begin
      maw_r.addr <= PA_W'(ring_addr(i_cfg.mram_ring_base, snap_line_r));
      maw_r.len  <= LINE_LEN;
      maw_r.id   <= WRITE_IID;
    end
    if (w_load) begin
      mw_r.data <= w_beat;
      mw_r.strb <= '1;
      mw_r.last <= (w_beat_r == 2'd3);
      if (w_beat_r == 2'd3) mw_r.data[127:96] <= w_crc_next ^ CRC_XOROUT;
    end
  end

  assign o_mram_aw_valid = maw_valid_r;
  assign o_mram_aw       = maw_r;
  assign o_mram_w_valid  = mw_valid_r;
  assign o_mram_w        = mw_r;

  // Every ring write uses one ID, so B responses return in AW order
  assign b_err           = i_mram_b_valid && resp_bad(i_mram_b.resp);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_count_r <= '0;
    end else begin
      if (aw_fire && !i_mram_b_valid) wt_count_r <= wt_count_r + 1'b1;
      else if (!aw_fire && i_mram_b_valid) wt_count_r <= wt_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mram_b_valid) begin
      for (int unsigned k = 0; k < WR_TRACK - 1; k++) wt_line_r[k] <= wt_line_r[k+1];
    end
    if (aw_fire) wt_line_r[WT_IDX_W'(wt_count_r-WT_W'(i_mram_b_valid))] <= snap_line_r;
  end

  assign o_ret_idle = !fmt_active_r && !flush_pend_r && !fetch_pend_r && !pk_dirty_r &&
      !snap_valid_r && (wt_count_r == '0);

  // ---------------------------------------------------------------------------
  // Ring-line reader
  // ---------------------------------------------------------------------------
  fpos_t                   rd_pos_r;
  logic   [ READ_BUFS-1:0] rb_busy_r;
  logic   [ READ_BUFS-1:0] rb_stale_r;
  logic   [ READ_BUFS-1:0] rb_done_r;
  logic   [ READ_BUFS-1:0] rb_err_r;
  logic   [ READ_BUFS-1:0] rb_fetch_r;
  logic   [           1:0] rb_beats_r    [READ_BUFS];
  crc_t                    rb_crc_r      [READ_BUFS];
  beat_t  [LINE_BEATS-1:0] rb_data_r     [READ_BUFS];
  fpos_t                   rb_pos_r      [READ_BUFS];
  rline_t                  rb_line_r     [READ_BUFS];
  logic   [           3:0] rb_end_r      [READ_BUFS];
  logic                    issue_buf_r;
  logic                    unpack_buf_r;
  logic                    mar_valid_r;
  mem_a_t                  mar_r;
  logic                    rd_more;
  logic                    wr_hazard_rd;
  logic                    rd_issue;
  logic                    limit_in_line;
  logic   [           3:0] rd_end;
  logic                    rb_release;
  logic                    drop_reads;
  logic                    fetch_issue;
  logic                    buf_issue;
  fpos_t                   issue_pos;

  assign drop_reads = i_head_reset || i_format;
  assign rd_more = pos_before(rd_pos_r, i_limit);
  assign limit_in_line = (i_limit.lap == rd_pos_r.lap) && (i_limit.line == rd_pos_r.line);
  assign rd_end = limit_in_line ? i_limit.slot : END_SLOT;

  // A ring line is never read while a write to it is queued or in flight,
  // and never written while a read of it is in flight. A read that overlaps
  // the rewrite of a tail line can return old and new beats mixed, which
  // fails the CRC and would lose the whole line.
  always_comb begin
    wr_hazard_rd = snap_valid_r && (snap_line_r == rd_pos_r.line);
    for (int unsigned k = 0; k < WR_TRACK; k++) begin
      if (WT_W'(k) < wt_count_r && wt_line_r[k] == rd_pos_r.line) wr_hazard_rd = 1'b1;
    end
    rd_hazard_wr = 1'b0;
    for (int unsigned b = 0; b < READ_BUFS; b++) begin
      if (rb_busy_r[b] && !rb_done_r[b] && rb_line_r[b] == snap_line_r) rd_hazard_wr = 1'b1;
    end
  end

  // The tail line fetch goes ahead of the allocator reads
  assign fetch_issue = fetch_pend_r && (rb_fetch_r == '0) && !fmt_active_r && !drop_reads &&
      !rb_busy_r[issue_buf_r] && (!mar_valid_r || i_mram_ar_ready);
  assign rd_issue = !fetch_pend_r && !fmt_active_r && !drop_reads && rd_more &&
      !rb_busy_r[issue_buf_r] && !wr_hazard_rd && (!mar_valid_r || i_mram_ar_ready);
  assign buf_issue = rd_issue || fetch_issue;
  assign issue_pos = fetch_pend_r ? tail_r : rd_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pos_r    <= '0;
      issue_buf_r <= 1'b0;
      mar_valid_r <= 1'b0;
    end else begin
      if (buf_issue) mar_valid_r <= 1'b1;
      else if (i_mram_ar_ready) mar_valid_r <= 1'b0;

      if (buf_issue) issue_buf_r <= !issue_buf_r;

      if (i_format) rd_pos_r <= '0;
      else if (i_head_reset) rd_pos_r <= i_head_value;
      else if (rd_issue) begin
        rd_pos_r <= limit_in_line ? i_limit : line_start_next(
            rd_pos_r.lap, rd_pos_r.line, last_line
        );
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_issue) begin
      mar_r.addr <= PA_W'(ring_addr(i_cfg.mram_ring_base, issue_pos.line));
      mar_r.len  <= LINE_LEN;
      mar_r.id   <= READ_IID | iid_t'(issue_buf_r);
    end
  end

  assign o_mram_ar_valid = mar_valid_r;
  assign o_mram_ar       = mar_r;

  // Read data into the buffers, CRC with word 15 as zero
  logic  r_mine;
  logic  r_buf;
  beat_t r_beat_zero;
  logic  r_err;

  assign r_mine = i_mram_r_valid && i_mram_r.id[3];
  assign r_buf  = i_mram_r.id[0];
  assign r_err  = r_mine && resp_bad(i_mram_r.resp);

  always_comb begin
    r_beat_zero = i_mram_r.data;
    if (rb_beats_r[r_buf] == 2'd3) r_beat_zero[127:96] = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_busy_r  <= '0;
      rb_stale_r <= '0;
      rb_done_r  <= '0;
      rb_err_r   <= '0;
      rb_fetch_r <= '0;
      for (int unsigned b = 0; b < READ_BUFS; b++) begin
        rb_beats_r[b] <= '0;
        rb_crc_r[b]   <= CRC_INIT;
      end
    end else begin
      if (drop_reads) rb_stale_r <= rb_busy_r;

      if (buf_issue) begin
        rb_busy_r[issue_buf_r]  <= 1'b1;
        rb_stale_r[issue_buf_r] <= 1'b0;
        rb_done_r[issue_buf_r]  <= 1'b0;
        rb_err_r[issue_buf_r]   <= 1'b0;
        rb_fetch_r[issue_buf_r] <= fetch_issue;
        rb_beats_r[issue_buf_r] <= '0;
        rb_crc_r[issue_buf_r]   <= CRC_INIT;
      end

      if (r_mine) begin
        rb_beats_r[r_buf] <= rb_beats_r[r_buf] + 1'b1;
        rb_crc_r[r_buf]   <= crc32c_beat(rb_crc_r[r_buf], r_beat_zero);
        if (r_err) rb_err_r[r_buf] <= 1'b1;
        if (i_mram_r.last) rb_done_r[r_buf] <= 1'b1;
      end

      if (rb_release) begin
        rb_busy_r[unpack_buf_r]  <= 1'b0;
        rb_fetch_r[unpack_buf_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_issue) begin
      rb_pos_r[issue_buf_r]  <= issue_pos;
      rb_line_r[issue_buf_r] <= issue_pos.line;
      rb_end_r[issue_buf_r]  <= rd_end;
    end
    if (r_mine) rb_data_r[r_buf][rb_beats_r[r_buf]] <= i_mram_r.data;
  end

  // ---------------------------------------------------------------------------
  // Line check and unpack
  // ---------------------------------------------------------------------------
  logic                  up_active_r;
  logic  [          3:0] up_slot_r;
  logic                  up_ready;
  logic                  up_stale;
  logic                  up_fetch;
  logic                  line_ok;
  logic  [         31:0] up_word     [RING_PTRS];
  logic  [RING_PTRS-1:0] word_ok;
  crc_t                  line_crc;
  logic  [         31:0] cur_word;
  logic                  pf_push;
  logic                  pf_room;
  logic                  up_step;
  logic                  up_last;
  logic                  up_check;
  fpos_t                 up_base;
  fpos_t                 up_pos;
  logic  [        511:0] up_line;

  assign up_ready = rb_busy_r[unpack_buf_r] && rb_done_r[unpack_buf_r];
  assign up_stale = rb_stale_r[unpack_buf_r] || drop_reads;

  assign up_line  = rb_data_r[unpack_buf_r];

  always_comb begin
    for (int unsigned k = 0; k < RING_PTRS; k++) begin
      up_word[k] = up_line[32*k+:32];
      word_ok[k] = (up_word[k][31:24] == '0) &&
          ((up_word[k][23:0] == '0) || (up_word[k][23:0] < i_cfg.mram_pool_lines));
    end
  end

  assign line_crc = up_line[511:480];
  assign line_ok = !rb_err_r[unpack_buf_r] && (&word_ok) &&
      ((rb_crc_r[unpack_buf_r] ^ CRC_XOROUT) == line_crc);

  assign up_fetch = rb_fetch_r[unpack_buf_r];
  assign up_check = up_ready && !up_active_r && !up_stale && !up_fetch;
  assign cur_word = up_word[up_slot_r];
  assign up_base = rb_pos_r[unpack_buf_r];
  assign up_pos = {up_base.lap, up_base.line, up_slot_r};
  assign up_last = (up_slot_r + 1'b1) >= rb_end_r[unpack_buf_r];
  assign pf_push = up_active_r && !drop_reads && (cur_word != '0) && pf_room;
  assign up_step = up_active_r && !drop_reads && ((cur_word == '0) || pf_room);
  assign rb_release = (up_ready && !up_active_r && (up_stale || up_fetch || !line_ok)) ||
      (up_step && up_last);

  // Tail line fetch
  assign fetch_take = up_ready && !up_active_r && up_fetch && fetch_pend_r;
  assign fetch_ok   = line_ok;

  always_comb begin
    for (int unsigned k = 0; k < RING_PTRS; k++) begin
      fetch_words[k] = (4'(k) < tail_r.slot) ? up_word[k][23:0] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_active_r  <= 1'b0;
      up_slot_r    <= '0;
      unpack_buf_r <= 1'b0;
      o_ring_bad   <= 1'b0;
    end else begin
      o_ring_bad <= (up_check || fetch_take) && !line_ok;

      if (drop_reads) up_active_r <= 1'b0;
      else if (up_check && line_ok) begin
        up_active_r <= 1'b1;
        up_slot_r   <= up_base.slot;
      end else if (up_step) begin
        up_slot_r <= up_slot_r + 1'b1;
        if (up_last) up_active_r <= 1'b0;
      end

      if (rb_release) unpack_buf_r <= !unpack_buf_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (up_check || fetch_take) o_ring_bad_addr <= ring_addr(i_cfg.mram_ring_base, up_base.line);
  end

  // ---------------------------------------------------------------------------
  // Prefetch queue and head
  // ---------------------------------------------------------------------------
  mptr_t                pf_ptr_r   [PREFETCH];
  fpos_t                pf_next_r  [PREFETCH];
  logic  [    PF_W-1:0] pf_wr_r;
  logic  [    PF_W-1:0] pf_rd_r;
  logic  [PF_CNT_W-1:0] pf_count_r;
  logic                 pf_pop;
  fpos_t                head_r;

  assign pf_room = (pf_count_r != PF_FULL);
  assign pf_pop  = i_alloc_take && (pf_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_wr_r    <= '0;
      pf_rd_r    <= '0;
      pf_count_r <= '0;
      head_r     <= '0;
    end else if (drop_reads) begin
      pf_wr_r    <= '0;
      pf_rd_r    <= '0;
      pf_count_r <= '0;
      head_r     <= i_format ? '0 : i_head_value;
    end else begin
      if (pf_push) pf_wr_r <= pf_wr_r + 1'b1;
      if (pf_pop) begin
        pf_rd_r <= pf_rd_r + 1'b1;
        head_r  <= pf_next_r[pf_rd_r];
      end
      if (pf_push && !pf_pop) pf_count_r <= pf_count_r + 1'b1;
      else if (pf_pop && !pf_push) pf_count_r <= pf_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pf_push) begin
      pf_ptr_r[pf_wr_r]  <= cur_word[23:0];
      pf_next_r[pf_wr_r] <= pos_next(up_pos, last_line);
    end
  end

  assign o_alloc_valid = (pf_count_r != '0) && !fmt_active_r;
  assign o_alloc_ptr = pf_ptr_r[pf_rd_r];
  assign o_alloc_exhausted = (pf_count_r == '0) && !rd_more && (rb_busy_r == '0) && !fmt_active_r;
  assign o_head = head_r;

  // Places between head and limit
  logic [31:0] head_index;
  logic [31:0] limit_index;

  assign head_index  = place_index(head_r.line, head_r.slot);
  assign limit_index = place_index(i_limit.line, i_limit.slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_free_places <= '0;
    else if (head_r.lap == i_limit.lap) o_free_places <= limit_index - head_index;
    else o_free_places <= limit_index + ring_places - head_index;
  end

  // ---------------------------------------------------------------------------
  // Error responses
  // ---------------------------------------------------------------------------
  // A failed ring read is reported as a bad ring line, so only writes raise
  // o_mram_err, which stops the redo path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_mram_err <= 1'b0;
    else o_mram_err <= b_err;
  end

  // Inputs and fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_cfg, i_mram_b.id};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mram_aw_valid && !i_mram_aw_ready) |=> (o_mram_aw_valid && $stable(
      o_mram_aw
  )))
  else $error("fj_freelist: AW changed while stalled");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mram_w_valid && !i_mram_w_ready) |=> (o_mram_w_valid && $stable(
      o_mram_w
  )))
  else $error("fj_freelist: W changed while stalled");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_mram_ar_valid && !i_mram_ar_ready) |=> (o_mram_ar_valid && $stable(
      o_mram_ar
  )))
  else $error("fj_freelist: AR changed while stalled");

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_take |-> o_alloc_valid)
  else $error("fj_freelist: take without a pointer");

  a_ret_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ret_valid && o_ret_ready) |-> ((i_ret_ptr != '0) && (i_ret_ptr < i_cfg.mram_pool_lines)))
  else $error("fj_freelist: returned pointer out of range");

  a_tail_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tail_load |-> o_ret_idle)
  else $error("fj_freelist: tail loaded with returns open");

  a_tail_not_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((tail_r.lap != head_r.lap) && (tail_r.line == head_r.line) && (tail_r.slot == head_r.slot)))
  else $error("fj_freelist: tail reached the head");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mram_b_valid |-> (wt_count_r != '0))
  else $error("fj_freelist: write response with nothing outstanding");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_mine |-> (rb_busy_r[r_buf] && !rb_done_r[r_buf]))
  else $error("fj_freelist: read data for an idle buffer");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_mine |-> (i_mram_r.last == (rb_beats_r[r_buf] == 2'd3)))
  else $error("fj_freelist: read burst length mismatch");

  a_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tail_r.slot <= LAST_SLOT) && (head_r.slot <= LAST_SLOT) && (rd_pos_r.slot <= LAST_SLOT))
  else $error("fj_freelist: ring place past slot 14");
`endif

endmodule
