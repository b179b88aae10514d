// =============================================================================
// tb_mram.sv : MRAM client-side memory model for unit testbenches
// =============================================================================

`timescale 1ns / 1ps

module tb_mram
  import fj_cpr_pkg::*;
#(
    parameter int MEM_BEATS = 65536,
    parameter int MAX_RD    = 64,
    parameter int MAX_WR    = 64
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
    input  logic   ar_valid,
    output logic   ar_ready,
    input  mem_a_t ar,
    output logic   r_valid,
    output mem_r_t r
);

  // ---------------------------------------------------------------------------
  // Settings, changed by the testbench at any time
  // ---------------------------------------------------------------------------
  int          lat_min = 20;
  int          lat_max = 60;
  int          ready_pct = 70;
  int          stick_pct = 80;
  int          tear_pct = 0;
  logic [31:0] rng_state = 32'h1234_5678;

  // One-shot and standing error responses, matched on the first beat address
  // of a burst
  localparam int ERR_SLOTS = 8;
  logic        err_rd_on   [ERR_SLOTS];
  ma_t         err_rd_addr [ERR_SLOTS];
  logic        err_wr_on   [ERR_SLOTS];
  ma_t         err_wr_addr [ERR_SLOTS];
  logic        err_rs_on   [ERR_SLOTS];
  ma_t         err_rs_addr [ERR_SLOTS];

  logic [127:0] mem[MEM_BEATS];
  int           bad_access;
  int           rd_bursts;
  int           wr_bursts;

  function automatic logic [31:0] rnd();
    logic [31:0] x;
    x = rng_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    rng_state = x;
    return x;
  endfunction

  function automatic int pick_lat();
    return lat_min + int'(rnd() % 32'(lat_max - lat_min + 1));
  endfunction

  function automatic int beat_index(logic [35:0] addr);
    if (addr >= 36'(MEM_BEATS) * 16) begin
      bad_access = bad_access + 1;
      $display("ERROR: MRAM model access outside its window at 0x%0h", addr);
    end
    return int'((addr >> 4) % 36'(MEM_BEATS));
  endfunction

  task automatic clear_errors();
    for (int k = 0; k < ERR_SLOTS; k++) begin
      err_rd_on[k] = 1'b0;
      err_wr_on[k] = 1'b0;
      err_rs_on[k] = 1'b0;
    end
  endtask

  task automatic fail_read(input ma_t addr);
    for (int k = 0; k < ERR_SLOTS; k++) begin
      if (!err_rd_on[k]) begin
        err_rd_on[k]   = 1'b1;
        err_rd_addr[k] = addr;
        return;
      end
    end
  endtask

  // Every read of the address fails until clear_errors
  task automatic fail_read_always(input ma_t addr);
    for (int k = 0; k < ERR_SLOTS; k++) begin
      if (!err_rs_on[k]) begin
        err_rs_on[k]   = 1'b1;
        err_rs_addr[k] = addr;
        return;
      end
    end
  endtask

  task automatic fail_write(input ma_t addr);
    for (int k = 0; k < ERR_SLOTS; k++) begin
      if (!err_wr_on[k]) begin
        err_wr_on[k]   = 1'b1;
        err_wr_addr[k] = addr;
        return;
      end
    end
  endtask

  task automatic flip(input ma_t byte_addr, input int bit_index);
    int i;
    i = beat_index(36'(byte_addr));
    mem[i][bit_index] = !mem[i][bit_index];
  endtask

  function automatic logic [127:0] peek(ma_t byte_addr);
    return mem[beat_index(36'(byte_addr))];
  endfunction

  task automatic poke(input ma_t byte_addr, input logic [127:0] data);
    mem[beat_index(36'(byte_addr))] = data;
  endtask

  // ---------------------------------------------------------------------------
  // Read bursts
  // ---------------------------------------------------------------------------
  logic        rq_on    [MAX_RD];
  logic [35:0] rq_addr  [MAX_RD];
  int          rq_left  [MAX_RD];
  iid_t        rq_id    [MAX_RD];
  int          rq_due   [MAX_RD];
  int          rq_seq   [MAX_RD];
  logic        rq_err   [MAX_RD];
  int          rq_beat  [MAX_RD];
  logic [127:0] rq_snap [MAX_RD][4];
  int          rd_seq;
  int          cur_rd;
  int          cyc;

  // ---------------------------------------------------------------------------
  // Write bursts: AW queue, W into the oldest, B in AW order after a delay
  // ---------------------------------------------------------------------------
  logic [35:0] wq_addr [MAX_WR];
  iid_t        wq_id   [MAX_WR];
  int          wq_left [MAX_WR];
  logic        wq_err  [MAX_WR];
  int          wq_head;
  int          wq_count;
  iid_t        bq_id   [MAX_WR];
  int          bq_due  [MAX_WR];
  logic        bq_err  [MAX_WR];
  int          bq_head;
  int          bq_count;

  initial begin
    clear_errors();
    for (int k = 0; k < MAX_RD; k++) rq_on[k] = 1'b0;
    for (int k = 0; k < MEM_BEATS; k++) mem[k] = '0;
    bad_access = 0;
    rd_bursts = 0;
    wr_bursts = 0;
    rd_seq = 0;
    cur_rd = -1;
    wq_head = 0;
    wq_count = 0;
    bq_head = 0;
    bq_count = 0;
    cyc = 0;
  end

  function automatic logic eligible(int k);
    if (!rq_on[k] || rq_due[k] > cyc) return 1'b0;
    for (int m = 0; m < MAX_RD; m++) begin
      if (rq_on[m] && rq_id[m] == rq_id[k] && rq_seq[m] < rq_seq[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic [15:0] wstrb;
  logic [127:0] wdata;
  logic [127:0] wbeat;

  always @(posedge clk) begin
    int slot;
    int start;
    int idx;
    cyc = cyc + 1;
    r_valid <= 1'b0;
    b_valid <= 1'b0;
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      ar_ready <= 1'b0;
      for (int k = 0; k < MAX_RD; k++) rq_on[k] = 1'b0;
      wq_count = 0;
      bq_count = 0;
      cur_rd = -1;
    end else begin
      // AR intake
      if (ar_valid && ar_ready) begin
        slot = -1;
        for (int k = 0; k < MAX_RD; k++) if (!rq_on[k] && slot < 0) slot = k;
        if (slot < 0) begin
          bad_access = bad_access + 1;
          $display("ERROR: MRAM model read queue overflow");
        end else begin
          rq_on[slot]   = 1'b1;
          rq_addr[slot] = ar.addr;
          rq_left[slot] = int'(ar.len) + 1;
          rq_id[slot]   = ar.id;
          rq_due[slot]  = cyc + pick_lat();
          rq_seq[slot]  = rd_seq;
          rq_err[slot]  = 1'b0;
          rq_beat[slot] = 0;
          for (int k = 0; k < 4; k++) rq_snap[slot][k] = mem[beat_index(ar.addr+36'(16*k))];
          rd_seq        = rd_seq + 1;
          rd_bursts     = rd_bursts + 1;
          for (int k = 0; k < ERR_SLOTS; k++) begin
            if (err_rd_on[k] && err_rd_addr[k] == ma_t'(ar.addr)) begin
              err_rd_on[k] = 1'b0;
              rq_err[slot] = 1'b1;
            end
            if (err_rs_on[k] && err_rs_addr[k] == ma_t'(ar.addr)) rq_err[slot] = 1'b1;
          end
        end
      end

      // One R beat a cycle; a burst usually runs to its end
      if (cur_rd >= 0 && !(eligible(cur_rd) && (rnd() % 100) < 32'(stick_pct))) cur_rd = -1;
      if (cur_rd < 0) begin
        start = int'(rnd() % MAX_RD);
        for (int k = 0; k < MAX_RD; k++) begin
          idx = (start + k) % MAX_RD;
          if (cur_rd < 0 && eligible(idx)) cur_rd = idx;
        end
      end
      if (cur_rd >= 0) begin
        r_valid     <= 1'b1;
        r.id        <= rq_id[cur_rd];
        // A beat may carry the memory as it was at AR time, as a controller
        // that reads ahead would return it
        if (rq_beat[cur_rd] < 4 && (rnd() % 100) < 32'(tear_pct))
          r.data <= rq_snap[cur_rd][rq_beat[cur_rd]];
        else r.data <= mem[beat_index(rq_addr[cur_rd])];
        rq_beat[cur_rd] = rq_beat[cur_rd] + 1;
        r.resp      <= rq_err[cur_rd] ? AXI_SLVERR : AXI_OKAY;
        r.last      <= (rq_left[cur_rd] == 1);
        rq_addr[cur_rd] = rq_addr[cur_rd] + 36'd16;
        rq_left[cur_rd] = rq_left[cur_rd] - 1;
        if (rq_left[cur_rd] == 0) begin
          rq_on[cur_rd] = 1'b0;
          cur_rd = -1;
        end
      end

      // AW intake
      if (aw_valid && aw_ready) begin
        if (wq_count == MAX_WR) begin
          bad_access = bad_access + 1;
          $display("ERROR: MRAM model write queue overflow");
        end else begin
          idx = (wq_head + wq_count) % MAX_WR;
          wq_addr[idx] = aw.addr;
          wq_id[idx]   = aw.id;
          wq_left[idx] = int'(aw.len) + 1;
          wq_err[idx]  = 1'b0;
          for (int k = 0; k < ERR_SLOTS; k++) begin
            if (err_wr_on[k] && err_wr_addr[k] == ma_t'(aw.addr)) begin
              err_wr_on[k] = 1'b0;
              wq_err[idx]  = 1'b1;
            end
          end
          wq_count  = wq_count + 1;
          wr_bursts = wr_bursts + 1;
        end
      end

      // W beats land at once, so a read that overlaps a write can see both
      if (w_valid && w_ready) begin
        if (wq_count == 0) begin
          bad_access = bad_access + 1;
          $display("ERROR: MRAM model W beat without AW");
        end else begin
          idx = beat_index(wq_addr[wq_head]);
          wstrb = w.strb;
          wdata = w.data;
          wbeat = mem[idx];
          for (int k = 0; k < 16; k++) begin
            if (wstrb[k]) wbeat[8*k+:8] = wdata[8*k+:8];
          end
          mem[idx] = wbeat;
          wq_addr[wq_head] = wq_addr[wq_head] + 36'd16;
          wq_left[wq_head] = wq_left[wq_head] - 1;
          if (w.last != (wq_left[wq_head] == 0)) begin
            bad_access = bad_access + 1;
            $display("ERROR: MRAM model WLAST mismatch");
          end
          if (wq_left[wq_head] == 0) begin
            idx = (bq_head + bq_count) % MAX_WR;
            bq_id[idx]  = wq_id[wq_head];
            bq_due[idx] = cyc + pick_lat();
            bq_err[idx] = wq_err[wq_head];
            bq_count    = bq_count + 1;
            wq_head     = (wq_head + 1) % MAX_WR;
            wq_count    = wq_count - 1;
          end
        end
      end

      // B in order
      if (bq_count > 0 && bq_due[bq_head] <= cyc) begin
        b_valid <= 1'b1;
        b.id    <= bq_id[bq_head];
        b.resp  <= bq_err[bq_head] ? AXI_SLVERR : AXI_OKAY;
        bq_head = (bq_head + 1) % MAX_WR;
        bq_count = bq_count - 1;
      end

      aw_ready <= (rnd() % 100) < 32'(ready_pct);
      w_ready  <= (wq_count > 0) && ((rnd() % 100) < 32'(ready_pct));
      ar_ready <= (rnd() % 100) < 32'(ready_pct);
    end
  end

  function automatic logic idle();
    for (int k = 0; k < MAX_RD; k++) if (rq_on[k]) return 1'b0;
    return (wq_count == 0) && (bq_count == 0);
  endfunction

endmodule
