// =============================================================================
// fj_restore_leaf.sv : leaf reader and line job source
// =============================================================================

module fj_restore_leaf
  import fj_cpr_pkg::*;
  import fj_restore_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t       i_cfg,
    input logic       i_start_trie,
    input logic       i_start_base,
    input logic       i_stop,
    input chain_ent_t i_entry,
    input arena_map_t i_map,
    input logic       i_base_area,

    // Leaves from the interior walk
    input  logic      i_leaf_valid,
    output logic      o_leaf_ready,
    input  leaf_req_t i_leaf,

    // MRAM reads
    output logic   o_ar_valid,
    input  logic   i_ar_ready,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r,

    // Line jobs
    output logic      o_job_valid,
    input  logic      i_job_ready,
    output line_job_t o_job,

    output logic o_bad,
    output logic o_busy,
    output logic o_init_done
);

  localparam logic [7:0] LEAF_LEN = 8'(LEAF_SECTORS - 1);
  localparam logic [LBUF_W:0] BUFS_FULL = (LBUF_W + 1)'(LEAF_BUFS);
  localparam logic [4:0] LAST_SECTOR = 5'(LEAF_SECTORS - 1);
  localparam int unsigned LEAF_PAIR_W = $bits(leaf_pair_t);

  typedef enum logic [1:0] {
    E_IDLE,
    E_EXAM,
    E_BASE
  } emit_state_e;

  // Sector words of the buffer being emitted, read ahead of the examination
  localparam int unsigned SECQ_DEPTH = 4;
  localparam int unsigned SECQ_CNT_W = $clog2(SECQ_DEPTH + 1);

  typedef struct packed {
    logic       ecc_double;
    leaf_pair_t pair;
  } sec_word_t;

  function automatic logic resp_bad(logic [1:0] resp);
    return (resp == AXI_SLVERR) || (resp == AXI_DECERR);
  endfunction

  // ---------------------------------------------------------------------------
  // Leaf buffers
  // ---------------------------------------------------------------------------
  lbuf_t                  alloc_ptr_r;
  lbuf_t                  recv_ptr_r;
  lbuf_t                  cons_ptr_r;
  logic   [     LBUF_W:0] used_r;
  logic   [LEAF_BUFS-1:0] bf_ready_r;
  logic   [LEAF_BUFS-1:0] bf_ok_r;
  page_t                  bf_page_r   [LEAF_BUFS];
  node_t                  bf_leaf_r   [LEAF_BUFS];
  logic   [          4:0] out_r;
  logic                   buf_alloc;
  logic                   buf_release;

  // ---------------------------------------------------------------------------
  // Leaf reads, header first then the body under one IID
  // ---------------------------------------------------------------------------
  logic                   ar_valid_r;
  mem_a_t                 ar_r;
  logic                   body_pend_r;
  logic                   ar_free;
  logic                   ar_fire;
  logic                   r_done;
  logic                   issue_run_r;
  logic                   run_r;

  assign ar_free = !ar_valid_r || i_ar_ready;
  assign ar_fire = ar_valid_r && i_ar_ready;
  assign r_done = i_r_valid && i_r.last;
  assign buf_alloc = issue_run_r && !i_stop && i_leaf_valid && !body_pend_r && ar_free &&
      (used_r != BUFS_FULL);
  assign o_leaf_ready = buf_alloc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r  <= 1'b0;
      body_pend_r <= 1'b0;
      out_r       <= '0;
      issue_run_r <= 1'b0;
      run_r       <= 1'b0;
    end else begin
      if (i_start_trie) issue_run_r <= 1'b1;
      else if (i_stop || i_start_base) issue_run_r <= 1'b0;

      // A stopped run stays closed, so buffers left by it never emit a job
      // once the stop is released
      if (i_start_trie || i_start_base) run_r <= 1'b1;
      else if (i_stop) run_r <= 1'b0;

      if (ar_fire && !r_done) out_r <= out_r + 1'b1;
      else if (!ar_fire && r_done) out_r <= out_r - 1'b1;

      if (buf_alloc) begin
        ar_valid_r  <= 1'b1;
        body_pend_r <= 1'b1;
      end else if (body_pend_r && ar_fire) begin
        ar_valid_r  <= 1'b1;
        body_pend_r <= 1'b0;
      end else if (ar_fire) begin
        ar_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_alloc) begin
      ar_r.id                <= IID_LEAF;
      ar_r.len               <= '0;
      ar_r.addr              <= PA_W'(i_map.leaf_hdr_base + ma_t'({i_leaf.leaf, 4'd0}));
      bf_page_r[alloc_ptr_r] <= i_leaf.page;
      bf_leaf_r[alloc_ptr_r] <= i_leaf.leaf;
    end else if (body_pend_r && ar_fire) begin
      ar_r.len  <= LEAF_LEN;
      ar_r.addr <= PA_W'(i_map.leaf_base + ma_t'({bf_leaf_r[alloc_ptr_r-1'b1], 9'd0}));
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;

  // ---------------------------------------------------------------------------
  // Leaf data
  // ---------------------------------------------------------------------------
  logic             hdr_in_r;
  logic       [4:0] beat_r;
  logic             err_r;
  crc_t             crc_r;
  node_hdr_t        hdr_r;
  leaf_sec_t        r_sec;
  leaf_pair_t       r_pair;
  logic             ram_wr_en;
  logic             body_last;

  assign r_sec = leaf_sec_t'(i_r.data);
  assign r_pair = {r_sec.odd.ptr, r_sec.odd.valid, r_sec.even.ptr, r_sec.even.valid};
  assign ram_wr_en = i_r_valid && hdr_in_r;
  assign body_last = ram_wr_en && (beat_r == LAST_SECTOR);

  // Check stage, one cycle after the last body beat
  logic      chk_valid_r;
  lbuf_t     chk_buf_r;
  crc_t      chk_crc_r;
  node_hdr_t chk_hdr_r;
  logic      chk_err_r;
  crc_t      chk_crc_final;
  crc_t      chk_crc_hdr;
  crc_t      crc_next;
  logic      chk_in_region;
  logic      chk_ok;
  page_t     chk_page;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_in_r    <= 1'b0;
      beat_r      <= '0;
      err_r       <= 1'b0;
      crc_r       <= CRC_INIT;
      recv_ptr_r  <= '0;
      chk_valid_r <= 1'b0;
    end else begin
      chk_valid_r <= body_last;
      if (i_start_trie || i_start_base) recv_ptr_r <= '0;
      if (i_r_valid) begin
        if (!hdr_in_r) begin
          hdr_in_r <= 1'b1;
          err_r    <= resp_bad(i_r.resp);
          crc_r    <= CRC_INIT;
          beat_r   <= '0;
        end else begin
          beat_r <= beat_r + 1'b1;
          crc_r  <= crc_next;
          if (resp_bad(i_r.resp)) err_r <= 1'b1;
          if (beat_r == LAST_SECTOR) begin
            hdr_in_r   <= 1'b0;
            recv_ptr_r <= recv_ptr_r + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid && !hdr_in_r) hdr_r <= node_hdr_t'(i_r.data);
    if (body_last) begin
      chk_buf_r <= recv_ptr_r;
      chk_crc_r <= crc_next;
      chk_hdr_r <= hdr_r;
      chk_err_r <= err_r || resp_bad(i_r.resp);
    end
  end

  // A leaf outside every protected region is refused, so a restore never
  // writes DRAM outside the regions
  assign chk_page = bf_page_r[chk_buf_r];

  fj_restore_crc u_body_crc (
      .i_crc (crc_r),
      .i_data(i_r.data),
      .o_crc (crc_next)
  );

  fj_restore_crc u_hdr_crc (
      .i_crc (chk_crc_r),
      .i_data({32'd0, chk_hdr_r[95:0]}),
      .o_crc (chk_crc_hdr)
  );

  assign chk_crc_final = chk_crc_hdr ^ CRC_XOROUT;

  region_t [NUM_REGIONS-1:0] regions;

  assign regions = i_cfg.region;

  always_comb begin
    chk_in_region = 1'b0;
    for (int unsigned k = 0; k < NUM_REGIONS; k++) begin
      if ((regions[k].pages != '0) && (chk_page >= regions[k].base) &&
          ({1'b0, chk_page} < ({1'b0, regions[k].base} + {1'b0, regions[k].pages})))
        chk_in_region = 1'b1;
    end
  end

  assign chk_ok = !chk_err_r && (chk_crc_final == chk_hdr_r.crc) && (chk_hdr_r.level == LVL_LEAF) &&
      (chk_hdr_r.prefix == chk_page) && (chk_hdr_r.node == bf_leaf_r[chk_buf_r]) &&
      (chk_hdr_r.gen >= i_entry.first_gen) && (chk_hdr_r.gen <= i_entry.last_gen) && chk_in_region;

  // ---------------------------------------------------------------------------
  // Leaf entry RAM
  // ---------------------------------------------------------------------------
  // The read word is registered after the macro and decoded from there. The
  // sectors of a buffer are read as a stream two cycles ahead into a small
  // queue, which the examination takes one sector a cycle.
  logic                    ram_rd_en;
  logic       [LBUF_W+4:0] ram_rd_addr;
  leaf_pair_t              ram_rdata;
  logic                    ram_double;

  /* verilator lint_off PINCONNECTEMPTY */
  fj_ram_1r1w #(
      .DATA_W (LEAF_PAIR_W),
      .DEPTH  (LEAF_BUFS * LEAF_SECTORS),
      .OUT_REG(1'b1)
  ) u_leaf_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (ram_wr_en),
      .i_wr_addr     ({recv_ptr_r, beat_r}),
      .i_wdata       (r_pair),
      .i_rd_en       (ram_rd_en),
      .i_rd_addr     (ram_rd_addr),
      .o_rdata       (ram_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (ram_double),
      .o_init_done   (o_init_done),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Buffer accounting
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      cons_ptr_r  <= '0;
      used_r      <= '0;
      bf_ready_r  <= '0;
      bf_ok_r     <= '0;
    end else begin
      if (i_start_trie || i_start_base) begin
        alloc_ptr_r <= '0;
        cons_ptr_r  <= '0;
        used_r      <= '0;
        bf_ready_r  <= '0;
      end else begin
        if (buf_alloc) alloc_ptr_r <= alloc_ptr_r + 1'b1;
        if (buf_release) cons_ptr_r <= cons_ptr_r + 1'b1;
        if (buf_alloc && !buf_release) used_r <= used_r + 1'b1;
        else if (!buf_alloc && buf_release) used_r <= used_r - 1'b1;
        if (chk_valid_r) begin
          bf_ready_r[chk_buf_r] <= 1'b1;
          bf_ok_r[chk_buf_r]    <= chk_ok;
        end
        if (buf_release) bf_ready_r[cons_ptr_r] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job emission
  // ---------------------------------------------------------------------------
  emit_state_e                  em_state_r;
  logic        [           4:0] em_sec_r;
  logic                         em_even_done_r;
  logic                         bad_r;
  logic                         job_valid_r;
  line_job_t                    job_r;
  logic                         job_free;
  logic                         cons_ready;
  logic                         even_pend;
  logic                         odd_pend;
  logic                         pick_odd;
  mptr_t                        pick_ptr;
  logic                         pick_bad;
  logic                         emit;
  logic                         sec_done;

  // Base sweep
  logic        [           2:0] bs_region_r;
  page_t                        bs_page_r;
  logic        [      PAGE_W:0] bs_end_r;
  logic        [           5:0] bs_idx_r;
  logic                         bs_open_r;
  ma_t                          bs_data_r;
  ma_t                          bs_tag_r;
  region_t                      bs_region;
  logic                         bs_emit;

  // Sector read stream and queue
  logic                         rd_on_r;
  logic        [           4:0] rd_sec_r;
  logic        [           1:0] rd_pipe_r;
  logic                         secq_clear;
  logic                         secq_valid;
  sec_word_t                    secq_head;
  logic        [SECQ_CNT_W-1:0] secq_count;
  logic                         stream_start;

  assign job_free = !job_valid_r || i_job_ready;
  assign cons_ready = run_r && (used_r != '0) && bf_ready_r[cons_ptr_r];
  assign stream_start = (em_state_r == E_IDLE) && cons_ready && bf_ok_r[cons_ptr_r] &&
      !i_start_trie && !i_start_base && !i_stop;

  assign ram_rd_en = rd_on_r && !i_stop &&
      ((SECQ_CNT_W + 1)'(secq_count) + (SECQ_CNT_W + 1)'(rd_pipe_r[0]) +
       (SECQ_CNT_W + 1)'(rd_pipe_r[1]) < (SECQ_CNT_W + 1)'(SECQ_DEPTH));
  assign ram_rd_addr = {cons_ptr_r, rd_sec_r};

  assign even_pend = secq_valid && secq_head.pair.even_valid && !em_even_done_r;
  assign odd_pend = secq_valid && secq_head.pair.odd_valid;
  assign pick_odd = !even_pend;
  assign pick_ptr = pick_odd ? secq_head.pair.odd_ptr : secq_head.pair.even_ptr;
  assign pick_bad   = secq_valid && (secq_head.ecc_double ||
      ((even_pend || odd_pend) && ((pick_ptr == '0) || (pick_ptr >= i_cfg.mram_pool_lines))));

  // One job a cycle; a sector with both lines valid takes two
  assign emit = (em_state_r == E_EXAM) && !pick_bad && (even_pend || odd_pend) && job_free &&
      !i_stop;
  assign sec_done = (em_state_r == E_EXAM) && secq_valid && !pick_bad && !i_stop &&
      (!(even_pend || odd_pend) || (emit && (pick_odd || !odd_pend)));
  assign buf_release = ((em_state_r == E_IDLE) && cons_ready && !i_stop && !bf_ok_r[cons_ptr_r]) ||
      (sec_done && (em_sec_r == LAST_SECTOR));

  // A stop, a start or a bad sector drops the words still on the way
  assign secq_clear = i_stop || i_start_trie || i_start_base || ((em_state_r == E_EXAM) && pick_bad);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || secq_clear) begin
      rd_on_r   <= 1'b0;
      rd_sec_r  <= '0;
      rd_pipe_r <= '0;
    end else begin
      rd_pipe_r <= {rd_pipe_r[0], ram_rd_en};
      if (stream_start) begin
        rd_on_r  <= 1'b1;
        rd_sec_r <= '0;
      end else if (ram_rd_en) begin
        rd_sec_r <= rd_sec_r + 1'b1;
        if (rd_sec_r == LAST_SECTOR) rd_on_r <= 1'b0;
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(sec_word_t)),
      .DEPTH(SECQ_DEPTH)
  ) u_secq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !secq_clear),
      .i_valid(rd_pipe_r[1]),
      .o_ready(),
      .i_data ({ram_double, ram_rdata}),
      .o_valid(secq_valid),
      .i_ready(sec_done),
      .o_data (secq_head),
      .o_count(secq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign bs_region = regions[bs_region_r[1:0]];
  assign bs_emit   = (em_state_r == E_BASE) && bs_open_r && job_free && !i_stop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      em_state_r     <= E_IDLE;
      em_sec_r       <= '0;
      em_even_done_r <= 1'b0;
      bad_r          <= 1'b0;
      job_valid_r    <= 1'b0;
      bs_open_r      <= 1'b0;
      bs_region_r    <= '0;
    end else begin
      if (emit || bs_emit) job_valid_r <= 1'b1;
      else if (i_job_ready || i_stop) job_valid_r <= 1'b0;

      if (i_start_trie) begin
        em_state_r <= E_IDLE;
        bad_r      <= 1'b0;
      end else if (i_start_base) begin
        em_state_r  <= E_BASE;
        bad_r       <= 1'b0;
        bs_region_r <= '0;
        bs_open_r   <= 1'b0;
      end else if (i_stop) begin
        em_state_r <= E_IDLE;
        bs_open_r  <= 1'b0;
      end else begin
        case (em_state_r)
          E_IDLE: begin
            if (cons_ready && !bf_ok_r[cons_ptr_r]) bad_r <= 1'b1;
            else if (cons_ready) begin
              em_sec_r       <= '0;
              em_even_done_r <= 1'b0;
              em_state_r     <= E_EXAM;
            end
          end

          E_EXAM: begin
            if (pick_bad) begin
              bad_r      <= 1'b1;
              em_state_r <= E_IDLE;
            end else if (sec_done) begin
              em_even_done_r <= 1'b0;
              em_sec_r       <= em_sec_r + 1'b1;
              if (em_sec_r == LAST_SECTOR) em_state_r <= E_IDLE;
            end else if (emit) begin
              em_even_done_r <= 1'b1;
            end
          end

          // Protected lines in order, regions 0 to 3
          E_BASE: begin
            if (!bs_open_r) begin
              if (bs_region_r == 3'(NUM_REGIONS)) em_state_r <= E_IDLE;
              else if (bs_region.pages == '0) bs_region_r <= bs_region_r + 1'b1;
              else begin
                bs_open_r <= 1'b1;
                bs_page_r <= bs_region.base;
                bs_end_r  <= {1'b0, bs_region.base} + {1'b0, bs_region.pages};
                bs_idx_r  <= '0;
              end
            end else if (bs_emit) begin
              bs_idx_r <= bs_idx_r + 1'b1;
              if (bs_idx_r == '1) begin
                bs_page_r <= bs_page_r + 1'b1;
                if (({1'b0, bs_page_r} + 1'b1) == bs_end_r) begin
                  bs_open_r   <= 1'b0;
                  bs_region_r <= bs_region_r + 1'b1;
                end
              end
            end
          end

          default: em_state_r <= E_IDLE;
        endcase
      end
    end
  end

  // Base areas: P lines of 64 bytes each, and P tags of 16 bytes after the
  // tags of the pool
  logic [PAGE_W+1:0] protected_pages;
  ma_t               base_data;
  ma_t               base_tag;

  always_comb begin
    protected_pages = '0;
    for (int unsigned k = 0; k < NUM_REGIONS; k++) begin
      protected_pages = protected_pages + (PAGE_W + 2)'(regions[k].pages);
    end
  end

  assign base_data = i_cfg.mram_base_image + (i_base_area ? ma_t'({protected_pages, 12'd0}) : '0);
  assign base_tag  = i_cfg.mram_tag_base + ma_t'({i_cfg.mram_pool_lines, 4'd0}) +
      (i_base_area ? ma_t'({protected_pages, 10'd0}) : '0);

  always_ff @(posedge i_clk) begin
    if (i_start_base) begin
      bs_data_r <= base_data;
      bs_tag_r  <= base_tag;
    end else if (bs_emit) begin
      bs_data_r <= bs_data_r + ma_t'(LINE_BYTES);
      bs_tag_r  <= bs_tag_r + ma_t'(MTAG_BYTES);
    end

    if (emit) begin
      job_r.line      <= {bf_page_r[cons_ptr_r], em_sec_r, pick_odd};
      job_r.ptr       <= pick_ptr;
      job_r.data_addr <= i_cfg.mram_pool_base + ma_t'({pick_ptr, 6'd0});
      job_r.tag_addr  <= i_cfg.mram_tag_base + ma_t'({pick_ptr, 4'd0});
    end else if (bs_emit) begin
      job_r.line      <= {bs_page_r, bs_idx_r};
      job_r.ptr       <= '0;
      job_r.data_addr <= bs_data_r;
      job_r.tag_addr  <= bs_tag_r;
    end
  end

  assign o_job_valid = job_valid_r;
  assign o_job = job_r;
  assign o_bad = bad_r;
  // Held buffers are dropped under a stop, and the next start frees them
  assign o_busy = (out_r != '0) || ar_valid_r || chk_valid_r || rd_on_r || (rd_pipe_r != '0) ||
      (run_r && !i_stop && ((used_r != '0) || job_valid_r || (em_state_r != E_IDLE)));

  // Fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_cfg, i_entry, i_map, i_r.id, hdr_r, chk_hdr_r.rsvd, chk_hdr_r.rsvd0,
      chk_hdr_r.rsvd1, chk_hdr_r.node, r_sec.crc, r_sec.odd.rsvd, r_sec.odd.stamp,
      r_sec.odd.folded, r_sec.even.rsvd, r_sec.even.stamp, r_sec.even.folded};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar
  )))
  else $error("fj_restore_leaf: AR changed while stalled");

  a_job_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_job_valid && !i_job_ready && !i_stop) |=> (o_job_valid && $stable(
      o_job
  )))
  else $error("fj_restore_leaf: job changed while stalled");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> (out_r != '0))
  else $error("fj_restore_leaf: leaf data with no read open");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (i_r.last == (!hdr_in_r || (beat_r == LAST_SECTOR))))
  else $error("fj_restore_leaf: leaf burst length mismatch");

  a_buf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_alloc |-> (used_r != BUFS_FULL))
  else $error("fj_restore_leaf: leaf buffer taken with none free");

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_release |-> (used_r != '0))
  else $error("fj_restore_leaf: leaf buffer released with none held");

  a_secq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pipe_r[1] |-> (secq_count != SECQ_CNT_W'(SECQ_DEPTH)))
  else $error("fj_restore_leaf: sector word with no queue room");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_start_trie || i_start_base) |-> ((out_r == '0) && !ar_valid_r))
  else $error("fj_restore_leaf: start while busy");
`endif

endmodule
