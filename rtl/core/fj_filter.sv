// =============================================================================
// fj_filter.sv : first-write filter, 512 sets of 4 ways
// =============================================================================

module fj_filter
  import fj_cpr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decisions
    input  logic     i_dec_valid,
    output logic     o_dec_ready,
    input  dec_req_t i_dec,
    output logic     o_rel_valid,
    output ent_t     o_rel_ent,
    output logic     o_miss_valid,
    input  logic     i_miss_ready,
    output dec_req_t o_miss,

    // Fills and maintenance
    input  logic      i_fill_valid,
    input  flt_fill_t i_fill,
    input  logic      i_clear,
    output logic      o_busy,
    output logic      o_cnt_hit,

    // Scrub
    input  logic i_scrub_tick,
    output logic o_ecc_corr,
    output logic o_ecc_uncorr
);

  localparam int unsigned TAG_W = LINE_W - FLT_SET_W;
  localparam int unsigned ITAG_W = 8;
  localparam int unsigned WAY_W = $clog2(FLT_WAYS);
  localparam int unsigned MISS_DEPTH = 4;
  localparam int unsigned MISS_COUNT_W = $clog2(MISS_DEPTH + 1);

  typedef struct packed {
    logic              valid;
    logic [TAG_W-1:0]  tag;
    logic [ITAG_W-1:0] itag;
  } flt_ent_t;

  localparam int unsigned ENT_W = $bits(flt_ent_t);

  // ---------------------------------------------------------------------------
  // Way arrays
  // ---------------------------------------------------------------------------
  logic     [ FLT_WAYS-1:0]                ram_wr_en;
  logic     [ FLT_WAYS-1:0][FLT_SET_W-1:0] ram_wr_addr;
  flt_ent_t [ FLT_WAYS-1:0]                ram_wdata;
  logic                                    ram_rd_en;
  logic     [FLT_SET_W-1:0]                ram_rd_addr;
  logic     [ FLT_WAYS-1:0]                way_rd_en;
  logic     [ FLT_WAYS-1:0]                way_collide;
  flt_ent_t [ FLT_WAYS-1:0]                way_raw;
  logic     [ FLT_WAYS-1:0]                way_single;
  logic     [ FLT_WAYS-1:0]                way_double;
  flt_ent_t [ FLT_WAYS-1:0]                ram_raw;
  logic     [ FLT_WAYS-1:0]                ram_single;
  logic     [ FLT_WAYS-1:0]                ram_double;
  logic     [ FLT_WAYS-1:0]                ram_init_done;
  logic     [ FLT_WAYS-1:0]                ram_scrub_corr;
  logic     [ FLT_WAYS-1:0]                ram_scrub_uncorr;

  for (genvar w = 0; w < FLT_WAYS; w++) begin : g_way
    // Corrected data is not used, a way with any syndrome is a miss
    /* verilator lint_off PINCONNECTEMPTY */
    fj_ram_1r1w #(
        .DATA_W(ENT_W),
        .DEPTH (FLT_SETS)
    ) u_ram (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_wr_en       (ram_wr_en[w]),
        .i_wr_addr     (ram_wr_addr[w]),
        .i_wdata       (ram_wdata[w]),
        .i_rd_en       (way_rd_en[w]),
        .i_rd_addr     (ram_rd_addr),
        .o_rdata       (),
        .o_rdata_raw   (way_raw[w]),
        .o_rd_single   (way_single[w]),
        .o_rd_double   (way_double[w]),
        .o_init_done   (ram_init_done[w]),
        .i_scrub_tick  (i_scrub_tick),
        .o_scrub_corr  (ram_scrub_corr[w]),
        .o_scrub_uncorr(ram_scrub_uncorr[w])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  assign o_ecc_corr   = (ram_scrub_corr != '0);
  assign o_ecc_uncorr = (ram_scrub_uncorr != '0);

  logic init_done;
  assign init_done = (ram_init_done == '1);

  // ---------------------------------------------------------------------------
  // Write forwarding
  // ---------------------------------------------------------------------------
  // A way whose set is written in the read cycle skips its RAM read, because
  // the macro returns undefined data then. The written entry stands in for
  // the read word in the next cycle.
  logic     [FLT_WAYS-1:0] fwd_r;
  flt_ent_t [FLT_WAYS-1:0] fwd_ent_r;

  for (genvar w = 0; w < FLT_WAYS; w++) begin : g_forward
    assign way_collide[w] = ram_rd_en && ram_wr_en[w] && (ram_wr_addr[w] == ram_rd_addr);
    assign way_rd_en[w]   = ram_rd_en && !way_collide[w];
    assign ram_raw[w]     = fwd_r[w] ? fwd_ent_r[w] : way_raw[w];
    assign ram_single[w]  = !fwd_r[w] && way_single[w];
    assign ram_double[w]  = !fwd_r[w] && way_double[w];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fwd_r <= '0;
    else fwd_r <= way_collide;
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < FLT_WAYS; w++) begin
      if (way_collide[w]) fwd_ent_r[w] <= ram_wdata[w];
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  logic                    dec_ready_r;
  logic                    dec_fire;
  logic                    lookup_rd;
  logic                    mark_fire;
  logic                    s1_valid_r;
  dec_req_t                s1_req_r;
  logic     [FLT_WAYS-1:0] s1_way_hit;
  logic                    s1_hit;
  logic                    s1_push;

  assign o_dec_ready = dec_ready_r;
  assign dec_fire    = i_dec_valid && dec_ready_r;
  assign mark_fire   = dec_fire && (i_dec.kind == DEC_MARK);
  assign lookup_rd   = dec_fire && (i_dec.kind != DEC_MARK);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= dec_fire;
  end

  always_ff @(posedge i_clk) begin
    if (dec_fire) s1_req_r <= i_dec;
  end

  // Raw tags are compared while the syndrome is checked in parallel
  for (genvar w = 0; w < FLT_WAYS; w++) begin : g_compare
    assign s1_way_hit[w] = ram_raw[w].valid &&
        (ram_raw[w].tag == s1_req_r.line[LINE_W-1:FLT_SET_W]) &&
        (ram_raw[w].itag == s1_req_r.epoch.gin[ITAG_W-1:0]) &&
        !ram_single[w] && !ram_double[w];
  end

  assign s1_hit      = s1_valid_r && (s1_req_r.kind != DEC_MARK) && (s1_way_hit != '0);
  assign s1_push     = s1_valid_r && !s1_hit;
  assign o_rel_valid = s1_hit;
  assign o_rel_ent   = s1_req_r.ent;
  assign o_cnt_hit   = s1_hit;

  // ---------------------------------------------------------------------------
  // Miss queue
  // ---------------------------------------------------------------------------
  logic [MISS_COUNT_W-1:0] miss_count;
  // Read only by the overflow assertion, as o_dec_ready already keeps room
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    miss_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    miss_pop;
  logic [MISS_COUNT_W+1:0] miss_load;

  fj_fifo #(
      .WIDTH($bits(dec_req_t)),
      .DEPTH(MISS_DEPTH)
  ) u_miss_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s1_push),
      .o_ready(miss_room),
      .i_data (s1_req_r),
      .o_valid(o_miss_valid),
      .i_ready(i_miss_ready),
      .o_data (o_miss),
      .o_count(miss_count)
  );

  assign miss_pop = o_miss_valid && i_miss_ready;

  // Next cycle's entries plus the request in stage 1 next cycle must leave
  // room for one more, so a request taken next cycle can always be queued.
  assign miss_load = (MISS_COUNT_W + 2)'(miss_count) + (MISS_COUNT_W + 2)'(s1_push) -
      (MISS_COUNT_W + 2)'(miss_pop) + (MISS_COUNT_W + 2)'(dec_fire);

  // ---------------------------------------------------------------------------
  // Fill
  // ---------------------------------------------------------------------------
  logic     [ FLT_SETS-1:0][WAY_W-1:0] fill_ptr_r;
  logic                                fill_en;
  logic     [FLT_SET_W-1:0]            fill_set;
  logic     [    WAY_W-1:0]            fill_way;
  logic     [ FLT_WAYS-1:0]            fill_way_hot;
  flt_ent_t                            fill_ent;

  // A fill decided before the last mark carries an older tag and is dropped,
  // because the sweep may already have passed its set.
  logic     [   ITAG_W-1:0]            cur_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cur_tag_r <= '0;
    else if (dec_fire) cur_tag_r <= i_dec.epoch.gin[ITAG_W-1:0];
  end

  assign fill_en        = i_fill_valid && init_done && (i_fill.tag == cur_tag_r);
  assign fill_set       = i_fill.line[FLT_SET_W-1:0];
  assign fill_way       = fill_ptr_r[fill_set];
  assign fill_way_hot   = fill_en ? (FLT_WAYS'(1) << fill_way) : '0;

  assign fill_ent.valid = 1'b1;
  assign fill_ent.tag   = i_fill.line[LINE_W-1:FLT_SET_W];
  assign fill_ent.itag  = i_fill.tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fill_ptr_r <= '0;
    else if (fill_en) fill_ptr_r[fill_set] <= fill_way + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Sweep and clear walk
  // ---------------------------------------------------------------------------
  // The walk reads a set on an idle read cycle and invalidates the ways the
  // next cycle. A fill that takes a way's write port from a different set
  // rewinds the walk to that set, since the walk write would be lost.
  // A new mark does not rewind the walk: it goes on from where it is for a
  // full lap, and lookups give up one read cycle in eight while it runs, so
  // every set is visited within a few intervals under any load and an 8-bit
  // tag never lives long enough to repeat.
  logic                 walk_start;
  logic                 walk_active_r;
  logic                 walk_clear_r;
  logic [   ITAG_W-1:0] walk_tag_r;
  logic [FLT_SET_W-1:0] walk_next_r;
  logic [  FLT_SET_W:0] walk_left_r;
  logic [          2:0] starve_r;
  logic                 walk_rd;
  logic                 wb_valid_r;
  logic [FLT_SET_W-1:0] wb_set_r;
  logic [ FLT_WAYS-1:0] wb_skip_r;
  logic [ FLT_WAYS-1:0] wb_need;
  logic [ FLT_WAYS-1:0] wb_write;
  logic                 wb_conflict;
  logic                 wb_last;

  assign walk_start = mark_fire || i_clear;
  assign walk_rd = init_done && walk_active_r && (walk_left_r != '0) && !lookup_rd && !walk_start;

  for (genvar w = 0; w < FLT_WAYS; w++) begin : g_walk
    assign wb_need[w] = wb_valid_r && !wb_skip_r[w] && !walk_start &&
        (walk_clear_r || ram_single[w] || ram_double[w] ||
         (ram_raw[w].valid && (ram_raw[w].itag != walk_tag_r)));
  end

  assign wb_write    = wb_need & ~fill_way_hot;
  assign wb_conflict = ((wb_need & fill_way_hot) != '0) && (fill_set != wb_set_r);
  assign wb_last     = wb_valid_r && !walk_start && (walk_left_r == '0) && !wb_conflict;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_active_r <= 1'b0;
      walk_clear_r  <= 1'b0;
      walk_tag_r    <= '0;
      walk_next_r   <= '0;
      walk_left_r   <= '0;
      starve_r      <= '0;
      wb_valid_r    <= 1'b0;
      wb_set_r      <= '0;
      wb_skip_r     <= '0;
    end else begin
      wb_valid_r <= walk_rd;
      if (walk_rd) begin
        wb_set_r  <= walk_next_r;
        wb_skip_r <= (fill_set == walk_next_r) ? fill_way_hot : '0;
      end

      if (walk_active_r && (walk_left_r != '0) && lookup_rd) starve_r <= starve_r + 1'b1;
      else starve_r <= '0;

      if (walk_start) begin
        walk_active_r <= 1'b1;
        walk_clear_r  <= i_clear || walk_clear_r;
        walk_left_r   <= (FLT_SET_W + 1)'(FLT_SETS);
        if (wb_valid_r) walk_next_r <= wb_set_r;
        if (mark_fire) walk_tag_r <= i_dec.epoch.gin[ITAG_W-1:0];
      end else begin
        if (wb_conflict) begin
          walk_next_r <= wb_set_r;
          walk_left_r <= walk_left_r + 1'b1;
        end else if (walk_rd) begin
          walk_next_r <= walk_next_r + 1'b1;
          walk_left_r <= walk_left_r - 1'b1;
        end
        if (wb_last) begin
          walk_active_r <= 1'b0;
          walk_clear_r  <= 1'b0;
        end
      end
    end
  end

  assign o_busy = walk_active_r;

  // ---------------------------------------------------------------------------
  // Port mux
  // ---------------------------------------------------------------------------
  assign ram_rd_en = lookup_rd || walk_rd;
  assign ram_rd_addr = lookup_rd ? i_dec.line[FLT_SET_W-1:0] : walk_next_r;

  for (genvar w = 0; w < FLT_WAYS; w++) begin : g_write
    assign ram_wr_en[w]   = fill_way_hot[w] || wb_write[w];
    assign ram_wr_addr[w] = fill_way_hot[w] ? fill_set : wb_set_r;
    assign ram_wdata[w]   = fill_way_hot[w] ? fill_ent : '0;
  end

  // ---------------------------------------------------------------------------
  // Ready
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dec_ready_r <= 1'b0;
    else begin
      dec_ready_r <= init_done && !i_clear && !walk_clear_r && (starve_r != 3'd6) &&
          (miss_load < (MISS_COUNT_W + 2)'(MISS_DEPTH));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_miss_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s1_push && !miss_room))
  else $error("fj_filter: miss queue overflow");

  a_fill_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_fill_valid && !init_done))
  else $error("fj_filter: fill before init done");

  a_miss_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_miss_valid && !i_miss_ready) |=> (o_miss_valid && $stable(
      o_miss
  )))
  else $error("fj_filter: miss output changed before ready");

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lookup_rd && walk_rd))
  else $error("fj_filter: lookup and walk read together");
`endif

endmodule
