// =============================================================================
// fj_tb_cover.sv : cover points of the top-level test plan
// =============================================================================

`timescale 1ns / 1ps

module fj_tb_cover (
    input logic         clk,
    input logic         rst_n,
    // L2 slave
    input logic         s_awvalid,
    input logic         s_awready,
    input logic [ 35:0] s_awaddr,
    input logic         s_bvalid,
    input logic         s_bready,
    // DRAM master
    input logic         d_awvalid,
    input logic         d_awready,
    input logic [  7:0] d_awid,
    input logic [ 35:0] d_awaddr,
    input logic         d_wvalid,
    input logic         d_wready,
    input logic [127:0] d_wdata,
    input logic         d_wlast,
    input logic         d_bvalid,
    input logic         d_bready,
    input logic [  7:0] d_bid,
    // MRAM master, as the design sees it
    input logic         m_awvalid,
    input logic         m_awready,
    input logic [ 29:0] m_awaddr,
    input logic         m_wvalid,
    input logic         m_wready,
    input logic [127:0] m_wdata,
    input logic         m_wlast,
    // Quiesce, error lines and APB
    input logic         quiesce_req,
    input logic         quiesce_mode,
    input logic         quiesce_ack,
    input logic [ 15:0] err_valid,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic         pready,
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [ 31:0] prdata
);

  localparam logic [1:0] SRC_L2 = 2'd0;
  localparam logic [1:0] SRC_UNDO = 2'd1;

  localparam logic [11:0] A_ERRLOG_DATA0 = 12'h068;
  localparam logic [11:0] A_CNT3 = 12'h10C;
  localparam logic [11:0] A_RESTORE_STATUS = 12'h160;
  localparam logic [11:0] A_MRAM_ARENA_BASE = 12'h0E4;
  localparam logic [11:0] A_MRAM_ARENA_PAGES = 12'h0E8;

  localparam logic [29:0] SB_END = 30'h2000;
  localparam int ARENAS = 8;

  localparam logic [7:0] EV_UNDO_AXI_ERR = 8'h02;
  localparam logic [7:0] EV_RING_OVERFLOW = 8'h03;
  localparam logic [7:0] EV_CKPT_DROPPED = 8'h04;
  localparam logic [7:0] EV_ROLLBACK_REFUSED = 8'h08;
  localparam logic [7:0] EV_ROLLBACK_ESCALATE = 8'h09;
  localparam logic [7:0] EV_TRIE_LOST = 8'h0C;
  localparam logic [7:0] EV_ROLLBACK_ABANDON = 8'h0F;
  localparam logic [7:0] EV_REDO_ABORT = 8'h10;
  localparam logic [7:0] EV_RESTORE_FAILED = 8'h13;
  localparam logic [7:0] EV_RING_LINE_BAD = 8'h14;
  localparam logic [7:0] EV_POINT_LOST = 8'h15;

  localparam logic [1:0] RS_DONE = 2'd2;
  localparam logic [1:0] LEVEL_HOUR = 2'd2;

  import "DPI-C" function void fj_cov_on_exit();
  initial fj_cov_on_exit();

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // APB reads and configuration
  // ---------------------------------------------------------------------------
  logic apb_rd, apb_wr, log_rd, status_rd;
  logic [ 7:0] log_code;
  logic [15:0] log_detail;
  assign apb_rd     = psel && penable && pready && !pwrite;
  assign apb_wr     = psel && penable && pready && pwrite;
  assign log_rd     = apb_rd && paddr == A_ERRLOG_DATA0;
  assign log_code   = prdata[7:0];
  assign log_detail = prdata[31:16];
  assign status_rd  = apb_rd && paddr == A_RESTORE_STATUS && prdata[1:0] == RS_DONE;

  logic [29:0] arena_base;
  logic [29:0] arena_end;
  always @(posedge clk) begin
    if (apb_wr && paddr == A_MRAM_ARENA_BASE) arena_base <= pwdata[29:0];
    if (apb_wr && paddr == A_MRAM_ARENA_PAGES) arena_end <= 30'({pwdata[17:0], 12'd0} * ARENAS);
  end

  // ---------------------------------------------------------------------------
  // Writes held behind their record
  // ---------------------------------------------------------------------------
  // Record lines are paired with their AW by ordinal, because W beats may
  // run ahead of the AW, and with their B by ID.
  longint        slave_aw_cycle[logic [29:0]];
  longint        record_b_cycle[logic [29:0]];
  logic   [ 7:0] d_aw_ids      [$];
  logic   [29:0] d_w_lines     [$];
  logic   [ 7:0] rec_ids       [$];
  logic   [29:0] rec_lines     [$];
  logic   [29:0] aw_line;
  bit            seen_aw;
  bit            seen_b;
  bit            d_w_first;
  int            writes_open;
  bit            write_held;

  always @(posedge clk) begin
    write_held <= 1'b0;
    if (!rst_n) begin
      d_aw_ids.delete();
      d_w_lines.delete();
      rec_ids.delete();
      rec_lines.delete();
      d_w_first   = 1'b1;
      writes_open = 0;
    end else begin
      if (s_awvalid && s_awready) begin
        slave_aw_cycle[s_awaddr[35:6]] = cycle;
        writes_open++;
      end
      if (s_bvalid && s_bready) writes_open--;

      if (d_awvalid && d_awready) begin
        d_aw_ids.push_back(d_awid);
        aw_line = d_awaddr[35:6];
        seen_aw = slave_aw_cycle.exists(aw_line);
        seen_b  = record_b_cycle.exists(aw_line);
        if (d_awid[7:6] == SRC_L2 && seen_aw && seen_b)
          write_held <= record_b_cycle[aw_line] >= slave_aw_cycle[aw_line];
      end
      if (d_wvalid && d_wready) begin
        if (d_w_first) d_w_lines.push_back(d_wdata[29:0]);
        d_w_first = d_wlast;
      end
      while (d_aw_ids.size() > 0 && d_w_lines.size() > 0) begin
        if (d_aw_ids[0][7:6] == SRC_UNDO) begin
          rec_ids.push_back(d_aw_ids[0]);
          rec_lines.push_back(d_w_lines[0]);
        end
        void'(d_aw_ids.pop_front());
        void'(d_w_lines.pop_front());
      end

      if (d_bvalid && d_bready && d_bid[7:6] == SRC_UNDO) begin
        for (int i = 0; i < rec_ids.size(); i++) begin
          if (rec_ids[i] == d_bid) begin
            record_b_cycle[rec_lines[i]] = cycle;
            rec_ids.delete(i);
            rec_lines.delete(i);
            break;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Superblocks written to MRAM
  // ---------------------------------------------------------------------------
  localparam int SB_FLAGS_BEAT = 4;

  // Beats 4 and 5 of each burst: the flags and chain entry 0
  logic [ 29:0] m_aw_addrs      [$];
  logic [255:0] m_w_bursts      [$];
  logic [255:0] m_w_beats;
  logic [255:0] sb;
  int           m_w_beat;
  bit           mark_seen;
  int           arena_writes;
  bit           rst_prev;
  bit           reset_before_sb;
  bit           minute_merge;
  bit           hour_merge;
  bit           hour_to_base;
  bit           base_applied;

  always @(posedge clk) begin
    minute_merge <= 1'b0;
    hour_merge <= 1'b0;
    hour_to_base <= 1'b0;
    base_applied <= 1'b0;

    // A reset cuts the commit when arena writes have no superblock yet
    reset_before_sb <= rst_prev && !rst_n && arena_writes > 0;
    rst_prev = rst_n;
    if (!rst_n) begin
      arena_writes = 0;
      m_aw_addrs.delete();
      m_w_bursts.delete();
      m_w_beat  = 0;
      mark_seen = 1'b0;
    end else begin
      if (m_awvalid && m_awready) begin
        m_aw_addrs.push_back(m_awaddr);
        if (m_awaddr < SB_END) arena_writes = 0;
        else if (m_awaddr >= arena_base && m_awaddr - arena_base < arena_end) arena_writes++;
      end
      if (m_wvalid && m_wready) begin
        if (m_w_beat == SB_FLAGS_BEAT) m_w_beats[127:0] = m_wdata;
        if (m_w_beat == SB_FLAGS_BEAT + 1) m_w_beats[255:128] = m_wdata;
        m_w_beat++;
        if (m_wlast) begin
          m_w_bursts.push_back(m_w_beats);
          m_w_beat = 0;
        end
      end

      // Beat 4: [0] base valid, [2] apply mark, [39:32] seconds, [47:40]
      // minutes; beat 5: chain entry 0 with its level in [2:1]
      while (m_aw_addrs.size() > 0 && m_w_bursts.size() > 0) begin
        sb = m_w_bursts.pop_front();
        if (m_aw_addrs.pop_front() < SB_END) begin
          minute_merge <= sb[39:32] >= 8'd2;
          hour_merge   <= sb[47:40] >= 8'd2;
          hour_to_base <= sb[2] && sb[130:129] == LEVEL_HOUR;
          base_applied <= mark_seen && !sb[2] && sb[0];
          mark_seen = sb[2];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  default clocking @(posedge clk);
  endclocking

  // Write path
  cp_write_held_for_record :
  cover property (disable iff (!rst_n) write_held);
  cp_filter_evict_rewrite :
  cover property (disable iff (!rst_n) apb_rd && paddr == A_CNT3 && prdata != 32'd0);

  // Undo aborts
  cp_abort_old_read_err :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_UNDO_AXI_ERR && log_detail == 16'd0);
  cp_abort_record_write_err :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_UNDO_AXI_ERR && log_detail == 16'd1);
  cp_discarded_read_err :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_UNDO_AXI_ERR && log_detail == 16'd2);
  cp_abort_ring_overflow :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_RING_OVERFLOW);
  cp_abort_trie_lost :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_TRIE_LOST);
  cp_ckpt_dropped :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_CKPT_DROPPED);

  // Redo aborts, one per cause
  cp_redo_abort_mram_write :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_REDO_ABORT && log_detail == 16'd1);
  cp_redo_abort_exhaustion :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_REDO_ABORT && log_detail == 16'd2);
  cp_redo_abort_commit_check :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_REDO_ABORT && log_detail == 16'd3);
  cp_redo_abort_overrun :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_REDO_ABORT && log_detail == 16'd4);
  cp_redo_abort_rollback :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_REDO_ABORT && log_detail == 16'd5);
  cp_redo_abort_lost_trie :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_REDO_ABORT && log_detail == 16'd6);
  cp_redo_abort_sb_write :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_REDO_ABORT && log_detail == 16'd7);

  // Rollback
  cp_rollback_writes_in_flight :
  cover property (disable iff (!rst_n) quiesce_req && quiesce_mode && !quiesce_ack && writes_open > 0);
  cp_rollback_in_checkpoint :
  cover property (disable iff (!rst_n) quiesce_req && $past(quiesce_req) && $rose(quiesce_mode));
  cp_error_during_rollback :
  cover property (disable iff (!rst_n) quiesce_req && quiesce_mode && err_valid != 16'd0);
  cp_rollback_refused_depth :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_ROLLBACK_REFUSED && log_detail == 16'd1);
  cp_rollback_escalate :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_ROLLBACK_ESCALATE);
  cp_rollback_abandon :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_ROLLBACK_ABANDON);

  // Commit and free list
  cp_reset_before_sb :
  cover property (reset_before_sb);
  cp_apply_on_exhaustion :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_POINT_LOST && log_detail == 16'd2);
  cp_ring_line_bad :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_RING_LINE_BAD);

  // Base apply and consolidation
  cp_base_apply :
  cover property (disable iff (!rst_n) base_applied);
  cp_apply_bad_source :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_POINT_LOST && log_detail == 16'd1);
  cp_consol_minute :
  cover property (disable iff (!rst_n) minute_merge);
  cp_consol_hour :
  cover property (disable iff (!rst_n) hour_merge);
  cp_consol_hour_to_base :
  cover property (disable iff (!rst_n) hour_to_base);
  cp_consol_merged_lost :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_POINT_LOST && log_detail == 16'd3);

  // Restore: STATE [1:0], SLOT [2], CHAIN [8:6], VALID [11:9], OTHER [12],
  // POSITION [23:20]
  cp_restore_slot0 :
  cover property (disable iff (!rst_n) status_rd && !prdata[2]);
  cp_restore_slot1 :
  cover property (disable iff (!rst_n) status_rd && prdata[2]);
  cp_restore_fallback :
  cover property (disable iff (!rst_n) status_rd && prdata[11:9] < prdata[8:6]);
  cp_restore_other_slot :
  cover property (disable iff (!rst_n) status_rd && prdata[12]);
  cp_restore_position :
  cover property (disable iff (!rst_n) status_rd && prdata[23:20] != 4'd0);
  cp_restore_no_point :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_RESTORE_FAILED && log_detail == 16'd1);
  cp_restore_line_failed :
  cover property (disable iff (!rst_n) log_rd && log_code == EV_RESTORE_FAILED && log_detail == 16'd2);

endmodule

bind tb_top fj_tb_cover u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_awvalid   (s_awvalid),
    .s_awready   (s_awready),
    .s_awaddr    (s_awaddr),
    .s_bvalid    (s_bvalid),
    .s_bready    (s_bready),
    .d_awvalid   (d_awvalid),
    .d_awready   (d_awready),
    .d_awid      (d_awid),
    .d_awaddr    (d_awaddr),
    .d_wvalid    (d_wvalid),
    .d_wready    (d_wready),
    .d_wdata     (d_wdata),
    .d_wlast     (d_wlast),
    .d_bvalid    (d_bvalid),
    .d_bready    (d_bready),
    .d_bid       (d_bid),
    .m_awvalid   (m_awvalid),
    .m_awready   (m_awready_dut),
    .m_awaddr    (m_awaddr),
    .m_wvalid    (m_wvalid),
    .m_wready    (m_wready),
    .m_wdata     (m_wdata),
    .m_wlast     (m_wlast),
    .quiesce_req (quiesce_req),
    .quiesce_mode(quiesce_mode),
    .quiesce_ack (quiesce_ack),
    .err_valid   (err_valid),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .pready      (pready),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .prdata      (prdata)
);
