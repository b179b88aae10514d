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

  // Every line owns one buffer slot from its claim until its MRAM write has
  // read the slot. Slot {tag, bank} uses claim tag `tag` at the interceptor,
  // on its DRAM read and at the walker, so the two slots of a tag may share
  // the tag only in different phases.
  typedef enum logic [2:0] {
    ENT_FREE  = 3'd0,
    ENT_OFFER = 3'd1,
    ENT_CLAIM = 3'd2,
    ENT_LIVE  = 3'd3,
    ENT_WRITE = 3'd4
  } ent_state_e;

  typedef logic [CLAIM_ENTRIES-1:0] tag_vec_t;
  typedef logic [BUF_SLOTS-1:0] ent_vec_t;

  // Lowest set bit and its index
  function automatic tag_vec_t lowest_tag(tag_vec_t vec);
    return vec & (~vec + 1'b1);
  endfunction

  function automatic ent_vec_t lowest_ent(ent_vec_t vec);
    return vec & (~vec + 1'b1);
  endfunction

  function automatic claim_tag_t tag_index(tag_vec_t onehot);
    claim_tag_t idx;
    idx = '0;
    for (int i = 0; i < CLAIM_ENTRIES; i++) begin
      if (onehot[i]) idx = idx | claim_tag_t'(i);
    end
    return idx;
  endfunction

  function automatic buf_slot_t ent_index(ent_vec_t onehot);
    buf_slot_t idx;
    idx = '0;
    for (int i = 0; i < BUF_SLOTS; i++) begin
      if (onehot[i]) idx = idx | buf_slot_t'(i);
    end
    return idx;
  endfunction

  function automatic claim_tag_t tag_of(buf_slot_t ent);
    return claim_tag_t'(ent >> 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Tag and slot state
  // ---------------------------------------------------------------------------
  // Per tag: the open interceptor claim, the walker claim in flight and the
  // beat count of the line read.
  tag_vec_t         icpt_busy_r;
  tag_vec_t         icpt_bank_r;
  tag_vec_t         pc_busy_r;
  tag_vec_t         pc_bank_r;
  logic       [1:0] beat_r      [CLAIM_ENTRIES];

  // Per slot
  ent_state_e       state_r     [    BUF_SLOTS];
  line_t            line_r      [    BUF_SLOTS];
  mptr_t            ptr_r       [    BUF_SLOTS];
  crc_t             crc_r       [    BUF_SLOTS];
  claim_rsp_e       rsp_r       [    BUF_SLOTS];
  ent_vec_t         ar_sent_r;
  ent_vec_t         data_r;
  ent_vec_t         pc_sent_r;
  ent_vec_t         answer_r;
  ent_vec_t         err_r;

  ent_vec_t         is_free;
  ent_vec_t         is_offer;
  ent_vec_t         is_claim;
  ent_vec_t         is_live;
  ent_vec_t         is_write;
  ent_vec_t         held;

  for (genvar e = 0; e < BUF_SLOTS; e++) begin : g_vec
    localparam int unsigned TAG = e / 2;
    localparam logic BANK = 1'(e % 2);

    assign is_free[e]  = (state_r[e] == ENT_FREE);
    assign is_offer[e] = (state_r[e] == ENT_OFFER);
    assign is_claim[e] = (state_r[e] == ENT_CLAIM);
    assign is_live[e]  = (state_r[e] == ENT_LIVE);
    assign is_write[e] = (state_r[e] == ENT_WRITE);
    assign held[e]     = icpt_busy_r[TAG] && (icpt_bank_r[TAG] == BANK);
  end

  // ---------------------------------------------------------------------------
  // Interceptor claim
  // ---------------------------------------------------------------------------
  logic       claim_valid_r;
  claim_tag_t claim_tag_r;
  logic       claim_fire;
  logic       cand_take;
  tag_vec_t   cand_ok;
  tag_vec_t   cand_pick;
  claim_tag_t cand_tag;
  logic       cand_bank;
  buf_slot_t  cand_ent;

  for (genvar t = 0; t < CLAIM_ENTRIES; t++) begin : g_cand
    assign cand_ok[t] = !icpt_busy_r[t] && (is_free[2*t] || is_free[2*t+1]);
  end

  assign claim_fire   = claim_valid_r && i_claim_ready;
  assign cand_pick    = lowest_tag(cand_ok);
  assign cand_tag     = tag_index(cand_pick);
  assign cand_bank    = !is_free[{cand_tag, 1'b0}];
  assign cand_ent     = {cand_tag, cand_bank};
  assign o_cand_ready = !i_stop && (cand_ok != '0) && (!claim_valid_r || i_claim_ready);
  assign cand_take    = i_cand_valid && o_cand_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) claim_valid_r <= 1'b0;
    else if (cand_take) claim_valid_r <= 1'b1;
    else if (i_claim_ready) claim_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (cand_take) claim_tag_r <= cand_tag;
  end

  assign o_claim_valid = claim_valid_r;
  assign o_claim_tag   = claim_tag_r;
  assign o_claim_line  = line_r[{claim_tag_r, icpt_bank_r[claim_tag_r]}];

  // ---------------------------------------------------------------------------
  // Line read and walker claim at the grant
  // ---------------------------------------------------------------------------
  // After a stop a granted line is still read if its walker claim has gone
  // out, so that an allocated pointer always gets its data. A line answered
  // with a skip or a failure before its read went out is not read.
  ent_vec_t  offered;
  ent_vec_t  granted;
  ent_vec_t  rd_need;
  ent_vec_t  no_read;
  ent_vec_t  ar_pick;
  buf_slot_t ar_ent;
  ent_vec_t  ar_take_vec;

  ent_vec_t  pc_want;
  ent_vec_t  pc_pick;
  logic      pc_load;
  logic      pc_valid_r;
  buf_slot_t pc_ent_r;
  ent_vec_t  pc_load_vec;

  for (genvar e = 0; e < BUF_SLOTS; e++) begin : g_issue
    localparam int unsigned TAG = e / 2;

    assign offered[e] = is_offer[e] && claim_fire && (claim_tag_r == claim_tag_t'(TAG));
    assign granted[e] = is_claim[e] && held[e] && i_claim_granted[TAG];
    assign rd_need[e] = is_live[e] && !ar_sent_r[e] &&
        (pc_sent_r[e] ? !(answer_r[e] && (rsp_r[e] != CLAIM_ALLOC)) : !i_stop);
    assign no_read[e] = is_live[e] && !ar_sent_r[e] && !rd_need[e];
    assign pc_want[e] = is_live[e] && !pc_sent_r[e] && !i_stop && !pc_busy_r[TAG];
  end

  assign ar_pick     = lowest_ent(rd_need);
  assign ar_ent      = ent_index(ar_pick);
  assign ar_take_vec = i_ar_take ? ar_pick : '0;

  assign o_ar_valid  = (rd_need != '0);
  assign o_ar.addr   = {line_r[ar_ent], 6'h00};
  assign o_ar.len    = 8'(LINE_BEATS - 1);
  assign o_ar.id     = {DRAM_IID_HI, 1'b1, tag_of(ar_ent)};

  assign pc_pick     = lowest_ent(pc_want);
  assign pc_load     = (pc_want != '0) && (!pc_valid_r || i_pclaim_ready);
  assign pc_load_vec = pc_load ? pc_pick : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pc_valid_r <= 1'b0;
    else if (pc_load) pc_valid_r <= 1'b1;
    else if (i_pclaim_ready) pc_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (pc_load) pc_ent_r <= ent_index(pc_pick);
  end

  assign o_pclaim_valid = pc_valid_r;
  assign o_pclaim_tag   = tag_of(pc_ent_r);
  assign o_pclaim_line  = line_r[pc_ent_r];

  // Walker answers
  claim_tag_t rsp_tag;
  buf_slot_t  rsp_ent;
  ent_vec_t   rsp_vec;

  assign rsp_tag = i_pclaim_rsp.tag;
  assign rsp_ent = {rsp_tag, pc_bank_r[rsp_tag]};

  always_comb begin
    rsp_vec = '0;
    rsp_vec[rsp_ent] = i_pclaim_rsp_valid;
  end

  // ---------------------------------------------------------------------------
  // Line data intake
  // ---------------------------------------------------------------------------
  logic       rin_valid_r;
  mem_r_t     rin_r;
  claim_tag_t rin_tag;
  buf_slot_t  rin_ent;
  logic       rin_bad;
  logic       rin_end;
  crc_t       rin_crc;
  ent_vec_t   rin_vec;
  ent_vec_t   rin_end_vec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rin_valid_r <= 1'b0;
    else rin_valid_r <= i_r_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid) rin_r <= i_r;
  end

  // A tag reads only while its claim is open, so the open bank owns the beat
  assign rin_tag = rin_r.id[CLAIM_TAG_W-1:0];
  assign rin_ent = {rin_tag, icpt_bank_r[rin_tag]};
  assign rin_bad = (rin_r.resp != AXI_OKAY) && (rin_r.resp != AXI_EXOKAY);
  assign rin_end = rin_valid_r && (beat_r[rin_tag] == 2'd3);
  assign rin_crc = crc32c_beat((beat_r[rin_tag] == '0) ? CRC_INIT : crc_r[rin_ent], rin_r.data);

  always_comb begin
    rin_vec = '0;
    rin_vec[rin_ent] = rin_valid_r;
    rin_end_vec = '0;
    rin_end_vec[rin_ent] = rin_end;
  end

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
      .i_wr_addr     ({rin_ent, beat_r[rin_tag]}),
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
  // A claim drops in the cycle after its last line beat is buffered, whether
  // or not the walker has answered, or at once when no read will be issued.
  ent_vec_t   drop_req;
  ent_vec_t   drop_pick;
  logic       drop_valid_r;
  claim_tag_t drop_tag_r;

  assign drop_req  = held & (data_r | no_read | rin_end_vec);
  assign drop_pick = lowest_ent(drop_req);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) drop_valid_r <= 1'b0;
    else drop_valid_r <= (drop_req != '0);
  end

  always_ff @(posedge i_clk) begin
    if (drop_req != '0) drop_tag_r <= tag_of(ent_index(drop_pick));
  end

  assign o_claim_drop_valid = drop_valid_r;
  assign o_claim_drop_tag   = drop_tag_r;

  // ---------------------------------------------------------------------------
  // Buffer decision
  // ---------------------------------------------------------------------------
  // A slot is settled once its read and its walker claim are both over. An
  // allocated line goes to MRAM, anything else is discarded, and a read
  // error counts only on an allocated line.
  ent_vec_t walker_done;
  ent_vec_t read_done;
  ent_vec_t settled;
  ent_vec_t alloc;
  ent_vec_t wr_want;
  ent_vec_t wr_pick;
  ent_vec_t retire;
  ent_vec_t alloc_err;

  for (genvar e = 0; e < BUF_SLOTS; e++) begin : g_settle
    assign walker_done[e] = pc_sent_r[e] ? answer_r[e] : i_stop;
    assign read_done[e]   = ar_sent_r[e] ? data_r[e] : no_read[e];
    assign settled[e]     = is_live[e] && walker_done[e] && read_done[e];
    assign alloc[e]       = pc_sent_r[e] && (rsp_r[e] == CLAIM_ALLOC);
    assign wr_want[e]     = settled[e] && alloc[e] && !err_r[e];
    assign retire[e]      = settled[e] && !wr_want[e] && !(held[e] && !drop_pick[e]);
    assign alloc_err[e]   = retire[e] && alloc[e];
  end

  assign wr_pick = lowest_ent(wr_want);

  // The tag CRC goes one stage after the pick to keep two CRC trees out of
  // one cycle.
  logic      fin_valid_r;
  buf_slot_t fin_slot_r;
  mptr_t     fin_ptr_r;
  line_t     fin_line_r;
  crc_t      fin_crc_r;
  buf_slot_t wr_ent;
  mtag_t     fin_tag;
  logic      done_room;

  assign wr_ent = ent_index(wr_pick);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fin_valid_r <= 1'b0;
    else fin_valid_r <= (wr_want != '0);
  end

  always_ff @(posedge i_clk) begin
    if (wr_want != '0) begin
      fin_slot_r <= wr_ent;
      fin_ptr_r  <= ptr_r[wr_ent];
      fin_line_r <= line_r[wr_ent];
      fin_crc_r  <= crc_r[wr_ent];
    end
  end

  always_comb begin
    fin_tag      = '0;
    fin_tag.line = fin_line_r;
    fin_tag.ptr  = fin_ptr_r;
    fin_tag.crc  = crc32c_beat(fin_crc_r, fin_tag) ^ CRC_XOROUT;
  end

  fj_fifo #(
      .WIDTH($bits(line_done_t)),
      .DEPTH(BUF_SLOTS)
  ) u_done_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fin_valid_r),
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
  // Tag registers
  // ---------------------------------------------------------------------------
  logic [CLAIM_ENTRIES-1:0] drop_tag_vec;
  logic [CLAIM_ENTRIES-1:0] pc_tag_vec;

  always_comb begin
    drop_tag_vec = '0;
    pc_tag_vec   = '0;
    for (int e = 0; e < BUF_SLOTS; e++) begin
      if (drop_pick[e]) drop_tag_vec[e/2] = 1'b1;
      if (pc_load_vec[e]) pc_tag_vec[e/2] = 1'b1;
    end
  end

  for (genvar t = 0; t < CLAIM_ENTRIES; t++) begin : g_tag
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        icpt_busy_r[t] <= 1'b0;
        icpt_bank_r[t] <= 1'b0;
        pc_busy_r[t]   <= 1'b0;
        pc_bank_r[t]   <= 1'b0;
        beat_r[t]      <= '0;
      end else begin
        if (cand_take && cand_pick[t]) begin
          icpt_busy_r[t] <= 1'b1;
          icpt_bank_r[t] <= cand_bank;
        end else if (drop_tag_vec[t]) begin
          icpt_busy_r[t] <= 1'b0;
        end

        if (pc_tag_vec[t]) begin
          pc_busy_r[t] <= 1'b1;
          pc_bank_r[t] <= pc_pick[2*t+1];
        end else if (i_pclaim_rsp_valid && (rsp_tag == claim_tag_t'(t))) begin
          pc_busy_r[t] <= 1'b0;
        end

        if (rin_valid_r && (rin_tag == claim_tag_t'(t))) beat_r[t] <= beat_r[t] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot registers
  // ---------------------------------------------------------------------------
  ent_vec_t take_vec;

  always_comb begin
    take_vec = '0;
    take_vec[cand_ent] = cand_take;
  end

  for (genvar e = 0; e < BUF_SLOTS; e++) begin : g_ent
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[e]   <= ENT_FREE;
        ar_sent_r[e] <= 1'b0;
        data_r[e]    <= 1'b0;
        pc_sent_r[e] <= 1'b0;
        answer_r[e]  <= 1'b0;
        err_r[e]     <= 1'b0;
      end else begin
        case (state_r[e])
          ENT_FREE: if (take_vec[e]) state_r[e] <= ENT_OFFER;
          ENT_OFFER: if (offered[e]) state_r[e] <= ENT_CLAIM;
          ENT_CLAIM: if (granted[e]) state_r[e] <= ENT_LIVE;
          ENT_LIVE: begin
            if (wr_pick[e]) state_r[e] <= ENT_WRITE;
            else if (retire[e]) state_r[e] <= ENT_FREE;
          end
          ENT_WRITE: if (i_slot_free && (i_slot_free_idx == buf_slot_t'(e))) state_r[e] <= ENT_FREE;
          default: state_r[e] <= ENT_FREE;
        endcase

        if (take_vec[e]) begin
          ar_sent_r[e] <= 1'b0;
          data_r[e]    <= 1'b0;
          pc_sent_r[e] <= 1'b0;
          answer_r[e]  <= 1'b0;
          err_r[e]     <= 1'b0;
        end else begin
          if (ar_take_vec[e]) ar_sent_r[e] <= 1'b1;
          if (rin_end_vec[e]) data_r[e] <= 1'b1;
          if (pc_load_vec[e]) pc_sent_r[e] <= 1'b1;
          if (rsp_vec[e]) answer_r[e] <= 1'b1;
          if (rin_vec[e] && rin_bad) err_r[e] <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (take_vec[e]) line_r[e] <= i_cand_line;
      if (rsp_vec[e]) begin
        ptr_r[e] <= i_pclaim_rsp.ptr;
        rsp_r[e] <= i_pclaim_rsp.rsp;
      end
      if (rin_vec[e]) crc_r[e] <= rin_crc;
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
      o_rd_err <= (alloc_err != '0);
    end
  end

  assign o_idle = (is_free == '1) && (icpt_busy_r == '0) && !rin_valid_r && !fin_valid_r &&
      !drop_valid_r;

  // Read only by the assertions
  logic unused_flags;
  assign unused_flags = ^{done_room, rin_r.last, is_write};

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
      pc_ent_r
  )))
  else $error("fj_copier_line: walker claim dropped before its handshake");

  a_pclaim_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(pc_valid_r && (is_free[pc_ent_r] || is_offer[pc_ent_r] || is_claim[pc_ent_r])))
  else $error("fj_copier_line: walker claim before the interceptor grant");

  a_rsp_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pclaim_rsp_valid &&
      (!pc_busy_r[rsp_tag] || !pc_sent_r[rsp_ent] || answer_r[rsp_ent])))
  else $error("fj_copier_line: walker answer for a tag that asked nothing");

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ar_take && !held[ar_ent]))
  else $error("fj_copier_line: line read without an open claim");

  a_beat_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(rin_valid_r && (!ar_sent_r[rin_ent] || data_r[rin_ent] || !held[rin_ent])))
  else $error("fj_copier_line: line beat without a read");

  a_drop_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((drop_pick != '0) && ((drop_pick & ar_sent_r & ~(data_r | rin_end_vec)) != '0)))
  else $error("fj_copier_line: claim dropped before its line is buffered");

  a_write_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((wr_pick & ~(alloc & data_r)) != '0))
  else $error("fj_copier_line: buffer written without an allocation");

  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fin_valid_r && !done_room))
  else $error("fj_copier_line: done queue overflow");

  a_free_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_slot_free && !is_write[i_slot_free_idx]))
  else $error("fj_copier_line: slot freed that was not written");
`endif

endmodule
