// =============================================================================
// fj_consol_wr.sv : result trie builder and arena node writer
// =============================================================================

module fj_consol_wr
  import fj_cpr_pkg::*;
  import fj_consol_pkg::*;
#(
    parameter int unsigned W_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_start,
    input  arena_map_t i_map,
    input  gen_t       i_gen,
    input  logic       i_in_end,
    input  logic       i_poison,
    output logic       o_end,
    output logic       o_mram_err,
    output logic       o_ram_bad,
    output node_t      o_int_count,
    output node_t      o_leaf_count,
    output logic       o_init_done,

    // Result lines in address order
    input  logic   i_res_valid,
    output logic   o_res_ready,
    input  rline_t i_res,

    // MRAM writes
    output logic   o_aw_valid,
    input  logic   i_aw_ready,
    output mem_a_t o_aw,
    output logic   o_w_valid,
    input  logic   i_w_ready,
    output mem_w_t o_w,
    input  logic   i_b_valid,
    input  mem_b_t i_b
);

  localparam int unsigned LEAF_ADDR_W = $clog2(OUT_BUFS * LEAF_SECTORS);
  localparam int unsigned INT_ADDR_W = $clog2(INT_DEPTHS * INT_SECTORS);
  localparam int unsigned W_COUNT_W = $clog2(W_DEPTH + 1);

  typedef struct packed {
    logic  last;
    logic  buf_idx;
    page_t page;
  } job_t;

  typedef enum logic [2:0] {
    N_IDLE,
    N_OPEN,
    N_FLUSH,
    N_BODY,
    N_HEADER,
    N_DONE
  } node_state_e;

  // ---------------------------------------------------------------------------
  // Leaf builder: sectors of the open leaf into one of two buffers
  // ---------------------------------------------------------------------------
  logic                          open_r;
  page_t                         open_page_r;
  logic                          open_buf_r;
  logic  [            4:0]       acc_sector_r;
  pair_t                         acc_r;
  logic  [   OUT_BUFS-1:0][31:0] sec_mask_r;
  logic  [   OUT_BUFS-1:0]       buf_busy_r;
  logic                          job_push;
  job_t                          job_in;
  logic                          job_room;
  logic                          closed_r;
  logic                          leaf_wr_en;
  logic  [LEAF_ADDR_W-1:0]       leaf_wr_addr;
  logic                          in_other_page;
  logic                          in_other_sector;
  logic                          close_leaf;
  logic                          close_last;
  logic                          open_leaf;
  pair_t                         acc_next;
  logic                          buf_release;
  logic                          release_buf;

  assign in_other_page   = i_res_valid && open_r && (line_page(i_res.line) != open_page_r);
  assign in_other_sector = i_res_valid && open_r && (i_res.line[5:1] != acc_sector_r);
  assign close_leaf      = open_r && job_room && (in_other_page || (i_in_end && !i_res_valid));
  assign close_last      = !open_r && !closed_r && i_in_end && !i_res_valid && job_room;
  assign open_leaf       = i_res_valid && !open_r && !buf_busy_r[open_buf_r];
  assign o_res_ready     = (open_r && !in_other_page) || open_leaf;
  assign job_push        = close_leaf || close_last;
  assign leaf_wr_en      = close_leaf || (o_res_ready && in_other_sector);
  assign leaf_wr_addr    = LEAF_ADDR_W'({open_buf_r, acc_sector_r});

  always_comb begin
    job_in         = '0;
    job_in.last    = close_last;
    job_in.buf_idx = open_buf_r;
    job_in.page    = open_page_r;
  end

  // A result line is always valid; pointer 0 marks a lost line
  always_comb begin
    acc_next = (open_leaf || in_other_sector) ? '0 : acc_r;
    if (i_res.line[0]) begin
      acc_next.odd_valid = 1'b1;
      acc_next.odd_ptr   = i_res.ptr;
    end else begin
      acc_next.even_valid = 1'b1;
      acc_next.even_ptr   = i_res.ptr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      open_r     <= 1'b0;
      open_buf_r <= 1'b0;
      closed_r   <= !i_rst_n;
      buf_busy_r <= '0;
      sec_mask_r <= '0;
    end else begin
      if (open_leaf) begin
        open_r                 <= 1'b1;
        open_page_r            <= line_page(i_res.line);
        buf_busy_r[open_buf_r] <= 1'b1;
        sec_mask_r[open_buf_r] <= '0;
      end
      if (o_res_ready && i_res_valid) begin
        acc_r        <= acc_next;
        acc_sector_r <= i_res.line[5:1];
      end
      if (leaf_wr_en) sec_mask_r[open_buf_r] <= sec_mask_r[open_buf_r] | (32'd1 << acc_sector_r);
      if (close_leaf) begin
        open_r     <= 1'b0;
        open_buf_r <= !open_buf_r;
      end
      if (close_last) closed_r <= 1'b1;
      if (buf_release) buf_busy_r[release_buf] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Node jobs
  // ---------------------------------------------------------------------------
  logic job_valid;
  job_t job;
  logic job_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(OUT_BUFS)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_push),
      .o_ready(job_room),
      .i_data (job_in),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Node sequencer: closes interior levels as the leaf pages move on
  // ---------------------------------------------------------------------------
  node_state_e                        state_r;
  logic        [INT_DEPTHS-1:0]       lvl_open_r;
  logic        [INT_DEPTHS-1:0][15:0] lvl_prefix_r;
  logic        [INT_DEPTHS-1:0][63:0] lvl_mask_r;
  logic        [INT_DEPTHS-1:0][95:0] lvl_acc_r;
  logic        [INT_DEPTHS-1:0][ 5:0] lvl_acc_sec_r;
  logic        [INT_DEPTHS-1:0]       lvl_acc_has_r;
  node_t                              int_next_r;
  node_t                              leaf_next_r;
  logic                               cur_leaf_r;
  logic        [           1:0]       cur_depth_r;
  node_t                              cur_node_r;
  page_t                              cur_prefix_r;
  logic                               cur_buf_r;
  logic        [           6:0]       issue_beat_r;
  logic        [           6:0]       cur_beats;
  logic        [           1:0]       close_depth;
  logic                               need_close;
  logic                               body_issue;
  logic                               body_last;
  logic                               w_credit;
  logic                               aw_push;
  logic                               aw_room;
  mem_a_t                             aw_in;
  logic                               body_drained;
  logic                               hdr_go;

  // Parent entry of a finished node
  logic                               parent_go;
  logic                               parent_spill;
  logic        [           1:0]       parent_wr_depth;
  logic        [           1:0]       parent_depth;
  logic        [           7:0]       parent_idx;
  node_t                              parent_child;
  logic                               int_wr_en;
  logic        [INT_ADDR_W-1:0]       int_wr_addr;
  logic        [          95:0]       int_wdata;

  // Close the deepest open level that does not hold the next page
  always_comb begin
    need_close  = 1'b0;
    close_depth = 2'd0;
    if (job.last) begin
      if (lvl_open_r[2]) begin
        need_close  = 1'b1;
        close_depth = 2'd2;
      end else if (lvl_open_r[1]) begin
        need_close  = 1'b1;
        close_depth = 2'd1;
      end else begin
        need_close  = 1'b1;
        close_depth = 2'd0;
      end
    end else if (lvl_open_r[2] && (lvl_prefix_r[2] != job.page[23:8])) begin
      need_close  = 1'b1;
      close_depth = 2'd2;
    end else if (lvl_open_r[1] && (lvl_prefix_r[1][7:0] != job.page[23:16])) begin
      need_close  = 1'b1;
      close_depth = 2'd1;
    end
  end

  assign cur_beats = cur_leaf_r ? 7'(LEAF_SECTORS) : 7'(INT_SECTORS);

  // A leaf job leaves the queue when taken, the last job after the root
  assign job_pop = ((state_r == N_IDLE) && job_valid && aw_room && !need_close) ||
      (hdr_go && !cur_leaf_r && (cur_depth_r == 2'd0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      state_r       <= N_IDLE;
      lvl_open_r    <= 3'b001;
      lvl_mask_r    <= '0;
      lvl_acc_has_r <= '0;
      int_next_r    <= node_t'(1);
      leaf_next_r   <= node_t'(1);
      issue_beat_r  <= '0;
      cur_leaf_r    <= 1'b0;
      cur_depth_r   <= '0;
      cur_node_r    <= '0;
      cur_prefix_r  <= '0;
      cur_buf_r     <= 1'b0;
      lvl_prefix_r  <= '0;
    end else begin
      case (state_r)
        N_IDLE: begin
          if (job_valid && aw_room) begin
            issue_beat_r <= '0;
            if (need_close) begin
              // Interior node: flush its last sector, then stream it
              cur_leaf_r <= 1'b0;
              cur_depth_r <= close_depth;
              cur_node_r <= (close_depth == 2'd0) ? '0 : int_next_r;
              cur_prefix_r <= (close_depth == 2'd2) ? {lvl_prefix_r[2], 8'd0} :
                  (close_depth == 2'd1) ? {lvl_prefix_r[1][7:0], 16'd0} : '0;
              if (close_depth != 2'd0) int_next_r <= int_next_r + node_t'(1);
              state_r <= N_FLUSH;
            end else begin
              cur_leaf_r   <= 1'b1;
              cur_depth_r  <= 2'd2;
              cur_node_r   <= leaf_next_r;
              cur_prefix_r <= job.page;
              cur_buf_r    <= job.buf_idx;
              leaf_next_r  <= leaf_next_r + node_t'(1);
              lvl_open_r[1] <= 1'b1;
              lvl_open_r[2] <= 1'b1;
              lvl_prefix_r[1] <= {8'd0, job.page[23:16]};
              lvl_prefix_r[2] <= job.page[23:8];
              state_r <= N_BODY;
            end
          end
        end
        N_FLUSH: state_r <= N_BODY;
        N_BODY: begin
          if (body_issue) issue_beat_r <= issue_beat_r + 7'd1;
          if (body_issue && body_last) state_r <= N_HEADER;
        end
        N_HEADER: begin
          if (hdr_go) begin
            if (!cur_leaf_r) begin
              lvl_open_r[cur_depth_r]    <= (cur_depth_r == 2'd0);
              lvl_mask_r[cur_depth_r]    <= '0;
              lvl_acc_has_r[cur_depth_r] <= 1'b0;
            end
            if ((cur_depth_r == 2'd0) && !cur_leaf_r) state_r <= N_DONE;
            else state_r <= N_IDLE;
          end
        end
        N_DONE:  state_r <= N_DONE;
        default: state_r <= N_IDLE;
      endcase

      // Parent accumulators, one sector per level
      if (parent_go) begin
        lvl_acc_sec_r[parent_depth] <= parent_idx[7:2];
        lvl_acc_has_r[parent_depth] <= 1'b1;
        lvl_acc_r[parent_depth] <= ((lvl_acc_has_r[parent_depth] &&
            (lvl_acc_sec_r[parent_depth] == parent_idx[7:2])) ? lvl_acc_r[parent_depth] : '0) |
            (96'(parent_child) << (24 * parent_idx[1:0]));
      end
      if (int_wr_en) begin
        lvl_mask_r[parent_wr_depth] <= lvl_mask_r[parent_wr_depth] | (64'd1 << int_wr_addr[5:0]);
      end
      if ((state_r == N_FLUSH) && lvl_acc_has_r[cur_depth_r]) lvl_acc_has_r[cur_depth_r] <= 1'b0;
    end
  end

  // The parent entry is placed when the header of the node goes out

  assign parent_go = (state_r == N_HEADER) && hdr_go && (cur_leaf_r || (cur_depth_r != 2'd0));
  assign parent_depth = cur_leaf_r ? 2'd2 : (cur_depth_r - 2'd1);
  assign parent_idx = cur_leaf_r ? cur_prefix_r[7:0] :
      (cur_depth_r == 2'd2) ? cur_prefix_r[15:8] : cur_prefix_r[23:16];
  assign parent_child = cur_node_r;
  assign parent_spill = parent_go && lvl_acc_has_r[parent_depth] &&
      (lvl_acc_sec_r[parent_depth] != parent_idx[7:2]);

  // A sector spills when the next child is in another one, or at the close
  always_comb begin
    int_wr_en       = 1'b0;
    parent_wr_depth = parent_depth;
    if (parent_spill) begin
      int_wr_en       = 1'b1;
      parent_wr_depth = parent_depth;
    end else if ((state_r == N_FLUSH) && lvl_acc_has_r[cur_depth_r]) begin
      int_wr_en       = 1'b1;
      parent_wr_depth = cur_depth_r;
    end
  end

  assign int_wr_addr = INT_ADDR_W'({parent_wr_depth, lvl_acc_sec_r[parent_wr_depth]});
  assign int_wdata   = lvl_acc_r[parent_wr_depth];

  // ---------------------------------------------------------------------------
  // Body beats: RAM read, sector CRC, node CRC, W queue
  // ---------------------------------------------------------------------------
  logic      [  W_COUNT_W-1:0] w_count;
  logic      [            1:0] in_pipe;
  logic                        rd_valid_r;
  logic      [            5:0] rd_beat_r;
  logic                        rd_present_r;
  logic                        rd_last_r;
  logic                        sec_last_r;
  logic                        sec_valid_r;
  beat_t                       sec_beat_r;
  logic                        leaf_rd_en;
  logic      [LEAF_ADDR_W-1:0] leaf_rd_addr;
  pair_t                       leaf_rdata;
  logic                        leaf_double;
  logic                        int_rd_en;
  logic      [ INT_ADDR_W-1:0] int_rd_addr;
  logic      [           95:0] int_rdata;
  logic                        int_double;
  logic                        present;
  logic      [           31:0] cur_sec_mask;
  logic      [           63:0] cur_lvl_mask;
  logic      [           95:0] payload;
  leaf_ent_t                   ent_even;
  leaf_ent_t                   ent_odd;
  sec_pos_t                    pos;
  crc_t                        node_crc_r;
  logic                        w_push;
  mem_w_t                      w_in;
  logic                        ram_bad_r;

  assign in_pipe = 2'(rd_valid_r) + 2'(sec_valid_r);
  assign w_credit = (32'(w_count) + 32'(in_pipe)) < W_DEPTH;
  assign body_issue = (state_r == N_BODY) && w_credit && ((issue_beat_r != '0) || aw_room);
  assign body_last = (issue_beat_r == cur_beats - 7'd1);
  assign cur_sec_mask = sec_mask_r[cur_buf_r];
  assign cur_lvl_mask = lvl_mask_r[cur_depth_r];
  assign present = cur_leaf_r ? cur_sec_mask[issue_beat_r[4:0]] : cur_lvl_mask[issue_beat_r[5:0]];
  assign leaf_rd_en = body_issue && cur_leaf_r && present;
  assign leaf_rd_addr = LEAF_ADDR_W'({cur_buf_r, issue_beat_r[4:0]});
  assign int_rd_en = body_issue && !cur_leaf_r && present;
  assign int_rd_addr = INT_ADDR_W'({cur_depth_r, issue_beat_r[5:0]});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      rd_valid_r  <= 1'b0;
      sec_valid_r <= 1'b0;
      ram_bad_r   <= 1'b0;
    end else begin
      rd_valid_r  <= body_issue;
      sec_valid_r <= rd_valid_r;
      if (rd_valid_r && rd_present_r && (cur_leaf_r ? leaf_double : int_double)) begin
        ram_bad_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (body_issue) begin
      rd_beat_r    <= issue_beat_r[5:0];
      rd_present_r <= present;
      rd_last_r    <= body_last;
    end
  end

  always_comb begin
    ent_even       = '0;
    ent_odd        = '0;
    ent_even.valid = leaf_rdata.even_valid;
    ent_even.ptr   = leaf_rdata.even_ptr;
    ent_odd.valid  = leaf_rdata.odd_valid;
    ent_odd.ptr    = leaf_rdata.odd_ptr;
    if (!rd_present_r) payload = '0;
    else if (cur_leaf_r) payload = {ent_odd, ent_even};
    else payload = int_rdata;
    pos.pool   = cur_leaf_r ? POOL_LEAF : POOL_INT;
    pos.node   = cur_node_r;
    pos.sector = rd_beat_r;
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      sec_beat_r <= {sector_crc(payload, pos), payload};
      sec_last_r <= rd_last_r;
    end
  end

  // Header after the body, its CRC over the node bytes and the header
  node_hdr_t hdr;
  crc_t      hdr_crc;
  logic      body_started_r;

  always_comb begin
    hdr        = '0;
    hdr.level  = cur_leaf_r ? LVL_LEAF : 2'(3 - cur_depth_r);
    hdr.prefix = cur_prefix_r;
    hdr.node   = cur_node_r;
    hdr.gen    = i_gen;
    hdr_crc    = crc32c_beat(node_crc_r, hdr) ^ CRC_XOROUT;
    // The root is marked by an inverted CRC over an unknown input range. After
    // an uncorrectable error in these buffers the nodes below may hold wrong
    // pointers, so bit 0 is flipped instead and no reader trusts the root.
    if (!cur_leaf_r && (cur_depth_r == 2'd0)) begin
      if (ram_bad_r) hdr_crc = hdr_crc ^ 32'd1;
      else if (i_poison) hdr_crc = ~hdr_crc;
    end
    hdr.crc = hdr_crc;
  end

  assign body_drained = !rd_valid_r && !sec_valid_r;
  assign hdr_go = (state_r == N_HEADER) && body_drained && (w_count < W_COUNT_W'(W_DEPTH)) &&
      aw_room;

  always_ff @(posedge i_clk) begin
    if (sec_valid_r) begin
      node_crc_r <= crc32c_beat(body_started_r ? node_crc_r : CRC_INIT, sec_beat_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || hdr_go) begin
      body_started_r <= 1'b0;
    end else if (sec_valid_r) begin
      body_started_r <= 1'b1;
    end
  end

  always_comb begin
    w_push  = sec_valid_r || hdr_go;
    w_in    = '0;
    w_in.strb = '1;
    if (sec_valid_r) begin
      w_in.data = sec_beat_r;
      w_in.last = sec_last_r;
    end else begin
      w_in.data = hdr;
      w_in.last = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // AW and W queues; a burst's beats leave only after its AW
  // ---------------------------------------------------------------------------
  logic   [7:0] aw_open_r;
  logic         aw_take;
  logic         w_take;
  logic         w_head_valid;
  mem_w_t       w_head;
  ma_t          node_addr;
  ma_t          hdr_addr;

  assign node_addr = cur_leaf_r ? i_map.leaf_base + ma_t'({cur_node_r, 9'd0}) :
      i_map.int_base + ma_t'({cur_node_r, 10'd0});
  assign hdr_addr = cur_leaf_r ? i_map.leaf_hdr + ma_t'({cur_node_r, 4'd0}) :
      i_map.int_hdr + ma_t'({cur_node_r, 4'd0});

  assign aw_push = ((state_r == N_BODY) && (issue_beat_r == '0) && body_issue) || hdr_go;

  always_comb begin
    aw_in    = '0;
    aw_in.id = IID_W'(CID_WRITE);
    if (state_r == N_HEADER) begin
      aw_in.addr = pa_t'(hdr_addr);
      aw_in.len  = 8'd0;
    end else begin
      aw_in.addr = pa_t'(node_addr);
      aw_in.len  = 8'(cur_beats - 7'd1);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(mem_a_t)),
      .DEPTH(4)
  ) u_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_push),
      .o_ready(aw_room),
      .i_data (aw_in),
      .o_valid(o_aw_valid),
      .i_ready(i_aw_ready),
      .o_data (o_aw),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(mem_w_t)),
      .DEPTH(W_DEPTH)
  ) u_w (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_push),
      .o_ready(),
      .i_data (w_in),
      .o_valid(w_head_valid),
      .i_ready(w_take),
      .o_data (w_head),
      .o_count(w_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign aw_take   = o_aw_valid && i_aw_ready;
  assign o_w_valid = w_head_valid && (aw_open_r != '0);
  assign o_w       = w_head;
  assign w_take    = o_w_valid && i_w_ready;

  // Bursts with an accepted AW and W beats still to go, and B responses due
  logic [15:0] b_due_r;
  logic        err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      b_due_r   <= '0;
      err_r     <= 1'b0;
    end else begin
      aw_open_r <= aw_open_r + 8'(aw_take) - 8'(w_take && w_head.last);
      b_due_r   <= b_due_r + 16'(aw_take) - 16'(i_b_valid);
      if (i_start) err_r <= 1'b0;
      else if (i_b_valid && (i_b.resp != AXI_OKAY)) err_r <= 1'b1;
    end
  end

  // Leaf buffers are free again once their body has been read
  assign buf_release  = (state_r == N_BODY) && body_issue && body_last && cur_leaf_r;
  assign release_buf  = cur_buf_r;

  assign o_end        = (state_r == N_DONE) && !o_aw_valid && !w_head_valid && (b_due_r == '0);
  assign o_mram_err   = err_r;
  assign o_ram_bad    = ram_bad_r;
  assign o_int_count  = int_next_r;
  assign o_leaf_count = leaf_next_r;

  // ---------------------------------------------------------------------------
  // Buffers
  // ---------------------------------------------------------------------------
  logic leaf_init_done;
  logic int_init_done;

  // The scrubber stays idle, because a node lives only until it is written
  /* verilator lint_off PINCONNECTEMPTY */
  fj_ram_1r1w #(
      .DATA_W($bits(pair_t)),
      .DEPTH (OUT_BUFS * LEAF_SECTORS)
  ) u_leaf_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (leaf_wr_en),
      .i_wr_addr     (leaf_wr_addr),
      .i_wdata       (acc_r),
      .i_rd_en       (leaf_rd_en),
      .i_rd_addr     (leaf_rd_addr),
      .o_rdata       (leaf_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (leaf_double),
      .o_init_done   (leaf_init_done),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );

  fj_ram_1r1w #(
      .DATA_W(96),
      .DEPTH (INT_DEPTHS * INT_SECTORS)
  ) u_int_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (int_wr_en),
      .i_wr_addr     (int_wr_addr),
      .i_wdata       (int_wdata),
      .i_rd_en       (int_rd_en),
      .i_rd_addr     (int_rd_addr),
      .o_rdata       (int_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (int_double),
      .o_init_done   (int_init_done),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_init_done = leaf_init_done && int_init_done;

  // Only the response code is used here
  logic unused_inputs;

  assign unused_inputs = ^{i_b.id, lvl_prefix_r[1][15:8], lvl_prefix_r[0], lvl_open_r[0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_w_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_push |-> (w_count < W_COUNT_W'(W_DEPTH)))
  else $error("fj_consol_wr: W queue overflow");

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> (b_due_r != '0))
  else $error("fj_consol_wr: B response with no write open");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_aw_valid && !i_aw_ready) |=> (o_aw_valid && $stable(
      o_aw
  )))
  else $error("fj_consol_wr: AW changed while stalled");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_w_valid && !i_w_ready) |=> (o_w_valid && $stable(
      o_w
  )))
  else $error("fj_consol_wr: W changed while stalled");

  a_one_spill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(parent_spill && (state_r == N_FLUSH)))
  else $error("fj_consol_wr: two sector spills in one cycle");

  a_leaf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_leaf |-> !buf_busy_r[open_buf_r])
  else $error("fj_consol_wr: leaf buffer reused while busy");
`endif

endmodule
