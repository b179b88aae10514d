// =============================================================================
// icpt_dram_model.sv : DRAM slave model for the interceptor testbench
// =============================================================================

module icpt_dram_model
  import fj_cpr_pkg::*;
#(
    parameter int unsigned        NUM_LINES = 128,
    parameter logic        [35:0] BASE      = 36'h0_1234_5000,
    parameter int unsigned        BAD_LINE0 = 60,
    parameter int unsigned        BAD_LINE1 = 120
) (
    input logic i_clk,
    input logic i_rst_n,

    // Knobs
    input logic        i_random,
    input int unsigned i_latency,
    input int unsigned i_ready_pct,

    // Client side
    input  logic   i_aw_valid,
    output logic   o_aw_ready,
    input  mem_a_t i_aw,
    input  logic   i_w_valid,
    output logic   o_w_ready,
    input  mem_w_t i_w,
    output logic   o_b_valid,
    output mem_b_t o_b,
    input  logic   i_ar_valid,
    output logic   o_ar_ready,
    input  mem_a_t i_ar,
    output logic   o_r_valid,
    output mem_r_t o_r,

    // Landed write, reported in the cycle of its last W beat
    output logic         o_land_valid,
    output int           o_land_line,
    output int           o_land_start,
    output int           o_land_beats,
    output logic [  7:0] o_land_id,
    output logic [127:0] o_land_data [4],
    output logic [ 15:0] o_land_strb [4]
);

  localparam int unsigned QD = 64;

  logic   [7:0] mem[NUM_LINES*64];

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  mem_a_t       awq[          QD];
  int awq_head, awq_tail;
  logic [127:0] wq_data[QD];
  logic [ 15:0] wq_strb[QD];
  int wq_head, wq_tail;

  int             bq_due  [QD];
  logic   [  7:0] bq_id   [QD];
  logic   [  1:0] bq_resp [QD];
  logic           bq_live [QD];

  int             rq_due  [QD];
  logic   [  7:0] rq_id   [QD];
  int             rq_beats[QD];
  int             rq_sent [QD];
  logic           rq_bad  [QD];
  logic           rq_live [QD];
  logic   [127:0] rq_data [QD] [4];

  int             cyc;
  mem_a_t         a;
  int line, start, beats, slot;
  int b_slot;
  int r_slot;

  // Memory starts at zero, as the testbench reference does
  initial begin
    for (int i = 0; i < NUM_LINES * 64; i++) mem[i] = 8'h00;
  end

  function automatic int line_of(logic [35:0] addr);
    return int'((addr - BASE) >> 6);
  endfunction

  function automatic logic bad_line(int line);
    return (line == BAD_LINE0) || (line == BAD_LINE1);
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    o_land_valid <= 1'b0;
    if (!i_rst_n) begin
      awq_head = 0;
      awq_tail = 0;
      wq_head  = 0;
      wq_tail  = 0;
      cyc      = 0;
      for (int i = 0; i < QD; i++) begin
        bq_live[i] = 1'b0;
        rq_live[i] = 1'b0;
      end
    end else begin
      cyc = cyc + 1;

      if (i_aw_valid && o_aw_ready) begin
        awq[awq_tail%QD] = i_aw;
        awq_tail = awq_tail + 1;
      end

      if (i_w_valid && o_w_ready) begin
        wq_data[wq_tail%QD] = i_w.data;
        wq_strb[wq_tail%QD] = i_w.strb;
        wq_tail = wq_tail + 1;
      end

      // Complete the oldest write once all its beats are here
      a = awq[awq_head%QD];
      if (awq_tail != awq_head && (wq_tail - wq_head) >= int'(a.len) + 1) begin
        line  = line_of(a.addr);
        start = int'(a.addr[5:4]);
        beats = int'(a.len) + 1;
        slot  = -1;
        o_land_valid <= 1'b1;
        o_land_line  <= line;
        o_land_start <= start;
        o_land_beats <= beats;
        o_land_id    <= a.id;
        for (int k = 0; k < 4; k++) begin
          o_land_data[k] <= '0;
          o_land_strb[k] <= '0;
        end
        for (int k = 0; k < beats; k++) begin
          o_land_data[(start+k)%4] <= wq_data[(wq_head+k)%QD];
          o_land_strb[(start+k)%4] <= wq_strb[(wq_head+k)%QD];
          if (!bad_line(line) && line >= 0 && line < NUM_LINES && start + k < 4) begin
            for (int b = 0; b < 16; b++) begin
              if (wq_strb[(wq_head+k)%QD][b]) begin
                mem[line*64+(start+k)*16+b] = wq_data[(wq_head+k)%QD][b*8+:8];
              end
            end
          end
        end
        wq_head  = wq_head + beats;
        awq_head = awq_head + 1;
        for (int i = 0; i < QD; i++) begin
          if (!bq_live[i] && slot < 0) slot = i;
        end
        bq_live[slot] = 1'b1;
        bq_due[slot]  = cyc + int'(i_latency) + (i_random ? int'($urandom % 24) : 0);
        bq_id[slot]   = a.id;
        bq_resp[slot] = bad_line(line) ? AXI_SLVERR : AXI_OKAY;
      end

      if (o_b_valid) bq_live[b_slot] = 1'b0;

      // Reads see memory as it is at the AR handshake
      if (i_ar_valid && o_ar_ready) begin
        line  = line_of(i_ar.addr);
        start = int'(i_ar.addr[5:4]);
        slot  = -1;
        for (int i = 0; i < QD; i++) begin
          if (!rq_live[i] && slot < 0) slot = i;
        end
        rq_live[slot]  = 1'b1;
        rq_due[slot]   = cyc + int'(i_latency) + (i_random ? int'($urandom % 24) : 0);
        rq_id[slot]    = i_ar.id;
        rq_beats[slot] = int'(i_ar.len) + 1;
        rq_sent[slot]  = 0;
        rq_bad[slot]   = bad_line(line);
        for (int k = 0; k < 4; k++) begin
          for (int b = 0; b < 16; b++) begin
            rq_data[slot][k][b*8+:8] = (k >= start && line >= 0 && line < NUM_LINES) ?
                mem[line*64+k*16+b] : 8'h00;
          end
        end
        for (int k = 0; k < 4; k++) begin
          rq_data[slot][k] = (start + k < 4) ? rq_data[slot][start+k] : '0;
        end
      end

      if (o_r_valid) begin
        rq_sent[r_slot] = rq_sent[r_slot] + 1;
        if (rq_sent[r_slot] == rq_beats[r_slot]) rq_live[r_slot] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Driving
  // ---------------------------------------------------------------------------
  // A burst in progress is continued unless the random mode switches to
  // another due burst, which interleaves R beats of different IDs.
  int r_cur;

  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      o_aw_ready <= 1'b0;
      o_w_ready  <= 1'b0;
      o_ar_ready <= 1'b0;
      o_b_valid  <= 1'b0;
      o_r_valid  <= 1'b0;
      r_cur = -1;
    end else begin
      o_aw_ready <= !i_random || (($urandom % 100) < i_ready_pct);
      o_w_ready  <= !i_random || (($urandom % 100) < i_ready_pct);
      o_ar_ready <= !i_random || (($urandom % 100) < i_ready_pct);

      b_slot = -1;
      for (int i = 0; i < QD; i++) begin
        if (bq_live[i] && bq_due[i] <= cyc) begin
          if (b_slot < 0 || bq_due[i] < bq_due[b_slot] || (i_random && ($urandom % 3) == 0)) begin
            b_slot = i;
          end
        end
      end
      o_b_valid <= (b_slot >= 0);
      if (b_slot >= 0) begin
        o_b.id   <= bq_id[b_slot][IID_W-1:0];
        o_b.resp <= bq_resp[b_slot];
      end

      if (r_cur >= 0 && !rq_live[r_cur]) r_cur = -1;
      if (r_cur < 0 || (i_random && ($urandom % 4) == 0)) begin
        for (int i = 0; i < QD; i++) begin
          if (rq_live[i] && rq_due[i] <= cyc) begin
            if (r_cur < 0 || (i_random && ($urandom % 3) == 0)) r_cur = i;
          end
        end
      end
      r_slot = r_cur;
      o_r_valid <= (r_slot >= 0);
      if (r_slot >= 0) begin
        o_r.id   <= rq_id[r_slot][IID_W-1:0];
        o_r.data <= rq_data[r_slot][rq_sent[r_slot]];
        o_r.resp <= rq_bad[r_slot] ? AXI_SLVERR : AXI_OKAY;
        o_r.last <= (rq_sent[r_slot] + 1 == rq_beats[r_slot]);
      end
    end
  end

endmodule
