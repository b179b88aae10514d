// =============================================================================
// fj_restore_sb.sv : superblock slot reader, checker and writer
// =============================================================================

module fj_restore_sb
  import fj_cpr_pkg::*;
  import fj_restore_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,

    // Reads of both slots
    input  logic       i_read,
    output logic       o_read_done,
    output sb_t  [1:0] o_sb,
    output logic [1:0] o_valid,
    output logic [1:0] o_match,

    // Ring line holding a free-list tail
    input  logic                  i_ring_read,
    input  fpos_t                 i_ring_pos,
    output logic                  o_ring_done,
    output mptr_t [RING_PTRS-1:0] o_ring_words,

    // One write
    input  logic i_write,
    input  logic i_write_slot,
    input  sb_t  i_write_sb,
    output logic o_write_done,
    output logic o_write_ok,
    output sb_t  o_written,

    // MRAM client
    output logic   o_ar_valid,
    input  logic   i_ar_ready,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r,
    output logic   o_aw_valid,
    input  logic   i_aw_ready,
    output mem_a_t o_aw,
    output logic   o_w_valid,
    input  logic   i_w_ready,
    output mem_w_t o_w,
    input  logic   i_b_valid,
    input  mem_b_t i_b,

    output logic o_busy
);

  localparam logic [3:0] LAST_BEAT = 4'(SB_BEATS - 1);
  localparam logic [3:0] LAST_PLACE = 4'(RING_PTRS - 1);
  localparam logic [1:0] RING_LAST_BEAT = 2'(LINE_BEATS - 1);

  typedef enum logic [3:0] {
    S_IDLE,
    S_AR0,
    S_AR1,
    S_RECV,
    S_CHECK,
    S_RING_AR,
    S_RING_RECV,
    S_RING_CHECK,
    S_CRC,
    S_CRC_END,
    S_AW,
    S_W
  } sb_state_e;

  function automatic logic resp_bad(logic [1:0] resp);
    return (resp == AXI_SLVERR) || (resp == AXI_DECERR);
  endfunction

  // ---------------------------------------------------------------------------
  // Field ranges
  // ---------------------------------------------------------------------------
  logic [23:0] leaf_cap_r;
  logic [30:0] ring_lines_r;
  logic [23:0] int_nodes_r;

  // A slot holds META_INT_NODES interior nodes of 1 KB, then 512-byte leaves.
  // The limits are registered, as the configuration is static during a
  // restore and the checks behind them fill the cycle.
  always_ff @(posedge i_clk) begin
    leaf_cap_r   <= 24'({i_cfg.meta_slot_pages, 3'd0} - {i_cfg.meta_int_nodes, 1'b0});
    ring_lines_r <= 31'({i_cfg.mram_ring_pages, 6'd0});
    int_nodes_r  <= i_cfg.meta_int_nodes;
  end

  function automatic logic fpos_ok(logic [30:0] pos, logic [30:0] lines);
    return (pos[3:0] <= LAST_PLACE) && (31'(pos[30:4]) < lines);
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  sb_state_e       state_r;
  logic      [4:0] beat_r;
  logic            rslot;
  crc_t            rcrc_r;
  logic      [1:0] rcrc_ok_r;
  logic      [1:0] rerr_r;
  sb_t       [1:0] img_r;
  beat_t           img_beat_r  [2*SB_BEATS];
  beat_t           r_clean;
  crc_t            r_crc_next;
  sb_t             wsb_r;
  logic            wslot_r;
  crc_t            wcrc_r;
  crc_t            w_crc_next;
  crc_t            r_crc_seed;
  crc_t            w_crc_seed;
  logic      [3:0] wbeat_r;
  beat_t           wcur;
  beat_t           wnext;
  logic      [3:0] wbeat_next;
  beat_t           crc_beat_r;
  beat_t           w_data_r;

  logic            ring_mode;
  logic            r_last_beat;

  assign ring_mode   = (state_r == S_RING_AR) || (state_r == S_RING_RECV);
  assign r_last_beat = ring_mode ? (beat_r[1:0] == RING_LAST_BEAT) : (beat_r[3:0] == LAST_BEAT);
  assign rslot       = beat_r[4];
  assign r_clean     = r_last_beat ? {32'd0, i_r.data[95:0]} : i_r.data;

  // Package names stay out of the port expressions, because Icarus takes a
  // wildcard-imported name there for an implicit net
  assign r_crc_seed  = (beat_r[3:0] == '0) ? CRC_INIT : rcrc_r;
  assign w_crc_seed  = ((state_r == S_CRC) && (wbeat_r == 4'd1)) ? CRC_INIT : wcrc_r;

  fj_restore_crc u_read_crc (
      .i_crc (r_crc_seed),
      .i_data(r_clean),
      .o_crc (r_crc_next)
  );

  // The write CRC runs one beat behind the image select, on a registered
  // beat, and the W beats leave from a register, because the image select
  // alone fills most of the cycle
  fj_restore_crc u_write_crc (
      .i_crc (w_crc_seed),
      .i_data(crc_beat_r),
      .o_crc (w_crc_next)
  );
  assign wcur = wsb_r[wbeat_r*DATA_W+:DATA_W];
  assign wbeat_next = wbeat_r + 1'b1;
  assign wnext = wsb_r[wbeat_next*DATA_W+:DATA_W];

  // Reserved bits zero, chain entries below the length and only those,
  // node counts inside a build slot, free-list positions inside the ring,
  // consolidation levels and their counts
  logic [1:0] fields_ok;
  logic [1:0] head_ok;
  logic [1:0] regions_ok;

  for (genvar s = 0; s < 2; s++) begin : g_fields
    sb_t                          img;
    chain_ent_t   [CHAIN_MAX-1:0] chain;
    level_count_t                 levels;
    logic         [          7:0] seconds;
    logic         [          7:0] minutes;
    logic                         order_ok;
    logic                         levels_ok;

    assign img     = img_r[s];
    assign chain   = img.chain;
    assign levels  = level_counts(chain, img.state.chain_len);
    // Beat 4 bits 39:32 and 47:40
    assign seconds = img.state.rsvd1[7:0];
    assign minutes = img.state.rsvd1[15:8];

    // Hours, then minutes, then seconds
    always_comb begin
      order_ok = 1'b1;
      for (int unsigned k = 1; k < CHAIN_MAX; k++) begin
        if (3'(k) < img.state.chain_len)
          order_ok = order_ok && (chain[k].level <= chain[k-1].level);
      end
    end

    // At most two hours and two minutes. A count is set exactly when its
    // level has a current entry, which is the newer of two entries, or a
    // single entry that has not yet been closed.
    assign levels_ok = order_ok && (levels.hours <= 3'd2) && (levels.minutes <= 3'd2) &&
        ((seconds == '0) || (levels.minutes != '0)) && ((levels.minutes != 3'd2) || (seconds != '0)) &&
        ((minutes == '0) || (levels.hours != '0)) && ((levels.hours != 3'd2) || (minutes != '0));

    assign head_ok[s] = (img.head.magic == SB_MAGIC) && (img.head.version == SB_VERSION);
    assign regions_ok[s] = ({img.region_hi, img.region_lo} == i_cfg.region);

    always_comb begin
      fields_ok[s] = (img.head.rsvd == '0) && (img.free.rsvd == '0) && (img.rsvd_r01 == '0) &&
          (img.rsvd_r23 == '0) && (img.state.rsvd0 == '0) && (img.state.rsvd1[95:16] == '0) &&
          levels_ok && (img.rsvd == '0) && (img.state.chain_len <= 3'(CHAIN_MAX)) &&
          (img.state.apply_mark ? (img.state.apply_idx < img.state.chain_len) :
                                  (img.state.apply_idx == '0)) &&
          fpos_ok(img.free.head[30:0], ring_lines_r) &&
          fpos_ok(img.free.tail[30:0], ring_lines_r) && fpos_ok(img.free.limit[30:0], ring_lines_r);
      for (int unsigned k = 0; k < CHAIN_MAX; k++) begin
        if (3'(k) < img.state.chain_len) begin
          fields_ok[s] = fields_ok[s] && chain[k].valid && (chain[k].level <= CKLVL_HOUR) &&
              (chain[k].rsvd0 == '0) && (chain[k].rsvd1 == '0) &&
              (chain[k].first_gen <= chain[k].last_gen) && (chain[k].ints != '0) &&
              (chain[k].ints <= int_nodes_r) && (chain[k].leaves <= leaf_cap_r);
        end else begin
          fields_ok[s] = fields_ok[s] && (chain[k] == '0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      beat_r       <= '0;
      wbeat_r      <= '0;
      o_read_done  <= 1'b0;
      o_ring_done  <= 1'b0;
      o_write_done <= 1'b0;
      o_write_ok   <= 1'b0;
      o_valid      <= '0;
      o_match      <= '0;
    end else begin
      o_read_done  <= 1'b0;
      o_ring_done  <= 1'b0;
      o_write_done <= 1'b0;

      case (state_r)
        S_IDLE: begin
          beat_r  <= '0;
          wbeat_r <= '0;
          if (i_read) state_r <= S_AR0;
          else if (i_ring_read) state_r <= S_RING_AR;
          else if (i_write) state_r <= S_CRC;
        end

        // Both slots under one IID, so the beats return slot 0 first
        S_AR0: if (i_ar_ready) state_r <= S_AR1;
        S_AR1: if (i_ar_ready) state_r <= S_RECV;

        S_RECV: if (i_r_valid && (beat_r == 5'd31)) state_r <= S_CHECK;

        S_CHECK: begin
          o_valid     <= rcrc_ok_r & ~rerr_r & head_ok & fields_ok;
          o_match     <= regions_ok;
          o_read_done <= 1'b1;
          state_r     <= S_IDLE;
        end

        S_RING_AR: if (i_ar_ready) state_r <= S_RING_RECV;

        S_RING_RECV: if (i_r_valid && r_last_beat) state_r <= S_RING_CHECK;

        S_RING_CHECK: begin
          o_ring_done <= 1'b1;
          state_r     <= S_IDLE;
        end

        // The CRC runs over the image before the burst is issued
        S_CRC: begin
          wbeat_r <= wbeat_r + 1'b1;
          if (wbeat_r == LAST_BEAT) state_r <= S_CRC_END;
        end

        S_CRC_END: state_r <= S_AW;

        S_AW: if (i_aw_ready) state_r <= S_W;

        S_W: begin
          if (i_w_ready) begin
            wbeat_r <= wbeat_r + 1'b1;
            if (wbeat_r == LAST_BEAT) state_r <= S_IDLE;
          end
        end

        default: state_r <= S_IDLE;
      endcase

      // Slot 0 data may arrive while the second AR waits
      if (i_r_valid) beat_r <= beat_r + 1'b1;

      if (i_b_valid) begin
        o_write_done <= 1'b1;
        o_write_ok   <= !resp_bad(i_b.resp);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot images
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (state_r == S_AR0) begin
      rerr_r    <= '0;
      rcrc_ok_r <= '0;
    end else if (i_r_valid) begin
      rcrc_r <= r_crc_next;
      if (!ring_mode) begin
        img_beat_r[beat_r] <= i_r.data;
        if (resp_bad(i_r.resp)) rerr_r[rslot] <= 1'b1;
        if (beat_r[3:0] == LAST_BEAT)
          rcrc_ok_r[rslot] <= ((r_crc_next ^ CRC_XOROUT) == i_r.data[127:96]);
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_img
    for (genvar b = 0; b < SB_BEATS; b++) begin : g_beat
      assign img_r[s][b*DATA_W+:DATA_W] = img_beat_r[s*SB_BEATS+b];
    end
  end

  assign o_sb = img_r;

  // ---------------------------------------------------------------------------
  // Tail ring line
  // ---------------------------------------------------------------------------
  // Only the places before the tail are kept, and none of a line that fails
  // its CRC, a word check or its read, because the allocator skips such a
  // line whole
  fpos_t                         ring_pos_r;
  beat_t                         ring_beat_r  [LINE_BEATS];
  logic                          ring_ok_r;
  logic                          ring_beat_ok;
  logic  [        RING_PTRS-1:0] ring_keep;
  logic  [LINE_BEATS*DATA_W-1:0] ring_line;

  // Words 0 to 14 hold a pointer below the pool size with bits 31:24 zero
  always_comb begin
    ring_beat_ok = !resp_bad(i_r.resp);
    for (int unsigned k = 0; k < 4; k++) begin
      if ((beat_r[1:0] != RING_LAST_BEAT) || (k != 3)) begin
        ring_beat_ok = ring_beat_ok && (r_clean[32*k+24+:8] == '0) &&
            (r_clean[32*k+:24] < i_cfg.mram_pool_lines);
      end
    end
    if (r_last_beat && ((r_crc_next ^ CRC_XOROUT) != i_r.data[127:96])) ring_beat_ok = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && !i_read && i_ring_read) begin
      ring_pos_r <= i_ring_pos;
      ring_ok_r  <= 1'b1;
    end else if (state_r == S_RING_RECV && i_r_valid) begin
      ring_beat_r[beat_r[1:0]] <= i_r.data;
      if (!ring_beat_ok) ring_ok_r <= 1'b0;
    end
  end

  for (genvar b = 0; b < LINE_BEATS; b++) begin : g_ring_beat
    assign ring_line[b*DATA_W+:DATA_W] = ring_beat_r[b];
  end

  always_comb begin
    for (int unsigned k = 0; k < RING_PTRS; k++) begin
      ring_keep[k]    = ring_ok_r && (4'(k) < ring_pos_r.slot);
      o_ring_words[k] = ring_keep[k] ? ring_line[32*k+:24] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Write image
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (state_r == S_IDLE && !i_read && i_write) begin
      wsb_r     <= i_write_sb;
      wsb_r.crc <= '0;
      wslot_r   <= i_write_slot;
    end else if (state_r == S_CRC_END) begin
      wsb_r.crc <= w_crc_next ^ CRC_XOROUT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_CRC) crc_beat_r <= wcur;
    if ((state_r == S_CRC) && (wbeat_r != '0)) wcrc_r <= w_crc_next;
    if (state_r == S_AW) w_data_r <= wcur;
    else if ((state_r == S_W) && i_w_ready) w_data_r <= wnext;
  end

  assign o_written = wsb_r;

  // ---------------------------------------------------------------------------
  // MRAM ports
  // ---------------------------------------------------------------------------
  // The write response is waited for by the caller, so o_busy covers it
  logic b_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_open_r <= 1'b0;
    else if (state_r == S_AW && i_aw_ready) b_open_r <= 1'b1;
    else if (i_b_valid) b_open_r <= 1'b0;
  end

  ma_t ring_addr;

  assign ring_addr = i_cfg.mram_ring_base + ma_t'({ring_pos_r.line, 6'd0});

  always_comb begin
    o_ar.addr = PA_W'((state_r == S_AR1) ? SB_ADDR1 : SB_ADDR0);
    o_ar.len  = 8'(SB_BEATS - 1);
    o_ar.id   = IID_SB;
    if (state_r == S_RING_AR) begin
      o_ar.addr = PA_W'(ring_addr);
      o_ar.len  = 8'(LINE_BEATS - 1);
    end
  end

  assign o_ar_valid = (state_r == S_AR0) || (state_r == S_AR1) || (state_r == S_RING_AR);

  assign o_aw_valid = (state_r == S_AW);
  assign o_aw.addr  = PA_W'(wslot_r ? SB_ADDR1 : SB_ADDR0);
  assign o_aw.len   = 8'(SB_BEATS - 1);
  assign o_aw.id    = IID_SB;

  assign o_w_valid  = (state_r == S_W);
  assign o_w.data   = w_data_r;
  assign o_w.strb   = '1;
  assign o_w.last   = (wbeat_r == LAST_BEAT);

  assign o_busy = (state_r != S_IDLE) || b_open_r;

  // Fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_cfg, i_b.id, i_r.id, i_r.last, img_r, ring_pos_r.lap, g_fields[0].img.crc,
      g_fields[1].img.crc, g_fields[0].levels.seconds, g_fields[1].levels.seconds};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_request_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_read || i_ring_read || i_write) |-> !o_busy)
  else $error("fj_restore_sb: request while busy");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> b_open_r)
  else $error("fj_restore_sb: write response with no write open");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (state_r == S_AR1 || state_r == S_RECV || state_r == S_RING_RECV))
  else $error("fj_restore_sb: read data with no read open");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> (i_r.last == r_last_beat))
  else $error("fj_restore_sb: read burst length mismatch");
`endif

endmodule
