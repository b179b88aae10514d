// =============================================================================
// tb_undo_wr.sv : unit testbench for the undo-log writer
// =============================================================================

`timescale 1ns / 1ps

module tb_undo_wr;
  import fj_cpr_pkg::*;
  import fj_undo_wr_pkg::*;

  localparam int LAT = 40;
  localparam int MRAM_LAT = 24;
  localparam int SEQ_SLOTS = 8192;
  localparam int MAX_RD = 64;
  localparam int MAX_WR = 64;
  localparam int WATCHDOG = 2_000_000;
  localparam logic [23:0] RING_BASE = 24'h00_0400;
  localparam logic [29:0] POOL_BASE = 30'h0100_0000;
  localparam logic [29:0] TAG_BASE = 30'h0200_0000;
  localparam logic [29:0] LINE_BASE = 30'h0010_0000;

  // ---------------------------------------------------------------------------
  // Clock, reset and random numbers
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  int cyc;
  int errors;
  logic [31:0] rng_state;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $display("FAIL: watchdog at cycle %0d", cyc);
      $fatal(1);
    end
  end

  function automatic logic [31:0] rnd();
    logic [31:0] x;
    x = rng_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    rng_state = x;
    return x;
  endfunction

  task automatic fail(input string msg);
    errors = errors + 1;
    $display("ERROR @%0d: %s", cyc, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference data and CRC
  // ---------------------------------------------------------------------------
  function automatic beat_t old_beat(input pa_t addr);
    logic [31:0] a;
    beat_t b;
    a = addr[35:4];
    for (int k = 0; k < 4; k++) begin
      b[32*k+:32] = (a * 32'h9E37_79B1) ^ (32'h85EB_CA6B * (k + 1)) ^ {a[15:0], a[31:16]};
    end
    return b;
  endfunction

  // Bytewise reflected CRC-32C, written out here so that it does not share
  // code with the design.
  function automatic logic [31:0] crc_bytes(input logic [639:0] rec);
    logic [31:0] c;
    logic [ 7:0] byte_v;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 80; i++) begin
      byte_v = rec[8*i+:8];
      c = c ^ {24'd0, byte_v};
      for (int j = 0; j < 8; j++) begin
        if (c[0]) c = (c >> 1) ^ 32'h82F6_3B78;
        else c = c >> 1;
      end
    end
    return ~c;
  endfunction

  function automatic logic [31:0] crc_check_string();
    logic [639:0] r;
    logic [ 31:0] c;
    logic [  7:0] byte_v;
    r = '0;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 9; i++) begin
      byte_v = 8'h31 + 8'(i);
      c = c ^ {24'd0, byte_v};
      for (int j = 0; j < 8; j++) begin
        if (c[0]) c = (c >> 1) ^ 32'h82F6_3B78;
        else c = c >> 1;
      end
    end
    return ~c;
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  cfg_t              cfg;
  logic              enable;
  logic              start;
  epoch_t            start_epoch;
  logic              log_valid;
  logic              log_ready;
  log_req_t          log_req;
  logic              rel_valid;
  ent_t              rel_ent;
  logic              dram_aw_valid;
  logic              dram_aw_ready;
  mem_a_t            dram_aw;
  logic              dram_w_valid;
  logic              dram_w_ready;
  mem_w_t            dram_w;
  logic              dram_b_valid;
  mem_b_t            dram_b;
  logic              dram_ar_valid;
  logic              dram_ar_ready;
  mem_a_t            dram_ar;
  logic              dram_r_valid;
  mem_r_t            dram_r;
  logic              mram_aw_valid;
  logic              mram_aw_ready;
  mem_a_t            mram_aw;
  logic              mram_w_valid;
  logic              mram_w_ready;
  mem_w_t            mram_w;
  logic              mram_b_valid;
  mem_b_t            mram_b;
  logic              mram_ar_valid;
  mem_a_t            mram_ar;
  seg_t              seg_out       [RETAINED];
  logic        [3:0] seg_count;
  ring_pos_t         wr_pos;
  seq_t              next_seq;
  logic              trunc_valid;
  logic              seg_abort;
  logic        [3:0] trunc_depth;
  logic              abort;
  undo_abort_e       abort_cause;
  pa_t               abort_addr;
  logic              aborted;
  logic              dropped;
  logic              fwd_error;
  logic              fwd_idle;
  logic              idle;
  logic              cnt_record;
  logic              cnt_fwd;
  logic              miss_valid;
  dec_req_t          miss;
  logic        [19:0] line_free;
  logic              drop_valid;
  ent_t              drop_ent;
  logic              discard_error;
  logic              dec_valid;
  ent_t              dec_ent;
  logic              dec_do;
  mptr_t             dec_ptr;

  fj_undo_wr u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_enable        (enable),
      .i_start         (start),
      .i_start_epoch   (start_epoch),
      .i_miss_valid    (miss_valid),
      .i_miss          (miss),
      .i_line_free     (line_free),
      .i_drop_valid    (drop_valid),
      .i_drop_ent      (drop_ent),
      .i_log_valid     (log_valid),
      .o_log_ready     (log_ready),
      .i_log           (log_req),
      .o_rel_valid     (rel_valid),
      .o_rel_ent       (rel_ent),
      .o_dram_aw_valid (dram_aw_valid),
      .i_dram_aw_ready (dram_aw_ready),
      .o_dram_aw       (dram_aw),
      .o_dram_w_valid  (dram_w_valid),
      .i_dram_w_ready  (dram_w_ready),
      .o_dram_w        (dram_w),
      .i_dram_b_valid  (dram_b_valid),
      .i_dram_b        (dram_b),
      .o_dram_ar_valid (dram_ar_valid),
      .i_dram_ar_ready (dram_ar_ready),
      .o_dram_ar       (dram_ar),
      .i_dram_r_valid  (dram_r_valid),
      .i_dram_r        (dram_r),
      .o_mram_aw_valid (mram_aw_valid),
      .i_mram_aw_ready (mram_aw_ready),
      .o_mram_aw       (mram_aw),
      .o_mram_w_valid  (mram_w_valid),
      .i_mram_w_ready  (mram_w_ready),
      .o_mram_w        (mram_w),
      .i_mram_b_valid  (mram_b_valid),
      .i_mram_b        (mram_b),
      .o_mram_ar_valid (mram_ar_valid),
      .i_mram_ar_ready (1'b1),
      .o_mram_ar       (mram_ar),
      .i_mram_r_valid  (1'b0),
      .i_mram_r        ('0),
      .i_fwd_valid     (dec_valid),
      .i_fwd_ent       (dec_ent),
      .i_fwd           (dec_do),
      .i_fwd_ptr       (dec_ptr),
      .o_seg           (seg_out),
      .o_seg_count     (seg_count),
      .o_wr_pos        (wr_pos),
      .o_next_seq      (next_seq),
      .i_truncate_valid(trunc_valid),
      .i_truncate_depth(trunc_depth),
      .i_seg_abort     (seg_abort),
      .o_abort         (abort),
      .o_discard_error (discard_error),
      .o_abort_cause   (abort_cause),
      .o_abort_addr    (abort_addr),
      .o_aborted       (aborted),
      .o_dropped       (dropped),
      .o_fwd_error     (fwd_error),
      .o_fwd_idle      (fwd_idle),
      .o_idle          (idle),
      .o_cnt_record    (cnt_record),
      .o_cnt_fwd       (cnt_fwd)
  );

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  int          ring_records;
  int          m_seq;
  int          m_count;
  logic        m_valid         [ RETAINED];
  logic        m_aborted       [ RETAINED];
  int          m_start         [ RETAINED];
  gin_t        m_gin           [ RETAINED];
  gin_t        cur_gin;

  // Expected records by sequence number
  logic        x_placed        [SEQ_SLOTS];
  int          x_seq           [SEQ_SLOTS];
  line_t       x_line          [SEQ_SLOTS];
  gin_t        x_gin           [SEQ_SLOTS];
  logic        x_written       [SEQ_SLOTS];
  logic        x_bdone         [SEQ_SLOTS];
  logic        x_rfail         [SEQ_SLOTS];

  // Open requests by entry
  logic        e_busy          [       32];
  logic        e_record        [       32];
  int          e_seq           [       32];

  // Forward expectations by pointer
  line_t       f_line          [      256];
  logic        f_open          [      256];
  logic        f_line_done     [      256];
  int          fwd_due_delay;
  logic        fwd_always;
  int          tags_dropped;

  // Forward decisions not yet given, by entry
  logic        d_pend          [       32];
  logic        d_do            [       32];
  mptr_t       d_ptr           [       32];
  int          d_due           [       32];
  int          got_cnt_fwd;

  // Event bookkeeping
  int          exp_aborts;
  undo_abort_e exp_cause       [       64];
  pa_t         exp_addr        [       64];
  int          got_aborts;
  undo_abort_e got_cause       [       64];
  pa_t         got_addr        [       64];
  int          exp_drops;
  int          got_drops;
  int          exp_fwd_errors;
  int          got_fwd_errors;
  int          records_ok;
  int          got_cnt_records;
  int          released;
  int          requested;
  int          fwd_writes;
  int          mram_out;
  int          next_fwd_ptr;

  // Misses by entry, oldest first: line, first cycle its line is free, and
  // whether its read has been seen
  line_t       mq_line         [32][4];
  int          mq_free         [32][4];
  int          mq_head         [32];
  int          mq_tail         [32];
  int          lf_at           [32];
  int          reads_seen      [32];

  // Errors on discarded reads
  int          exp_discards;
  pa_t         exp_disc_addr   [64];
  int          got_discards;
  pa_t         got_disc_addr   [64];

  // Fault injection
  line_t       err_read_line;
  logic        err_read_on;
  int          err_write_seq;
  logic        err_write_on;
  logic        backpressure;
  logic        jitter;
  logic        mram_stall;

  // Rate measurement
  int          rel_count;
  int          rel_first;
  int          rel_last;

  function automatic pa_t slot_addr(input int seq);
    int idx;
    idx = seq % ring_records;
    return {RING_BASE + 24'(idx / RECORDS_PER_PAGE), 12'(80 * (idx % RECORDS_PER_PAGE))};
  endfunction

  // ---------------------------------------------------------------------------
  // DRAM read model
  // ---------------------------------------------------------------------------
  logic rq_used   [MAX_RD];
  pa_t  rq_addr   [MAX_RD];
  iid_t rq_id     [MAX_RD];
  int   rq_time   [MAX_RD];
  logic rq_err    [MAX_RD];
  logic rd_active;
  int   rd_slot;
  int   rd_beat;

  always @(posedge clk) begin
    int pick;
    int t;
    int id;
    if (!rst_n) begin
      for (int i = 0; i < MAX_RD; i++) rq_used[i] <= 1'b0;
      rd_active     <= 1'b0;
      dram_r_valid  <= 1'b0;
      dram_ar_ready <= 1'b0;
    end else begin
      if (dram_ar_valid && dram_ar_ready) begin
        pick = -1;
        for (int i = 0; i < MAX_RD; i++) if (!rq_used[i] && pick < 0) pick = i;
        if (pick < 0) fail("read model full");
        else begin
          // Bursts of one ID return in order
          t = cyc + LAT - 1 + (jitter ? int'(rnd() % 24) : 0);
          for (int i = 0; i < MAX_RD; i++) begin
            if (rq_used[i] && rq_id[i] == dram_ar.id && rq_time[i] >= t) t = rq_time[i] + 1;
          end
          rq_used[pick] <= 1'b1;
          rq_addr[pick] <= dram_ar.addr;
          rq_id[pick]   <= dram_ar.id;
          rq_time[pick] <= t;
          rq_err[pick]  <= err_read_on && (dram_ar.addr[35:6] == err_read_line);
        end
        id = int'(dram_ar.id);
        if (id >= 20 || mq_head[id] == mq_tail[id]) begin
          fail($sformatf("old-line read with ID %0d and no miss", id));
        end else begin
          if (dram_ar.addr[35:6] != mq_line[id][mq_head[id]%4]) begin
            fail($sformatf("old-line read of entry %0d at %h, miss line %h", id, dram_ar.addr,
                           mq_line[id][mq_head[id]%4]));
          end
          if (cyc <= mq_free[id][mq_head[id]%4]) begin
            fail($sformatf("old-line read of entry %0d before its line was free", id));
          end
          mq_head[id] = mq_head[id] + 1;
          reads_seen[id] = reads_seen[id] + 1;
        end
        if (dram_ar.len != 8'd3) fail("old-line read is not four beats");
        if (dram_ar.addr[5:0] != 6'd0) fail("old-line read not line aligned");
      end
      dram_ar_ready <= backpressure ? (rnd() % 3 != 0) : 1'b1;

      dram_r_valid  <= 1'b0;
      if (rd_active) begin
        dram_r_valid <= 1'b1;
        dram_r.id    <= rq_id[rd_slot];
        dram_r.data  <= old_beat(rq_addr[rd_slot] + pa_t'(16 * rd_beat));
        dram_r.resp  <= (rq_err[rd_slot] && rd_beat == 2) ? AXI_SLVERR : AXI_OKAY;
        dram_r.last  <= (rd_beat == 3);
        if (rd_beat == 3) begin
          rd_active        <= 1'b0;
          rq_used[rd_slot] <= 1'b0;
        end
        rd_beat <= rd_beat + 1;
      end else begin
        pick = -1;
        for (int i = 0; i < MAX_RD; i++) begin
          if (rq_used[i] && rq_time[i] <= cyc && (pick < 0 || rq_time[i] < rq_time[pick])) pick = i;
        end
        if (pick >= 0) begin
          rd_active <= 1'b1;
          rd_slot   <= pick;
          rd_beat   <= 0;
        end
      end
    end
  end

  // Line hazards clear at a time the stimulus picks for each miss
  always @(posedge clk) begin
    for (int e = 0; e < 20; e++) line_free[e] <= (cyc >= lf_at[e]);
  end

  // ---------------------------------------------------------------------------
  // DRAM write model and record checker
  // ---------------------------------------------------------------------------
  pa_t          awq_addr [MAX_WR];
  iid_t         awq_id   [MAX_WR];
  logic [  7:0] awq_len  [MAX_WR];
  int           awq_head;
  int           awq_tail;
  int           w_count;
  logic [639:0] w_rec;
  logic         bq_used  [MAX_WR];
  iid_t         bq_id    [MAX_WR];
  int           bq_time  [MAX_WR];
  int           bq_seq   [MAX_WR];
  logic         bq_err   [MAX_WR];

  task automatic check_record(input pa_t addr, input logic [639:0] rec, output int seq_o,
                              output logic err_o);
    rec_hdr_t hdr;
    logic [639:0] zeroed;
    int s;
    hdr = rec[127:0];
    zeroed = rec;
    zeroed[127:96] = '0;
    s = int'(hdr.seq);
    seq_o = s;
    err_o = err_write_on && (s == err_write_seq);
    if (crc_bytes(zeroed) != hdr.crc) fail($sformatf("record seq %0d: bad CRC", s));
    if (hdr.rsvd != 2'd0) fail("record reserved bits set");
    if (!x_placed[s%SEQ_SLOTS] || x_seq[s%SEQ_SLOTS] != s) begin
      fail($sformatf("record seq %0d was not expected", s));
    end else begin
      if (x_written[s%SEQ_SLOTS]) fail($sformatf("record seq %0d written twice", s));
      if (x_rfail[s%SEQ_SLOTS]) fail($sformatf("record seq %0d written after a read error", s));
      x_written[s%SEQ_SLOTS] = 1'b1;
      if (addr != slot_addr(s)) begin
        fail($sformatf("record seq %0d at %h, expected %h", s, addr, slot_addr(s)));
      end
      if (hdr.line != x_line[s%SEQ_SLOTS]) fail($sformatf("record seq %0d: wrong line", s));
      if (hdr.gin != x_gin[s%SEQ_SLOTS]) fail($sformatf("record seq %0d: wrong interval", s));
      for (int k = 0; k < 4; k++) begin
        if (rec[128*(k+1)+:128] != old_beat({hdr.line, 6'd0} + pa_t'(16 * k))) begin
          fail($sformatf("record seq %0d: old data beat %0d wrong", s, k));
        end
      end
    end
    if (addr[11:0] > 12'd4000) fail("record crosses a 4 KB page");
  endtask

  always @(posedge clk) begin
    int   pick;
    int   s;
    logic e;
    if (!rst_n) begin
      awq_head = 0;
      awq_tail = 0;
      w_count       <= 0;
      dram_aw_ready <= 1'b0;
      dram_w_ready  <= 1'b0;
      dram_b_valid  <= 1'b0;
      for (int i = 0; i < MAX_WR; i++) bq_used[i] <= 1'b0;
    end else begin
      if (dram_aw_valid && dram_aw_ready) begin
        awq_addr[awq_tail%MAX_WR] = dram_aw.addr;
        awq_id[awq_tail%MAX_WR]   = dram_aw.id;
        awq_len[awq_tail%MAX_WR]  = dram_aw.len;
        awq_tail                  = awq_tail + 1;
        if (dram_aw.len != 8'd4) fail("record write is not five beats");
      end
      dram_aw_ready <= backpressure ? (rnd() % 3 != 0) : 1'b1;

      if (dram_w_valid && dram_w_ready) begin
        if (dram_w.strb != '1) fail("record beat with partial strobes");
        w_rec[128*w_count+:128] = dram_w.data;
        if (dram_w.last != (w_count == 4)) fail("WLAST in the wrong beat");
        if (w_count == 4) begin
          check_record(awq_addr[awq_head%MAX_WR], w_rec, s, e);
          pick = -1;
          for (int i = 0; i < MAX_WR; i++) if (!bq_used[i] && pick < 0) pick = i;
          bq_used[pick] <= 1'b1;
          bq_id[pick]   <= awq_id[awq_head%MAX_WR];
          bq_time[pick] <= cyc + LAT - 1 + (jitter ? int'(rnd() % 24) : 0);
          bq_seq[pick]  <= s;
          bq_err[pick]  <= e;
          awq_head = awq_head + 1;
          w_count <= 0;
        end else begin
          w_count <= w_count + 1;
        end
      end
      dram_w_ready <= (awq_tail != awq_head) && (backpressure ? (rnd() % 4 != 0) : 1'b1);

      dram_b_valid <= 1'b0;
      pick = -1;
      for (int i = 0; i < MAX_WR; i++) begin
        if (bq_used[i] && bq_time[i] <= cyc && (pick < 0 || bq_time[i] < bq_time[pick])) pick = i;
      end
      if (pick >= 0) begin
        dram_b_valid  <= 1'b1;
        dram_b.id     <= bq_id[pick];
        dram_b.resp   <= bq_err[pick] ? AXI_SLVERR : AXI_OKAY;
        bq_used[pick] <= 1'b0;
        x_bdone[bq_seq[pick]%SEQ_SLOTS] = 1'b1;
        if (!bq_err[pick]) records_ok = records_ok + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MRAM write model and forward checker
  // ---------------------------------------------------------------------------
  pa_t maq_addr [MAX_WR];
  int  maq_head;
  int  maq_tail;
  int  mw_count;
  int  mb_time  [MAX_WR];
  int  mb_head;
  int  mb_tail;

  logic [7:0] maq_len[MAX_WR];
  beat_t fwd_beats[4];

  always @(posedge clk) begin
    int ptr;
    line_t l;
    logic [639:0] crc_in;
    mtag_t t;
    if (!rst_n) begin
      maq_head = 0;
      maq_tail = 0;
      mw_count      <= 0;
      mb_head       <= 0;
      mb_tail       <= 0;
      mram_aw_ready <= 1'b0;
      mram_w_ready  <= 1'b0;
      mram_b_valid  <= 1'b0;
    end else begin
      if (mram_aw_valid && mram_aw_ready) begin
        maq_addr[maq_tail%MAX_WR] = mram_aw.addr;
        maq_len[maq_tail%MAX_WR]  = mram_aw.len;
        maq_tail                  = maq_tail + 1;
        if (mram_aw.len != 8'd3 && mram_aw.len != 8'd0) fail("forward burst is neither a line nor a tag");
      end
      mram_aw_ready <= !mram_stall && (backpressure ? (rnd() % 2 != 0) : 1'b1);

      if (mram_w_valid && mram_w_ready) begin
        if (maq_len[maq_head%MAX_WR] == 8'd3) begin
          // Line burst: four beats of the old line
          ptr = int'((maq_addr[maq_head%MAX_WR] - {6'd0, POOL_BASE}) >> 6);
          if (ptr < 0 || ptr > 255 || !f_open[ptr]) begin
            fail($sformatf("forward to unexpected address %h", maq_addr[maq_head%MAX_WR]));
          end else begin
            l = f_line[ptr];
            if (mram_w.data != old_beat({l, 6'd0} + pa_t'(16 * mw_count))) begin
              fail($sformatf("forward ptr %0d beat %0d data wrong", ptr, mw_count));
            end
          end
          fwd_beats[mw_count] = mram_w.data;
          if (mram_w.last != (mw_count == 3)) fail("forward WLAST in the wrong beat");
          if (mw_count == 3) begin
            if (ptr >= 0 && ptr <= 255) f_line_done[ptr] = 1'b1;
            mb_time[mb_tail%MAX_WR] <= cyc + MRAM_LAT;
            mb_tail <= mb_tail + 1;
            maq_head = maq_head + 1;
            mw_count <= 0;
          end else begin
            mw_count <= mw_count + 1;
          end
        end else begin
          // Tag burst: line address, pointer and CRC over line and tag
          ptr = int'((maq_addr[maq_head%MAX_WR] - {6'd0, TAG_BASE}) >> 4);
          t = mram_w.data;
          if (ptr < 0 || ptr > 255 || !f_open[ptr]) begin
            fail($sformatf("tag at unexpected address %h", maq_addr[maq_head%MAX_WR]));
          end else begin
            if (t.line != f_line[ptr] || t.ptr != mptr_t'(ptr)) fail($sformatf("tag of ptr %0d has wrong line or pointer", ptr));
            crc_in = {32'd0, mram_w.data[95:0], fwd_beats[3], fwd_beats[2], fwd_beats[1], fwd_beats[0]};
            if (t.crc != crc_bytes(crc_in)) fail($sformatf("tag CRC of ptr %0d wrong", ptr));
            if (t.rsvd != '0 || t.rsvd0 != '0) fail("tag reserved bits not zero");
            f_open[ptr] = 1'b0;
          end
          if (!mram_w.last) fail("tag beat without WLAST");
          fwd_writes = fwd_writes + 1;
          mb_time[mb_tail%MAX_WR] <= cyc + MRAM_LAT;
          mb_tail <= mb_tail + 1;
          maq_head = maq_head + 1;
        end
      end
      mram_w_ready <= (maq_tail != maq_head) && (backpressure ? (rnd() % 2 != 0) : 1'b1);

      mram_b_valid <= 1'b0;
      if (mb_head != mb_tail && mb_time[mb_head%MAX_WR] <= cyc) begin
        mram_b_valid <= 1'b1;
        mram_b.id    <= '0;
        mram_b.resp  <= AXI_OKAY;
        mb_head      <= mb_head + 1;
      end
    end
  end

  // No forward AW may be raised once logging has been off for a full cycle.
  // An AW raised in the first cycle of the stop was decided before it.
  logic mram_aw_held;
  logic stop_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      mram_aw_held <= 1'b0;
      stop_seen    <= 1'b0;
    end else begin
      if (mram_aw_valid && !mram_aw_held && stop_seen) begin
        fail($sformatf("MRAM AW to %h raised after the stop", mram_aw.addr));
      end
      mram_aw_held <= mram_aw_valid && !mram_aw_ready;
      stop_seen    <= !enable;
    end
  end

  // ---------------------------------------------------------------------------
  // Forward decisions, given at a random time before or after the request
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int pick;
    if (!rst_n) begin
      dec_valid <= 1'b0;
    end else begin
      dec_valid <= 1'b0;
      pick = -1;
      for (int e = 0; e < 32; e++) begin
        if (d_pend[e] && d_due[e] <= cyc && pick < 0) pick = e;
      end
      if (pick >= 0) begin
        dec_valid    <= 1'b1;
        dec_ent      <= ent_t'(pick);
        dec_do       <= d_do[pick];
        dec_ptr      <= d_ptr[pick];
        d_pend[pick] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output monitors
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (rel_valid && d_pend[rel_ent]) begin
        fail($sformatf("entry %0d released before its forward decision", rel_ent));
      end
      if (rel_valid) begin
        if (!e_busy[rel_ent]) begin
          fail($sformatf("release of entry %0d with no open request", rel_ent));
        end else if (e_record[rel_ent]) begin
          if (!x_bdone[e_seq[rel_ent]%SEQ_SLOTS] && !x_rfail[e_seq[rel_ent]%SEQ_SLOTS]) begin
            fail($sformatf("entry %0d released before the B of seq %0d", rel_ent, e_seq[rel_ent]));
          end
        end
        e_busy[rel_ent] = 1'b0;
        released = released + 1;
        if (rel_count == 0) rel_first = cyc;
        rel_last  = cyc;
        rel_count = rel_count + 1;
      end
      if (abort) begin
        if (got_aborts < 64) begin
          got_cause[got_aborts] = abort_cause;
          got_addr[got_aborts]  = abort_addr;
        end
        got_aborts = got_aborts + 1;
      end
      if (discard_error) begin
        if (abort) fail("discard error in the cycle of an abort");
        if (abort_cause != UABORT_DISCARD) fail("discard error with another cause");
        if (got_discards < 64) got_disc_addr[got_discards] = abort_addr;
        got_discards = got_discards + 1;
      end
      if (dropped) got_drops = got_drops + 1;
      if (fwd_error) got_fwd_errors = got_fwd_errors + 1;
      if (cnt_record) got_cnt_records = got_cnt_records + 1;
      if (cnt_fwd) got_cnt_fwd = got_cnt_fwd + 1;
      if (mram_b_valid) mram_out = mram_out - 1;
      if (mram_aw_valid && mram_aw_ready) mram_out = mram_out + 1;
    end else if (cyc > 0 && idle) begin
      fail("o_idle high in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Model actions
  // ---------------------------------------------------------------------------
  task automatic model_start(input gin_t gin);
    m_seq   = 0;
    m_count = 1;
    cur_gin = gin;
    for (int i = 0; i < RETAINED; i++) begin
      m_valid[i]   = 1'b0;
      m_aborted[i] = 1'b0;
      m_start[i]   = 0;
      m_gin[i]     = '0;
    end
    m_valid[0] = 1'b1;
    m_gin[0]   = gin;
  endtask

  task automatic model_mark(input gin_t gin);
    for (int i = RETAINED - 1; i > 0; i--) begin
      m_valid[i]   = m_valid[i-1];
      m_aborted[i] = m_aborted[i-1];
      m_start[i]   = m_start[i-1];
      m_gin[i]     = m_gin[i-1];
    end
    m_valid[0]   = 1'b1;
    m_aborted[0] = 1'b0;
    m_start[0]   = m_seq;
    m_gin[0]     = gin;
    if (m_count < RETAINED) m_count = m_count + 1;
    cur_gin = gin;
  endtask

  task automatic model_abort(input undo_abort_e cause, input pa_t addr);
    if (m_valid[0] && !m_aborted[0]) begin
      m_aborted[0] = 1'b1;
      exp_cause[exp_aborts] = cause;
      exp_addr[exp_aborts] = addr;
      exp_aborts = exp_aborts + 1;
    end
  endtask

  // Whether the next request will get a record, with no change to the model
  function automatic logic will_place();
    if (!enable || !m_valid[0] || m_aborted[0]) return 1'b0;
    return (m_seq + 1 - m_start[0] < ring_records);
  endfunction

  // Returns 1 when the request gets a record
  task automatic model_record(input log_req_t r, output logic placed);
    placed = 1'b0;
    if (!enable || !m_valid[0] || m_aborted[0]) return;
    if (m_seq + 1 - m_start[0] >= ring_records) begin
      model_abort(UABORT_OVERFLOW, slot_addr(m_seq));
      return;
    end
    while (m_count >= 2 && m_seq - m_start[m_count-1] >= ring_records) begin
      m_valid[m_count-1] = 1'b0;
      m_count = m_count - 1;
      exp_drops = exp_drops + 1;
    end
    x_placed[m_seq%SEQ_SLOTS]  = 1'b1;
    x_seq[m_seq%SEQ_SLOTS]     = m_seq;
    x_line[m_seq%SEQ_SLOTS]    = r.line;
    x_gin[m_seq%SEQ_SLOTS]     = r.epoch.gin;
    x_written[m_seq%SEQ_SLOTS] = 1'b0;
    x_bdone[m_seq%SEQ_SLOTS]   = 1'b0;
    x_rfail[m_seq%SEQ_SLOTS]   = err_read_on && (r.line == err_read_line);
    if (x_rfail[m_seq%SEQ_SLOTS]) model_abort(UABORT_READ, {r.line, 6'd0});
    if (err_write_on && m_seq == err_write_seq) model_abort(UABORT_WRITE, {r.line, 6'd0});
    placed = 1'b1;
    m_seq  = m_seq + 1;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic send(input log_req_t r);
    logic placed;
    log_valid <= 1'b1;
    log_req   <= r;
    @(posedge clk);
    while (!log_ready) @(posedge clk);
    requested = requested + 1;
    if (r.kind == DEC_MARK) begin
      model_mark(r.epoch.gin);
    end else begin
      model_record(r, placed);
      e_busy[r.ent]   = 1'b1;
      e_record[r.ent] = placed;
      e_seq[r.ent]    = placed ? m_seq - 1 : -1;
    end
  endtask

  // Leave the request port empty for one cycle
  task automatic gap();
    log_valid <= 1'b0;
    @(posedge clk);
  endtask

  // The mark passes the filter's miss queue ahead of its log request, with
  // entry 0 and line 0
  task automatic mark_miss();
    dec_req_t m;
    m           = '0;
    m.kind      = DEC_MARK;
    m.epoch.gin = cur_gin + 1;
    log_valid  <= 1'b0;
    miss_valid <= 1'b1;
    miss       <= m;
    @(posedge clk);
    miss_valid <= 1'b0;
  endtask

  task automatic send_mark();
    log_req_t r;
    r = '0;
    r.kind = DEC_MARK;
    r.epoch.gin = cur_gin + 1;
    send(r);
  endtask

  // The filter miss that starts the old-line read. Its line becomes free
  // after a random hazard wait, or never if blocked.
  task automatic issue_miss(input dec_kind_e kind, input int e, input line_t line,
                            input logic blocked);
    dec_req_t m;
    m           = '0;
    m.kind      = kind;
    m.ent       = ent_t'(e);
    m.line      = line;
    m.epoch.gin = cur_gin;
    if (blocked) begin
      lf_at[e] = 32'h4000_0000;
    end else begin
      lf_at[e] = cyc + (jitter ? int'(rnd() % 24) : 0);
      mq_line[e][mq_tail[e]%4] = line;
      mq_free[e][mq_tail[e]%4] = lf_at[e];
      mq_tail[e] = mq_tail[e] + 1;
    end
    log_valid  <= 1'b0;
    miss_valid <= 1'b1;
    miss       <= m;
    @(posedge clk);
    miss_valid <= 1'b0;
  endtask

  task automatic wait_read(input int e, input int seen);
    int n;
    n = 0;
    while (reads_seen[e] == seen) begin
      @(posedge clk);
      n = n + 1;
      if (n > 2000) begin
        fail($sformatf("no old-line read for entry %0d", e));
        return;
      end
    end
  endtask

  function automatic int free_entry(input logic hint);
    int e;
    e = -1;
    for (int k = 0; k < 16; k++) begin
      int c;
      c = hint ? 16 + (k % 4) : k;
      if (!e_busy[c] && e < 0) e = c;
    end
    return e;
  endfunction

  task automatic expect_discard(input line_t line);
    if (exp_discards < 64) exp_disc_addr[exp_discards] = {line, 6'd0};
    exp_discards = exp_discards + 1;
  endtask

  // A miss that the trie answers as already logged, after the given delay.
  // A blocked miss is released while its line is still busy, so it must
  // never be read. Otherwise the release waits until the read has been
  // issued, so that an injected read error must be reported.
  task automatic send_drop(input line_t line, input int delay, input logic blocked);
    dec_kind_e kind;
    int e;
    int seen;
    logic hint;
    hint = (rnd() % 5 == 0);
    e = free_entry(hint);
    while (e < 0) begin
      gap();
      e = free_entry(hint);
    end
    seen = reads_seen[e];
    e_busy[e] = 1'b1;
    kind = DEC_WRITE;
    if (hint) kind = DEC_HINT;
    issue_miss(kind, e, line, blocked);
    if (!blocked) wait_read(e, seen);
    repeat (delay) @(posedge clk);
    drop_valid <= 1'b1;
    drop_ent   <= ent_t'(e);
    @(posedge clk);
    drop_valid <= 1'b0;
    e_busy[e] = 1'b0;
    if (!blocked && err_read_on && line == err_read_line) expect_discard(line);
  endtask

  task automatic send_line(input line_t line, input logic use_fwd);
    dec_kind_e kind;
    log_req_t r;
    int e;
    int seen;
    logic hint;
    logic placed;
    hint = (rnd() % 5 == 0);
    e = free_entry(hint);
    while (e < 0) begin
      gap();
      e = free_entry(hint);
    end
    seen = reads_seen[e];
    e_busy[e] = 1'b1;
    kind = DEC_WRITE;
    if (hint) kind = DEC_HINT;
    issue_miss(kind, e, line, 1'b0);
    if (jitter) repeat (rnd() % 4) @(posedge clk);
    r = '0;
    if (hint) r.kind = DEC_HINT;
    else r.kind = DEC_WRITE;
    r.ent = ent_t'(e);
    r.line = line;
    r.epoch.gin = cur_gin;
    r.fwd = use_fwd;

    // The decision follows on its own channel, and one in four says no
    if (use_fwd) begin
      d_pend[e] = 1'b1;
      d_do[e]   = fwd_always || (rnd() % 4 != 0) || (err_read_on && line == err_read_line);
      d_ptr[e]  = mptr_t'(1 + next_fwd_ptr % 255);
      d_due[e]  = cyc + ((fwd_due_delay >= 0) ? fwd_due_delay : int'(rnd() % 48));
      if (d_do[e]) next_fwd_ptr = next_fwd_ptr + 1;
      if (d_do[e] && enable) begin
        if (err_read_on && line == err_read_line) begin
          exp_fwd_errors = exp_fwd_errors + 1;
        end else begin
          f_open[d_ptr[e][7:0]]      = 1'b1;
          f_line[d_ptr[e][7:0]]      = line;
          f_line_done[d_ptr[e][7:0]] = 1'b0;
        end
      end
    end
    // A request released without a record drops its read. The read is let
    // start first, so that the read model knows to expect it and an injected
    // error is certain to be reported.
    if ((err_read_on && line == err_read_line) || (!use_fwd && !will_place())) wait_read(e, seen);
    send(r);
    placed = e_record[e];
    if (!placed && !use_fwd && err_read_on && line == err_read_line) expect_discard(line);
  endtask

  function automatic line_t random_line();
    return LINE_BASE + line_t'(rnd() % 32768);
  endfunction

  task automatic wait_idle();
    int n;
    n = 0;
    log_valid <= 1'b0;
    repeat (4) @(posedge clk);
    while (!idle || mram_out != 0) begin
      @(posedge clk);
      n = n + 1;
      if (n > 20000) begin
        fail("writer did not become idle");
        $fatal(1);
      end
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic do_start(input int pages);
    wait_idle();
    cfg.ring_pages <= 24'(pages);
    ring_records = pages * RECORDS_PER_PAGE;
    start_epoch.gin <= cur_gin + 1;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    model_start(cur_gin + 1);
    @(posedge clk);
  endtask

  task automatic do_truncate(input int depth);
    wait_idle();
    trunc_valid <= 1'b1;
    trunc_depth <= 4'(depth);
    @(posedge clk);
    trunc_valid <= 1'b0;
    m_seq = m_start[depth-1];
    for (int i = 0; i < RETAINED; i++) begin
      if (i + depth < RETAINED) begin
        m_valid[i]   = m_valid[i+depth];
        m_aborted[i] = m_aborted[i+depth];
        m_start[i]   = m_start[i+depth];
        m_gin[i]     = m_gin[i+depth];
      end else begin
        m_valid[i]   = 1'b0;
        m_aborted[i] = 1'b0;
        m_start[i]   = 0;
        m_gin[i]     = '0;
      end
    end
    m_count = m_count - depth;
    @(posedge clk);
  endtask

  // Compare the ring state with the model while idle
  task automatic check_state(input string tag);
    seg_t s;
    int   idx;
    wait_idle();
    if (int'(seg_count) != m_count) begin
      fail($sformatf("%s: segment count %0d, expected %0d", tag, seg_count, m_count));
    end
    if (int'(next_seq) != m_seq)
      fail($sformatf("%s: next seq %0d, expected %0d", tag, next_seq, m_seq));
    idx = m_seq % ring_records;
    if (int'(wr_pos.page) != idx / RECORDS_PER_PAGE || int'(wr_pos.slot) != idx % RECORDS_PER_PAGE)
      fail($sformatf(
           "%s: write position %0d/%0d, expected index %0d", tag, wr_pos.page, wr_pos.slot, idx));
    for (int i = 0; i < RETAINED; i++) begin
      s = seg_out[i];
      if (s.valid != m_valid[i]) fail($sformatf("%s: segment %0d valid", tag, i));
      if (s.valid && m_valid[i]) begin
        idx = m_start[i] % ring_records;
        if (s.aborted != m_aborted[i]) fail($sformatf("%s: segment %0d aborted flag", tag, i));
        if (int'(s.seq) != m_start[i]) fail($sformatf("%s: segment %0d seq", tag, i));
        if (int'(s.start.page) != idx / RECORDS_PER_PAGE ||
            int'(s.start.slot) != idx % RECORDS_PER_PAGE)
          fail($sformatf("%s: segment %0d start", tag, i));
        if (s.gin != m_gin[i]) fail($sformatf("%s: segment %0d interval", tag, i));
      end
    end
    if (aborted != (m_valid[0] && m_aborted[0])) fail($sformatf("%s: o_aborted", tag));
    if (got_aborts != exp_aborts) begin
      fail($sformatf("%s: %0d aborts, expected %0d", tag, got_aborts, exp_aborts));
    end else begin
      for (int i = 0; i < exp_aborts && i < 64; i++) begin
        if (got_cause[i] != exp_cause[i] || got_addr[i] != exp_addr[i]) begin
          fail($sformatf(
               "%s: abort %0d cause %0d addr %h, expected %0d %h",
               tag,
               i,
               got_cause[i],
               got_addr[i],
               exp_cause[i],
               exp_addr[i]
               ));
        end
      end
    end
    if (got_drops != exp_drops)
      fail($sformatf("%s: %0d drops, expected %0d", tag, got_drops, exp_drops));
    if (got_discards != exp_discards) begin
      fail($sformatf("%s: %0d discard errors, expected %0d", tag, got_discards, exp_discards));
    end else begin
      for (int i = 0; i < exp_discards && i < 64; i++) begin
        if (got_disc_addr[i] != exp_disc_addr[i]) fail($sformatf("%s: discard error %0d address", tag, i));
      end
    end
    if (got_fwd_errors != exp_fwd_errors) fail($sformatf("%s: forward errors", tag));
    if (released != requested_records()) begin
      fail($sformatf("%s: %0d releases for %0d requests", tag, released, requested_records()));
    end
    if (got_cnt_records != records_ok)
      fail($sformatf("%s: record counter %0d, expected %0d", tag, got_cnt_records, records_ok));
    for (int i = 0; i < 32; i++)
      if (e_busy[i]) fail($sformatf("%s: entry %0d not released", tag, i));
    for (int i = 0; i < 256; i++) if (f_open[i]) fail($sformatf("%s: forward %0d missing", tag, i));
    $display("  %s: seq %0d, %0d segments, %0d aborts, %0d drops", tag, m_seq, m_count, got_aborts,
             got_drops);
  endtask

  int marks_sent;

  function automatic int requested_records();
    return requested - marks_sent;
  endfunction

  task automatic mark();
    mark_miss();
    send_mark();
    marks_sent = marks_sent + 1;
  endtask

  // A first write to entry 0 whose old-line read waits for an older write on
  // its line while the mark of an advance passes on the miss stream. The
  // write belongs to the old interval, so its request comes before the mark's.
  task automatic send_held_across_mark(input line_t line, input int hold);
    log_req_t r;
    dec_req_t m;
    int seen;
    wait_idle();
    if (e_busy[0]) fail("entry 0 busy before a held write");
    seen       = reads_seen[0];
    e_busy[0]  = 1'b1;
    lf_at[0]   = cyc + hold;
    mq_line[0][mq_tail[0]%4] = line;
    mq_free[0][mq_tail[0]%4] = lf_at[0];
    mq_tail[0] = mq_tail[0] + 1;
    m           = '0;
    m.kind      = DEC_WRITE;
    m.line      = line;
    m.epoch.gin = cur_gin;
    miss_valid <= 1'b1;
    miss       <= m;
    @(posedge clk);
    miss_valid <= 1'b0;
    repeat (3) @(posedge clk);
    mark_miss();
    wait_read(0, seen);
    r           = '0;
    r.kind      = DEC_WRITE;
    r.line      = line;
    r.epoch.gin = cur_gin;
    send(r);
    send_mark();
    marks_sent = marks_sent + 1;
  endtask

  // Every record placed must be written once, except after a read error
  task automatic check_written();
    for (int s = 0; s < m_seq && s < SEQ_SLOTS; s++) begin
      if (x_placed[s] && x_seq[s] == s && !x_rfail[s] && !x_written[s]) begin
        fail($sformatf("record seq %0d never written", s));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int n;
    int cancelled;
    rng_state       = 32'h1234_5678;
    cyc             = 0;
    errors          = 0;
    rst_n           = 1'b0;
    cfg             = '0;
    cfg.ring_base   = RING_BASE;
    cfg.ring_pages  = 24'd16;
    cfg.mram_pool_base = POOL_BASE;
    cfg.mram_pool_lines = 24'd256;
    cfg.mram_tag_base = TAG_BASE;
    got_cnt_fwd     = 0;
    for (int i = 0; i < 32; i++) d_pend[i] = 1'b0;
    enable          = 1'b1;
    start           = 1'b0;
    start_epoch     = '0;
    log_valid       = 1'b0;
    log_req         = '0;
    trunc_valid     = 1'b0;
    seg_abort       = 1'b0;
    trunc_depth     = '0;
    backpressure    = 1'b0;
    jitter          = 1'b0;
    mram_stall      = 1'b0;
    fwd_due_delay   = -1;
    fwd_always      = 1'b0;
    tags_dropped    = 0;
    err_read_on     = 1'b0;
    err_write_on    = 1'b0;
    err_read_line   = '0;
    err_write_seq   = 0;
    cur_gin         = 32'd4;
    exp_aborts      = 0;
    got_aborts      = 0;
    exp_drops       = 0;
    got_drops       = 0;
    exp_fwd_errors  = 0;
    got_fwd_errors  = 0;
    records_ok      = 0;
    got_cnt_records = 0;
    released        = 0;
    requested       = 0;
    marks_sent      = 0;
    fwd_writes      = 0;
    mram_out        = 0;
    next_fwd_ptr    = 0;
    rel_count       = 0;
    rel_first       = 0;
    rel_last        = 0;
    ring_records    = 16 * RECORDS_PER_PAGE;
    for (int i = 0; i < 32; i++) begin
      e_busy[i]     = 1'b0;
      mq_head[i]    = 0;
      mq_tail[i]    = 0;
      lf_at[i]      = 0;
      reads_seen[i] = 0;
    end
    exp_discards    = 0;
    got_discards    = 0;
    miss_valid      = 1'b0;
    miss            = '0;
    drop_valid      = 1'b0;
    drop_ent        = '0;
    for (int i = 0; i < 256; i++) begin
      f_open[i]      = 1'b0;
      f_line_done[i] = 1'b0;
    end
    for (int i = 0; i < SEQ_SLOTS; i++) begin
      x_placed[i] = 1'b0;
      x_bdone[i]  = 1'b0;
      x_rfail[i]  = 1'b0;
    end
    model_start('0);

    if (crc_check_string() != 32'hE306_9283) begin
      fail("testbench CRC-32C does not match the check value");
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Rate at latency 40
    $display("[1] back-to-back first writes at latency %0d", LAT);
    do_start(16);
    rel_count = 0;
    for (int i = 0; i < 400; i++) send_line(LINE_BASE + line_t'(i), 1'b0);
    wait_idle();
    n = rel_count;
    $display("  rate: %0d releases in %0d cycles, %.2f cycles per record", n, rel_last - rel_first,
             real'(rel_last - rel_first) / real'(n - 1));
    if (real'(rel_last - rel_first) / real'(n - 1) > 12.0)
      fail("record rate below one every 12 cycles");
    check_state("rate");
    check_written();

    // Random stream with marks, forwards, hints, jitter and backpressure
    $display("[2] random stream on a 16-page ring with marks");
    backpressure = 1'b1;
    jitter = 1'b1;
    for (int round = 0; round < 12; round++) begin
      n = 40 + int'(rnd() % 200);
      for (int i = 0; i < n; i++) begin
        send_line(random_line(), rnd() % 4 == 0);
        if (rnd() % 3 == 0) gap();
        if (rnd() % 6 == 0) send_drop(random_line(), int'(rnd() % 64), rnd() % 3 == 0);
      end
      mark();
      if (round % 3 == 2) check_state($sformatf("random round %0d", round));
    end
    check_state("random");
    check_written();

    // Ring wrap drops retained segments
    $display("[3] ring wrap on a 2-page ring");
    do_start(2);
    mark();
    for (int i = 0; i < 5; i++) send_line(random_line(), 1'b0);
    check_state("empty first interval");
    for (int round = 0; round < 20; round++) begin
      n = 10 + int'(rnd() % 40);
      for (int i = 0; i < n; i++) send_line(random_line(), rnd() % 8 == 0);
      mark();
      if (rnd() % 4 == 0) mark();
      check_state($sformatf("wrap round %0d", round));
    end
    if (exp_drops == 0) fail("wrap test produced no drops");

    // Overflow of one interval
    $display("[4] overflow on a 2-page ring");
    do_start(2);
    for (int i = 0; i < 110; i++) send_line(random_line(), 1'b0);
    check_state("overflow");
    if (!aborted) fail("overflow did not abort the interval");
    for (int i = 0; i < 5; i++) send_line(random_line(), 1'b0);
    check_state("after overflow");
    mark();
    for (int i = 0; i < 10; i++) send_line(random_line(), 1'b0);
    check_state("new interval after overflow");

    // Read error
    $display("[5] read error");
    do_start(16);
    for (int i = 0; i < 20; i++) send_line(random_line(), 1'b0);
    err_read_on   = 1'b1;
    err_read_line = LINE_BASE + 30'h4_0000;
    send_line(err_read_line, 1'b1);
    check_state("read error");
    err_read_on = 1'b0;
    for (int i = 0; i < 5; i++) send_line(random_line(), 1'b0);
    check_state("aborted interval");
    mark();
    for (int i = 0; i < 10; i++) send_line(random_line(), 1'b0);
    check_state("after read error");

    // Write error
    $display("[6] write error");
    err_write_on  = 1'b1;
    err_write_seq = m_seq + 3;
    for (int i = 0; i < 4; i++) send_line(random_line(), 1'b0);
    check_state("write error");
    err_write_on = 1'b0;
    mark();
    for (int i = 0; i < 10; i++) send_line(random_line(), 1'b0);
    check_state("after write error");
    check_written();

    // Truncation
    $display("[7] truncation");
    do_start(16);
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 15; i++) send_line(random_line(), 1'b0);
      mark();
    end
    check_state("before truncate");
    do_truncate(3);
    check_state("truncate 3");
    mark();
    for (int i = 0; i < 20; i++) send_line(random_line(), 1'b0);
    mark();
    check_state("after truncate");
    do_truncate(1);
    check_state("truncate 1");
    mark();
    for (int i = 0; i < 30; i++) send_line(random_line(), rnd() % 2 == 0);
    check_state("after truncate 1");
    check_written();

    // Logging off: requests are released with no record and no forward
    $display("[8] logging disabled");
    enable <= 1'b0;
    for (int i = 0; i < 10; i++) send_line(random_line(), 1'b0);
    for (int i = 0; i < 10; i++) send_line(random_line(), 1'b1);
    check_state("disabled");
    enable <= 1'b1;
    for (int i = 0; i < 10; i++) send_line(random_line(), 1'b0);
    check_state("enabled");
    check_written();

    // Abort of the current segment from outside, with no abort event
    $display("[9] external segment abort");
    mark();
    for (int i = 0; i < 10; i++) send_line(random_line(), 1'b0);
    wait_idle();
    seg_abort <= 1'b1;
    @(posedge clk);
    seg_abort <= 1'b0;
    if (m_valid[0]) m_aborted[0] = 1'b1;
    for (int i = 0; i < 10; i++) send_line(random_line(), rnd() % 2 == 0);
    check_state("externally aborted");
    mark();
    for (int i = 0; i < 10; i++) send_line(random_line(), 1'b0);
    check_state("after external abort");
    check_written();

    // Reads of lines the trie finds logged are dropped. An error on them is
    // reported and aborts nothing, while an error on a line that is logged
    // still aborts the interval.
    $display("[10] early reads dropped on logged lines");
    backpressure = 1'b1;
    jitter = 1'b1;
    err_read_on   = 1'b1;
    err_read_line = LINE_BASE + 30'h4_1000;
    for (int i = 0; i < 8; i++) begin
      send_drop(err_read_line, int'(rnd() % 80), 1'b0);
      send_line(random_line(), rnd() % 4 == 0);
      send_drop(random_line(), int'(rnd() % 80), i % 2 == 0);
      send_drop(err_read_line, 0, 1'b1);
    end
    check_state("errors on dropped reads");
    if (aborted) fail("an error on dropped data aborted the interval");
    if (exp_discards != 8) fail("dropped reads with errors were not all counted");
    send_line(err_read_line, 1'b0);
    check_state("error on a logged read");
    if (!aborted) fail("an error on a logged read did not abort the interval");
    send_line(err_read_line, 1'b0);
    send_line(err_read_line, 1'b1);
    check_state("error on a read released unlogged");
    err_read_on = 1'b0;
    mark();
    for (int i = 0; i < 10; i++) send_line(random_line(), rnd() % 4 == 0);
    check_state("after dropped reads");
    check_written();

    // The mark of an advance passes the miss stream while an early read of
    // entry 0 still waits for its line. The read and the record must carry
    // the line of the miss.
    $display("[11] mark while an early read waits for its line");
    backpressure = 1'b0;
    jitter = 1'b0;
    for (int round = 0; round < 4; round++) begin
      send_held_across_mark(LINE_BASE + 30'h5_0000 + line_t'(round), 40 + 50 * round);
      for (int i = 0; i < 5; i++) send_line(random_line(), rnd() % 4 == 0);
    end
    check_state("marks behind held reads");
    check_written();

    // A stop while forwards are buffered behind a stalled MRAM. Forwards not
    // started are cancelled, and only open bursts keep o_fwd_idle low.
    $display("[12] stop with buffered forwards");
    for (int round = 0; round < 3; round++) begin
      wait_idle();
      mram_stall = 1'b1;
      fwd_always = 1'b1;
      for (int i = 0; i < 6; i++) begin
        fwd_due_delay = (i < 4) ? 0 : 400;
        send_line(random_line(), 1'b1);
      end
      fwd_due_delay = -1;
      fwd_always = 1'b0;
      log_valid <= 1'b0;
      repeat (120 + 20 * round) @(posedge clk);
      enable <= 1'b0;
      repeat (2 + 3 * round) @(posedge clk);
      mram_stall = 1'b0;
      n = 0;
      while (mram_out != 0 || n < 60) begin
        @(posedge clk);
        n = n + 1;
      end
      if (!fwd_idle) fail("o_fwd_idle low after the stop with no burst open");
      wait_idle();
      cancelled = 0;
      for (int i = 0; i < 256; i++) begin
        if (f_open[i] && f_line_done[i]) tags_dropped = tags_dropped + 1;
        else if (f_open[i]) cancelled = cancelled + 1;
        f_open[i] = 1'b0;
      end
      if (cancelled == 0) fail("the stop cancelled no buffered forward");
      enable <= 1'b1;
      check_state($sformatf("stop round %0d", round));
    end
    check_written();

    wait_idle();
    for (int i = 0; i < 256; i++) begin
      if (f_open[i]) fail($sformatf("forward to pointer %0d never written", i));
    end
    if (got_cnt_fwd != fwd_writes + tags_dropped) fail($sformatf("forward count %0d, forwards written %0d", got_cnt_fwd, fwd_writes));
    if (!fwd_idle) fail("o_fwd_idle low at the end");
    $display("forwards written: %0d, tags dropped at a stop: %0d", fwd_writes, tags_dropped);
    if (errors == 0) begin
      $display("PASS: tb_undo_wr");
      $finish;
    end else begin
      $display("FAIL: tb_undo_wr, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
