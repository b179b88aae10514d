// =============================================================================
// tb_restore_dram.sv : DRAM write model with late landing
// =============================================================================

`timescale 1ns / 1ps

module tb_restore_dram
  import fj_cpr_pkg::*;
#(
    parameter int MAX_WR = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic   aw_valid,
    output logic   aw_ready,
    input  mem_a_t aw,
    input  logic   w_valid,
    output logic   w_ready,
    input  mem_w_t w,
    output logic   b_valid,
    output mem_b_t b,

    // One landed burst a cycle, seen by the testbench
    output logic         land_valid,
    output line_t        land_line,
    output logic [511:0] land_data
);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int          lat_min = 20;
  int          lat_max = 60;
  int          ready_pct = 70;
  logic [31:0] rng_state = 32'h8765_4321;

  localparam int ERR_SLOTS = 4;
  logic  err_on   [ERR_SLOTS];
  line_t err_line [ERR_SLOTS];

  int bad_access;
  int bursts;

  function automatic logic [31:0] rnd();
    logic [31:0] x;
    x = rng_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    rng_state = x;
    return x;
  endfunction

  task automatic fail_write(input line_t line);
    for (int k = 0; k < ERR_SLOTS; k++) begin
      if (!err_on[k]) begin
        err_on[k]   = 1'b1;
        err_line[k] = line;
        return;
      end
    end
  endtask

  task automatic clear_errors();
    for (int k = 0; k < ERR_SLOTS; k++) err_on[k] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Bursts: AW queue, W into the oldest, then a random delay per burst.
  // Bursts of one ID complete in order, others in any order, and the data
  // lands in memory when B is sent, so a writer that does not wait for B
  // between two writes of a line can see them land swapped.
  // ---------------------------------------------------------------------------
  logic [35:0]  aq_addr [MAX_WR];
  iid_t         aq_id   [MAX_WR];
  int           aq_len  [MAX_WR];
  int           aq_head;
  int           aq_count;
  int           w_beat;
  logic [511:0] w_data;
  logic         w_strb_ok;

  logic         cp_on   [MAX_WR];
  iid_t         cp_id   [MAX_WR];
  int           cp_due  [MAX_WR];
  int           cp_seq  [MAX_WR];
  line_t        cp_line [MAX_WR];
  logic [511:0] cp_data [MAX_WR];
  logic         cp_err  [MAX_WR];
  int           cp_count;
  int           seq;
  int           cyc;

  initial begin
    clear_errors();
    for (int k = 0; k < MAX_WR; k++) cp_on[k] = 1'b0;
    cp_count = 0;
    aq_head = 0;
    aq_count = 0;
    w_beat = 0;
    w_strb_ok = 1'b1;
    seq = 0;
    cyc = 0;
    bad_access = 0;
    bursts = 0;
  end

  function automatic logic eligible(int k);
    if (!cp_on[k] || cp_due[k] > cyc) return 1'b0;
    for (int m = 0; m < MAX_WR; m++) begin
      if (cp_on[m] && cp_id[m] == cp_id[k] && cp_seq[m] < cp_seq[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    int slot;
    int start;
    int idx;
    cyc = cyc + 1;
    b_valid    <= 1'b0;
    land_valid <= 1'b0;
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      for (int k = 0; k < MAX_WR; k++) cp_on[k] = 1'b0;
      cp_count = 0;
      aq_count = 0;
      w_beat   = 0;
    end else begin
      if (aw_valid && aw_ready) begin
        if (aq_count == MAX_WR) begin
          bad_access = bad_access + 1;
          $display("ERROR: DRAM model AW queue overflow");
        end else begin
          idx = (aq_head + aq_count) % MAX_WR;
          aq_addr[idx] = aw.addr;
          aq_id[idx]   = aw.id;
          aq_len[idx]  = int'(aw.len) + 1;
          aq_count     = aq_count + 1;
          if (aw.len != 8'd3 || aw.addr[5:0] != '0) begin
            bad_access = bad_access + 1;
            $display("ERROR: DRAM write is not one aligned line: 0x%0h len %0d", aw.addr, aw.len);
          end
        end
      end

      if (w_valid && w_ready) begin
        if (aq_count == 0) begin
          bad_access = bad_access + 1;
          $display("ERROR: DRAM W beat before its AW");
        end else begin
          w_data[128*(w_beat%4)+:128] = w.data;
          if (w.strb != '1) w_strb_ok = 1'b0;
          w_beat = w_beat + 1;
          if (w.last != (w_beat == aq_len[aq_head])) begin
            bad_access = bad_access + 1;
            $display("ERROR: DRAM WLAST mismatch");
          end
          if (w_beat == aq_len[aq_head]) begin
            slot = -1;
            for (int k = 0; k < MAX_WR; k++) if (!cp_on[k] && slot < 0) slot = k;
            cp_on[slot]   = 1'b1;
            cp_count      = cp_count + 1;
            cp_id[slot]   = aq_id[aq_head];
            cp_due[slot]  = cyc + lat_min + int'(rnd() % 32'(lat_max - lat_min + 1));
            cp_seq[slot]  = seq;
            cp_line[slot] = aq_addr[aq_head][35:6];
            cp_data[slot] = w_data;
            cp_err[slot]  = 1'b0;
            for (int k = 0; k < ERR_SLOTS; k++) begin
              if (err_on[k] && err_line[k] == aq_addr[aq_head][35:6]) begin
                err_on[k]    = 1'b0;
                cp_err[slot] = 1'b1;
              end
            end
            if (!w_strb_ok) begin
              bad_access = bad_access + 1;
              $display("ERROR: DRAM write with strobes low");
            end
            seq       = seq + 1;
            bursts    = bursts + 1;
            w_beat    = 0;
            w_strb_ok = 1'b1;
            aq_head   = (aq_head + 1) % MAX_WR;
            aq_count  = aq_count - 1;
          end
        end
      end

      // Only a cycle with some burst open looks for one to complete
      start = int'(rnd() % MAX_WR);
      slot  = -1;
      if (cp_count != 0) begin
        for (int k = 0; k < MAX_WR && slot < 0; k++) begin
          idx = start + k;
          if (idx >= MAX_WR) idx = idx - MAX_WR;
          if (eligible(idx)) slot = idx;
        end
      end
      if (slot >= 0) begin
        b_valid    <= 1'b1;
        b.id       <= cp_id[slot];
        b.resp     <= cp_err[slot] ? AXI_SLVERR : AXI_OKAY;
        land_valid <= !cp_err[slot];
        land_line  <= cp_line[slot];
        land_data  <= cp_data[slot];
        cp_on[slot] = 1'b0;
        cp_count = cp_count - 1;
      end

      aw_ready <= (rnd() % 100) < 32'(ready_pct);
      w_ready  <= (rnd() % 100) < 32'(ready_pct);
    end
  end

  function automatic logic idle();
    for (int k = 0; k < MAX_WR; k++) if (cp_on[k]) return 1'b0;
    return (aq_count == 0);
  endfunction

endmodule
