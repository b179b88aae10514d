// =============================================================================
// fj_axi_mem.sv : AXI4 slave memory model with fault injection
// =============================================================================

module fj_axi_mem
  import fj_tb_pkg::*;
#(
    parameter int ADDR_W = 36,
    parameter int ID_W   = 8,
    parameter int WIN_W  = 18,
    parameter int SALT   = 1,
    parameter bit SPARSE = 0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              awvalid,
    output logic              awready,
    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              wvalid,
    output logic              wready,
    input  logic [     127:0] wdata,
    input  logic [      15:0] wstrb,
    input  logic              wlast,
    output logic              bvalid,
    input  logic              bready,
    output logic [  ID_W-1:0] bid,
    output logic [       1:0] bresp,
    input  logic              arvalid,
    output logic              arready,
    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    output logic              rvalid,
    input  logic              rready,
    output logic [  ID_W-1:0] rid,
    output logic [     127:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast
);

  localparam int WORDS = 1 << WIN_W;
  localparam int PEND = 64;
  localparam int WFIFO = 512;
  localparam int RULES = 8;
  localparam int NID = 1 << ID_W;

  // Sparse store: 4 KB pages handed out on first write from a fixed pool
  localparam int SP_DIR = SPARSE ? 1 << (ADDR_W - 12) : 1;
  localparam int SP_PAGES = SPARSE ? 2048 : 1;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int                  lat_min = 10;
  int                  lat_max = 10;
  int                  bp_pct = 0;
  bit                  ooo = 0;
  logic   [      63:0] rng;

  logic   [     127:0] mem          [WORDS];
  int                  sp_dir       [SP_DIR];
  logic   [     127:0] sp_store     [SP_PAGES * 256];
  int                  sp_used;

  // ---------------------------------------------------------------------------
  // Fault rules
  // ---------------------------------------------------------------------------
  bit                  err_on       [RULES];
  bit                  err_write    [RULES];
  int                  err_src      [RULES];
  logic   [      35:0] err_line     [RULES];
  bit                  err_any      [RULES];
  int                  err_left     [RULES];
  bit                  err_range    [RULES];
  logic   [      35:0] err_lo       [RULES];
  logic   [      35:0] err_hi       [RULES];
  int                  err_skip     [RULES];
  bit                  err_keep     [RULES];
  bit                  err_kept;
  logic   [      35:0] err_last_addr;

  // Read latency by address range, ahead of the general latency
  bit                  slow_on      [RULES];
  int                  slow_src     [RULES];
  logic   [      35:0] slow_lo      [RULES];
  logic   [      35:0] slow_hi      [RULES];
  int                  slow_lat     [RULES];
  int                  slow_reads;

  // Stored bits flipped by a test, for checkers that must excuse their effects
  localparam int FLIP_LOG = 16;
  int                  flips;
  logic   [      35:0] flip_addr    [FLIP_LOG];

  bit                  cor_on       [RULES];
  int                  cor_src      [RULES];
  logic   [      35:0] cor_addr     [RULES];
  logic   [     127:0] cor_mask     [RULES];
  int                  cor_left     [RULES];

  // One write held back: its data reaches the store only with its late B
  bit                  hold_on;
  int                  hold_src;
  logic   [      35:0] hold_line;
  bit                  hold_range;
  logic   [      35:0] hold_hi;
  int                  hold_extra;
  int                  holds_done;
  logic   [ADDR_W-1:0] hold_addr    [   16];
  logic   [     127:0] hold_data    [   16];
  logic   [      15:0] hold_strb    [   16];
  int                  hold_beats;

  // Reordering across IDs: every response takes up to mix_spread extra cycles,
  // and a write's data lands at its last W beat or, by a coin, at its B
  bit                  mix_on;
  int                  mix_spread;
  int                  mix_late_open[NID];
  int                  mix_late_writes;
  logic   [ADDR_W-1:0] mix_stage_addr[16];
  logic   [     127:0] mix_stage_data[16];
  logic   [      15:0] mix_stage_strb[16];
  logic   [ADDR_W-1:0] mix_addr     [PEND][16];
  logic   [     127:0] mix_data     [PEND][16];
  logic   [      15:0] mix_strb     [PEND][16];
  int                  mix_beats    [PEND];

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  int                  n_aw         [    4];
  int                  n_ar         [    4];
  int                  n_err_resp;
  int                  n_err_reads;
  int                  proto_errors;
  longint              cycle;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  logic   [ADDR_W-1:0] aq_addr      [ PEND];
  logic   [  ID_W-1:0] aq_id        [ PEND];
  logic   [       7:0] aq_len       [ PEND];
  logic   [       1:0] aq_burst     [ PEND];
  bit                  aq_err       [ PEND];
  bit                  aq_keep      [ PEND];
  bit                  aq_hold      [ PEND];
  bit                  aq_late      [ PEND];
  int aq_head, aq_tail, aq_count, aq_beat;

  logic [127:0] wf_data[WFIFO];
  logic [ 15:0] wf_strb[WFIFO];
  bit           wf_last[WFIFO];
  int wf_head, wf_tail, wf_count;

  bit                  b_on    [PEND];
  logic   [  ID_W-1:0] b_id    [PEND];
  bit                  b_err   [PEND];
  bit                  b_hold  [PEND];
  bit                  b_late  [PEND];
  longint              b_time  [PEND];
  int                  b_seq   [PEND];
  int                  b_count;
  int                  b_cur;
  int                  b_issue [ NID];
  int                  b_next  [ NID];

  bit                  r_on    [PEND];
  logic   [  ID_W-1:0] r_id    [PEND];
  logic   [ADDR_W-1:0] r_addr  [PEND];
  logic   [       7:0] r_len   [PEND];
  logic   [       1:0] r_burst [PEND];
  bit                  r_err   [PEND];
  longint              r_time  [PEND];
  int                  r_seq   [PEND];
  int                  r_count;
  int                  r_cur;
  int                  r_beat;
  int                  r_issue [ NID];
  int                  r_next  [ NID];

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] rnd();
    rng = xs_next(rng);
    return rng[31:0] ^ rng[63:32];
  endfunction

  // ---------------------------------------------------------------------------
  function automatic longint word_index(input logic [ADDR_W-1:0] a);
    if (SPARSE) return longint'(a >> 4);
    return longint'(a[WIN_W+3:4]);
  endfunction

  // A sparse store reads never-written beats as a pattern that fails every CRC
  function automatic logic [127:0] mem_get(input longint w);
    int pg;
    if (!SPARSE) return mem[int'(w%WORDS)];
    pg = sp_dir[int'(w>>8)%SP_DIR];
    if (pg >= 0) return sp_store[pg*256+int'(w%256)];
    return {4{32'hA5C3_5A3C ^ 32'(w)}};
  endfunction

  task automatic mem_put(input longint w, input logic [127:0] d);
    int pg, dir;
    if (!SPARSE) begin
      mem[int'(w%WORDS)] = d;
      return;
    end
    dir = int'(w >> 8) % SP_DIR;
    if (sp_dir[dir] < 0) begin
      if (sp_used == SP_PAGES) begin
        proto_errors++;
        $display("%m: sparse store full at beat %h", w);
        return;
      end
      for (int i = 0; i < 256; i++) sp_store[sp_used*256+i] = mem_get((w & ~longint'(255)) + i);
      sp_dir[dir] = sp_used;
      sp_used++;
    end
    sp_store[sp_dir[dir]*256+int'(w%256)] = d;
  endtask

  function automatic logic [ADDR_W-1:0] beat_addr(input logic [ADDR_W-1:0] a, input logic [7:0] len,
                                                  input logic [1:0] burst, input int i);
    logic [ADDR_W-1:0] wrap_bytes, base, off;
    if (burst == 2'b00) return a;
    if (burst == 2'b10) begin
      wrap_bytes = (ADDR_W'(len) + 1) << 4;
      base = a & ~(wrap_bytes - 1);
      off = (a - base + ADDR_W'(i * 16)) & (wrap_bytes - 1);
      return base + off;
    end
    return {a[ADDR_W-1:4], 4'h0} + ADDR_W'(i * 16);
  endfunction

  function automatic int latency();
    if (lat_max <= lat_min) return lat_min;
    return lat_min + int'(rnd() % (lat_max - lat_min + 1));
  endfunction

  function automatic int read_latency(input logic [ID_W-1:0] id, input logic [ADDR_W-1:0] a);
    for (int k = 0; k < RULES; k++) begin
      if (slow_on[k] && (slow_src[k] < 0 || slow_src[k] == int'(id[ID_W-1:ID_W-2])) &&
          36'(a) >= slow_lo[k] && 36'(a) < slow_hi[k]) begin
        slow_reads++;
        return slow_lat[k];
      end
    end
    return latency();
  endfunction

  function automatic bit coin(input int pct);
    if (pct <= 0) return 0;
    return (rnd() % 100) < pct;
  endfunction

  function automatic bit take_err(input bit is_write, input logic [ID_W-1:0] id,
                                  input logic [ADDR_W-1:0] a);
    for (int k = 0; k < RULES; k++) begin
      if (err_on[k] && err_write[k] == is_write && err_left[k] > 0 &&
          (err_src[k] < 0 || err_src[k] == int'(id[ID_W-1:ID_W-2])) &&
          (err_any[k] || (err_range[k] ? (36'(a) >= err_lo[k] && 36'(a) < err_hi[k]) :
                          err_line[k][35:6] == 36'(a) >> 6))) begin
        if (err_skip[k] > 0) begin
          err_skip[k]--;
          continue;
        end
        err_kept = err_keep[k];
        err_last_addr = 36'(a);
        err_left[k]--;
        if (err_left[k] == 0) err_on[k] = 0;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic logic [127:0] read_word(input logic [ID_W-1:0] id, input logic [ADDR_W-1:0] a);
    logic [127:0] d;
    d = mem_get(word_index(a));
    for (int k = 0; k < RULES; k++) begin
      if (cor_on[k] && cor_left[k] > 0 && (cor_src[k] < 0 || cor_src[k] == int'(id[ID_W-1:ID_W-2])) &&
          cor_addr[k][35:4] == 36'(a) >> 4) begin
        d = d ^ cor_mask[k];
        cor_left[k]--;
        if (cor_left[k] == 0) cor_on[k] = 0;
      end
    end
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Test tasks
  // ---------------------------------------------------------------------------
  task automatic set_timing(input int lmin, input int lmax, input int bp, input bit reorder);
    lat_min = lmin;
    lat_max = lmax;
    bp_pct = bp;
    ooo = reorder;
  endtask

  task automatic add_err(input bit is_write, input int src, input logic [35:0] addr,
                         input bit any_line, input int count);
    for (int k = 0; k < RULES; k++) begin
      if (!err_on[k]) begin
        err_on[k] = 1;
        err_write[k] = is_write;
        err_src[k] = src;
        err_line[k] = addr;
        err_any[k] = any_line;
        err_left[k] = count;
        err_range[k] = 0;
        err_skip[k] = 0;
        err_keep[k] = 0;
        return;
      end
    end
    $display("DRAM model: no free error rule");
  endtask

  // Error responses on an address range, after skip matching transactions pass.
  // With keep set the data of an erroring write still reaches the store.
  task automatic add_err_range(input bit is_write, input int src, input logic [35:0] lo,
                               input logic [35:0] hi, input int skip, input int count,
                               input bit keep);
    for (int k = 0; k < RULES; k++) begin
      if (!err_on[k]) begin
        err_on[k] = 1;
        err_write[k] = is_write;
        err_src[k] = src;
        err_any[k] = 0;
        err_range[k] = 1;
        err_lo[k] = lo;
        err_hi[k] = hi;
        err_skip[k] = skip;
        err_left[k] = count;
        err_keep[k] = keep;
        return;
      end
    end
    $display("%m: no free error rule");
  endtask

  task automatic add_read_corrupt(input int src, input logic [35:0] addr, input logic [127:0] mask,
                                  input int count);
    for (int k = 0; k < RULES; k++) begin
      if (!cor_on[k]) begin
        cor_on[k]   = 1;
        cor_src[k]  = src;
        cor_addr[k] = addr;
        cor_mask[k] = mask;
        cor_left[k] = count;
        return;
      end
    end
    $display("DRAM model: no free corruption rule");
  endtask

  // Reads of a source (-1 any) that start in [lo, hi) take lat cycles
  task automatic add_slow_reads(input int src, input logic [35:0] lo, input logic [35:0] hi,
                                input int lat);
    for (int k = 0; k < RULES; k++) begin
      if (!slow_on[k]) begin
        slow_on[k]  = 1;
        slow_src[k] = src;
        slow_lo[k]  = lo;
        slow_hi[k]  = hi;
        slow_lat[k] = lat;
        return;
      end
    end
    $display("%m: no free latency rule");
  endtask

  task automatic clear_slow_reads();
    for (int k = 0; k < RULES; k++) slow_on[k] = 0;
  endtask

  // Responses out of order across IDs and write data landing as late as its B.
  // Writes of one ID keep their order: a write behind a late one of its ID is late too.
  task automatic set_reorder(input bit on, input int spread);
    mix_on = on;
    mix_spread = spread;
    ooo = on;
  endtask

  function automatic int mix_delay();
    if (!mix_on || mix_spread <= 0) return 0;
    return int'(rnd() % (mix_spread + 1));
  endfunction

  task automatic clear_rules();
    for (int k = 0; k < RULES; k++) begin
      err_on[k] = 0;
      cor_on[k] = 0;
      slow_on[k] = 0;
    end
    hold_on = 0;
  endtask

  task automatic hold_write(input int src, input logic [35:0] addr, input int extra);
    hold_on = 1;
    hold_src = src;
    hold_line = addr;
    hold_extra = extra;
    hold_range = 0;
  endtask

  // Hold the next write of a source that starts in [lo, hi)
  task automatic hold_write_range(input int src, input logic [35:0] lo, input logic [35:0] hi,
                                  input int extra);
    hold_on = 1;
    hold_src = src;
    hold_line = lo;
    hold_hi = hi;
    hold_extra = extra;
    hold_range = 1;
  endtask

  // Power loss: every stored beat becomes random
  task automatic scramble();
    for (int i = 0; i < WORDS; i++) mem[i] = {rnd(), rnd(), rnd(), rnd()};
    for (int i = 0; i < SP_DIR; i++) sp_dir[i] = -1;
    sp_used = 0;
  endtask

  // Flip nbits consecutive stored bits, starting at bit first of the byte address
  task automatic flip_bits(input logic [35:0] addr, input int first, input int nbits);
    longint word;
    int bitpos;
    logic [127:0] d;
    flip_addr[flips%FLIP_LOG] = addr;
    flips++;
    for (int i = 0; i < nbits; i++) begin
      bitpos = int'(addr[3:0]) * 8 + first + i;
      word = word_index(ADDR_W'(addr)) + longint'(bitpos / 128);
      d = mem_get(word);
      d[bitpos%128] = ~d[bitpos%128];
      mem_put(word, d);
    end
  endtask

  function automatic logic [511:0] peek_line(input logic [35:0] addr);
    longint w;
    w = word_index(ADDR_W'({addr[35:6], 6'd0}));
    return {mem_get(w + 3), mem_get(w + 2), mem_get(w + 1), mem_get(w)};
  endfunction

  task automatic poke_line(input logic [35:0] addr, input logic [511:0] data);
    longint w;
    w = word_index(ADDR_W'({addr[35:6], 6'd0}));
    for (int i = 0; i < 4; i++) mem_put(w + i, data[128*i+:128]);
  endtask

  function automatic logic [127:0] peek_beat(input logic [35:0] addr);
    return mem_get(word_index(ADDR_W'(addr)));
  endfunction

  task automatic poke_beat(input logic [35:0] addr, input logic [127:0] data);
    mem_put(word_index(ADDR_W'(addr)), data);
  endtask

  initial begin
    rng = seed_state(1, SALT);
    cycle = 0;
    n_err_resp = 0;
    n_err_reads = 0;
    proto_errors = 0;
    holds_done = 0;
    hold_beats = 0;
    for (int i = 0; i < 4; i++) begin
      n_aw[i] = 0;
      n_ar[i] = 0;
    end
    for (int i = 0; i < WORDS; i++) mem[i] = init_beat(36'(i) << 4);
    err_kept = 0;
    hold_range = 0;
    flips = 0;
    slow_reads = 0;
    mix_on = 0;
    mix_spread = 0;
    mix_late_writes = 0;
    for (int i = 0; i < SP_DIR; i++) sp_dir[i] = -1;
    sp_used = 0;
    clear_rules();
  end

  // ---------------------------------------------------------------------------
  // Channel engine
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int pick, cand, nc;
    logic [ADDR_W-1:0] ba;
    logic [127:0] d;
    cycle <= cycle + 1;
    if (!rst_n) begin
      awready <= 0;
      wready  <= 0;
      arready <= 0;
      bvalid  <= 0;
      rvalid  <= 0;
      rlast   <= 0;
      aq_head = 0;
      aq_tail = 0;
      aq_count = 0;
      aq_beat = 0;
      wf_head = 0;
      wf_tail = 0;
      wf_count = 0;
      b_count = 0;
      r_count = 0;
      b_cur = -1;
      r_cur = -1;
      r_beat = 0;
      for (int i = 0; i < PEND; i++) begin
        b_on[i] = 0;
        r_on[i] = 0;
      end
      for (int i = 0; i < NID; i++) mix_late_open[i] = 0;
      for (int i = 0; i < NID; i++) begin
        b_issue[i] = 0;
        b_next[i]  = 0;
        r_issue[i] = 0;
        r_next[i]  = 0;
      end
    end else begin

      // Address and data handshakes
      if (awvalid && awready) begin
        aq_addr[aq_tail] = awaddr;
        aq_id[aq_tail] = awid;
        aq_len[aq_tail] = awlen;
        aq_burst[aq_tail] = awburst;
        err_kept = 0;
        aq_err[aq_tail] = take_err(1, awid, awaddr);
        aq_keep[aq_tail] = err_kept;
        aq_hold[aq_tail] = hold_on && hold_src == int'(awid[ID_W-1:ID_W-2]) &&
            (hold_range ? (36'(awaddr) >= hold_line && 36'(awaddr) < hold_hi) :
             hold_line[35:6] == 36'(awaddr) >> 6);
        if (aq_hold[aq_tail]) hold_on = 0;
        aq_late[aq_tail] = mix_on && !aq_hold[aq_tail] &&
            (mix_late_open[awid] > 0 || rnd() % 2 == 0);
        if (aq_late[aq_tail]) begin
          mix_late_open[awid]++;
          mix_late_writes++;
        end
        aq_tail = (aq_tail + 1) % PEND;
        aq_count++;
        n_aw[awid[ID_W-1:ID_W-2]]++;
      end
      if (wvalid && wready) begin
        wf_data[wf_tail] = wdata;
        wf_strb[wf_tail] = wstrb;
        wf_last[wf_tail] = wlast;
        wf_tail = (wf_tail + 1) % WFIFO;
        wf_count++;
      end
      if (arvalid && arready) begin
        pick = -1;
        for (int i = 0; i < PEND; i++) if (!r_on[i] && pick < 0) pick = i;
        r_on[pick] = 1;
        r_id[pick] = arid;
        r_addr[pick] = araddr;
        r_len[pick] = arlen;
        r_burst[pick] = arburst;
        r_err[pick] = take_err(0, arid, araddr);
        if (r_err[pick]) n_err_reads++;
        r_time[pick] = cycle + read_latency(arid, araddr) + mix_delay();
        r_seq[pick] = r_issue[arid];
        r_issue[arid]++;
        r_count++;
        n_ar[arid[ID_W-1:ID_W-2]]++;
      end

      // Write data into the store, beat by beat in AW order
      while (aq_count > 0 && wf_count > 0) begin
        ba = beat_addr(aq_addr[aq_head], aq_len[aq_head], aq_burst[aq_head], aq_beat);
        if (aq_hold[aq_head] && aq_beat < 16) begin
          hold_addr[aq_beat] = ba;
          hold_data[aq_beat] = wf_data[wf_head];
          hold_strb[aq_beat] = aq_err[aq_head] && !aq_keep[aq_head] ? 16'h0 : wf_strb[wf_head];
          hold_beats = aq_beat + 1;
        end else if (aq_late[aq_head]) begin
          if (aq_beat < 16) begin
            mix_stage_addr[aq_beat] = ba;
            mix_stage_data[aq_beat] = wf_data[wf_head];
            mix_stage_strb[aq_beat] = aq_err[aq_head] && !aq_keep[aq_head] ? 16'h0 : wf_strb[wf_head];
          end
        end else if (!aq_err[aq_head] || aq_keep[aq_head]) begin
          d = mem_get(word_index(ba));
          for (int j = 0; j < 16; j++)
          if (wf_strb[wf_head][j]) d[8*j+:8] = wf_data[wf_head][8*j+:8];
          mem_put(word_index(ba), d);
        end
        if (wf_last[wf_head] != (aq_beat == int'(aq_len[aq_head]))) begin
          proto_errors++;
          $display("%m: WLAST mismatch at beat %0d of len %0d addr %h", aq_beat, aq_len[aq_head],
                   aq_addr[aq_head]);
        end
        wf_head = (wf_head + 1) % WFIFO;
        wf_count--;
        if (aq_beat == int'(aq_len[aq_head])) begin
          pick = -1;
          for (int i = 0; i < PEND; i++) if (!b_on[i] && pick < 0) pick = i;
          b_on[pick]   = 1;
          b_id[pick]   = aq_id[aq_head];
          b_err[pick]  = aq_err[aq_head];
          b_hold[pick] = aq_hold[aq_head];
          b_late[pick] = aq_late[aq_head];
          if (aq_late[aq_head]) begin
            mix_beats[pick] = aq_beat < 16 ? aq_beat + 1 : 16;
            for (int i = 0; i < mix_beats[pick]; i++) begin
              mix_addr[pick][i] = mix_stage_addr[i];
              mix_data[pick][i] = mix_stage_data[i];
              mix_strb[pick][i] = mix_stage_strb[i];
            end
          end
          b_time[pick] = cycle + latency() + (aq_hold[aq_head] ? hold_extra : 0) + mix_delay();
          b_seq[pick]  = b_issue[aq_id[aq_head]];
          b_issue[aq_id[aq_head]]++;
          b_count++;
          aq_head = (aq_head + 1) % PEND;
          aq_count--;
          aq_beat = 0;
        end else begin
          aq_beat++;
        end
      end

      // Write response
      if (bvalid && bready) begin
        if (bresp != 2'b00) n_err_resp++;
        if (b_hold[b_cur]) begin
          for (int i = 0; i < hold_beats; i++) begin
            d = mem_get(word_index(hold_addr[i]));
            for (int j = 0; j < 16; j++) if (hold_strb[i][j]) d[8*j+:8] = hold_data[i][8*j+:8];
            mem_put(word_index(hold_addr[i]), d);
          end
          holds_done++;
        end
        if (b_late[b_cur]) begin
          for (int i = 0; i < mix_beats[b_cur]; i++) begin
            d = mem_get(word_index(mix_addr[b_cur][i]));
            for (int j = 0; j < 16; j++) if (mix_strb[b_cur][i][j]) d[8*j+:8] = mix_data[b_cur][i][8*j+:8];
            mem_put(word_index(mix_addr[b_cur][i]), d);
          end
          mix_late_open[b_id[b_cur]]--;
        end
        b_on[b_cur] = 0;
        b_next[b_id[b_cur]]++;
        b_count--;
        b_cur = -1;
      end
      if (b_cur < 0 && b_count > 0 && !coin(bp_pct)) begin
        nc = 0;
        for (int i = 0; i < PEND; i++) begin
          if (b_on[i] && b_time[i] <= cycle && b_seq[i] == b_next[b_id[i]]) begin
            if (b_cur < 0) b_cur = i;
            else if (ooo && (rnd() % 2) == 0) b_cur = i;
            else if (!ooo && b_time[i] < b_time[b_cur]) b_cur = i;
          end
        end
      end
      if (b_cur >= 0) begin
        bvalid <= 1;
        bid <= b_id[b_cur];
        bresp <= b_err[b_cur] ? 2'b10 : 2'b00;
      end else begin
        bvalid <= 0;
      end

      // Read data
      if (rvalid && rready) begin
        if (r_beat == int'(r_len[r_cur])) begin
          r_on[r_cur] = 0;
          r_next[r_id[r_cur]]++;
          r_count--;
          r_cur  = -1;
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (r_cur < 0 && r_count > 0) begin
        for (int i = 0; i < PEND; i++) begin
          if (r_on[i] && r_time[i] <= cycle && r_seq[i] == r_next[r_id[i]]) begin
            if (r_cur < 0) r_cur = i;
            else if (ooo && (rnd() % 2) == 0) r_cur = i;
            else if (!ooo && r_time[i] < r_time[r_cur]) r_cur = i;
          end
        end
        r_beat = 0;
        if (r_cur >= 0 && r_err[r_cur]) n_err_resp++;
      end
      if (r_cur >= 0 && (!(rvalid && !rready)) && (r_beat == 0 || !coin(bp_pct))) begin
        rvalid <= 1;
        rid <= r_id[r_cur];
        rdata <= read_word(
            r_id[r_cur], beat_addr(r_addr[r_cur], r_len[r_cur], r_burst[r_cur], r_beat)
        );
        rresp <= r_err[r_cur] ? 2'b10 : 2'b00;
        rlast <= (r_beat == int'(r_len[r_cur]));
      end else if (!(rvalid && !rready)) begin
        rvalid <= 0;
        rlast  <= 0;
      end

      // Ready outputs
      awready <= (aq_count < PEND - 2) && (b_count + aq_count < PEND - 2) && !coin(bp_pct);
      wready  <= (wf_count < WFIFO - 2) && !coin(bp_pct);
      arready <= (r_count < PEND - 2) && !coin(bp_pct);
    end
  end

endmodule
