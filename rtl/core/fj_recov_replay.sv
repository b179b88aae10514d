// =============================================================================
// fj_recov_replay.sv : undo record reader, checker and line restorer
// =============================================================================

module fj_recov_replay
  import fj_cpr_pkg::*;
  import fj_recov_pkg::*;
#(
    localparam int unsigned RBAD_W = RBAD_AXI + 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  page_t                         i_ring_base,
    input  logic        [           23:0] i_ring_pages,
    input  region_t     [NUM_REGIONS-1:0] i_region,
    input  logic                          i_start,
    input  logic                          i_write,
    input  logic                          i_stop,
    input  seq_t                          i_count,
    input  ring_pos_t                     i_first_pos,
    input  seq_t                          i_first_seq,
    input  seq_t        [   RETAINED-1:0] i_seg_off,
    input  gin_t        [   RETAINED-1:0] i_seg_gin,
    output logic                          o_busy,
    output logic                          o_done,
    output replay_res_e                   o_result,
    output logic        [     RBAD_W-1:0] o_bad_flags,
    output pa_t                           o_bad_addr,
    output logic                          o_cnt_restored,
    output logic                          o_dram_aw_valid,
    input  logic                          i_dram_aw_ready,
    output mem_a_t                        o_dram_aw,
    output logic                          o_dram_w_valid,
    input  logic                          i_dram_w_ready,
    output mem_w_t                        o_dram_w,
    input  logic                          i_dram_b_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The B identifier is only checked by an assertion, every write uses one ID.
    input  mem_b_t                        i_dram_b,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          o_dram_ar_valid,
    input  logic                          i_dram_ar_ready,
    output mem_a_t                        o_dram_ar,
    input  logic                          i_dram_r_valid,
    input  mem_r_t                        i_dram_r
);

  localparam int unsigned ROB_N = REPLAY_READS;
  localparam int unsigned ROB_IDX_W = $clog2(ROB_N);
  localparam int unsigned PTR_W = ROB_IDX_W + 1;
  localparam int unsigned OUT_W = $clog2(ROB_N + 1);
  localparam int unsigned BQ_COUNT_W = $clog2(ROB_N + 1);
  localparam iid_t WR_IID = iid_t'(ROB_N);
  localparam logic [7:0] RD_LEN = 8'(RECORD_BEATS - 1);
  localparam logic [7:0] WR_LEN = 8'(LINE_BEATS - 1);
  localparam logic [PTR_W-1:0] ROB_FULL = PTR_W'(ROB_N);
  localparam logic [2:0] LAST_REC_BEAT = 3'(RECORD_BEATS - 1);
  localparam logic [1:0] LAST_LINE_BEAT = 2'(LINE_BEATS - 1);
  localparam int unsigned VS_BURSTS = 4;
  localparam iid_t VS_IID = iid_t'(0);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [ROB_IDX_W-1:0] idx_t;

  // One validate burst: the records of one ring page, oldest address first
  typedef struct packed {
    ring_pos_t  first;
    logic [5:0] last_slot;
    seq_t       first_k;
  } vs_burst_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                     run_r;
  logic                     write_r;
  logic                     halt_r;
  logic                     bad_r;
  logic        [RBAD_W-1:0] bad_flags_r;
  pa_t                      bad_addr_r;
  logic                     done_r;
  replay_res_e              result_r;

  seq_t                     iss_left_r;
  ring_pos_t                iss_pos_r;
  ptr_t                     iss_ptr_r;
  logic                     ar_valid_r;
  mem_a_t                   ar_r;
  logic        [ OUT_W-1:0] rd_out_r;

  logic        [       2:0] rob_beats_r [ROB_N];
  logic        [ ROB_N-1:0] rob_done_r;
  logic        [ ROB_N-1:0] rob_err_r;
  crc_t                     rob_crc_r   [ROB_N];
  rec_hdr_t                 rob_hdr_r   [ROB_N];
  beat_t                    rob_data_r  [ROB_N] [LINE_BEATS];

  ptr_t                     chk_ptr_r;
  seq_t                     chk_left_r;
  seq_t                     chk_idx_r;
  seq_t                     exp_seq_r;
  gin_t                     exp_gin_r;
  ring_pos_t                chk_pos_r;
  logic                     stage_r;
  logic        [RBAD_W-1:0] flags_r;

  ptr_t                     aw_ptr_r;
  ptr_t                     w_ptr_r;
  logic        [       1:0] w_beat_r;
  logic                     aw_valid_r;
  mem_a_t                   aw_r;
  logic                     w_valid_r;
  mem_w_t                   w_r;
  logic                     restored_r;
  logic                     vs_room;
  logic        [       2:0] vs_beat_r;
  crc_t                     vs_crc_r;

  // ---------------------------------------------------------------------------
  // Record issue
  // ---------------------------------------------------------------------------
  ptr_t                     occupancy;
  logic                     ar_done;
  logic                     issue;
  logic                     issue_room;
  idx_t                     iss_idx;

  assign occupancy = iss_ptr_r - w_ptr_r;
  assign ar_done = ar_valid_r && i_dram_ar_ready;
  assign iss_idx = iss_ptr_r[ROB_IDX_W-1:0];
  assign issue_room = write_r ? (occupancy != ROB_FULL) : vs_room;
  assign issue = run_r && !halt_r && (iss_left_r != '0) && issue_room &&
      (!ar_valid_r || i_dram_ar_ready);

  // ---------------------------------------------------------------------------
  // Validate bursts
  // ---------------------------------------------------------------------------
  // The validate pass keeps no data, so it reads every target record of a
  // ring page in one burst and checks the records as they stream in. Pages
  // are taken newest first, so a failure in a burst is older than every
  // record of the bursts before it.
  logic      [                    5:0] vb_count;
  ring_pos_t                           vb_first;
  logic      [                    7:0] vb_len;
  seq_t                                iss_k_r;
  vs_burst_t                           vb_push;
  logic                                vs_pop;
  vs_burst_t                           vs_head;
  // verilator lint_off UNUSEDSIGNAL
  logic                                vs_valid;  // assertion only
  logic      [$clog2(VS_BURSTS+1)-1:0] vs_count;  // assertion only
  // verilator lint_on UNUSEDSIGNAL

  assign vb_count = (iss_left_r < 32'(iss_pos_r.slot) + 32'd1) ? 6'(iss_left_r) :
      iss_pos_r.slot + 6'd1;
  assign vb_first.page = iss_pos_r.page;
  assign vb_first.slot = iss_pos_r.slot + 6'd1 - vb_count;
  assign vb_len = {vb_count, 2'b0} + {2'b0, vb_count} - 8'd1;

  assign vb_push.first = vb_first;
  assign vb_push.last_slot = iss_pos_r.slot;
  assign vb_push.first_k = iss_k_r + 32'(vb_count) - 32'd1;

  fj_fifo #(
      .WIDTH($bits(vs_burst_t)),
      .DEPTH(VS_BURSTS)
  ) u_vs_bursts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue && !write_r),
      .o_ready(vs_room),
      .i_data (vb_push),
      .o_valid(vs_valid),
      .i_ready(vs_pop),
      .o_data (vs_head),
      .o_count(vs_count)
  );

  // ---------------------------------------------------------------------------
  // Read data and running CRC
  // ---------------------------------------------------------------------------
  // R is registered before the CRC step to keep the 128-bit XOR tree off the
  // DRAM input pins and the ID decode.
  logic   r_valid_r;
  mem_r_t r_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r_valid_r <= 1'b0;
    else r_valid_r <= i_dram_r_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_dram_r_valid) r_r <= i_dram_r;
  end

  idx_t        r_idx;
  logic  [2:0] r_beat;
  logic        r_last;
  logic        r_first;
  crc_t        r_crc_in;
  beat_t       r_crc_data;
  crc_t        r_crc;

  assign r_idx      = r_r.id[ROB_IDX_W-1:0];
  assign r_beat     = write_r ? rob_beats_r[r_idx] : vs_beat_r;
  assign r_last     = r_valid_r && r_r.last;
  assign r_first    = (r_beat == '0);
  assign r_crc_in   = r_first ? CRC_INIT : (write_r ? rob_crc_r[r_idx] : vs_crc_r);
  // The header's CRC field counts as zero
  assign r_crc_data = r_first ? {32'h0, r_r.data[95:0]} : r_r.data;
  assign r_crc      = crc32c_beat(r_crc_in, r_crc_data);

  // ---------------------------------------------------------------------------
  // Validate stream
  // ---------------------------------------------------------------------------
  logic            vs_fresh_r;
  logic      [5:0] vs_slot_r;
  seq_t            vs_k_r;
  rec_hdr_t        vs_hdr_r;
  logic            vs_err_r;
  logic            vs_rec_r;
  seq_t            vs_rec_k_r;
  ring_pos_t       vs_rec_pos_r;
  crc_t            vs_rec_crc_r;
  logic            vs_rec_err_r;
  seq_t            vs_stage_k_r;
  ring_pos_t       vs_stage_pos_r;
  seq_t            bad_k_r;
  logic            vs_beat;
  logic      [5:0] vs_slot;
  seq_t            vs_k;
  logic            vs_rec_end;
  logic            vs_last_due;
  logic            vs_err;
  seq_t            vs_exp_seq;
  gin_t            vs_exp_gin;

  assign vs_beat = r_valid_r && !write_r;
  assign vs_slot = vs_fresh_r ? vs_head.first.slot : vs_slot_r;
  assign vs_k = vs_fresh_r ? vs_head.first_k : vs_k_r;
  assign vs_rec_end = (vs_beat_r == LAST_REC_BEAT) || r_r.last;
  assign vs_last_due = (vs_beat_r == LAST_REC_BEAT) && (vs_slot == vs_head.last_slot);
  assign vs_err      = (r_first ? 1'b0 : vs_err_r) || (r_r.resp != AXI_OKAY) ||
      (r_r.last != vs_last_due);
  assign vs_pop = vs_beat && r_r.last;
  assign vs_exp_seq = i_first_seq - vs_rec_k_r;

  // Segment of a record by its index, as for next_gin below
  always_comb begin
    vs_exp_gin = i_seg_gin[RETAINED-1];
    for (int k = RETAINED - 1; k >= 0; k--) begin
      if (vs_rec_k_r < i_seg_off[k]) vs_exp_gin = i_seg_gin[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vs_beat_r  <= '0;
      vs_fresh_r <= 1'b1;
      vs_rec_r   <= 1'b0;
    end else begin
      vs_rec_r <= vs_beat && vs_rec_end;
      if (i_start) begin
        vs_beat_r  <= '0;
        vs_fresh_r <= 1'b1;
      end else if (vs_beat) begin
        vs_beat_r  <= vs_rec_end ? '0 : vs_beat_r + 3'd1;
        vs_fresh_r <= r_r.last;
      end
    end
  end

  // Stream data and record positions, read only behind vs_rec_r and stage_r
  always_ff @(posedge i_clk) begin
    if (vs_beat) begin
      vs_crc_r  <= r_crc;
      vs_err_r  <= vs_err;
      vs_slot_r <= vs_rec_end ? vs_slot + 6'd1 : vs_slot;
      vs_k_r    <= vs_rec_end ? vs_k - 32'd1 : vs_k;
      if (r_first) vs_hdr_r <= r_r.data;
    end
    if (vs_beat && vs_rec_end) begin
      vs_rec_k_r        <= vs_k;
      vs_rec_pos_r.page <= vs_head.first.page;
      vs_rec_pos_r.slot <= vs_slot;
      vs_rec_crc_r      <= r_crc;
      vs_rec_err_r      <= vs_err;
    end
    if (vs_rec_r) begin
      vs_stage_k_r   <= vs_rec_k_r;
      vs_stage_pos_r <= vs_rec_pos_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Record check
  // ---------------------------------------------------------------------------
  idx_t                       chk_idx;
  rec_hdr_t                   chk_hdr;
  crc_t                       chk_crc;
  logic                       chk_err;
  seq_t                       chk_seq;
  gin_t                       chk_gin;
  logic                       chk_go;
  logic     [     RBAD_W-1:0] chk_flags;
  logic     [NUM_REGIONS-1:0] in_region;
  page_t                      chk_page;
  seq_t                       next_idx;
  gin_t                       next_gin;
  gin_t                       first_gin;

  assign chk_idx = chk_ptr_r[ROB_IDX_W-1:0];
  assign chk_hdr = write_r ? rob_hdr_r[chk_idx] : vs_hdr_r;
  assign chk_crc = write_r ? rob_crc_r[chk_idx] : vs_rec_crc_r;
  assign chk_err = write_r ? rob_err_r[chk_idx] : vs_rec_err_r;
  assign chk_seq = write_r ? exp_seq_r : vs_exp_seq;
  assign chk_gin = write_r ? exp_gin_r : vs_exp_gin;
  assign chk_page = line_page(chk_hdr.line);

  // Records after a validate failure are still checked, for an older one
  assign chk_go = write_r ? (run_r && !halt_r && !stage_r && (chk_left_r != '0) &&
      (chk_ptr_r != iss_ptr_r) && rob_done_r[chk_idx]) : (run_r && vs_rec_r);
  assign next_idx = chk_idx_r + 32'd1;

  always_comb begin
    for (int r = 0; r < NUM_REGIONS; r++) begin
      region_t            region;
      logic    [PAGE_W:0] diff;
      region = i_region[r];
      diff = {1'b0, chk_page} - {1'b0, region.base};
      in_region[r] = (region.pages != '0) && !diff[PAGE_W] &&
          (diff[PAGE_W-1:0] < PAGE_W'(region.pages));
    end

    chk_flags                = '0;
    chk_flags[RBAD_CRC]      = ((chk_crc ^ CRC_XOROUT) != chk_hdr.crc);
    chk_flags[RBAD_SEQ]      = (chk_hdr.seq != chk_seq);
    chk_flags[RBAD_INTERVAL] = (chk_hdr.gin != chk_gin);
    chk_flags[RBAD_ADDR]     = (in_region == '0) || (chk_hdr.rsvd != '0);
    chk_flags[RBAD_AXI]      = chk_err;
  end

  // Segment of a record: the newest segment whose start is at or before it
  always_comb begin
    next_gin  = i_seg_gin[RETAINED-1];
    first_gin = i_seg_gin[RETAINED-1];
    for (int k = RETAINED - 1; k >= 0; k--) begin
      if (next_idx < i_seg_off[k]) next_gin = i_seg_gin[k];
      if (i_seg_off[k] != '0) first_gin = i_seg_gin[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Line write-back
  // ---------------------------------------------------------------------------
  idx_t                      aw_idx;
  idx_t                      w_idx;
  logic                      aw_load;
  logic                      w_load;
  ptr_t                      aw_acked;
  logic                      bq_ready;
  // verilator lint_off UNUSEDSIGNAL
  logic                      bq_valid;  // assertion only
  // verilator lint_on UNUSEDSIGNAL
  line_t                     bq_line;
  logic     [BQ_COUNT_W-1:0] bq_count;
  logic                      b_error;
  // verilator lint_off UNUSEDSIGNAL
  rec_hdr_t                  aw_hdr;  // only the line is written back
  // verilator lint_on UNUSEDSIGNAL

  assign aw_idx = aw_ptr_r[ROB_IDX_W-1:0];
  assign w_idx = w_ptr_r[ROB_IDX_W-1:0];
  assign aw_hdr = rob_hdr_r[aw_idx];
  assign aw_acked = aw_ptr_r - ptr_t'(aw_valid_r);
  assign aw_load  = run_r && write_r && (aw_ptr_r != chk_ptr_r) && bq_ready &&
      (!aw_valid_r || i_dram_aw_ready);
  assign w_load = run_r && (w_ptr_r != aw_acked) && (!w_valid_r || i_dram_w_ready);
  assign b_error = i_dram_b_valid && (i_dram_b.resp != AXI_OKAY);

  fj_fifo #(
      .WIDTH(LINE_W),
      .DEPTH(ROB_N)
  ) u_bq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_load),
      .o_ready(bq_ready),
      .i_data (aw_hdr.line),
      .o_valid(bq_valid),
      .i_ready(i_dram_b_valid),
      .o_data (bq_line),
      .o_count(bq_count)
  );

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  logic quiet;
  logic finish;

  assign quiet = !ar_valid_r && (rd_out_r == '0) && !vs_rec_r && !stage_r && (aw_ptr_r == chk_ptr_r) &&
      !aw_valid_r && (w_ptr_r == aw_ptr_r) && !w_valid_r && (bq_count == '0);
  assign finish = run_r && quiet && (halt_r || (chk_left_r == '0));

  // ---------------------------------------------------------------------------
  // Sequential
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= 1'b0;
      write_r     <= 1'b0;
      halt_r      <= 1'b0;
      bad_r       <= 1'b0;
      bad_flags_r <= '0;
      bad_addr_r  <= '0;
      done_r      <= 1'b0;
      result_r    <= RES_OK;
      iss_left_r  <= '0;
      iss_pos_r   <= '0;
      iss_ptr_r   <= '0;
      ar_valid_r  <= 1'b0;
      ar_r        <= '0;
      rd_out_r    <= '0;
      rob_done_r  <= '0;
      rob_err_r   <= '0;
      for (int e = 0; e < ROB_N; e++) begin
        rob_beats_r[e] <= '0;
        rob_crc_r[e]   <= '0;
      end
      chk_ptr_r  <= '0;
      chk_left_r <= '0;
      chk_idx_r  <= '0;
      exp_seq_r  <= '0;
      exp_gin_r  <= '0;
      chk_pos_r  <= '0;
      stage_r    <= 1'b0;
      flags_r    <= '0;
      aw_ptr_r   <= '0;
      w_ptr_r    <= '0;
      w_beat_r   <= '0;
      iss_k_r    <= '0;
      bad_k_r    <= '0;
      aw_valid_r <= 1'b0;
      aw_r       <= '0;
      w_valid_r  <= 1'b0;
      restored_r <= 1'b0;
    end else begin
      done_r     <= finish;
      restored_r <= i_dram_b_valid && !b_error;

      // Start
      if (i_start) begin
        run_r      <= 1'b1;
        write_r    <= i_write;
        halt_r     <= 1'b0;
        bad_r      <= 1'b0;
        iss_left_r <= i_count;
        iss_pos_r  <= i_first_pos;
        iss_ptr_r  <= '0;
        iss_k_r    <= '0;
        chk_ptr_r  <= '0;
        chk_left_r <= i_count;
        chk_idx_r  <= '0;
        exp_seq_r  <= i_first_seq;
        exp_gin_r  <= first_gin;
        chk_pos_r  <= i_first_pos;
        aw_ptr_r   <= '0;
        w_ptr_r    <= '0;
        w_beat_r   <= '0;
      end

      if (finish) begin
        run_r <= 1'b0;
        if (bad_r) result_r <= RES_BAD;
        else if (chk_left_r != '0) result_r <= RES_STOPPED;
        else result_r <= RES_OK;
      end

      if (i_stop && run_r) begin
        halt_r <= 1'b1;
      end

      // Record reads
      if (ar_done) ar_valid_r <= 1'b0;
      if (issue && write_r) begin
        ar_valid_r           <= 1'b1;
        ar_r.addr            <= ring_addr(iss_pos_r, i_ring_base);
        ar_r.len             <= RD_LEN;
        ar_r.id              <= iid_t'(iss_idx);
        iss_ptr_r            <= iss_ptr_r + 1'b1;
        iss_left_r           <= iss_left_r - 32'd1;
        iss_pos_r            <= ring_prev(iss_pos_r, i_ring_pages);
        rob_beats_r[iss_idx] <= '0;
        rob_done_r[iss_idx]  <= 1'b0;
        rob_err_r[iss_idx]   <= 1'b0;
      end

      if (issue && !write_r) begin
        ar_valid_r <= 1'b1;
        ar_r.addr  <= ring_addr(vb_first, i_ring_base);
        ar_r.len   <= vb_len;
        ar_r.id    <= VS_IID;
        iss_left_r <= iss_left_r - 32'(vb_count);
        iss_pos_r  <= ring_prev(vb_first, i_ring_pages);
        iss_k_r    <= iss_k_r + 32'(vb_count);
      end

      if (ar_done && !r_last) rd_out_r <= rd_out_r + 1'b1;
      else if (!ar_done && r_last) rd_out_r <= rd_out_r - 1'b1;

      // Read data into the reorder buffer
      if (r_valid_r && write_r) begin
        rob_beats_r[r_idx] <= r_beat + 3'd1;
        rob_crc_r[r_idx]   <= r_crc;
        if (r_beat == '0) rob_hdr_r[r_idx] <= r_r.data;
        if ((r_r.resp != AXI_OKAY) || (r_r.last != (r_beat == LAST_REC_BEAT))) begin
          rob_err_r[r_idx] <= 1'b1;
        end
        if (r_r.last) rob_done_r[r_idx] <= 1'b1;
      end

      // Check, two cycles a record in the write pass and one in the validate
      // stream. The newest failing record is reported.
      if (stage_r) begin
        stage_r <= 1'b0;
        if (!write_r) begin
          if (flags_r == '0) begin
            chk_left_r <= chk_left_r - 32'd1;
          end else begin
            halt_r <= 1'b1;
            if (!bad_r || (vs_stage_k_r < bad_k_r)) begin
              bad_r       <= 1'b1;
              bad_flags_r <= flags_r;
              bad_addr_r  <= ring_addr(vs_stage_pos_r, i_ring_base);
              bad_k_r     <= vs_stage_k_r;
            end
          end
        end else if (flags_r == '0) begin
          chk_ptr_r  <= chk_ptr_r + 1'b1;
          chk_left_r <= chk_left_r - 32'd1;
          chk_idx_r  <= next_idx;
          exp_seq_r  <= exp_seq_r - 32'd1;
          exp_gin_r  <= next_gin;
          chk_pos_r  <= ring_prev(chk_pos_r, i_ring_pages);
        end else begin
          halt_r <= 1'b1;
          if (!bad_r) begin
            bad_r       <= 1'b1;
            bad_flags_r <= flags_r;
            bad_addr_r  <= ring_addr(chk_pos_r, i_ring_base);
          end
        end
      end

      if (chk_go) begin
        stage_r <= 1'b1;
        flags_r <= chk_flags;
      end

      // Write-back address
      if (aw_valid_r && i_dram_aw_ready) aw_valid_r <= 1'b0;
      if (aw_load) begin
        aw_valid_r <= 1'b1;
        aw_r.addr  <= {aw_hdr.line, 6'b0};
        aw_r.len   <= WR_LEN;
        aw_r.id    <= WR_IID;
        aw_ptr_r   <= aw_ptr_r + 1'b1;
      end

      // Write-back data; the entry is free once its last beat is staged
      if (w_valid_r && i_dram_w_ready) w_valid_r <= 1'b0;
      if (w_load) begin
        w_valid_r <= 1'b1;
        w_beat_r  <= w_beat_r + 2'd1;
        if (w_beat_r == LAST_LINE_BEAT) w_ptr_r <= w_ptr_r + 1'b1;
      end

      // Write responses
      if (b_error) begin
        halt_r <= 1'b1;
        if (!bad_r) begin
          bad_r       <= 1'b1;
          bad_flags_r <= RBAD_W'(1) << RBAD_AXI;
          bad_addr_r  <= {bq_line, 6'b0};
        end
      end
    end
  end

  // Line storage holds no control state
  always_ff @(posedge i_clk) begin
    if (r_valid_r && (r_beat != '0) && (r_beat <= 3'(LINE_BEATS))) begin
      rob_data_r[r_idx][2'(r_beat-3'd1)] <= r_r.data;
    end
    if (w_load) begin
      w_r.data <= rob_data_r[w_idx][w_beat_r];
      w_r.strb <= '1;
      w_r.last <= (w_beat_r == LAST_LINE_BEAT);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_busy          = run_r;
  assign o_done          = done_r;
  assign o_result        = result_r;
  assign o_bad_flags     = bad_flags_r;
  assign o_bad_addr      = bad_addr_r;
  assign o_cnt_restored  = restored_r;
  assign o_dram_ar_valid = ar_valid_r;
  assign o_dram_ar       = ar_r;
  assign o_dram_aw_valid = aw_valid_r;
  assign o_dram_aw       = aw_r;
  assign o_dram_w_valid  = w_valid_r;
  assign o_dram_w        = w_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_rob_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy <= ROB_FULL)
  else $error("fj_recov_replay: reorder buffer overfilled");

  a_reads_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_out_r <= OUT_W'(ROB_N))
  else $error("fj_recov_replay: too many reads outstanding");

  idx_t r_rel;
  assign r_rel = r_idx - chk_idx;

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !r_valid_r || !write_r || (!rob_done_r[r_idx] && (rd_out_r != '0) &&
      (ptr_t'(iss_ptr_r - chk_ptr_r) > {1'b0, r_rel})))
  else $error("fj_recov_replay: read data for an entry not outstanding");

  a_r_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !r_valid_r || (r_beat <= LAST_REC_BEAT))
  else $error("fj_recov_replay: record longer than five beats");

  a_vs_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !vs_beat || (vs_valid && (rd_out_r != '0) && (r_r.id == VS_IID)))
  else $error("fj_recov_replay: validate data with no burst outstanding");

  a_vs_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_r || (OUT_W'(vs_count) == rd_out_r + OUT_W'(ar_valid_r)))
  else $error("fj_recov_replay: validate bursts and reads disagree");

  a_vs_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(issue && !write_r) || ((vb_count != '0) && (vb_first.slot <= iss_pos_r.slot)))
  else $error("fj_recov_replay: validate burst off its page");

  a_write_pass_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(aw_valid_r || w_valid_r) || (run_r && write_r))
  else $error("fj_recov_replay: write outside the write pass");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_dram_b_valid || (bq_valid && (i_dram_b.id == WR_IID)))
  else $error("fj_recov_replay: unexpected write response");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ar_valid_r && !i_dram_ar_ready) |=> (ar_valid_r && $stable(
      ar_r
  )))
  else $error("fj_recov_replay: AR dropped before ready");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_valid_r && !i_dram_aw_ready) |=> (aw_valid_r && $stable(
      aw_r
  )))
  else $error("fj_recov_replay: AW dropped before ready");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (w_valid_r && !i_dram_w_ready) |=> (w_valid_r && $stable(
      w_r
  )))
  else $error("fj_recov_replay: W dropped before ready");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start && run_r))
  else $error("fj_recov_replay: start while running");

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ptr_t'(chk_ptr_r - aw_ptr_r) <= ptr_t'(iss_ptr_r - aw_ptr_r)) &&
      (ptr_t'(aw_ptr_r - w_ptr_r) <= ptr_t'(chk_ptr_r - w_ptr_r)))
  else $error("fj_recov_replay: pointer order broken");
`endif

endmodule
