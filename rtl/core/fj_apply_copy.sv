// =============================================================================
// fj_apply_copy.sv : base apply line copy pipeline
// =============================================================================

module fj_apply_copy
  import fj_cpr_pkg::*;
  import fj_apply_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_start,
    input ma_t   i_src_data_base,
    input ma_t   i_src_tag_base,
    input ma_t   i_dst_data_base,
    input ma_t   i_dst_tag_base,
    input ma_t   i_pool_base,
    input ma_t   i_tag_base,
    input mptr_t i_pool_lines,
    input logic  i_base_valid,

    // Page descriptors and leaf entries
    input  logic                        i_desc_valid,
    output logic                        o_desc_ready,
    input  page_desc_t                  i_desc,
    output logic                        o_leaf_release,
    output logic                        o_leaf_rd_en,
    output logic       [LEAF_BUF_W+4:0] o_leaf_rd_addr,
    input  leaf_pair_t                  i_leaf_rdata,
    input  logic                        i_leaf_rd_double,

    // MRAM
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

    // Bad source lines
    output logic      o_fold_valid,
    input  logic      i_fold_ready,
    output fold_req_t o_fold,
    output logic      o_lost,
    output line_t     o_lost_line,

    output logic o_done,
    output logic o_mram_err,
    output logic o_init_done
);

  localparam int unsigned B_OUT_W = 7;
  localparam logic [B_OUT_W-1:0] B_OUT_MAX = '1;
  localparam logic [SLOT_W:0] SLOTS_FULL = (SLOT_W + 1)'(COPY_SLOTS);
  localparam logic [7:0] LINE_LEN = 8'(LINE_BEATS - 1);
  localparam int unsigned W_FIFO_DEPTH = 4;

  typedef enum logic [2:0] {
    SQ_IDLE,
    SQ_READ,
    SQ_ENTRY,
    SQ_DECIDE,
    SQ_TAG
  } seq_state_e;

  function automatic iid_t line_iid(slot_idx_t slot, logic tag);
    line_iid_t low;
    low = {slot, tag};
    return {1'b0, low};
  endfunction

  function automatic logic resp_bad(logic [1:0] resp);
    return (resp == AXI_SLVERR) || (resp == AXI_DECERR);
  endfunction

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  logic       [COPY_SLOTS-1:0] sl_bad_r;
  logic       [COPY_SLOTS-1:0] sl_tag_in_r;
  logic       [COPY_SLOTS-1:0] sl_rerr_r;
  logic       [           2:0] sl_beats_r    [COPY_SLOTS];
  line_t                       sl_line_r     [COPY_SLOTS];
  mptr_t                       sl_ptr_r      [COPY_SLOTS];
  crc_t                        sl_crc_r      [COPY_SLOTS];
  mtag_t                       sl_tag_r      [COPY_SLOTS];
  logic       [    SLOT_W-1:0] alloc_ptr_r;
  logic       [    SLOT_W-1:0] chk_ptr_r;
  logic       [    SLOT_W-1:0] free_ptr_r;
  logic       [      SLOT_W:0] n_alloc_r;
  logic       [      SLOT_W:0] n_unchecked_r;
  logic                        slot_alloc;
  logic                        slot_check;
  logic                        slot_free;

  // ---------------------------------------------------------------------------
  // Line sequencer
  // ---------------------------------------------------------------------------
  seq_state_e                  seq_r;
  logic       [           5:0] idx_r;
  ma_t                         src_data_r;
  ma_t                         src_tag_r;
  ma_t                         tag_addr_r;
  logic                        sweep_done_r;
  logic                        ar_valid_r;
  mem_a_t                      ar_r;
  logic                        ar_free;
  line_t                       seq_line;
  logic                        ent_valid;
  mptr_t                       ent_ptr;
  logic                        use_pool;
  logic                        use_base;
  logic                        line_step;
  logic                        desc_end;

  assign ar_free   = !ar_valid_r || i_ar_ready;
  assign seq_line  = {i_desc.page, idx_r};
  assign desc_end  = i_desc.kind == PAGE_END;
  assign ent_valid = idx_r[0] ? i_leaf_rdata.odd_valid : i_leaf_rdata.even_valid;
  assign ent_ptr   = idx_r[0] ? i_leaf_rdata.odd_ptr : i_leaf_rdata.even_ptr;

  // A valid entry with a pointer outside the pool is a bad source line
  always_comb begin
    use_pool = 1'b0;
    use_base = 1'b0;
    if (i_desc.kind == PAGE_LEAF && !i_leaf_rd_double) begin
      use_pool = ent_valid && (ent_ptr != '0) && (ent_ptr < i_pool_lines);
      use_base = !ent_valid && i_base_valid;
    end else if (i_desc.kind == PAGE_ABSENT) begin
      use_base = i_base_valid;
    end
  end

  // One leaf word holds the entries of an even and an odd line, so only the
  // even line reads it. The walker's RAM registers its read word, so the entry
  // is decided two cycles after the read.
  assign o_leaf_rd_en = (seq_r == SQ_READ) && i_desc_valid && (i_desc.kind == PAGE_LEAF) &&
      !idx_r[0];
  assign o_leaf_rd_addr = {i_desc.leaf, idx_r[5:1]};

  assign slot_alloc = (seq_r == SQ_DECIDE) && (n_alloc_r != SLOTS_FULL) && ar_free;
  assign line_step = (slot_alloc && !use_pool && !use_base) || ((seq_r == SQ_TAG) && ar_free);
  assign o_desc_ready = ((seq_r == SQ_READ) && i_desc_valid && desc_end) ||
      (line_step && idx_r == '1);
  assign o_leaf_release = line_step && (idx_r == '1) && (i_desc.kind == PAGE_LEAF);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r        <= SQ_IDLE;
      idx_r        <= '0;
      sweep_done_r <= 1'b0;
      ar_valid_r   <= 1'b0;
    end else begin
      if (slot_alloc && (use_pool || use_base)) ar_valid_r <= 1'b1;
      else if ((seq_r == SQ_TAG) && ar_free) ar_valid_r <= 1'b1;
      else if (i_ar_ready) ar_valid_r <= 1'b0;

      if (i_start) begin
        seq_r        <= SQ_READ;
        idx_r        <= '0;
        sweep_done_r <= 1'b0;
      end else begin
        case (seq_r)
          SQ_READ: begin
            if (i_desc_valid && desc_end) begin
              sweep_done_r <= 1'b1;
              seq_r        <= SQ_IDLE;
            end else if (o_leaf_rd_en) begin
              seq_r <= SQ_ENTRY;
            end else if (i_desc_valid) begin
              seq_r <= SQ_DECIDE;
            end
          end
          SQ_ENTRY: seq_r <= SQ_DECIDE;
          SQ_DECIDE: begin
            if (slot_alloc && (use_pool || use_base)) seq_r <= SQ_TAG;
            else if (slot_alloc) seq_r <= SQ_READ;
          end
          SQ_TAG: begin
            if (ar_free) seq_r <= SQ_READ;
          end
          default:  ;
        endcase
        if (line_step) idx_r <= idx_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      src_data_r <= i_src_data_base;
      src_tag_r  <= i_src_tag_base;
    end else if (line_step) begin
      src_data_r <= src_data_r + ma_t'(LINE_BYTES);
      src_tag_r  <= src_tag_r + ma_t'(MTAG_BYTES);
    end

    if (slot_alloc && (use_pool || use_base)) begin
      ar_r.addr  <= PA_W'(use_pool ? ma_t'(i_pool_base + ma_t'({ent_ptr, 6'd0})) : src_data_r);
      ar_r.len   <= LINE_LEN;
      ar_r.id    <= line_iid(alloc_ptr_r, 1'b0);
      tag_addr_r <= use_pool ? i_tag_base + ma_t'({ent_ptr, 4'd0}) : src_tag_r;
    end else if ((seq_r == SQ_TAG) && ar_free) begin
      ar_r.addr <= PA_W'(tag_addr_r);
      ar_r.len  <= '0;
      ar_r.id   <= line_iid(alloc_ptr_r - 1'b1, 1'b1);
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;

  // ---------------------------------------------------------------------------
  // Read data into the slots
  // ---------------------------------------------------------------------------
  logic [SLOT_W-1:0] r_slot;
  logic              r_tag;
  logic              r_err;
  logic              buf_wr_en;
  logic [SLOT_W+1:0] buf_wr_addr;
  logic              mram_err_r;

  assign r_slot = i_r.id[SLOT_W:1];
  assign r_tag = i_r.id[0];
  assign r_err = i_r_valid && resp_bad(i_r.resp);
  assign buf_wr_en = i_r_valid && !r_tag;
  assign buf_wr_addr = {r_slot, sl_beats_r[r_slot][1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sl_bad_r    <= '0;
      sl_tag_in_r <= '0;
      sl_rerr_r   <= '0;
      for (int unsigned s = 0; s < COPY_SLOTS; s++) sl_beats_r[s] <= '0;
    end else begin
      if (slot_alloc) begin
        sl_bad_r[alloc_ptr_r]    <= !use_pool && !use_base;
        sl_tag_in_r[alloc_ptr_r] <= 1'b0;
        sl_rerr_r[alloc_ptr_r]   <= 1'b0;
        sl_beats_r[alloc_ptr_r]  <= '0;
      end
      if (i_r_valid) begin
        if (r_err) sl_rerr_r[r_slot] <= 1'b1;
        if (r_tag) sl_tag_in_r[r_slot] <= 1'b1;
        else sl_beats_r[r_slot] <= sl_beats_r[r_slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_alloc) begin
      sl_line_r[alloc_ptr_r] <= seq_line;
      sl_ptr_r[alloc_ptr_r]  <= use_pool ? ent_ptr : '0;
      sl_crc_r[alloc_ptr_r]  <= CRC_INIT;
    end
    if (i_r_valid && r_tag) sl_tag_r[r_slot] <= mtag_t'(i_r.data);
    if (buf_wr_en) sl_crc_r[r_slot] <= crc32c_beat(sl_crc_r[r_slot], i_r.data);
  end

  // ---------------------------------------------------------------------------
  // Slot pointers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r   <= '0;
      chk_ptr_r     <= '0;
      free_ptr_r    <= '0;
      n_alloc_r     <= '0;
      n_unchecked_r <= '0;
    end else begin
      if (slot_alloc) alloc_ptr_r <= alloc_ptr_r + 1'b1;
      if (slot_check) chk_ptr_r <= chk_ptr_r + 1'b1;
      if (slot_free) free_ptr_r <= free_ptr_r + 1'b1;
      if (slot_alloc && !slot_free) n_alloc_r <= n_alloc_r + 1'b1;
      else if (!slot_alloc && slot_free) n_alloc_r <= n_alloc_r - 1'b1;
      if (slot_alloc && !slot_check) n_unchecked_r <= n_unchecked_r + 1'b1;
      else if (!slot_alloc && slot_check) n_unchecked_r <= n_unchecked_r - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag check, in line order
  // ---------------------------------------------------------------------------
  logic  chk_ready;
  mtag_t chk_tag;
  crc_t  chk_crc;
  logic  chk_good;
  mtag_t new_tag;
  crc_t  new_crc;
  line_t chk_line;
  logic  job_take;
  logic  fold_free;
  logic  efold_req;
  logic  job_valid_r;
  logic  job_finish;

  assign chk_line = sl_line_r[chk_ptr_r];
  assign chk_tag = sl_tag_r[chk_ptr_r];
  assign chk_ready = (n_unchecked_r != '0) && (sl_bad_r[chk_ptr_r] ||
      (sl_beats_r[chk_ptr_r] == 3'd4 && sl_tag_in_r[chk_ptr_r]));
  assign chk_crc = crc32c_beat(sl_crc_r[chk_ptr_r], {32'd0, chk_tag[95:0]}) ^ CRC_XOROUT;
  assign chk_good = !sl_bad_r[chk_ptr_r] && !sl_rerr_r[chk_ptr_r] && (chk_crc == chk_tag.crc) &&
      (chk_tag.line == chk_line) && (chk_tag.ptr == sl_ptr_r[chk_ptr_r]);

  always_comb begin
    new_tag = '0;
    new_tag.line = chk_line;
    new_crc = crc32c_beat(sl_crc_r[chk_ptr_r], {32'd0, new_tag[95:0]}) ^ CRC_XOROUT;
    new_tag.crc = new_crc;
  end

  // A bad line is written as zeros with a zero tag, which fails every check,
  // so the destination never keeps an older image of the line.
  assign job_take = chk_ready && (!job_valid_r || job_finish) &&
      (chk_good || (fold_free && !efold_req));
  assign slot_check = job_take;

  // ---------------------------------------------------------------------------
  // Write stage: data burst then tag burst per line
  // ---------------------------------------------------------------------------
  logic   [ SLOT_W-1:0] job_slot_r;
  logic                 job_zero_r;
  mtag_t                job_tag_r;
  line_t                job_line_r;
  logic   [        1:0] job_aw_r;
  logic   [        2:0] job_w_r;
  ma_t                  dst_data_r;
  ma_t                  dst_tag_r;
  logic                 aw_valid_r;
  mem_a_t               aw_r;
  logic   [B_OUT_W-1:0] b_out_r;
  logic                 aw_load;
  logic                 aw_fire;
  logic                 b_err;

  // Buffer reads and W queue
  logic                 buf_rd_en;
  logic   [ SLOT_W+1:0] buf_rd_addr;
  beat_t                buf_rdata;
  logic                 buf_double;
  logic                 buf_init_done;
  logic                 rd_pend_r;
  logic                 rd_pend_first_r;
  logic                 rd_pend_last_r;
  logic                 rd_out_r;
  logic                 rd_out_first_r;
  logic                 rd_out_last_r;
  logic                 line_ecc_r;
  logic                 wq_push;
  mem_w_t               wq_in;
  logic   [        2:0] wq_count;
  logic                 wq_valid;
  logic                 dir_pend_r;
  logic                 dir_tag_r;
  line_t                dir_line_r;
  mem_w_t               dir_r;
  logic                 dir_out_r;
  mem_w_t               dir_out_word_r;
  logic                 tag_ecc;
  logic                 w_credit;
  logic                 w_step;
  logic                 zero_step;
  logic                 tag_step;
  logic                 efold_r;
  line_t                efold_line_r;

  assign aw_fire = aw_valid_r && i_aw_ready;
  assign aw_load = job_valid_r && (job_aw_r != 2'd2) && (!aw_valid_r || i_aw_ready) &&
      (b_out_r != B_OUT_MAX);
  // A job ends with its last step, so the next one starts in the following cycle
  assign job_finish = job_valid_r && ((job_w_r == 3'd5) || tag_step) &&
      ((job_aw_r == 2'd2) || (job_aw_r == 2'd1 && aw_load));

  // Every W beat enters the queue two cycles after its step, from the buffer,
  // whose RAM registers its read word, or from the direct registers, so a
  // step can issue every cycle. The ECC flag of the last data beat is known
  // one cycle after the tag step, so the tag CRC is spoiled and the fold is
  // raised as the tag beat moves to its second stage.
  assign w_credit = (32'(wq_count) + 32'(rd_pend_r) + 32'(rd_out_r) + 32'(dir_pend_r) +
      32'(dir_out_r)) < W_FIFO_DEPTH;
  assign tag_ecc = dir_pend_r && dir_tag_r && (line_ecc_r || (rd_out_r && buf_double));
  assign tag_step = job_valid_r && (job_w_r == 3'd4) && w_credit && !efold_r;
  assign zero_step = job_valid_r && (job_w_r < 3'd4) && job_zero_r && w_credit;
  assign buf_rd_en = job_valid_r && (job_w_r < 3'd4) && !job_zero_r && w_credit;
  assign buf_rd_addr = {job_slot_r, job_w_r[1:0]};
  assign w_step = buf_rd_en || zero_step || tag_step;

  always_ff @(posedge i_clk) begin
    if (zero_step) begin
      dir_r.data <= '0;
      dir_r.strb <= '1;
      dir_r.last <= (job_w_r == 3'd3);
      dir_tag_r  <= 1'b0;
    end else if (tag_step) begin
      dir_r.data <= job_tag_r;
      dir_r.strb <= '1;
      dir_r.last <= 1'b1;
      dir_tag_r  <= !job_zero_r;
      dir_line_r <= job_line_r;
    end
    if (dir_pend_r) begin
      dir_out_word_r <= dir_r;
      if (tag_ecc) dir_out_word_r.data[127:96] <= ~dir_r.data[127:96];
    end
  end

  // ECC flags of the data beats of the line in the buffer pipeline
  always_ff @(posedge i_clk) begin
    if (rd_out_r) line_ecc_r <= (line_ecc_r && !rd_out_first_r) || buf_double;
  end

  always_comb begin
    wq_in = dir_out_word_r;
    if (rd_out_r) begin
      wq_in.data = buf_rdata;
      wq_in.strb = '1;
      wq_in.last = rd_out_last_r;
    end
  end

  assign wq_push = rd_out_r || dir_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r     <= 1'b0;
      job_aw_r        <= '0;
      job_w_r         <= '0;
      aw_valid_r      <= 1'b0;
      rd_pend_r       <= 1'b0;
      rd_pend_first_r <= 1'b0;
      rd_pend_last_r  <= 1'b0;
      rd_out_r        <= 1'b0;
      rd_out_first_r  <= 1'b0;
      rd_out_last_r   <= 1'b0;
      dir_pend_r      <= 1'b0;
      dir_out_r       <= 1'b0;
      b_out_r         <= '0;
      mram_err_r      <= 1'b0;
    end else begin
      rd_pend_r       <= buf_rd_en;
      rd_pend_first_r <= buf_rd_en && (job_w_r == 3'd0);
      rd_pend_last_r  <= buf_rd_en && (job_w_r == 3'd3);
      rd_out_r        <= rd_pend_r;
      rd_out_first_r  <= rd_pend_first_r;
      rd_out_last_r   <= rd_pend_last_r;
      dir_pend_r      <= zero_step || tag_step;
      dir_out_r       <= dir_pend_r;

      if (aw_load) aw_valid_r <= 1'b1;
      else if (i_aw_ready) aw_valid_r <= 1'b0;

      if (aw_fire && !i_b_valid) b_out_r <= b_out_r + 1'b1;
      else if (!aw_fire && i_b_valid) b_out_r <= b_out_r - 1'b1;

      // A read error response only fails its line
      if (i_start) mram_err_r <= 1'b0;
      else if (b_err) mram_err_r <= 1'b1;

      if (job_take) begin
        job_valid_r <= 1'b1;
        job_aw_r    <= '0;
        job_w_r     <= '0;
      end else begin
        if (job_finish) job_valid_r <= 1'b0;
        if (aw_load) job_aw_r <= job_aw_r + 1'b1;
        if (w_step) job_w_r <= job_w_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      job_slot_r <= chk_ptr_r;
      job_zero_r <= !chk_good;
      job_tag_r  <= chk_good ? new_tag : '0;
      job_line_r <= chk_line;
    end
    if (i_start) begin
      dst_data_r <= i_dst_data_base;
      dst_tag_r  <= i_dst_tag_base;
    end else if (job_finish) begin
      dst_data_r <= dst_data_r + ma_t'(LINE_BYTES);
      dst_tag_r  <= dst_tag_r + ma_t'(MTAG_BYTES);
    end
    if (aw_load) begin
      aw_r.addr <= PA_W'((job_aw_r == 2'd0) ? dst_data_r : dst_tag_r);
      aw_r.len  <= (job_aw_r == 2'd0) ? LINE_LEN : 8'd0;
      aw_r.id   <= line_iid(job_slot_r, job_aw_r[0]);
    end
  end

  assign slot_free = job_finish;
  assign b_err = i_b_valid && resp_bad(i_b.resp);
  assign o_aw_valid = aw_valid_r;
  assign o_aw = aw_r;

  /* verilator lint_off PINCONNECTEMPTY */
  fj_ram_1r1w #(
      .DATA_W (DATA_W),
      .DEPTH  (COPY_SLOTS * LINE_BEATS),
      .OUT_REG(1'b1)
  ) u_line_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (buf_wr_en),
      .i_wr_addr     (buf_wr_addr),
      .i_wdata       (i_r.data),
      .i_rd_en       (buf_rd_en),
      .i_rd_addr     (buf_rd_addr),
      .o_rdata       (buf_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (buf_double),
      .o_init_done   (buf_init_done),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );

  fj_fifo #(
      .WIDTH($bits(mem_w_t)),
      .DEPTH(W_FIFO_DEPTH)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wq_push),
      .o_ready(),
      .i_data (wq_in),
      .o_valid(wq_valid),
      .i_ready(i_w_ready),
      .o_data (o_w),
      .o_count(wq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_w_valid   = wq_valid;
  assign o_init_done = buf_init_done;

  // ---------------------------------------------------------------------------
  // Folds of bad source lines
  // ---------------------------------------------------------------------------
  logic      fold_valid_r;
  fold_req_t fold_r;
  logic      fold_load;
  line_t     fold_line;

  // A fold for a buffer ECC error waits here until the fold register is
  // free, and it goes ahead of the folds of lines that failed their check.
  // No further tag step is taken meanwhile.
  assign fold_free = !fold_valid_r || i_fold_ready;
  assign efold_req = tag_ecc || efold_r;
  assign fold_load = (efold_req && fold_free) || (job_take && !chk_good);
  assign fold_line = !efold_req ? chk_line : efold_r ? efold_line_r : dir_line_r;

  always_ff @(posedge i_clk) begin
    if (tag_ecc) efold_line_r <= dir_line_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_valid_r <= 1'b0;
      efold_r      <= 1'b0;
      o_lost       <= 1'b0;
    end else begin
      o_lost  <= fold_load;
      efold_r <= efold_req && !fold_free;
      if (fold_load) fold_valid_r <= 1'b1;
      else if (i_fold_ready) fold_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fold_load) begin
      fold_r.page   <= line_page(fold_line);
      fold_r.sector <= fold_line[5:1];
      fold_r.mask   <= fold_line[0] ? 2'b10 : 2'b01;
      o_lost_line   <= fold_line;
    end
  end

  assign o_fold_valid = fold_valid_r;
  assign o_fold = fold_r;

  assign o_done = sweep_done_r && (seq_r == SQ_IDLE) && (n_alloc_r == '0) && !job_valid_r &&
      !rd_pend_r && !rd_out_r && !dir_pend_r && !dir_out_r && !wq_valid && !aw_valid_r &&
      (b_out_r == '0) && !fold_valid_r && !efold_r && !ar_valid_r;
  assign o_mram_err = mram_err_r;

  // Inputs and fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_r.last, i_b.id, chk_tag.rsvd, chk_tag.rsvd0};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar
  )))
  else $error("fj_apply_copy: AR changed while stalled");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_aw_valid && !i_aw_ready) |=> (o_aw_valid && $stable(
      o_aw
  )))
  else $error("fj_apply_copy: AW changed while stalled");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_w_valid && !i_w_ready) |=> (o_w_valid && $stable(
      o_w
  )))
  else $error("fj_apply_copy: W changed while stalled");

  a_fold_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fold_valid && !i_fold_ready) |=> (o_fold_valid && $stable(
      o_fold
  )))
  else $error("fj_apply_copy: fold changed while stalled");

  a_r_slot_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (!sl_bad_r[r_slot] &&
      (r_tag ? !sl_tag_in_r[r_slot] : (sl_beats_r[r_slot] < 3'd4))))
  else $error("fj_apply_copy: read data for a slot that expects none");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_r_valid && !r_tag) |-> (i_r.last == (sl_beats_r[r_slot] == 3'd3)))
  else $error("fj_apply_copy: line burst length mismatch");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> (b_out_r != '0))
  else $error("fj_apply_copy: write response with nothing outstanding");

  a_w_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wq_push |-> (wq_count < 3'(W_FIFO_DEPTH)))
  else $error("fj_apply_copy: W queue overflow");

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_out_r && dir_out_r))
  else $error("fj_apply_copy: two W pushes in one cycle");

  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) n_unchecked_r <= n_alloc_r)
  else $error("fj_apply_copy: slot checked before it was allocated");
`endif

endmodule
