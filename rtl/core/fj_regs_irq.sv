// =============================================================================
// fj_regs_irq.sv : interrupt status, counters and scrub tick
// =============================================================================

module fj_regs_irq
  import fj_cpr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic [       IRQ_W-1:0] i_irq_set,
    input  logic [       IRQ_W-1:0] i_irq_clear,
    input  logic [       IRQ_W-1:0] i_irq_enable,
    output logic [       IRQ_W-1:0] o_irq_status,
    output logic                    o_irq,
    input  logic [NUM_COUNTERS-1:0] i_cnt,
    input  logic                    i_ecc_corr,
    input  logic                    i_ecc_uncorr,
    input  logic                    i_cnt_clear,
    input  logic [             3:0] i_cnt_index,
    output logic [            31:0] o_cnt_value,
    input  logic [            31:0] i_scrub_period,
    output logic                    o_scrub_tick
);

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_irq_status <= '0;
      o_irq        <= 1'b0;
    end else begin
      o_irq_status <= (o_irq_status & ~i_irq_clear) | i_irq_set;
      o_irq        <= ((o_irq_status & i_irq_enable) != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Counters, saturating
  // ---------------------------------------------------------------------------
  logic [31:0] cnt_r[NUM_COUNTERS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 0; n < NUM_COUNTERS; n++) cnt_r[n] <= '0;
    end else begin
      for (int n = 0; n < NUM_COUNTERS; n++) begin
        logic [1:0] inc;
        inc = {1'b0, i_cnt[n]};
        if (n == CNT_ECC_CORR) inc = inc + {1'b0, i_ecc_corr};
        if (n == CNT_ECC_UNCORR) inc = inc + {1'b0, i_ecc_uncorr};
        if (i_cnt_clear) cnt_r[n] <= '0;
        else if ({1'b0, cnt_r[n]} + 33'(inc) > 33'hFFFF_FFFF) cnt_r[n] <= '1;
        else cnt_r[n] <= cnt_r[n] + 32'(inc);
      end
    end
  end

  assign o_cnt_value = cnt_r[i_cnt_index];

  // ---------------------------------------------------------------------------
  // Scrub tick
  // ---------------------------------------------------------------------------
  logic [31:0] scrub_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_count_r <= '0;
      o_scrub_tick  <= 1'b0;
    end else begin
      o_scrub_tick <= 1'b0;
      if (i_scrub_period == '0) begin
        scrub_count_r <= '0;
      end else if (scrub_count_r >= i_scrub_period - 32'd1) begin
        scrub_count_r <= '0;
        o_scrub_tick  <= 1'b1;
      end else begin
        scrub_count_r <= scrub_count_r + 32'd1;
      end
    end
  end

endmodule
