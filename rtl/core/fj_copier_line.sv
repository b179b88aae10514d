// =============================================================================
// fj_copier_line.sv : line claims, DRAM line reads and line buffer
// =============================================================================

module fj_copier_line
  import fj_cpr_pkg::*;
  import fj_copier_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_stop,

    // Lines to copy
    input  logic  i_cand_valid,
    output logic  o_cand_ready,
    input  line_t i_cand_line,

    // Interceptor claims
    output logic                           o_claim_valid,
    input  logic                           i_claim_ready,
    output claim_tag_t                     o_claim_tag,
    output line_t                          o_claim_line,
    input  logic       [CLAIM_ENTRIES-1:0] i_claim_granted,
    output logic                           o_claim_drop_valid,
    output claim_tag_t                     o_claim_drop_tag,

    // Walker previous-trie claims
    output logic       o_pclaim_valid,
    input  logic       i_pclaim_ready,
    output line_t      o_pclaim_line,
    output claim_tag_t o_pclaim_tag,
    input  logic       i_pclaim_rsp_valid,
    input  claim_rsp_t i_pclaim_rsp,

    // Line reads
    output logic   o_ar_valid,
    input  logic   i_ar_take,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r,

    // Buffered lines
    output logic                        o_done_valid,
    input  logic                        i_done_ready,
    output line_done_t                  o_done,
    input  logic                        i_buf_rd_en,
    input  logic       [BUF_SLOT_W+1:0] i_buf_rd_addr,
    output beat_t                       o_buf_rdata,
    input  logic                        i_slot_free,
    input  buf_slot_t                   i_slot_free_idx,

    // Status
    output logic o_fail,
    output logic o_rd_err,
    output logic o_init_done,
    output logic o_idle
);

  typedef enum logic [2:0] {
    TAG_FREE  = 3'd0,
    TAG_OFFER = 3'd1,
    TAG_CLAIM = 3'd2,
    TAG_GRANT = 3'd3,
    TAG_WAIT  = 3'd4,
    TAG_READ  = 3'd5,
    TAG_DROP  = 3'd6
  } tag_state_e;

  typedef logic [CLAIM_ENTRIES-1:0] tag_vec_t;

  // Lowest set bit and its index
  function automatic tag_vec_t lowest(tag_vec_t vec);
    return vec & (~vec + 1'b1);
  endfunction

  function automatic claim_tag_t index_of(tag_vec_t onehot);
    claim_tag_t idx;
    idx = '0;
    for (int i = 0; i < CLAIM_ENTRIES; i++) begin
      if (onehot[i]) idx = idx | claim_tag_t'(i);
    end
    return idx;
  endfunction

  // ---------------------------------------------------------------------------
  // Tag table
  // ---------------------------------------------------------------------------
  tag_state_e                 state_r     [CLAIM_ENTRIES];
  line_t                      line_r      [CLAIM_ENTRIES];
  mptr_t                      ptr_r       [CLAIM_ENTRIES];
  crc_t                       crc_r       [CLAIM_ENTRIES];
  logic       [          1:0] beat_r      [CLAIM_ENTRIES];
  tag_vec_t                   bank_r;
  tag_vec_t                   ar_sent_r;
  tag_vec_t                   err_r;
  logic       [BUF_SLOTS-1:0] slot_busy_r;

  tag_vec_t                   is_free;
  tag_vec_t                   is_claim;
  tag_vec_t                   is_grant;
  tag_vec_t                   is_read;
  tag_vec_t                   is_drop;
  tag_vec_t                   slot_ok;

  for (genvar t = 0; t < CLAIM_ENTRIES; t++) begin : g_vec
    assign is_free[t]  = (state_r[t] == TAG_FREE);
    assign is_claim[t] = (state_r[t] == TAG_CLAIM);
    assign is_grant[t] = (state_r[t] == TAG_GRANT);
    assign is_read[t]  = (state_r[t] == TAG_READ);
    assign is_drop[t]  = (state_r[t] == TAG_DROP);
    assign slot_ok[t]  = !slot_busy_r[{t[CLAIM_TAG_W-1:0], bank_r[t]}];
  end

  // ---------------------------------------------------------------------------
  // Interceptor claim
  // ---------------------------------------------------------------------------
  logic       claim_valid_r;
  claim_tag_t claim_tag_r;
  logic       claim_fire;
  logic       cand_take;
  tag_vec_t   cand_pick;

  assign claim_fire   = claim_valid_r && i_claim_ready;
  assign cand_pick    = lowest(is_free);
  assign o_cand_ready = !i_stop && (is_free != '0) && (!claim_valid_r || i_claim_ready);
  assign cand_take    = i_cand_valid && o_cand_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) claim_valid_r <= 1'b0;
    else if (cand_take) claim_valid_r <= 1'b1;
    else if (i_claim_ready) claim_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (cand_take) claim_tag_r <= index_of(cand_pick);
  end

  assign o_claim_valid = claim_valid_r;
  assign o_claim_tag   = claim_tag_r;
  assign o_claim_line  = line_r[claim_tag_r];

  // ---------------------------------------------------------------------------
  // Walker claim
  // ---------------------------------------------------------------------------
  logic       pc_valid_r;
  claim_tag_t pc_tag_r;
  logic       pc_load;
  tag_vec_t   pc_pick;
  tag_vec_t   granted;

  assign granted = is_claim & i_claim_granted;
  assign pc_pick = lowest(is_grant);
  assign pc_load = !i_stop && (is_grant != '0) && (!pc_valid_r || i_pclaim_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pc_valid_r <= 1'b0;
    else if (pc_load) pc_valid_r <= 1'b1;
    else if (i_pclaim_ready) pc_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (pc_load) pc_tag_r <= index_of(pc_pick);
  end

  assign o_pclaim_valid = pc_valid_r;
  assign o_pclaim_tag   = pc_tag_r;
  assign o_pclaim_line  = line_r[pc_tag_r];

  // ---------------------------------------------------------------------------
  // Line read request
  // ---------------------------------------------------------------------------
  tag_vec_t   ar_want;
  tag_vec_t   ar_pick;
  claim_tag_t ar_tag;
  tag_vec_t   ar_take_vec;

  assign ar_want     = is_read & ~ar_sent_r & slot_ok;
  assign ar_pick     = lowest(ar_want);
  assign ar_tag      = index_of(ar_pick);
  assign ar_take_vec = (i_ar_take) ? ar_pick : '0;

  assign o_ar_valid  = !i_stop && (ar_want != '0);
  assign o_ar.addr   = {line_r[ar_tag], 6'h00};
  assign o_ar.len    = 8'(LINE_BEATS - 1);
  assign o_ar.id     = {DRAM_IID_HI, 1'b1, ar_tag};

  // ---------------------------------------------------------------------------
  // Line data intake
  // ---------------------------------------------------------------------------
  logic       rin_valid_r;
  mem_r_t     rin_r;
  claim_tag_t rin_tag;
  buf_slot_t  rin_slot;
  logic       rin_err;
  logic       rin_end;
  crc_t       rin_crc;
  tag_vec_t   rin_end_vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rin_valid_r <= 1'b0;
    else rin_valid_r <= i_r_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid) rin_r <= i_r;
  end

  assign rin_tag  = rin_r.id[CLAIM_TAG_W-1:0];
  assign rin_slot = {rin_tag, bank_r[rin_tag]};
  assign rin_err  = err_r[rin_tag] || ((rin_r.resp != AXI_OKAY) && (rin_r.resp != AXI_EXOKAY));
  assign rin_end  = rin_valid_r && (beat_r[rin_tag] == 2'd3);
  assign rin_crc  = crc32c_beat((beat_r[rin_tag] == '0) ? CRC_INIT : crc_r[rin_tag], rin_r.data);

  always_comb begin
    rin_end_vec = '0;
    rin_end_vec[rin_tag] = rin_end;
  end

  // The tag CRC goes one stage after the last beat to keep two CRC trees
  // out of one cycle.
  logic      fin_valid_r;
  buf_slot_t fin_slot_r;
  mptr_t     fin_ptr_r;
  line_t     fin_line_r;
  crc_t      fin_crc_r;
  mtag_t     fin_tag;
  logic      done_push;
  logic      done_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fin_valid_r <= 1'b0;
    else fin_valid_r <= rin_end && !rin_err;
  end

  always_ff @(posedge i_clk) begin
    if (rin_end) begin
      fin_slot_r <= rin_slot;
      fin_ptr_r  <= ptr_r[rin_tag];
      fin_line_r <= line_r[rin_tag];
      fin_crc_r  <= rin_crc;
    end
  end

  always_comb begin
    fin_tag      = '0;
    fin_tag.line = fin_line_r;
    fin_tag.ptr  = fin_ptr_r;
    fin_tag.crc  = crc32c_beat(fin_crc_r, fin_tag) ^ CRC_XOROUT;
  end

  assign done_push = fin_valid_r;

  fj_fifo #(
      .WIDTH($bits(line_done_t)),
      .DEPTH(BUF_SLOTS)
  ) u_done_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_push),
      .o_ready(done_room),
      .i_data ({fin_slot_r, fin_ptr_r, fin_line_r, fin_tag.crc}),
      .o_valid(o_done_valid),
      .i_ready(i_done_ready),
      .o_data (o_done),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Line buffer
  // ---------------------------------------------------------------------------
  // An uncorrectable buffer error is not reported here. The tag CRC was taken
  // from the DRAM beats, so a corrupted copy fails its tag check in MRAM.
  /* verilator lint_off PINCONNECTEMPTY */
  fj_ram_1r1w #(
      .DATA_W(DATA_W),
      .DEPTH (BUF_SLOTS * LINE_BEATS)
  ) u_buf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (rin_valid_r),
      .i_wr_addr     ({rin_slot, beat_r[rin_tag]}),
      .i_wdata       (rin_r.data),
      .i_rd_en       (i_buf_rd_en),
      .i_rd_addr     (i_buf_rd_addr),
      .o_rdata       (o_buf_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (),
      .o_init_done   (o_init_done),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Drops
  // ---------------------------------------------------------------------------
  // A tag whose last line beat is being buffered may drop in the same cycle
  tag_vec_t   drop_req;
  tag_vec_t   drop_pick;
  logic       drop_valid_r;
  claim_tag_t drop_tag_r;

  assign drop_req  = is_drop | rin_end_vec;
  assign drop_pick = lowest(drop_req);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drop_valid_r <= 1'b0;
    else drop_valid_r <= (drop_req != '0);
  end

  always_ff @(posedge i_clk) begin
    if (drop_req != '0) drop_tag_r <= index_of(drop_pick);
  end

  assign o_claim_drop_valid = drop_valid_r;
  assign o_claim_drop_tag   = drop_tag_r;

  // ---------------------------------------------------------------------------
  // Tag state
  // ---------------------------------------------------------------------------
  tag_vec_t rsp_vec;
  tag_vec_t offer_vec;
  tag_vec_t pc_load_vec;

  always_comb begin
    rsp_vec = '0;
    rsp_vec[i_pclaim_rsp.tag] = i_pclaim_rsp_valid;
    offer_vec = '0;
    offer_vec[claim_tag_r] = claim_fire;
  end

  assign pc_load_vec = pc_load ? pc_pick : '0;

  for (genvar t = 0; t < CLAIM_ENTRIES; t++) begin : g_tag
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[t]   <= TAG_FREE;
        bank_r[t]    <= 1'b0;
        ar_sent_r[t] <= 1'b0;
        err_r[t]     <= 1'b0;
        beat_r[t]    <= '0;
      end else begin
        case (state_r[t])
          TAG_FREE:  if (cand_take && cand_pick[t]) state_r[t] <= TAG_OFFER;
          TAG_OFFER: if (offer_vec[t]) state_r[t] <= TAG_CLAIM;
          TAG_CLAIM: if (granted[t]) state_r[t] <= TAG_GRANT;
          TAG_GRANT: begin
            if (pc_load_vec[t]) state_r[t] <= TAG_WAIT;
            else if (i_stop) state_r[t] <= TAG_DROP;
          end
          TAG_WAIT: begin
            if (rsp_vec[t]) begin
              if ((i_pclaim_rsp.rsp == CLAIM_ALLOC) && !i_stop) state_r[t] <= TAG_READ;
              else state_r[t] <= TAG_DROP;
            end
          end
          TAG_READ: begin
            if (rin_end_vec[t]) state_r[t] <= tag_state_e'(drop_pick[t] ? TAG_FREE : TAG_DROP);
            else if (i_stop && !ar_sent_r[t] && !ar_take_vec[t]) state_r[t] <= TAG_DROP;
          end
          TAG_DROP:  if (drop_pick[t]) state_r[t] <= TAG_FREE;
          default:   state_r[t] <= TAG_FREE;
        endcase

        if (ar_take_vec[t]) ar_sent_r[t] <= 1'b1;
        else if (rin_end_vec[t]) ar_sent_r[t] <= 1'b0;

        if (rin_valid_r && (rin_tag == claim_tag_t'(t))) begin
          beat_r[t] <= beat_r[t] + 1'b1;
          err_r[t]  <= rin_err && !rin_end;
        end

        // Each tag alternates between its two buffer slots
        if (rin_end_vec[t]) bank_r[t] <= !bank_r[t];
      end
    end

    always_ff @(posedge i_clk) begin
      if (cand_take && cand_pick[t]) line_r[t] <= i_cand_line;
      if (rsp_vec[t]) ptr_r[t] <= i_pclaim_rsp.ptr;
      if (rin_valid_r && (rin_tag == claim_tag_t'(t))) crc_r[t] <= rin_crc;
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer slots
  // ---------------------------------------------------------------------------
  // A slot is taken with its line read and given back by the MRAM writer
  // after its last data beat is read, or here when the read failed.
  buf_slot_t ar_slot;

  assign ar_slot = {ar_tag, bank_r[ar_tag]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
    end else begin
      for (int s = 0; s < BUF_SLOTS; s++) begin
        if (i_ar_take && (ar_slot == buf_slot_t'(s))) slot_busy_r[s] <= 1'b1;
        else if (i_slot_free && (i_slot_free_idx == buf_slot_t'(s))) slot_busy_r[s] <= 1'b0;
        else if (rin_end && rin_err && (rin_slot == buf_slot_t'(s))) slot_busy_r[s] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fail   <= 1'b0;
      o_rd_err <= 1'b0;
    end else begin
      o_fail   <= i_pclaim_rsp_valid && (i_pclaim_rsp.rsp == CLAIM_FAIL);
      o_rd_err <= rin_end && rin_err;
    end
  end

  assign o_idle = (is_free == '1) && !rin_valid_r && !fin_valid_r && (slot_busy_r == '0);

  // Read only by the assertions
  logic unused_flags;
  assign unused_flags = ^{done_room, rin_r.last};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_claim_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (claim_valid_r && !i_claim_ready) |=> (claim_valid_r && $stable(
      claim_tag_r
  )))
  else $error("fj_copier_line: claim dropped before its handshake");

  a_pclaim_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pc_valid_r && !i_pclaim_ready) |=> (pc_valid_r && $stable(
      pc_tag_r
  )))
  else $error("fj_copier_line: walker claim dropped before its handshake");

  a_rsp_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pclaim_rsp_valid &&
      (state_r[i_pclaim_rsp.tag] != TAG_WAIT)))
  else $error("fj_copier_line: walker answer for a tag that asked nothing");

  a_beat_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rin_valid_r && !ar_sent_r[rin_tag]))
  else $error("fj_copier_line: line beat without a read");

  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(done_push && !done_room))
  else $error("fj_copier_line: done queue overflow");

  a_slot_taken_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ar_take && slot_busy_r[ar_slot]))
  else $error("fj_copier_line: buffer slot taken twice");

`endif

endmodule
