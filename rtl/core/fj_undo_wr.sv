// =============================================================================
// fj_undo_wr.sv : undo-log writer, ring and segment table
// =============================================================================

module fj_undo_wr
  import fj_cpr_pkg::*;
  import fj_undo_wr_pkg::*;
#(
    parameter  int unsigned BUFFERS  = 8,
    parameter  int unsigned TRACKERS = 8,
    localparam int unsigned BUF_W    = $clog2(BUFFERS),
    localparam int unsigned TRK_W    = $clog2(TRACKERS),
    localparam int unsigned SEG_CNT_W = $clog2(RETAINED + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t   i_cfg,
    input logic   i_enable,
    input logic   i_start,
    input epoch_t i_start_epoch,

    // Filter misses, line hazards and trie releases
    input  logic                                   i_miss_valid,
    input  dec_req_t                               i_miss,
    input  logic     [WR_ENTRIES+HINT_ENTRIES-1:0] i_line_free,
    input  logic                                   i_drop_valid,
    input  ent_t                                   i_drop_ent,
    output logic     [WR_ENTRIES+HINT_ENTRIES-1:0] o_read_open,

    // Log requests and releases
    input  logic     i_log_valid,
    output logic     o_log_ready,
    input  log_req_t i_log,
    output logic     o_rel_valid,
    output ent_t     o_rel_ent,

    // DRAM client
    output logic   o_dram_aw_valid,
    input  logic   i_dram_aw_ready,
    output mem_a_t o_dram_aw,
    output logic   o_dram_w_valid,
    input  logic   i_dram_w_ready,
    output mem_w_t o_dram_w,
    input  logic   i_dram_b_valid,
    input  mem_b_t i_dram_b,
    output logic   o_dram_ar_valid,
    input  logic   i_dram_ar_ready,
    output mem_a_t o_dram_ar,
    input  logic   i_dram_r_valid,
    input  mem_r_t i_dram_r,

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

    // Forward decisions, joined to their requests by entry
    input logic  i_fwd_valid,
    input ent_t  i_fwd_ent,
    input logic  i_fwd,
    input mptr_t i_fwd_ptr,

    // Ring state
    output seg_t                      o_seg           [RETAINED],
    output logic      [SEG_CNT_W-1:0] o_seg_count,
    output ring_pos_t                 o_wr_pos,
    output seq_t                      o_next_seq,
    input  logic                      i_truncate_valid,
    input  logic      [          3:0] i_truncate_depth,
    input  logic                      i_seg_abort,

    // Events
    output logic        o_abort,
    output logic        o_discard_error,
    output undo_abort_e o_abort_cause,
    output pa_t         o_abort_addr,
    output logic        o_aborted,
    output logic        o_dropped,
    output logic        o_fwd_error,
    output logic        o_fwd_idle,
    output logic        o_idle,
    output logic        o_cnt_record,
    output logic        o_cnt_fwd
);

  localparam int unsigned PTR_W = BUF_W + 1;
  localparam logic [2:0] REC_LAST_BEAT = 3'(RECORD_BEATS - 1);
  localparam logic [1:0] LINE_LAST_BEAT = 2'(LINE_BEATS - 1);
  localparam logic [7:0] REC_LEN = 8'(RECORD_BEATS - 1);
  localparam logic [PTR_W-1:0] BUF_FULL = PTR_W'(BUFFERS);

  // ---------------------------------------------------------------------------
  // Request intake
  // ---------------------------------------------------------------------------
  logic     alive_r;
  logic     skid_ready;
  logic     req_valid;
  log_req_t req;
  logic     req_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) alive_r <= 1'b0;
    else alive_r <= 1'b1;
  end

  assign o_log_ready = skid_ready && alive_r;

  fj_skid #(
      .WIDTH($bits(log_req_t))
  ) u_intake (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_log_valid && alive_r),
      .o_ready(skid_ready),
      .i_data (i_log),
      .o_valid(req_valid),
      .i_ready(req_take),
      .o_data (req)
  );

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Record buffers, allocated and freed in ring order
  line_t                     buf_line     [           BUFFERS];
  gin_t                      buf_gin      [           BUFFERS];
  seq_t                      buf_seq      [           BUFFERS];
  ent_t                      buf_ent      [           BUFFERS];
  mptr_t                     buf_fwd_ptr  [           BUFFERS];
  pa_t                       buf_addr     [           BUFFERS];
  crc_t                      buf_crc      [           BUFFERS];
  crc_t                      buf_fwd_crc  [           BUFFERS];
  beat_t                     buf_data     [BUFFERS*LINE_BEATS];
  logic      [          1:0] buf_beat     [           BUFFERS];
  logic      [  BUFFERS-1:0] buf_rdone_r;
  logic      [  BUFFERS-1:0] buf_rerr_r;
  logic      [  BUFFERS-1:0] buf_rec_r;
  logic      [  BUFFERS-1:0] buf_wait_r;
  logic      [  BUFFERS-1:0] buf_do_r;
  logic      [    PTR_W-1:0] alloc_p_r;
  logic      [    PTR_W-1:0] write_p_r;
  logic      [    PTR_W-1:0] fwd_p_r;
  logic      [    PTR_W-1:0] free_p_r;

  // ---------------------------------------------------------------------------
  // Ring position and segment table
  // ---------------------------------------------------------------------------
  ring_pos_t                 wr_pos;
  pa_t                       rec_addr;
  seq_t                      next_seq;
  logic                      overflow_hit;
  logic                      drop_hit;
  seg_t                      cur_seg;
  logic      [SEG_CNT_W-1:0] seg_count;
  logic                      act_mark;
  logic                      act_drop;
  logic                      act_record;
  logic                      abort_fire;

  fj_undo_seg u_seg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_start         (i_start),
      .i_start_epoch   (i_start_epoch),
      .i_mark          (act_mark),
      .i_mark_gin      (req.epoch.gin),
      .i_drop          (act_drop),
      .i_record        (act_record),
      .i_abort         (abort_fire || i_seg_abort),
      .i_truncate_valid(i_truncate_valid),
      .i_truncate_depth(i_truncate_depth),
      .o_wr_pos        (wr_pos),
      .o_rec_addr      (rec_addr),
      .o_next_seq      (next_seq),
      .o_overflow_hit  (overflow_hit),
      .o_drop_hit      (drop_hit),
      .o_cur_seg       (cur_seg),
      .o_seg           (o_seg),
      .o_seg_count     (seg_count),
      .o_dropped       (o_dropped)
  );

  assign o_seg_count = seg_count;
  assign o_wr_pos    = wr_pos;
  assign o_next_seq  = next_seq;
  assign o_aborted   = cur_seg.valid && cur_seg.aborted;

  // ---------------------------------------------------------------------------
  // Request decision
  // ---------------------------------------------------------------------------
  logic                 is_mark;
  logic                 log_off;
  logic                 buf_room;
  logic                 act_imm;
  logic                 act_overflow;
  logic                 act_alloc;
  logic     [BUF_W-1:0] alloc_idx;
  rec_hdr_t             alloc_hdr;

  assign is_mark  = (req.kind == DEC_MARK);
  assign log_off  = !i_enable || !cur_seg.valid || cur_seg.aborted;
  assign buf_room = (alloc_p_r - free_p_r) != BUF_FULL;
  logic rel_any;

  // A line that must be forwarded is read even when no record is written,
  // because its old contents are owed to the previous trie's checkpoint.
  always_comb begin
    act_mark     = 1'b0;
    act_imm      = 1'b0;
    act_overflow = 1'b0;
    act_drop     = 1'b0;
    act_alloc    = 1'b0;
    act_record   = 1'b0;
    if (req_valid && !i_start && !i_truncate_valid) begin
      if (is_mark) begin
        act_mark = 1'b1;
      end else if (log_off || overflow_hit) begin
        if (req.fwd) begin
          act_alloc    = buf_room;
          act_overflow = buf_room && !log_off;
        end else begin
          act_imm      = !rel_any;
          act_overflow = !rel_any && !log_off;
        end
      end else if (drop_hit) begin
        act_drop = 1'b1;
      end else begin
        act_alloc  = buf_room;
        act_record = buf_room;
      end
    end
  end

  assign req_take  = act_mark || act_imm || act_alloc;
  assign alloc_idx = alloc_p_r[BUF_W-1:0];

  always_comb begin
    alloc_hdr      = '0;
    alloc_hdr.line = req.line;
    alloc_hdr.gin  = req.epoch.gin;
    alloc_hdr.seq  = next_seq;
  end

  // ---------------------------------------------------------------------------
  // Forward decisions
  // ---------------------------------------------------------------------------
  logic  [BUFFERS-1:0] dec_hit;
  logic                alloc_known;
  logic                alloc_do;
  mptr_t               alloc_ptr;
  logic                dec_idle;

  fj_undo_dec #(
      .BUFFERS(BUFFERS)
  ) u_dec (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_fwd_valid  (i_fwd_valid),
      .i_fwd_ent    (i_fwd_ent),
      .i_fwd        (i_fwd),
      .i_fwd_ptr    (i_fwd_ptr),
      .i_stop       (!i_enable),
      .i_alloc_valid(act_alloc && req.fwd),
      .i_alloc_ent  (req.ent),
      .o_alloc_known(alloc_known),
      .o_alloc_do   (alloc_do),
      .o_alloc_ptr  (alloc_ptr),
      .i_buf_wait   (buf_wait_r),
      .i_buf_ent    (buf_ent),
      .o_buf_hit    (dec_hit),
      .o_idle       (dec_idle)
  );

  // ---------------------------------------------------------------------------
  // Old-line read
  // ---------------------------------------------------------------------------
  // The read is issued at the filter miss. An allocated buffer takes the
  // line of its entry, and an immediate release drops it.
  logic   early_r_valid;
  mem_r_t early_r;
  logic   early_idle;
  logic   discard_valid;
  logic   discard_ready;
  line_t  discard_line;

  fj_undo_early #(
      .BUFFERS(BUFFERS)
  ) u_early (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_miss_valid   (i_miss_valid),
      .i_miss         (i_miss),
      .i_line_free    (i_line_free),
      .i_drop_valid   (i_drop_valid),
      .i_drop_ent     (i_drop_ent),
      .i_take_valid   (act_alloc),
      .i_take_ent     (req.ent),
      .i_take_buf     (alloc_idx),
      .i_skip_valid   (act_imm),
      .i_skip_ent     (req.ent),
      .o_r_valid      (early_r_valid),
      .o_r            (early_r),
      .o_dram_ar_valid(o_dram_ar_valid),
      .i_dram_ar_ready(i_dram_ar_ready),
      .o_dram_ar      (o_dram_ar),
      .i_dram_r_valid (i_dram_r_valid),
      .i_dram_r       (i_dram_r),
      .o_discard_valid(discard_valid),
      .i_discard_ready(discard_ready),
      .o_discard_line (discard_line),
      .o_read_open    (o_read_open),
      .o_idle         (early_idle)
  );

  // ---------------------------------------------------------------------------
  // Read data and CRC
  // ---------------------------------------------------------------------------
  logic               r_valid_r;
  mem_r_t             r_r;
  logic   [BUF_W-1:0] r_idx;
  logic   [      1:0] r_beat;
  crc_t               r_fwd_crc;
  logic               r_err;
  logic               r_last;
  logic               read_fail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r_valid_r <= 1'b0;
    else r_valid_r <= early_r_valid;
  end

  always_ff @(posedge i_clk) begin
    if (early_r_valid) r_r <= early_r;
  end

  assign r_idx     = r_r.id[BUF_W-1:0];
  assign r_beat    = buf_beat[r_idx];
  assign r_err     = (r_r.resp != AXI_OKAY) && (r_r.resp != AXI_EXOKAY);
  assign r_last    = r_valid_r && (r_beat == LINE_LAST_BEAT);

  // The line CRC of a forward tag runs as the line is read, so that the
  // forward path only adds the tag beat
  assign r_fwd_crc = (r_beat == '0) ? CRC_INIT : buf_fwd_crc[r_idx];
  assign read_fail = r_last && (buf_rerr_r[r_idx] || r_err);

  // ---------------------------------------------------------------------------
  // Record write
  // ---------------------------------------------------------------------------
  logic                 aw_valid_r;
  mem_a_t               aw_r;
  logic                 w_valid_r;
  mem_w_t               w_r;
  logic                 wr_busy_r;
  logic     [      2:0] wr_beat_r;
  logic     [BUF_W-1:0] write_idx;
  logic     [TRK_W-1:0] trk_idx;
  logic                 write_ready;
  logic                 trk_room;
  logic                 wr_start;
  logic                 wr_skip;
  logic                 w_load;
  rec_hdr_t             wr_hdr;
  beat_t                wr_data;

  assign write_idx = write_p_r[BUF_W-1:0];
  assign write_ready = !wr_busy_r && (write_p_r != alloc_p_r) && buf_rdone_r[write_idx];
  assign wr_skip = write_ready && trk_room && (buf_rerr_r[write_idx] || !buf_rec_r[write_idx]);
  assign wr_start    = write_ready && trk_room && !buf_rerr_r[write_idx] &&
      buf_rec_r[write_idx] && (!aw_valid_r || i_dram_aw_ready);
  assign w_load = wr_busy_r && (!w_valid_r || i_dram_w_ready);

  always_comb begin
    wr_hdr      = '0;
    wr_hdr.line = buf_line[write_idx];
    wr_hdr.gin  = buf_gin[write_idx];
    wr_hdr.seq  = buf_seq[write_idx];
    wr_hdr.crc  = buf_crc[write_idx] ^ CRC_XOROUT;
    if (wr_beat_r == '0) wr_data = wr_hdr;
    else wr_data = buf_data[{write_idx, 2'(wr_beat_r-3'd1)}];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
      wr_busy_r  <= 1'b0;
      wr_beat_r  <= '0;
    end else begin
      if (wr_start) aw_valid_r <= 1'b1;
      else if (i_dram_aw_ready) aw_valid_r <= 1'b0;

      if (w_load) w_valid_r <= 1'b1;
      else if (i_dram_w_ready) w_valid_r <= 1'b0;

      if (wr_start) begin
        wr_busy_r <= 1'b1;
        wr_beat_r <= '0;
      end else if (w_load) begin
        wr_beat_r <= wr_beat_r + 3'd1;
        if (wr_beat_r == REC_LAST_BEAT) wr_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_start) begin
      aw_r.addr <= buf_addr[write_idx];
      aw_r.len  <= REC_LEN;
      aw_r.id   <= iid_t'(trk_idx);
    end
    if (w_load) begin
      w_r.data <= wr_data;
      w_r.strb <= '1;
      w_r.last <= (wr_beat_r == REC_LAST_BEAT);
    end
  end

  assign o_dram_aw_valid = aw_valid_r;
  assign o_dram_aw       = aw_r;
  assign o_dram_w_valid  = w_valid_r;
  assign o_dram_w        = w_r;

  // ---------------------------------------------------------------------------
  // Forward to MRAM
  // ---------------------------------------------------------------------------
  logic [BUF_W-1:0] fwd_idx;
  logic             fwd_done;
  logic             fwd_engine_idle;

  assign fwd_idx = fwd_p_r[BUF_W-1:0];

  fj_undo_fwd #(
      .BUFFERS(BUFFERS)
  ) u_fwd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_stop         (!i_enable),
      .i_head_valid   ((fwd_p_r != alloc_p_r) && buf_rdone_r[fwd_idx]),
      .i_head_idx     (fwd_idx),
      .i_head_wait    (buf_wait_r[fwd_idx]),
      .i_head_do      (buf_do_r[fwd_idx]),
      .i_head_rerr    (buf_rerr_r[fwd_idx]),
      .i_head_line    (buf_line[fwd_idx]),
      .i_head_ptr     (buf_fwd_ptr[fwd_idx]),
      .i_head_crc     (buf_fwd_crc[fwd_idx]),
      .o_head_done    (fwd_done),
      .i_buf_data     (buf_data),
      .o_mram_aw_valid(o_mram_aw_valid),
      .i_mram_aw_ready(i_mram_aw_ready),
      .o_mram_aw      (o_mram_aw),
      .o_mram_w_valid (o_mram_w_valid),
      .i_mram_w_ready (i_mram_w_ready),
      .o_mram_w       (o_mram_w),
      .i_mram_b_valid (i_mram_b_valid),
      .i_mram_b       (i_mram_b),
      .o_fwd_error    (o_fwd_error),
      .o_idle         (fwd_engine_idle),
      .o_cnt_fwd      (o_cnt_fwd)
  );

  assign o_mram_ar_valid = 1'b0;
  assign o_mram_ar = '0;

  // Every decided forward has its MRAM responses. Once logging is off no
  // forward is made, so only the open bursts count.
  assign o_fwd_idle = fwd_engine_idle &&
      (!i_enable || ((buf_do_r == '0) && (buf_wait_r == '0) && dec_idle));

  // ---------------------------------------------------------------------------
  // Buffer pointers and storage
  // ---------------------------------------------------------------------------
  logic buf_free;

  assign buf_free = (free_p_r != write_p_r) && (free_p_r != fwd_p_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_p_r   <= '0;
      write_p_r   <= '0;
      fwd_p_r     <= '0;
      free_p_r    <= '0;
      buf_rdone_r <= '0;
      buf_rerr_r  <= '0;
      buf_rec_r   <= '0;
      buf_wait_r  <= '0;
      buf_do_r    <= '0;
    end else begin
      if (act_alloc) alloc_p_r <= alloc_p_r + 1'b1;
      if (wr_skip || (w_load && wr_beat_r == REC_LAST_BEAT)) write_p_r <= write_p_r + 1'b1;
      if (fwd_done) fwd_p_r <= fwd_p_r + 1'b1;
      if (buf_free) free_p_r <= free_p_r + 1'b1;

      if (r_valid_r) begin
        if (r_err) buf_rerr_r[r_idx] <= 1'b1;
        if (r_last) buf_rdone_r[r_idx] <= 1'b1;
      end
      if (fwd_done) buf_do_r[fwd_idx] <= 1'b0;
      for (int b = 0; b < BUFFERS; b++) begin
        if (dec_hit[b]) begin
          buf_wait_r[b] <= 1'b0;
          buf_do_r[b]   <= i_fwd;
        end
      end
      if (act_alloc) begin
        buf_rdone_r[alloc_idx] <= 1'b0;
        buf_rerr_r[alloc_idx]  <= 1'b0;
        buf_rec_r[alloc_idx]   <= act_record;
        buf_wait_r[alloc_idx]  <= req.fwd && !alloc_known;
        buf_do_r[alloc_idx]    <= req.fwd && alloc_known && alloc_do;
      end

      // The stop cancels every forward not yet started
      if (!i_enable) buf_do_r <= '0;
    end
  end

  // The fields of the next buffer are written in every cycle that it is
  // free, so that the enable does not wait on the request decision. The last
  // write before the allocation is the one that holds.
  always_ff @(posedge i_clk) begin
    if (buf_room) begin
      buf_line[alloc_idx]    <= req.line;
      buf_gin[alloc_idx]     <= req.epoch.gin;
      buf_seq[alloc_idx]     <= next_seq;
      buf_ent[alloc_idx]     <= req.ent;
      buf_fwd_ptr[alloc_idx] <= alloc_ptr;
      buf_addr[alloc_idx]    <= rec_addr;
      buf_crc[alloc_idx]     <= crc32c_beat(CRC_INIT, alloc_hdr);
      buf_beat[alloc_idx]    <= '0;
    end
    for (int b = 0; b < BUFFERS; b++) begin
      if (dec_hit[b]) buf_fwd_ptr[b] <= i_fwd_ptr;
    end
    if (r_valid_r) begin
      buf_data[{r_idx, r_beat}] <= r_r.data;
      buf_crc[r_idx]            <= crc32c_beat(buf_crc[r_idx], r_r.data);
      buf_fwd_crc[r_idx]        <= crc32c_beat(r_fwd_crc, r_r.data);
      buf_beat[r_idx]           <= r_beat + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write trackers and release
  // ---------------------------------------------------------------------------
  logic write_fail;
  pa_t  write_fail_addr;
  logic trk_idle;

  fj_undo_trk #(
      .BUFFERS (BUFFERS),
      .TRACKERS(TRACKERS)
  ) u_trk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_room        (trk_room),
      .o_alloc_idx   (trk_idx),
      .i_alloc_record(wr_start),
      .i_alloc_skip  (wr_skip),
      .i_head_ent    (buf_ent[write_idx]),
      .i_head_addr   ({buf_line[write_idx], 6'd0}),
      .i_head_buf    (write_idx),
      .i_buf_wait    (buf_wait_r),
      .i_imm_valid   (act_imm),
      .i_imm_ent     (req.ent),
      .o_rel_busy    (rel_any),
      .i_dram_b_valid(i_dram_b_valid),
      .i_dram_b      (i_dram_b),
      .o_write_fail  (write_fail),
      .o_fail_addr   (write_fail_addr),
      .o_rel_valid   (o_rel_valid),
      .o_rel_ent     (o_rel_ent),
      .o_cnt_record  (o_cnt_record),
      .o_idle        (trk_idle)
  );

  // ---------------------------------------------------------------------------
  // Aborts
  // ---------------------------------------------------------------------------
  logic        abort_r;
  logic        discard_r;
  undo_abort_e abort_cause_r;
  pa_t         abort_addr_r;

  assign abort_fire = ((read_fail && buf_rec_r[r_idx]) || write_fail || act_overflow) &&
      cur_seg.valid && !cur_seg.aborted;

  // An error on discarded data is only reported, in a cycle with no abort
  assign discard_ready = !abort_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r       <= 1'b0;
      discard_r     <= 1'b0;
      abort_cause_r <= UABORT_READ;
      abort_addr_r  <= '0;
    end else begin
      abort_r   <= abort_fire && !i_start;
      discard_r <= discard_valid && discard_ready;
      if (abort_fire) begin
        if (read_fail) begin
          abort_cause_r <= UABORT_READ;
          abort_addr_r  <= {buf_line[r_idx], 6'd0};
        end else if (write_fail) begin
          abort_cause_r <= UABORT_WRITE;
          abort_addr_r  <= write_fail_addr;
        end else begin
          abort_cause_r <= UABORT_OVERFLOW;
          abort_addr_r  <= rec_addr;
        end
      end else if (discard_valid) begin
        abort_cause_r <= UABORT_DISCARD;
        abort_addr_r  <= {discard_line, 6'd0};
      end
    end
  end

  assign o_abort         = abort_r;
  assign o_discard_error = discard_r;
  assign o_abort_cause   = abort_cause_r;
  assign o_abort_addr    = abort_addr_r;

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  logic idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b0;
    end else begin
      idle_r <= !req_valid && !(i_log_valid && o_log_ready) && (alloc_p_r == free_p_r) &&
          trk_idle && early_idle && fwd_engine_idle;
    end
  end

  assign o_idle = idle_r;

  // Inputs and fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_mram_ar_ready, i_mram_r_valid, i_mram_r, r_r.last, req, cur_seg};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic [       31:0] ent_open_r;
  logic               log_accept;
  logic [BUFFERS-1:0] buf_reading_r;

  assign log_accept = i_log_valid && o_log_ready && (i_log.kind != DEC_MARK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_open_r    <= '0;
      buf_reading_r <= '0;
    end else begin
      if (o_rel_valid) ent_open_r[o_rel_ent] <= 1'b0;
      if (log_accept) ent_open_r[i_log.ent] <= 1'b1;
      if (act_alloc) buf_reading_r[alloc_idx] <= 1'b1;
      if (r_last) buf_reading_r[r_idx] <= 1'b0;
    end
  end

  a_log_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_log_valid && !o_log_ready) |=> (i_log_valid && $stable(
      i_log
  )))
  else $error("fj_undo_wr: log request changed while stalled");

  a_log_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_log_valid |-> (i_log.kind inside {DEC_WRITE, DEC_HINT, DEC_MARK}))
  else $error("fj_undo_wr: unknown request kind");

  a_dram_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dram_aw_valid && !i_dram_aw_ready) |=> (o_dram_aw_valid && $stable(
      o_dram_aw
  )))
  else $error("fj_undo_wr: DRAM AW changed while stalled");

  a_dram_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dram_w_valid && !i_dram_w_ready) |=> (o_dram_w_valid && $stable(
      o_dram_w
  )))
  else $error("fj_undo_wr: DRAM W changed while stalled");


  a_record_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dram_aw_valid |-> (o_dram_aw.addr[11:0] <= 12'(4096 - RECORD_BYTES)))
  else $error("fj_undo_wr: record crosses a 4 KB boundary");

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rel_valid |-> ent_open_r[o_rel_ent])
  else $error("fj_undo_wr: release without an open request");

  a_request_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      log_accept |-> !ent_open_r[i_log.ent] || (o_rel_valid && o_rel_ent == i_log.ent))
  else $error("fj_undo_wr: second request for an open entry");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> buf_reading_r[r_idx])
  else $error("fj_undo_wr: read data for a buffer not reading");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_valid_r |-> (r_r.last == (r_beat == LINE_LAST_BEAT)))
  else $error("fj_undo_wr: read burst length mismatch");

  a_truncate_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_truncate_valid |-> (o_idle && i_truncate_depth >= 4'd1 &&
      SEG_CNT_W'(i_truncate_depth) <= seg_count))
  else $error("fj_undo_wr: truncate while busy or deeper than the table");

  a_gin_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_record |-> (req.epoch.gin == cur_seg.gin))
  else $error("fj_undo_wr: record interval differs from the current segment");
`endif

endmodule
