// =============================================================================
// fj_undo_early.sv : early old-line reads, buffered per entry
// =============================================================================

module fj_undo_early
  import fj_cpr_pkg::*;
#(
    parameter  int unsigned BUFFERS = 8,
    localparam int unsigned BUF_W   = $clog2(BUFFERS),
    localparam int unsigned ENTS    = WR_ENTRIES + HINT_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Filter misses, line hazards and trie releases
    input logic                i_miss_valid,
    input dec_req_t            i_miss,
    input logic     [ENTS-1:0] i_line_free,
    input logic                i_drop_valid,
    input ent_t                i_drop_ent,

    // Writer side
    input  logic               i_take_valid,
    input  ent_t               i_take_ent,
    input  logic   [BUF_W-1:0] i_take_buf,
    input  logic               i_skip_valid,
    input  ent_t               i_skip_ent,
    output logic               o_r_valid,
    output mem_r_t             o_r,

    // DRAM read client
    output logic   o_dram_ar_valid,
    input  logic   i_dram_ar_ready,
    output mem_a_t o_dram_ar,
    input  logic   i_dram_r_valid,
    input  mem_r_t i_dram_r,

    // Errors on discarded data
    output logic  o_discard_valid,
    input  logic  i_discard_ready,
    output line_t o_discard_line,

    output logic [ENTS-1:0] o_read_open,
    output logic            o_idle
);

  localparam int unsigned ENT_W = $clog2(ENTS);
  localparam int unsigned ADDR_W = $clog2(ENTS * LINE_BEATS);
  localparam logic [1:0] LAST_BEAT = 2'(LINE_BEATS - 1);
  localparam logic [7:0] LINE_LEN = 8'(LINE_BEATS - 1);

  typedef logic [ENTS-1:0] ent_vec_t;

  function automatic ent_vec_t ent_bit(input logic valid, input ent_t ent);
    ent_vec_t v;
    v = '0;
    if (valid) v[ent] = 1'b1;
    return v;
  endfunction

  function automatic ent_vec_t lowest(input ent_vec_t v);
    return v & (~v + 1'b1);
  endfunction

  function automatic logic [ENT_W-1:0] index_of(input ent_vec_t v);
    logic [ENT_W-1:0] idx;
    idx = '0;
    for (int e = 0; e < ENTS; e++) begin
      if (v[e]) idx = idx | ENT_W'(e);
    end
    return idx;
  endfunction

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  // pend: miss seen, read not issued. read: read issued, beats outstanding.
  // stale: the outstanding read belongs to a dropped miss. done: line held.
  ent_vec_t             pend_r;
  ent_vec_t             read_r;
  ent_vec_t             stale_r;
  ent_vec_t             done_r;
  ent_vec_t             err_r;
  ent_vec_t             read_err_r;
  ent_vec_t             take_r;
  ent_vec_t             event_r;
  line_t                line_r     [ENTS];
  line_t                read_line_r[ENTS];
  logic     [BUF_W-1:0] take_buf_r [ENTS];
  logic     [      1:0] beat_r     [ENTS];
  logic                 init_done;

  logic                 miss_take;
  ent_vec_t             miss_hit;
  ent_vec_t             drop_hit;
  ent_vec_t             take_hit;

  // A mark carries entry 0 and line 0, and must leave every entry as it is
  assign miss_take = i_miss_valid && (i_miss.kind != DEC_MARK);
  assign miss_hit  = ent_bit(miss_take, i_miss.ent);
  assign drop_hit  = ent_bit(i_drop_valid, i_drop_ent) | ent_bit(i_skip_valid, i_skip_ent);
  assign take_hit  = ent_bit(i_take_valid, i_take_ent);

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  // A read waits for the B response of every older write on its line, and
  // for any dropped read of the same entry, whose beats share its ID. It
  // also waits while an error of that entry is being reported, because the
  // report takes the line of the read.
  ent_vec_t             issue_req;
  ent_vec_t             issue_grant;
  logic     [ENT_W-1:0] issue_idx;
  logic                 ar_load;
  ent_vec_t             issue_hit;
  logic                 ar_valid_r;
  mem_a_t               ar_r;

  assign issue_req = pend_r & i_line_free & ~read_r & ~drop_hit & ~event_r;
  assign ar_load   = init_done && (issue_req != '0) && (!ar_valid_r || i_dram_ar_ready);
  assign issue_hit = ar_load ? issue_grant : '0;

  fj_rr_arb #(
      .N(ENTS)
  ) u_issue_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (issue_req),
      .i_take     (ar_load),
      .o_grant    (issue_grant),
      .o_grant_idx(issue_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (i_dram_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_r.addr <= {line_r[issue_idx], 6'd0};
      ar_r.len  <= LINE_LEN;
      ar_r.id   <= iid_t'(issue_idx);
    end
  end

  assign o_dram_ar_valid = ar_valid_r;
  assign o_dram_ar       = ar_r;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic                 r_valid_r;
  mem_r_t               r_r;
  logic     [ENT_W-1:0] r_ent;
  logic     [      1:0] r_beat;
  logic                 r_err;
  ent_vec_t             r_end;
  ent_vec_t             r_fail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r_valid_r <= 1'b0;
    else r_valid_r <= i_dram_r_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_dram_r_valid) r_r <= i_dram_r;
  end

  assign r_ent  = r_r.id[ENT_W-1:0];
  assign r_beat = beat_r[r_ent];
  assign r_err  = (r_r.resp != AXI_OKAY) && (r_r.resp != AXI_EXOKAY);
  assign r_end  = ent_bit(r_valid_r && (r_beat == LAST_BEAT), r_ent);

  // Error over the whole line, this beat included
  always_comb begin
    r_fail = read_err_r;
    if (r_valid_r && r_err) r_fail[r_ent] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTS; e++) begin
      if (issue_hit[e]) begin
        beat_r[e]      <= '0;
        read_line_r[e] <= line_r[e];
      end
    end
    if (r_valid_r) beat_r[r_ent] <= r_beat + 2'd1;
    if (miss_take) line_r[i_miss.ent] <= i_miss.line;
    if (i_take_valid) take_buf_r[i_take_ent] <= i_take_buf;
  end

  // ---------------------------------------------------------------------------
  // Stream to the writer
  // ---------------------------------------------------------------------------
  ent_vec_t             send_req;
  ent_vec_t             send_pick;
  logic                 send_start;
  logic                 send_busy_r;
  logic     [ENT_W-1:0] send_ent_r;
  logic     [      1:0] send_beat_r;
  logic                 send_err_r;
  logic     [BUF_W-1:0] send_buf_r;
  logic                 out_valid_r;
  logic                 out_last_r;
  logic                 out_err_r;
  logic     [BUF_W-1:0] out_buf_r;
  beat_t                ram_rdata;
  logic                 ram_double;

  assign send_req   = take_r & done_r;
  assign send_pick  = lowest(send_req);
  assign send_start = (send_req != '0) && (!send_busy_r || send_beat_r == LAST_BEAT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_busy_r <= 1'b0;
      send_beat_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= send_busy_r;
      if (send_start) begin
        send_busy_r <= 1'b1;
        send_beat_r <= '0;
      end else if (send_busy_r) begin
        send_beat_r <= send_beat_r + 2'd1;
        if (send_beat_r == LAST_BEAT) send_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_start) begin
      send_ent_r <= index_of(send_pick);
      send_err_r <= (send_pick & err_r) != '0;
      send_buf_r <= take_buf_r[index_of(send_pick)];
    end
    out_last_r <= send_beat_r == LAST_BEAT;
    out_err_r  <= send_err_r;
    out_buf_r  <= send_buf_r;
  end

  // An uncorrectable buffer error counts as an error on the read, so the
  // record is never written from bad data.
  assign o_r_valid = out_valid_r;
  always_comb begin
    o_r      = '0;
    o_r.id   = iid_t'(out_buf_r);
    o_r.data = ram_rdata;
    o_r.resp = (out_err_r || ram_double) ? AXI_SLVERR : AXI_OKAY;
    o_r.last = out_last_r;
  end

  // ---------------------------------------------------------------------------
  // Line buffer
  // ---------------------------------------------------------------------------
  /* verilator lint_off PINCONNECTEMPTY */
  fj_ram_1r1w #(
      .DATA_W(DATA_W),
      .DEPTH (ENTS * LINE_BEATS)
  ) u_buf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (r_valid_r),
      .i_wr_addr     (ADDR_W'({r_ent, r_beat})),
      .i_wdata       (r_r.data),
      .i_rd_en       (send_busy_r),
      .i_rd_addr     (ADDR_W'({send_ent_r, send_beat_r})),
      .o_rdata       (ram_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (ram_double),
      .o_init_done   (init_done),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  ent_vec_t send_hit;
  ent_vec_t event_pick;
  ent_vec_t discard;

  assign send_hit = send_start ? send_pick : '0;
  assign event_pick = lowest(event_r);

  // Data with an error is discarded when a drop meets a held line, or when
  // the last beat of a dropped read arrives.
  assign discard = (drop_hit & done_r & err_r) | (drop_hit & r_end & ~stale_r & r_fail) |
      (r_end & stale_r & r_fail);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r     <= '0;
      read_r     <= '0;
      stale_r    <= '0;
      done_r     <= '0;
      err_r      <= '0;
      read_err_r <= '0;
      take_r     <= '0;
      event_r    <= '0;
    end else begin
      pend_r     <= (pend_r & ~issue_hit & ~drop_hit) | miss_hit;
      read_r     <= (read_r & ~r_end) | issue_hit;
      stale_r    <= (stale_r & ~r_end) | (drop_hit & ((read_r & ~r_end) | issue_hit));
      done_r     <= (done_r & ~drop_hit & ~send_hit) | (r_end & ~stale_r & ~drop_hit);
      err_r      <= (err_r & ~r_end) | (r_end & r_fail);
      read_err_r <= r_fail & ~r_end & ~issue_hit;
      take_r     <= (take_r & ~send_hit) | take_hit;
      event_r    <= (event_r & ~(i_discard_ready ? event_pick : '0)) | discard;
    end
  end

  assign o_read_open = read_r;
  assign o_discard_valid = event_r != '0;
  assign o_discard_line = read_line_r[index_of(event_pick)];

  assign o_idle = (pend_r == '0) && (read_r == '0) && (done_r == '0) && (take_r == '0) &&
      (event_r == '0) && !send_busy_r && !out_valid_r && !ar_valid_r;

  // Fields of the miss that this unit does not need
  logic unused_fields;

  assign unused_fields = ^{i_miss.epoch, r_r.last, r_r.id};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_miss_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((miss_hit & (pend_r | done_r | take_r | (read_r & ~stale_r))) == '0))
  else $error("fj_undo_early: miss for an entry that still holds a miss");

  a_take_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((take_hit & ~(pend_r | (read_r & ~stale_r) | done_r)) == '0) && ((take_hit & take_r) == '0))
  else $error("fj_undo_early: take for an entry with no read");

  a_drop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((drop_hit & take_r) == '0) && ((drop_hit & ~(pend_r | (read_r & ~stale_r) | done_r)) == '0))
  else $error("fj_undo_early: drop for an entry with no read or one already taken");

  a_one_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_drop_valid && i_skip_valid && i_drop_ent == i_skip_ent))
  else $error("fj_undo_early: two drops of one entry");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !r_valid_r || read_r[r_ent])
  else $error("fj_undo_early: read data for an entry not reading");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !r_valid_r || (r_r.last == (r_beat == LAST_BEAT)))
  else $error("fj_undo_early: read burst length mismatch");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dram_ar_valid && !i_dram_ar_ready) |=> (o_dram_ar_valid && $stable(
      o_dram_ar
  )))
  else $error("fj_undo_early: DRAM AR changed while stalled");

  a_issue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((issue_hit & ~i_line_free) == '0))
  else $error("fj_undo_early: read issued before the older writes on its line finished");
`endif

endmodule
