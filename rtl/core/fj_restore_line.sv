// =============================================================================
// fj_restore_line.sv : line read, tag check and DRAM write pipeline
// =============================================================================

module fj_restore_line
  import fj_cpr_pkg::*;
  import fj_restore_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,
    input logic i_write,
    input logic i_stop,

    // Line jobs
    input  logic      i_job_valid,
    output logic      o_job_ready,
    input  line_job_t i_job,

    // MRAM reads
    output logic   o_ar_valid,
    input  logic   i_ar_ready,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r,

    // DRAM writes
    output logic   o_aw_valid,
    input  logic   i_aw_ready,
    output mem_a_t o_aw,
    output logic   o_w_valid,
    input  logic   i_w_ready,
    output mem_w_t o_w,
    input  logic   i_b_valid,
    input  mem_b_t i_b,

    output logic  o_bad,
    output line_t o_bad_line,
    output logic  o_dram_err,
    output line_t o_dram_err_line,
    output logic  o_line_done,
    output logic  o_busy,
    output logic  o_init_done
);

  localparam logic [LSLOT_W:0] SLOTS_FULL = (LSLOT_W + 1)'(LINE_SLOTS);
  localparam logic [7:0] LINE_LEN = 8'(LINE_BEATS - 1);
  localparam int unsigned W_FIFO_DEPTH = 4;

  function automatic logic resp_bad(logic [1:0] resp);
    return (resp == AXI_SLVERR) || (resp == AXI_DECERR);
  endfunction

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  logic   [LINE_SLOTS-1:0] sl_done_r;
  logic   [LINE_SLOTS-1:0] sl_ok_r;
  logic   [LINE_SLOTS-1:0] sl_err_r;
  logic   [           2:0] sl_beats_r    [LINE_SLOTS];
  line_t                   sl_line_r     [LINE_SLOTS];
  mptr_t                   sl_ptr_r      [LINE_SLOTS];
  crc_t                    sl_crc_r      [LINE_SLOTS];
  lslot_t                  alloc_ptr_r;
  lslot_t                  chk_ptr_r;
  logic   [     LSLOT_W:0] n_alloc_r;
  logic   [     LSLOT_W:0] n_unchecked_r;
  logic                    slot_alloc;
  logic                    slot_check;
  logic                    slot_free;

  // ---------------------------------------------------------------------------
  // Reads: the line, then its tag under the same IID
  // ---------------------------------------------------------------------------
  logic                    ar_valid_r;
  mem_a_t                  ar_r;
  logic                    tag_pend_r;
  ma_t                     tag_addr_r;
  logic                    ar_free;

  assign ar_free = !ar_valid_r || i_ar_ready;
  assign slot_alloc = i_job_valid && !i_stop && !tag_pend_r && ar_free && (n_alloc_r != SLOTS_FULL);
  assign o_job_ready = slot_alloc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      tag_pend_r <= 1'b0;
    end else begin
      if (slot_alloc) begin
        ar_valid_r <= 1'b1;
        tag_pend_r <= 1'b1;
      end else if (tag_pend_r && ar_free) begin
        ar_valid_r <= 1'b1;
        tag_pend_r <= 1'b0;
      end else if (i_ar_ready) begin
        ar_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_alloc) begin
      ar_r.addr  <= PA_W'(i_job.data_addr);
      ar_r.len   <= LINE_LEN;
      ar_r.id    <= iid_t'(alloc_ptr_r);
      tag_addr_r <= i_job.tag_addr;
    end else if (tag_pend_r && ar_free) begin
      ar_r.addr <= PA_W'(tag_addr_r);
      ar_r.len  <= '0;
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;

  // ---------------------------------------------------------------------------
  // Read data and tag check
  // ---------------------------------------------------------------------------
  lslot_t r_slot;
  logic   r_tag;
  mtag_t  r_mtag;
  crc_t   r_crc;
  crc_t   r_tag_crc;
  crc_t   r_tag_step;
  crc_t   r_data_crc;
  logic   r_tag_ok;
  logic   buf_wr_en;

  assign r_slot = lslot_t'(i_r.id);
  assign r_tag  = (sl_beats_r[r_slot] == 3'd4);
  assign r_mtag = mtag_t'(i_r.data);
  assign r_crc  = sl_crc_r[r_slot];

  fj_restore_crc u_data_crc (
      .i_crc (r_crc),
      .i_data(i_r.data),
      .o_crc (r_data_crc)
  );

  fj_restore_crc u_tag_crc (
      .i_crc (r_crc),
      .i_data({32'd0, i_r.data[95:0]}),
      .o_crc (r_tag_step)
  );

  assign r_tag_crc = r_tag_step ^ CRC_XOROUT;
  assign r_tag_ok  = (r_tag_crc == r_mtag.crc) && (r_mtag.line == sl_line_r[r_slot]) &&
      (r_mtag.ptr == sl_ptr_r[r_slot]) && !sl_err_r[r_slot] && !resp_bad(
      i_r.resp
  );
  assign buf_wr_en = i_r_valid && !r_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sl_done_r <= '0;
      sl_ok_r   <= '0;
      sl_err_r  <= '0;
      for (int unsigned s = 0; s < LINE_SLOTS; s++) sl_beats_r[s] <= '0;
    end else begin
      if (slot_alloc) begin
        sl_done_r[alloc_ptr_r]  <= 1'b0;
        sl_err_r[alloc_ptr_r]   <= 1'b0;
        sl_beats_r[alloc_ptr_r] <= '0;
      end
      if (i_r_valid) begin
        if (r_tag) begin
          sl_done_r[r_slot] <= 1'b1;
          sl_ok_r[r_slot]   <= r_tag_ok;
        end else begin
          sl_beats_r[r_slot] <= sl_beats_r[r_slot] + 1'b1;
          if (resp_bad(i_r.resp)) sl_err_r[r_slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_alloc) begin
      sl_line_r[alloc_ptr_r] <= i_job.line;
      sl_ptr_r[alloc_ptr_r]  <= i_job.ptr;
      sl_crc_r[alloc_ptr_r]  <= CRC_INIT;
    end
    if (buf_wr_en) sl_crc_r[r_slot] <= r_data_crc;
  end

  // ---------------------------------------------------------------------------
  // Slot pointers, checked and freed in order
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r   <= '0;
      chk_ptr_r     <= '0;
      n_alloc_r     <= '0;
      n_unchecked_r <= '0;
    end else begin
      if (slot_alloc) alloc_ptr_r <= alloc_ptr_r + 1'b1;
      if (slot_check) chk_ptr_r <= chk_ptr_r + 1'b1;
      if (slot_alloc && !slot_free) n_alloc_r <= n_alloc_r + 1'b1;
      else if (!slot_alloc && slot_free) n_alloc_r <= n_alloc_r - 1'b1;
      if (slot_alloc && !slot_check) n_unchecked_r <= n_unchecked_r + 1'b1;
      else if (!slot_alloc && slot_check) n_unchecked_r <= n_unchecked_r - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Check stage
  // ---------------------------------------------------------------------------
  logic                chk_ready;
  logic                chk_good;
  logic                chk_write;
  logic                wj_valid_r;
  lslot_t              wj_slot_r;
  logic                wj_aw_r;
  logic   [       2:0] wj_beat_r;
  logic                wj_finish;
  logic                bad_r;
  line_t               bad_line_r;

  // DRAM write tags
  logic   [ DTAGS-1:0] dt_busy_r;
  line_t               dt_line_r  [DTAGS];
  logic   [DTAG_W-1:0] dt_ptr_r;
  logic                dt_free;

  assign chk_ready = (n_unchecked_r != '0) && sl_done_r[chk_ptr_r];
  assign chk_good = sl_ok_r[chk_ptr_r];
  assign dt_free = !dt_busy_r[dt_ptr_r];

  // A line checked under a stop is dropped, so a stopped pass writes nothing more
  assign chk_write = chk_ready && chk_good && i_write && !i_stop;
  // Slots are freed in order and one a cycle, so a line that is not written
  // waits for the write ahead of it
  assign slot_check = chk_ready &&
      (chk_write ? ((!wj_valid_r || wj_finish) && dt_free) : !wj_valid_r);
  assign slot_free = (slot_check && !chk_write) || wj_finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r <= 1'b0;
    end else if (i_clear) begin
      bad_r <= 1'b0;
    end else if (slot_check && !chk_good && !i_stop) begin
      bad_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_check && !chk_good && !bad_r) bad_line_r <= sl_line_r[chk_ptr_r];
  end

  // ---------------------------------------------------------------------------
  // DRAM write stage: AW, then four W beats from the line RAM
  // ---------------------------------------------------------------------------
  logic                 aw_valid_r;
  mem_a_t               aw_r;
  logic                 aw_fire;
  logic                 buf_rd_en;
  logic   [LSLOT_W+1:0] buf_rd_addr;
  beat_t                buf_rdata;
  logic                 buf_double;
  logic                 rd_pend_r;
  logic                 rd_pend_last_r;
  logic                 rd_word_r;
  logic                 rd_word_last_r;
  logic                 wq_valid;
  mem_w_t               wq_in;
  mem_w_t               wq_out;
  logic   [        2:0] wq_count;
  logic                 w_credit;
  logic   [   DTAG_W:0] aw_open_r;
  logic                 w_fire;
  logic                 w_last_fire;
  logic                 ecc_r;

  assign aw_fire = aw_valid_r && i_aw_ready;
  assign w_credit = (32'(wq_count) + 32'(rd_pend_r) + 32'(rd_word_r)) < W_FIFO_DEPTH;
  assign buf_rd_en = wj_valid_r && (wj_beat_r != 3'd4) && w_credit;
  assign buf_rd_addr = {wj_slot_r, wj_beat_r[1:0]};
  assign wj_finish   = wj_valid_r && (wj_aw_r || aw_fire) &&
      ((wj_beat_r == 3'd4) || (buf_rd_en && (wj_beat_r == 3'd3)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wj_valid_r     <= 1'b0;
      wj_aw_r        <= 1'b0;
      wj_beat_r      <= '0;
      aw_valid_r     <= 1'b0;
      rd_pend_r      <= 1'b0;
      rd_pend_last_r <= 1'b0;
      rd_word_r      <= 1'b0;
      rd_word_last_r <= 1'b0;
      dt_busy_r      <= '0;
      dt_ptr_r       <= '0;
      aw_open_r      <= '0;
    end else begin
      rd_pend_r      <= buf_rd_en;
      rd_pend_last_r <= buf_rd_en && (wj_beat_r == 3'd3);
      rd_word_r      <= rd_pend_r;
      rd_word_last_r <= rd_pend_last_r;

      if (slot_check && chk_write) begin
        wj_valid_r <= 1'b1;
        wj_aw_r    <= 1'b0;
        wj_beat_r  <= '0;
        aw_valid_r <= 1'b1;
        dt_ptr_r   <= dt_ptr_r + 1'b1;
      end else begin
        if (wj_finish) wj_valid_r <= 1'b0;
        if (aw_fire) begin
          aw_valid_r <= 1'b0;
          wj_aw_r    <= 1'b1;
        end
        if (buf_rd_en) wj_beat_r <= wj_beat_r + 1'b1;
      end

      if (aw_fire && !w_last_fire) aw_open_r <= aw_open_r + 1'b1;
      else if (!aw_fire && w_last_fire) aw_open_r <= aw_open_r - 1'b1;

      for (int unsigned t = 0; t < DTAGS; t++) begin
        if (slot_check && chk_write && (dt_ptr_r == DTAG_W'(t))) dt_busy_r[t] <= 1'b1;
        else if (i_b_valid && (i_b.id[DTAG_W-1:0] == DTAG_W'(t))) dt_busy_r[t] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_check && chk_write) begin
      wj_slot_r           <= chk_ptr_r;
      aw_r.addr           <= {sl_line_r[chk_ptr_r], 6'd0};
      aw_r.len            <= LINE_LEN;
      aw_r.id             <= iid_t'(dt_ptr_r);
      dt_line_r[dt_ptr_r] <= sl_line_r[chk_ptr_r];
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw = aw_r;

  // The read word is registered after the macro and decoded from there, so
  // a beat enters the W queue two cycles after its read (rd_word_r)
  /* verilator lint_off PINCONNECTEMPTY */
  fj_ram_1r1w #(
      .DATA_W (DATA_W),
      .DEPTH  (LINE_SLOTS * LINE_BEATS),
      .OUT_REG(1'b1)
  ) u_line_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (buf_wr_en),
      .i_wr_addr     ({r_slot, sl_beats_r[r_slot][1:0]}),
      .i_wdata       (i_r.data),
      .i_rd_en       (buf_rd_en),
      .i_rd_addr     (buf_rd_addr),
      .o_rdata       (buf_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (buf_double),
      .o_init_done   (o_init_done),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A line RAM word with an uncorrectable error is sent with its strobes
  // low, so DRAM keeps its old contents, and the line is reported bad
  always_comb begin
    wq_in.data = buf_rdata;
    wq_in.strb = buf_double ? '0 : '1;
    wq_in.last = rd_word_last_r;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(mem_w_t)),
      .DEPTH(W_FIFO_DEPTH)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_word_r),
      .o_ready(),
      .i_data (wq_in),
      .o_valid(wq_valid),
      .i_ready(i_w_ready && (aw_open_r != '0)),
      .o_data (wq_out),
      .o_count(wq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // W beats of a burst leave only after its AW has been taken
  assign o_w_valid   = wq_valid && (aw_open_r != '0);
  assign o_w         = wq_out;
  assign w_fire      = o_w_valid && i_w_ready;
  assign w_last_fire = w_fire && wq_out.last;

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------
  logic  dram_err_r;
  line_t dram_err_line_r;
  logic  b_err;

  assign b_err = i_b_valid && resp_bad(i_b.resp);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dram_err_r  <= 1'b0;
      ecc_r       <= 1'b0;
      o_line_done <= 1'b0;
    end else begin
      o_line_done <= i_b_valid && !b_err;
      if (i_clear) begin
        dram_err_r <= 1'b0;
        ecc_r      <= 1'b0;
      end else begin
        if (b_err) dram_err_r <= 1'b1;
        if (rd_word_r && buf_double) ecc_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_err && !dram_err_r) dram_err_line_r <= dt_line_r[i_b.id[DTAG_W-1:0]];
  end

  assign o_bad = bad_r || ecc_r;
  assign o_bad_line = bad_line_r;
  assign o_dram_err = dram_err_r;
  assign o_dram_err_line = dram_err_line_r;
  assign o_busy = (n_alloc_r != '0) || ar_valid_r || tag_pend_r || wj_valid_r || wq_valid ||
      rd_pend_r || rd_word_r || (dt_busy_r != '0);

  // Fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_r.last, i_b.id, r_mtag.rsvd, r_mtag.rsvd0};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar
  )))
  else $error("fj_restore_line: AR changed while stalled");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_aw_valid && !i_aw_ready) |=> (o_aw_valid && $stable(
      o_aw
  )))
  else $error("fj_restore_line: AW changed while stalled");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_w_valid && !i_w_ready) |=> (o_w_valid && $stable(
      o_w
  )))
  else $error("fj_restore_line: W changed while stalled");

  a_r_slot_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (!sl_done_r[r_slot] && (n_alloc_r != '0)))
  else $error("fj_restore_line: read data for a slot that expects none");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (i_r.last == (sl_beats_r[r_slot] >= 3'd3)))
  else $error("fj_restore_line: line burst length mismatch");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> dt_busy_r[i_b.id[DTAG_W-1:0]])
  else $error("fj_restore_line: write response for a tag not in use");

  a_w_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_word_r |-> (wq_count < 3'(W_FIFO_DEPTH)))
  else $error("fj_restore_line: W queue overflow");

  a_dtag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_check && chk_write) |-> !dt_busy_r[dt_ptr_r])
  else $error("fj_restore_line: DRAM tag reused while open");

  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) n_unchecked_r <= n_alloc_r)
  else $error("fj_restore_line: slot checked before it was allocated");
`endif

endmodule
