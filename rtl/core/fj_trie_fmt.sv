// =============================================================================
// fj_trie_fmt.sv : build slot formatter
// =============================================================================

module fj_trie_fmt
  import fj_cpr_pkg::*;
  import fj_trie_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic         i_go,
    input  pa_t          i_slot_base,
    input  logic  [23:0] i_slot_pages,
    input  node_t        i_int_nodes,
    input  logic         i_hold,
    input  logic         i_wb_idle,
    input  logic         i_urgent,
    output logic         o_wait,
    output logic         o_busy,
    output logic         o_done,
    output logic         o_err,
    output pa_t          o_err_addr,

    output logic   o_aw_valid,
    input  logic   i_aw_ready,
    output mem_a_t o_aw,
    output logic   o_w_valid,
    input  logic   i_w_ready,
    output mem_w_t o_w,
    input  logic   i_b_valid,
    // The ID has already been decoded by the channel demultiplexer
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_b_t i_b
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned BURST_BEATS = 2;
  localparam int unsigned PAGE_BURSTS_LOG2 = $clog2(4096 / (BURST_BEATS * 16));
  localparam int unsigned MAX_OPEN = 16;
  localparam int unsigned OPEN_W = $clog2(MAX_OPEN + 1);

  typedef enum logic [1:0] {
    F_IDLE,
    F_WAIT,
    F_RUN,
    F_DRAIN
  } fmt_state_e;

  fmt_state_e              state_r;
  pa_t                     addr_r;
  logic       [      31:0] bursts_left_r;
  logic       [       1:0] owed_r;
  logic       [       3:0] beat_r;
  logic                    pool_int_r;
  node_t                   node_r;
  logic       [       5:0] sector_r;
  logic       [OPEN_W-1:0] open_r;
  logic                    b_take;
  logic                    aw_take;
  logic                    w_take;
  logic                    w_last_take;
  logic                    sector_wrap;
  logic                    aw_up_r;
  logic                    burst_q_ready;
  pa_t                     burst_q_addr;
  // Never empty when a B arrives, which the open-burst count checks
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    burst_q_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  sec_pos_t                pos;

  assign aw_take     = o_aw_valid && i_aw_ready;
  assign w_take      = o_w_valid && i_w_ready;
  assign w_last_take = w_take && o_w.last;
  assign b_take      = i_b_valid;

  // ---------------------------------------------------------------------------
  // Slot sequencing
  // ---------------------------------------------------------------------------
  // Bursts are short, so that the DRAM port can fit each one between L2
  // writes. While write-backs are in flight the next AW is raised only once
  // the data of the last burst has gone, which leaves the write channel of
  // the trie free for a write-back between bursts. Otherwise it is raised
  // with the data of one burst still owed, so that bursts follow each other
  // every two cycles. A raised burst counts as owed at once, because its W
  // may leave with its AW.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= F_IDLE;
      addr_r        <= '0;
      bursts_left_r <= '0;
    end else begin
      unique case (state_r)
        F_IDLE: begin
          if (i_go) begin
            state_r       <= F_WAIT;
            addr_r        <= i_slot_base;
            bursts_left_r <= 32'(i_slot_pages) << PAGE_BURSTS_LOG2;
          end
        end
        // Write-backs to this slot must have landed before it is overwritten
        F_WAIT: begin
          if (i_wb_idle) state_r <= F_RUN;
        end
        F_RUN: begin
          if (aw_take) begin
            bursts_left_r <= bursts_left_r - 1'b1;
            addr_r        <= addr_r + PA_W'(BURST_BEATS * 16);
          end
          if (bursts_left_r == '0 && owed_r == '0) state_r <= F_DRAIN;
        end
        F_DRAIN: begin
          if (open_r == '0) state_r <= F_IDLE;
        end
        default: state_r <= F_IDLE;
      endcase
    end
  end

  // AW is raised only when the burst may go, and then held to its handshake.
  // The next one may be raised in the cycle the last is taken.
  logic [31:0] bursts_after;
  logic [ 1:0] owed_after;
  logic        raise_ok;
  logic        raise;

  assign bursts_after = bursts_left_r - 32'(aw_take);
  assign owed_after   = owed_r - 2'(w_last_take);
  assign raise_ok = state_r == F_RUN && (!aw_up_r || aw_take) && bursts_after != '0 &&
      (owed_after == '0 || (owed_after == 2'd1 && i_wb_idle)) &&
      (open_r + OPEN_W'(aw_take) < OPEN_W'(MAX_OPEN)) && burst_q_ready;
  assign raise = raise_ok && (!i_hold || i_urgent);

  // A burst up, or held back in the cycle before, for the escalation in the
  // trie. The flag is registered to keep the port ready out of the urgent
  // input. An urgent burst ignores the hold.
  logic held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= 1'b0;
    else held_r <= raise_ok && !raise;
  end

  assign o_wait = (state_r == F_RUN) && (aw_up_r || held_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) aw_up_r <= 1'b0;
    else if (raise) aw_up_r <= 1'b1;
    else if (aw_take) aw_up_r <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Beat sequencing
  // ---------------------------------------------------------------------------
  assign sector_wrap = pool_int_r ? (sector_r == 6'(INT_SECTORS - 1)) :
      (sector_r == 6'(LEAF_SECTORS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r     <= '0;
      beat_r     <= '0;
      pool_int_r <= 1'b0;
      node_r     <= '0;
      sector_r   <= '0;
    end else if (state_r == F_IDLE) begin
      owed_r     <= '0;
      beat_r     <= '0;
      pool_int_r <= 1'b1;
      node_r     <= '0;
      sector_r   <= '0;
    end else begin
      owed_r <= owed_after + 2'(raise);
      if (w_take) begin
        beat_r   <= o_w.last ? '0 : beat_r + 1'b1;
        sector_r <= sector_wrap ? '0 : sector_r + 1'b1;
        if (sector_wrap) begin
          if (pool_int_r && (node_r == i_int_nodes - 1'b1)) begin
            pool_int_r <= 1'b0;
            node_r     <= '0;
          end else begin
            node_r <= node_r + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outstanding bursts
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else if (aw_take && !b_take) begin
      open_r <= open_r + 1'b1;
    end else if (b_take && !aw_take) begin
      open_r <= open_r - 1'b1;
    end
  end

  // B returns in order on the single formatter ID, so a small address queue
  // names the burst that failed.

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH(PA_W),
      .DEPTH(MAX_OPEN)
  ) u_burst_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_take),
      .o_ready(burst_q_ready),
      .i_data (addr_r),
      .o_valid(burst_q_valid),
      .i_ready(b_take),
      .o_data (burst_q_addr),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done     <= 1'b0;
      o_err      <= 1'b0;
      o_err_addr <= '0;
    end else begin
      o_done <= (state_r == F_DRAIN) && (open_r == '0);
      o_err  <= b_take && (i_b.resp != AXI_OKAY);
      if (b_take && (i_b.resp != AXI_OKAY)) o_err_addr <= burst_q_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  assign pos.pool   = pool_int_r ? POOL_INT : POOL_LEAF;
  assign pos.node   = node_r;
  assign pos.sector = sector_r;

  assign o_aw_valid = aw_up_r;
  assign o_aw.addr  = addr_r;
  assign o_aw.len   = 8'(BURST_BEATS - 1);
  assign o_aw.id    = {IID_FMT, (IID_W - 2)'(0)};

  assign o_w_valid  = (owed_r != '0);
  assign o_w.data   = {sector_crc('0, pos), 96'h0};
  assign o_w.strb   = '1;
  assign o_w.last   = (beat_r == 4'(BURST_BEATS - 1));

  assign o_busy     = (state_r != F_IDLE);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_go_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_go && state_r != F_IDLE))
  else $error("fj_trie_fmt: start while busy");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(b_take && open_r == '0))
  else $error("fj_trie_fmt: write response with no burst open");

  a_burst_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_aw_valid && (o_aw.addr[11:0] > 12'(4096 - BURST_BEATS * 16))))
  else $error("fj_trie_fmt: burst crosses 4 KB");

  logic   aw_hold_r;
  mem_a_t aw_prev_r;

  always_ff @(posedge i_clk) begin
    aw_hold_r <= i_rst_n && o_aw_valid && !i_aw_ready;
    aw_prev_r <= o_aw;
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !aw_hold_r || (o_aw_valid && o_aw == aw_prev_r))
  else $error("fj_trie_fmt: AW changed while stalled");
`endif

endmodule
