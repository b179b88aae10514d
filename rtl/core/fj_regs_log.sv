// =============================================================================
// fj_regs_log.sv : event queue and error log RAM
// =============================================================================

module fj_regs_log
  import fj_cpr_pkg::*;
#(
    parameter  int unsigned N_SRC   = 4,
    localparam int unsigned IDX_W   = $clog2(ERRLOG_DEPTH),
    localparam int unsigned COUNT_W = $clog2(ERRLOG_DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic     [  N_SRC-1:0] i_ev_valid,
    input  log_ent_t [  N_SRC-1:0] i_ev,
    input  logic                   i_clear,
    input  logic                   i_serial_clear,
    input  logic                   i_rd_req,
    input  logic                   i_rd_used,
    input  logic     [  IDX_W-1:0] i_rd_index,
    output logic     [      127:0] o_rd_data,
    output logic     [COUNT_W-1:0] o_count,
    output logic     [  IDX_W-1:0] o_next,
    output logic                   o_overflow,
    output logic                   o_overflow_set,
    output logic                   o_ready,
    input  logic                   i_scrub_tick,
    output logic                   o_ecc_corr,
    output logic                   o_ecc_uncorr
);

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned Q_IDX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned Q_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(ERRLOG_DEPTH);

  // ---------------------------------------------------------------------------
  // Event register
  // ---------------------------------------------------------------------------
  // The events of a cycle are packed in source order and registered, so that
  // the queue write starts from flops and needs no rank of its own.
  localparam int unsigned ENT_W = $bits(log_ent_t);

  logic     [Q_COUNT_W-1:0]            in_rank    [N_SRC];
  logic     [Q_COUNT_W-1:0]            in_count;
  logic     [    N_SRC-1:0][ENT_W-1:0] in_packed;
  log_ent_t [    N_SRC-1:0]            ev_r;
  logic     [Q_COUNT_W-1:0]            ev_count_r;

  always_comb begin
    in_count = '0;
    for (int s = 0; s < N_SRC; s++) begin
      in_rank[s] = in_count;
      in_count   = in_count + Q_COUNT_W'(i_ev_valid[s]);
    end
  end

  // Source s lands at position rank(s), which is at most s
  always_comb begin
    in_packed = '0;
    for (int k = 0; k < N_SRC; k++) begin
      for (int s = k; s < N_SRC; s++) begin
        in_packed[k] = in_packed[k] |
            ({ENT_W{i_ev_valid[s] && (in_rank[s] == Q_COUNT_W'(k))}} & i_ev[s]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < N_SRC; k++) ev_r[k] <= in_packed[k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ev_count_r <= '0;
    else ev_count_r <= in_count;
  end

  // ---------------------------------------------------------------------------
  // Event queue
  // ---------------------------------------------------------------------------
  // The packed events of a cycle enter the queue in one go, so the log keeps
  // arrival order across sources. The room leaves out the entry written to
  // the RAM in the same cycle, because that write waits for a bus read
  // decoded from the APB inputs.
  log_ent_t                 q_slot_r   [QUEUE_DEPTH];
  logic     [  Q_IDX_W-1:0] q_head_r;
  logic     [  Q_IDX_W-1:0] q_tail_r;
  logic     [Q_COUNT_W-1:0] q_count_r;
  logic     [Q_COUNT_W-1:0] q_room;
  logic     [Q_COUNT_W-1:0] take_count;
  logic                     lost;
  logic                     q_valid;
  logic                     q_pop;
  log_ent_t                 q_ent;

  assign q_valid    = (q_count_r != '0);
  assign q_room     = Q_COUNT_W'(QUEUE_DEPTH) - q_count_r;
  assign take_count = (ev_count_r < q_room) ? ev_count_r : q_room;
  assign lost       = (ev_count_r > q_room);
  assign q_ent      = q_slot_r[q_head_r];

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      logic [Q_IDX_W-1:0] offset;
      offset = Q_IDX_W'(e) - q_tail_r;
      if (Q_COUNT_W'(offset) < take_count) q_slot_r[e] <= ev_r[offset];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_head_r  <= '0;
      q_tail_r  <= '0;
      q_count_r <= '0;
    end else begin
      q_tail_r  <= q_tail_r + Q_IDX_W'(take_count);
      q_count_r <= q_count_r + take_count - Q_COUNT_W'(q_pop);
      if (q_pop) q_head_r <= q_head_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Log RAM
  // ---------------------------------------------------------------------------
  logic               ram_init_done;
  logic               ram_req;
  // verilator lint_off UNUSEDSIGNAL
  logic [      127:0] ram_rdata_raw;  // corrected data is used
  // verilator lint_on UNUSEDSIGNAL
  logic               ram_we;
  logic [  IDX_W-1:0] ram_addr;
  logic [      127:0] ram_wdata;
  logic [      127:0] ram_rdata;
  logic               rd_single;
  logic               rd_double;
  logic               scrub_corr;
  logic               scrub_uncorr;
  logic               rd_pending_r;

  logic [COUNT_W-1:0] count_r;
  logic [  IDX_W-1:0] next_r;
  logic               overflow_r;
  logic [       15:0] serial_r;

  // Reads from the bus win the port, the queue waits
  assign q_pop = q_valid && ram_init_done && !i_rd_req;
  assign ram_req = ram_init_done && (i_rd_req || q_pop);
  assign ram_we = !i_rd_req;
  assign ram_addr = i_rd_req ? i_rd_index : next_r;
  assign ram_wdata = {
    serial_r,
    12'b0,
    q_ent.addr[35:32],
    q_ent.addr[31:0],
    q_ent.gin,
    q_ent.detail,
    2'b0,
    q_ent.err_class,
    q_ent.source,
    q_ent.code
  };

  fj_ram_sp #(
      .DATA_W(128),
      .DEPTH (ERRLOG_DEPTH)
  ) u_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req         (ram_req),
      .i_we          (ram_we),
      .i_addr        (ram_addr),
      .i_wdata       (ram_wdata),
      .o_rdata       (ram_rdata),
      .o_rdata_raw   (ram_rdata_raw),
      .o_rd_single   (rd_single),
      .o_rd_double   (rd_double),
      .o_init_done   (ram_init_done),
      .i_scrub_tick  (i_scrub_tick),
      .o_scrub_corr  (scrub_corr),
      .o_scrub_uncorr(scrub_uncorr)
  );

  // ---------------------------------------------------------------------------
  // Ring state
  // ---------------------------------------------------------------------------
  logic overflow_now;

  assign overflow_now = lost || (q_pop && (count_r == FULL) && !i_clear);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r        <= '0;
      next_r         <= '0;
      overflow_r     <= 1'b0;
      serial_r       <= '0;
      rd_pending_r   <= 1'b0;
      o_overflow_set <= 1'b0;
      o_ecc_corr     <= 1'b0;
      o_ecc_uncorr   <= 1'b0;
    end else begin
      rd_pending_r   <= i_rd_req && ram_init_done;
      o_overflow_set <= overflow_now;
      o_ecc_corr     <= (rd_pending_r && i_rd_used && rd_single) || scrub_corr;
      o_ecc_uncorr   <= (rd_pending_r && i_rd_used && rd_double) || scrub_uncorr;

      if (q_pop) begin
        next_r   <= next_r + 1'b1;
        serial_r <= serial_r + 16'd1;
      end

      if (i_clear) begin
        count_r <= q_pop ? COUNT_W'(1) : '0;
      end else if (q_pop && (count_r != FULL)) begin
        count_r <= count_r + 1'b1;
      end

      if (i_clear) overflow_r <= lost;
      else if (overflow_now) overflow_r <= 1'b1;

      if (i_serial_clear) serial_r <= '0;
    end
  end

  assign o_rd_data  = ram_rdata;
  assign o_count    = count_r;
  assign o_next     = next_r;
  assign o_overflow = overflow_r;
  assign o_ready    = ram_init_done;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL)
  else $error("fj_regs_log: count past depth");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_count_r <= Q_COUNT_W'(QUEUE_DEPTH))
  else $error("fj_regs_log: queue past depth");

  a_room_for_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (q_count_r > Q_COUNT_W'(QUEUE_DEPTH - N_SRC)) || !lost)
  else $error("fj_regs_log: event lost with room for every source");

  a_read_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rd_req && !ram_init_done))
  else $error("fj_regs_log: log read before the RAM is ready");
`endif

endmodule
