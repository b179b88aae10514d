// =============================================================================
// fj_axi_l2_master.sv : L2 AXI4 master with quiesce handshake
// =============================================================================

module fj_axi_l2_master
  import fj_tb_pkg::*;
#(
    parameter int ID_W = 6,
    parameter int SALT = 2
) (
    input  logic            clk,
    input  logic            rst_n,
    output logic            awvalid,
    input  logic            awready,
    output logic [ID_W-1:0] awid,
    output logic [    35:0] awaddr,
    output logic [     7:0] awlen,
    output logic [     2:0] awsize,
    output logic [     1:0] awburst,
    output logic            wvalid,
    input  logic            wready,
    output logic [   127:0] wdata,
    output logic [    15:0] wstrb,
    output logic            wlast,
    input  logic            bvalid,
    output logic            bready,
    input  logic [ID_W-1:0] bid,
    input  logic [     1:0] bresp,
    output logic            arvalid,
    input  logic            arready,
    output logic [ID_W-1:0] arid,
    output logic [    35:0] araddr,
    output logic [     7:0] arlen,
    output logic [     2:0] arsize,
    output logic [     1:0] arburst,
    input  logic            rvalid,
    output logic            rready,
    input  logic [ID_W-1:0] rid,
    input  logic [   127:0] rdata,
    input  logic [     1:0] rresp,
    input  logic            rlast,
    input  logic            quiesce_req,
    input  logic            quiesce_mode,
    output logic            quiesce_ack
);

  localparam int CMDS = 256;
  localparam int MAXSEQ = 65536;
  localparam int NID = 1 << ID_W;
  localparam int PER_ID = 64;
  localparam int DIRTY = 64;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int              max_out = 64;
  int              issue_gap_pct = 0;
  int              w_gap_pct = 0;
  int              b_bp_pct = 0;
  int              r_bp_pct = 0;
  bit              flush_en = 1;
  int              ack_delay = 0;
  bit              ack_block = 0;
  logic [    63:0] rng;

  // ---------------------------------------------------------------------------
  // Command table
  // ---------------------------------------------------------------------------
  bit              c_write           [  CMDS];
  logic [ID_W-1:0] c_id              [  CMDS];
  logic [    35:0] c_addr            [  CMDS];
  logic [     7:0] c_len             [  CMDS];
  logic [     2:0] c_size            [  CMDS];
  logic [     1:0] c_burst           [  CMDS];
  int              c_exp             [  CMDS];
  bit              c_issued          [  CMDS];
  logic [   127:0] c_data            [  CMDS] [16];
  logic [    15:0] c_strb            [  CMDS] [16];

  logic [   127:0] st_data           [    16];
  logic [    15:0] st_strb           [    16];

  int              t_acc             [MAXSEQ];
  int              t_done            [MAXSEQ];
  logic [     1:0] c_resp            [MAXSEQ];
  bit              c_done            [MAXSEQ];
  logic [   127:0] rd_data           [  CMDS] [16];

  logic [    35:0] dirty_addr        [ DIRTY];
  logic [   511:0] dirty_data        [ DIRTY];
  int              dirty_count;

  logic [    31:0] awid_seq;
  logic [    31:0] arid_seq;
  int              ack_wait;
  bit              ack_mode;
  int              next_seq;
  int              q_issue;
  int              n_out;
  int              n_done;
  int              cycle;
  int              errors;
  int              n_flushed;

  int              wq                [  CMDS];
  int wq_head, wq_tail, wq_count, w_beat;
  int wo[NID][PER_ID];
  int wo_head[NID];
  int wo_tail[NID];
  int ro[NID][PER_ID];
  int ro_head[NID];
  int ro_tail[NID];
  int r_beat[NID];

  function automatic logic [31:0] rnd();
    rng = xs_next(rng);
    return rng[31:0] ^ rng[63:32];
  endfunction

  // ---------------------------------------------------------------------------
  // Test tasks
  // ---------------------------------------------------------------------------
  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $display("[%0d] L2 BFM ERROR: %s", cycle, msg);
  endtask

  task automatic alloc(output int seq);
    while (next_seq - q_issue >= CMDS - 8 || n_out >= CMDS - 8 || !c_done[(next_seq - CMDS + MAXSEQ) % MAXSEQ] && next_seq >= CMDS)
      @(posedge clk);
    seq = next_seq;
    c_done[seq%MAXSEQ] = 0;
    c_issued[seq%CMDS] = 0;
    t_acc[seq%MAXSEQ] = -1;
    t_done[seq%MAXSEQ] = -1;
    next_seq++;
  endtask

  // Write from st_data and st_strb; exp is the expected BRESP, or -1 for any
  task automatic write(input int id, input logic [35:0] addr, input int len, input int size,
                       input int burst, input int exp, output int seq);
    int s;
    alloc(seq);
    s = seq % CMDS;
    c_write[s] = 1;
    c_id[s] = ID_W'(id);
    c_addr[s] = addr;
    c_len[s] = 8'(len);
    c_size[s] = 3'(size);
    c_burst[s] = 2'(burst);
    c_exp[s] = exp;
    for (int i = 0; i < 16; i++) begin
      c_data[s][i] = st_data[i];
      c_strb[s][i] = st_strb[i];
    end
  endtask

  task automatic write_line(input int id, input logic [35:0] addr, input logic [511:0] data,
                            output int seq);
    for (int i = 0; i < 4; i++) begin
      st_data[i] = data[128*i+:128];
      st_strb[i] = 16'hFFFF;
    end
    write(id, {addr[35:6], 6'd0}, 3, 4, 1, 0, seq);
  endtask

  task automatic read(input int id, input logic [35:0] addr, input int len, input int size,
                      input int burst, input int exp, output int seq);
    int s;
    alloc(seq);
    s = seq % CMDS;
    c_write[s] = 0;
    c_id[s] = ID_W'(id);
    c_addr[s] = addr;
    c_len[s] = 8'(len);
    c_size[s] = 3'(size);
    c_burst[s] = 2'(burst);
    c_exp[s] = exp;
  endtask

  task automatic read_line(input int id, input logic [35:0] addr, output int seq);
    read(id, {addr[35:6], 6'd0}, 3, 4, 1, 0, seq);
  endtask

  task automatic add_dirty(input logic [35:0] addr, input logic [511:0] data);
    dirty_addr[dirty_count] = addr;
    dirty_data[dirty_count] = data;
    dirty_count++;
  endtask

  task automatic wait_done(input int seq);
    while (!c_done[seq%MAXSEQ]) @(posedge clk);
  endtask

  task automatic wait_idle();
    while (q_issue != next_seq || n_out != 0 || awvalid || arvalid || wq_count != 0) @(posedge clk);
  endtask

  function automatic logic [511:0] line_of(input int seq);
    int s;
    s = seq % CMDS;
    return {rd_data[s][3], rd_data[s][2], rd_data[s][1], rd_data[s][0]};
  endfunction

  function automatic bit coin(input int pct);
    if (pct <= 0) return 0;
    return (rnd() % 100) < pct;
  endfunction

  initial begin
    rng = seed_state(1, SALT);
    errors = 0;
    next_seq = 0;
    q_issue = 0;
    dirty_count = 0;
    n_flushed = 0;
    cycle = 0;
    for (int i = 0; i < MAXSEQ; i++) c_done[i] = 1;
  end

  // ---------------------------------------------------------------------------
  // Bus engine
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    int s, id, seq;
    bit present;
    cycle++;
    if (!rst_n) begin
      awvalid <= 0;
      wvalid <= 0;
      arvalid <= 0;
      bready <= 0;
      rready <= 0;
      quiesce_ack <= 0;
      wq_head = 0;
      wq_tail = 0;
      wq_count = 0;
      w_beat = 0;
      n_out = 0;
      for (int i = 0; i < NID; i++) begin
        wo_head[i] = 0;
        wo_tail[i] = 0;
        ro_head[i] = 0;
        ro_tail[i] = 0;
        r_beat[i]  = 0;
      end
      // Transactions in flight are lost across a reset
      for (int k = next_seq - CMDS; k < next_seq; k++) if (k >= 0) c_done[k%MAXSEQ] = 1;
      q_issue = next_seq;
      dirty_count = 0;
    end else begin

      // Address handshakes
      if (awvalid && awready) begin
        seq = int'(awid_seq);
        t_acc[seq%MAXSEQ] = cycle;
        wq[wq_tail] = seq;
        wq_tail = (wq_tail + 1) % CMDS;
        wq_count++;
        id = int'(awid);
        wo[id][wo_tail[id]] = seq;
        wo_tail[id] = (wo_tail[id] + 1) % PER_ID;
      end
      if (arvalid && arready) begin
        seq = int'(arid_seq);
        t_acc[seq%MAXSEQ] = cycle;
        id = int'(arid);
        ro[id][ro_tail[id]] = seq;
        ro_tail[id] = (ro_tail[id] + 1) % PER_ID;
      end

      // Next address beat
      present = 0;
      if (!(awvalid && !awready) && !(arvalid && !arready)) begin
        awvalid <= 0;
        arvalid <= 0;
        if (quiesce_req && !quiesce_mode && flush_en && dirty_count > 0 && !quiesce_ack && n_out < max_out) begin
          alloc_flush(seq);
          s = seq % CMDS;
          present = 1;
          awvalid <= 1;
          awid <= c_id[s];
          awaddr <= c_addr[s];
          awlen <= c_len[s];
          awsize <= c_size[s];
          awburst <= c_burst[s];
          awid_seq <= 32'(seq);
          n_out++;
          n_flushed++;
        end else begin
          while (q_issue != next_seq && c_issued[q_issue%CMDS]) q_issue++;
          if (!quiesce_req && !quiesce_ack && q_issue != next_seq && n_out < max_out && !coin(
                  issue_gap_pct
              )) begin
            seq = q_issue;
            s = seq % CMDS;
            c_issued[s] = 1;
            q_issue++;
            n_out++;
            if (c_write[s]) begin
              awvalid <= 1;
              awid <= c_id[s];
              awaddr <= c_addr[s];
              awlen <= c_len[s];
              awsize <= c_size[s];
              awburst <= c_burst[s];
              awid_seq <= 32'(seq);
            end else begin
              arvalid <= 1;
              arid <= c_id[s];
              araddr <= c_addr[s];
              arlen <= c_len[s];
              arsize <= c_size[s];
              arburst <= c_burst[s];
              arid_seq <= 32'(seq);
            end
          end
        end
      end

      // Write data
      if (wvalid && wready) begin
        if (w_beat == int'(c_len[wq[wq_head]%CMDS])) begin
          wq_head = (wq_head + 1) % CMDS;
          wq_count--;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (!(wvalid && !wready)) begin
        if (wq_count > 0 && !coin(w_gap_pct)) begin
          s = wq[wq_head] % CMDS;
          wvalid <= 1;
          wdata  <= c_data[s][w_beat%16];
          wstrb  <= c_strb[s][w_beat%16];
          wlast  <= (w_beat == int'(c_len[s]));
        end else begin
          wvalid <= 0;
        end
      end

      // Write response
      if (bvalid && bready) begin
        id = int'(bid);
        if (wo_head[id] == wo_tail[id]) begin
          fail($sformatf("B with id %0d and no write outstanding", id));
        end else begin
          seq = wo[id][wo_head[id]];
          wo_head[id] = (wo_head[id] + 1) % PER_ID;
          s = seq % CMDS;
          if (c_exp[s] >= 0 && int'(bresp) != c_exp[s])
            fail($sformatf(
                 "write %0d addr %h len %0d burst %0d: BRESP %0d, expected %0d",
                 seq,
                 c_addr[s],
                 c_len[s],
                 c_burst[s],
                 bresp,
                 c_exp[s]
                 ));
          c_resp[seq%MAXSEQ] = bresp;
          t_done[seq%MAXSEQ] = cycle;
          c_done[seq%MAXSEQ] = 1;
          n_out--;
          n_done++;
        end
      end

      // Read data
      if (rvalid && rready) begin
        id = int'(rid);
        if (ro_head[id] == ro_tail[id]) begin
          fail($sformatf("R with id %0d and no read outstanding", id));
        end else begin
          seq = ro[id][ro_head[id]];
          s = seq % CMDS;
          rd_data[s][r_beat[id]%16] = rdata;
          if (c_exp[s] >= 0 && int'(rresp) != c_exp[s])
            fail($sformatf(
                 "read %0d addr %h: RRESP %0d, expected %0d", seq, c_addr[s], rresp, c_exp[s]));
          if (rlast != (r_beat[id] == int'(c_len[s])))
            fail($sformatf("read %0d: RLAST wrong at beat %0d", seq, r_beat[id]));
          if (rlast) begin
            ro_head[id] = (ro_head[id] + 1) % PER_ID;
            r_beat[id] = 0;
            c_resp[seq%MAXSEQ] = rresp;
            t_done[seq%MAXSEQ] = cycle;
            c_done[seq%MAXSEQ] = 1;
            n_out--;
            n_done++;
          end else begin
            r_beat[id]++;
          end
        end
      end
      bready <= !coin(b_bp_pct);
      rready <= !coin(r_bp_pct);

      // Quiesce acknowledge
      if (!quiesce_req) begin
        if (quiesce_ack && ack_mode) dirty_count = 0;
        quiesce_ack <= 0;
        ack_wait = 0;
      end else if (!quiesce_ack) begin
        // An AW issued in this same step is not yet visible in awvalid
        if (!present && !awvalid && !arvalid && wq_count == 0 && !wvalid &&
            (quiesce_mode || !flush_en || dirty_count == 0) && !ack_block) begin
          if (ack_wait >= ack_delay) begin
            quiesce_ack <= 1;
            ack_mode = quiesce_mode;
          end
          ack_wait++;
        end
      end
    end
  end

  task automatic alloc_flush(output int seq);
    int s;
    seq = next_seq;
    next_seq++;
    s = seq % CMDS;
    c_done[seq%MAXSEQ] = 0;
    c_issued[s] = 1;
    c_write[s] = 1;
    c_id[s] = ID_W'(NID - 1);
    dirty_count--;
    c_addr[s]  = {dirty_addr[dirty_count][35:6], 6'd0};
    c_len[s]   = 8'd3;
    c_size[s]  = 3'd4;
    c_burst[s] = 2'd1;
    c_exp[s]   = 0;
    for (int i = 0; i < 4; i++) begin
      c_data[s][i] = dirty_data[dirty_count][128*i+:128];
      c_strb[s][i] = 16'hFFFF;
    end
  endtask

endmodule
