// =============================================================================
// fj_commit_sb.sv : superblock reader and writer
// =============================================================================

module fj_commit_sb
  import fj_cpr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slot scan at start
    input  logic        i_scan,
    output logic        o_scan_done,
    output logic [63:0] o_scan_seq,

    // Restored superblock: its sequence number and slot
    input logic        i_resume,
    input logic [63:0] i_resume_seq,
    input logic        i_resume_slot,

    // Writes
    input  logic        i_write,
    input  sb_t         i_sb,
    input  logic        i_both,
    input  logic        i_retry,
    output logic        o_write_done,
    output logic        o_write_ok,
    output logic        o_good,
    output logic        o_bad,
    output logic        o_out_slot,
    output logic [63:0] o_out_seq,
    output logic        o_ready,

    // MRAM client
    output logic   o_mram_aw_valid,
    input  logic   i_mram_aw_ready,
    output mem_a_t o_mram_aw,
    output logic   o_mram_w_valid,
    input  logic   i_mram_w_ready,
    output mem_w_t o_mram_w,
    input  logic   i_mram_b_valid,
    input  mem_b_t i_mram_b,
    output logic   o_mram_ar_valid,
    input  logic   i_mram_ar_ready,
    output mem_a_t o_mram_ar,
    input  logic   i_mram_r_valid,
    input  mem_r_t i_mram_r
);

  localparam logic [3:0] LAST_BEAT = 4'(SB_BEATS - 1);
  localparam logic [1:0] MAX_ERRORS = 2'd3;

  typedef enum logic [2:0] {
    S_IDLE,
    S_READ,
    S_RECV,
    S_CHECK,
    S_CRC,
    S_ADDR,
    S_DATA,
    S_RESP
  } state_e;

  state_e        state_r;
  logic   [ 3:0] beat_r;
  sb_t           sb_r;
  crc_t          crc_r;
  logic   [63:0] seq_r;
  logic          slot_r;
  logic          next_slot_r;
  logic          both_r;
  logic          second_r;
  logic          retry_r;
  logic   [ 1:0] errors_r;
  logic          ok_r;
  beat_t         cur_beat;
  logic          b_ok;
  logic          rewrite;

  // Reader state
  logic          read_slot_r;
  logic          read_bad_r;
  logic   [63:0] read_seq_r;
  logic   [63:0] best_seq_r;
  crc_t          read_crc_r;
  logic          read_match_r;
  beat_t         r_beat;
  beat_t         r_beat_clean;
  logic          head_ok;
  logic          state_ok;

  assign cur_beat = sb_r[beat_r*DATA_W+:DATA_W];
  assign b_ok = (i_mram_b.resp == AXI_OKAY) || (i_mram_b.resp == AXI_EXOKAY);

  // ---------------------------------------------------------------------------
  // Slot read checks
  // ---------------------------------------------------------------------------
  assign r_beat = i_mram_r.data;
  assign r_beat_clean = (beat_r == LAST_BEAT) ? {32'd0, r_beat[95:0]} : r_beat;
  assign head_ok = (r_beat[95:64] == SB_MAGIC) && (r_beat[103:96] == SB_VERSION);
  assign state_ok = (r_beat[8:6] <= 3'(CHAIN_MAX)) && (!r_beat[2] || (r_beat[5:3] < r_beat[8:6]));

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      beat_r       <= '0;
      seq_r        <= '0;
      slot_r       <= 1'b0;
      next_slot_r  <= 1'b1;
      both_r       <= 1'b0;
      second_r     <= 1'b0;
      retry_r      <= 1'b0;
      errors_r     <= '0;
      ok_r         <= 1'b0;
      read_slot_r  <= 1'b0;
      read_bad_r   <= 1'b0;
      best_seq_r   <= '0;
      o_scan_done  <= 1'b0;
      o_write_done <= 1'b0;
      o_write_ok   <= 1'b0;
      o_good       <= 1'b0;
      o_bad        <= 1'b0;
    end else begin
      o_scan_done  <= 1'b0;
      o_write_done <= 1'b0;
      o_good       <= 1'b0;
      o_bad        <= 1'b0;

      case (state_r)
        S_IDLE: begin
          beat_r <= '0;
          if (i_scan) begin
            read_slot_r <= 1'b0;
            best_seq_r  <= '0;
            state_r     <= S_READ;
          end else if (i_write) begin
            both_r   <= i_both;
            retry_r  <= i_retry;
            second_r <= 1'b0;
            errors_r <= '0;
            ok_r     <= 1'b1;
            seq_r    <= seq_r + 1'b1;
            slot_r   <= next_slot_r;
            state_r  <= S_CRC;
          end
        end

        // Both slots are read one after the other
        S_READ: begin
          read_bad_r <= 1'b0;
          beat_r     <= '0;
          if (i_mram_ar_ready) state_r <= S_RECV;
        end

        S_RECV: begin
          if (i_mram_r_valid) begin
            beat_r <= beat_r + 1'b1;
            if ((i_mram_r.resp != AXI_OKAY) && (i_mram_r.resp != AXI_EXOKAY)) read_bad_r <= 1'b1;
            if (beat_r == 4'd0) begin
              read_seq_r <= r_beat[63:0];
              if (!head_ok) read_bad_r <= 1'b1;
            end
            if ((beat_r == 4'd4) && !state_ok) read_bad_r <= 1'b1;
            if (beat_r == LAST_BEAT) state_r <= S_CHECK;
          end
        end

        S_CHECK: begin
          if (!read_bad_r && read_match_r && (read_seq_r > best_seq_r)) best_seq_r <= read_seq_r;
          if (!read_slot_r) begin
            read_slot_r <= 1'b1;
            state_r     <= S_READ;
          end else begin
            o_scan_done <= 1'b1;
            seq_r       <= (!read_bad_r && read_match_r && (read_seq_r > best_seq_r)) ? read_seq_r :
                                                                                      best_seq_r;
            // The first write goes to the slot that does not hold the newest superblock
            next_slot_r <= !(!read_bad_r && read_match_r && (read_seq_r > best_seq_r));
            state_r <= S_IDLE;
          end
        end

        // The CRC runs over the image before the burst is issued
        S_CRC: begin
          beat_r <= beat_r + 1'b1;
          if (beat_r == LAST_BEAT) state_r <= S_ADDR;
        end

        S_ADDR: begin
          beat_r <= '0;
          if (i_mram_aw_ready) state_r <= S_DATA;
        end

        S_DATA: begin
          if (i_mram_w_ready) begin
            beat_r <= beat_r + 1'b1;
            if (beat_r == LAST_BEAT) state_r <= S_RESP;
          end
        end

        default: begin
          if (i_mram_b_valid) begin
            if (b_ok) begin
              o_good      <= 1'b1;
              errors_r    <= '0;
              next_slot_r <= !slot_r;
            end else begin
              o_bad    <= 1'b1;
              errors_r <= errors_r + 1'b1;
              // A retried image counts as written once a retry completes
              if (!retry_r) ok_r <= 1'b0;
            end

            // Second copy, retry of a failed write, or done
            if (rewrite && b_ok) begin
              second_r <= 1'b1;
              seq_r    <= seq_r + 1'b1;
              slot_r   <= !slot_r;
              beat_r   <= '0;
              state_r  <= S_CRC;
            end else if (rewrite) begin
              seq_r   <= seq_r + 1'b1;
              beat_r  <= '0;
              state_r <= S_CRC;
            end else begin
              o_write_done <= 1'b1;
              o_write_ok   <= b_ok && ok_r;
              state_r      <= S_IDLE;
            end
          end
        end
      endcase

      // The next superblock follows the restored one in the other slot
      if (i_resume) begin
        seq_r       <= i_resume_seq;
        next_slot_r <= !i_resume_slot;
        errors_r    <= '0;
      end
    end
  end

  // Slot and sequence of the write whose response is reported
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_out_slot <= 1'b0;
      o_out_seq  <= '0;
    end else if ((state_r == S_RESP) && i_mram_b_valid) begin
      o_out_slot <= slot_r;
      o_out_seq  <= seq_r;
    end
  end
  assign o_ready = (state_r == S_IDLE);

  // ---------------------------------------------------------------------------
  // CRC and image
  // ---------------------------------------------------------------------------
  assign rewrite = (state_r == S_RESP) && i_mram_b_valid &&
      ((b_ok && both_r && !second_r) || (!b_ok && retry_r && (errors_r + 1'b1 != MAX_ERRORS)));

  always_ff @(posedge i_clk) begin
    if ((state_r == S_IDLE) && i_write) begin
      sb_r          <= i_sb;
      sb_r.head.seq <= seq_r + 1'b1;
      sb_r.crc      <= '0;
    end else if (rewrite) begin
      sb_r.head.seq <= seq_r + 1'b1;
      sb_r.crc      <= '0;
    end else if ((state_r == S_CRC) && (beat_r == LAST_BEAT)) begin
      sb_r.crc <= crc32c_beat(crc_r, cur_beat) ^ CRC_XOROUT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_CRC) begin
      crc_r <= crc32c_beat((beat_r == '0) ? CRC_INIT : crc_r, cur_beat);
    end
  end

  // ---------------------------------------------------------------------------
  // MRAM ports
  // ---------------------------------------------------------------------------
  assign o_mram_aw_valid = (state_r == S_ADDR);
  assign o_mram_aw.addr  = PA_W'(slot_r ? SB_ADDR1 : SB_ADDR0);
  assign o_mram_aw.len   = 8'(SB_BEATS - 1);
  assign o_mram_aw.id    = '0;

  assign o_mram_w_valid  = (state_r == S_DATA);
  assign o_mram_w.data   = cur_beat;
  assign o_mram_w.strb   = '1;
  assign o_mram_w.last   = (beat_r == LAST_BEAT);

  assign o_mram_ar_valid = (state_r == S_READ);
  assign o_mram_ar.addr  = PA_W'(read_slot_r ? SB_ADDR1 : SB_ADDR0);
  assign o_mram_ar.len   = 8'(SB_BEATS - 1);
  assign o_mram_ar.id    = '0;

  // Slot read CRC
  always_ff @(posedge i_clk) begin
    if (i_mram_r_valid && (state_r == S_RECV)) begin
      read_crc_r <= crc32c_beat((beat_r == '0) ? CRC_INIT : read_crc_r, r_beat_clean);
    end
    if (i_mram_r_valid && (state_r == S_RECV) && (beat_r == LAST_BEAT)) begin
      read_match_r <= ((crc32c_beat(read_crc_r, r_beat_clean) ^ CRC_XOROUT) == r_beat[127:96]);
    end
  end

  assign o_scan_seq = best_seq_r;

  // Fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_mram_b.id, i_mram_r.id, i_mram_r.last};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_request_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_scan || i_write || i_resume) |-> o_ready)
  else $error("fj_commit_sb: request while busy");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mram_b_valid |-> (state_r == S_RESP))
  else $error("fj_commit_sb: B with no write open");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mram_r_valid |-> (state_r == S_RECV))
  else $error("fj_commit_sb: read data with no read open");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mram_r_valid |-> (i_mram_r.last == (beat_r == LAST_BEAT)))
  else $error("fj_commit_sb: read burst length mismatch");
`endif

endmodule
