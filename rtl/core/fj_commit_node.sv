// =============================================================================
// fj_commit_node.sv : node mover, build slot to trie arena
// =============================================================================

module fj_commit_node
  import fj_cpr_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 128,
    parameter int unsigned TASKS      = 8,
    parameter int unsigned HEADERS    = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t i_cfg,

    // Job
    input  logic   i_start,
    input  slot_t  i_slot,
    input  arena_t i_arena,
    input  gen_t   i_gen,
    input  node_t  i_int_count,
    input  node_t  i_leaf_count,
    output logic   o_done,
    output logic   o_check_fail,
    output logic   o_mram_err,
    output logic   o_ready,

    // DRAM read client
    output logic   o_dram_ar_valid,
    input  logic   i_dram_ar_ready,
    output mem_a_t o_dram_ar,
    input  logic   i_dram_r_valid,
    input  mem_r_t i_dram_r,

    // MRAM write client
    output logic   o_mram_aw_valid,
    input  logic   i_mram_aw_ready,
    output mem_a_t o_mram_aw,
    output logic   o_mram_w_valid,
    input  logic   i_mram_w_ready,
    output mem_w_t o_mram_w,
    input  logic   i_mram_b_valid,
    input  mem_b_t i_mram_b
);

  localparam int unsigned CREDIT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned HDR_CNT_W = $clog2(HEADERS + 1);
  localparam int unsigned LIST_DEPTH = 3 * INT_SECTORS;
  localparam int unsigned LIST_ADDR_W = $clog2(LIST_DEPTH);
  localparam logic [CREDIT_W-1:0] INT_BEATS = CREDIT_W'(INT_SECTORS);
  localparam logic [CREDIT_W-1:0] LEAF_BEATS = CREDIT_W'(LEAF_SECTORS);

  typedef struct packed {
    logic       scan;
    logic [1:0] pool;
    logic [1:0] level;
    node_t      node;
    page_t      prefix;
  } task_t;

  typedef enum logic [2:0] {
    S_IDLE,
    S_ROOT,
    S_SCAN,
    S_PICK,
    S_ISSUE,
    S_COPY,
    S_DRAIN
  } seq_e;

  // Read side, used by the sequencer
  task_t        r_task;
  logic         store_wr_en;
  logic  [ 5:0] r_beat_r;
  logic  [95:0] r_data;
  logic         list_wr_en;
  logic  [ 1:0] wr_list;
  logic         list_double;
  logic         list_init;
  logic         drained;

  // ---------------------------------------------------------------------------
  // Job constants
  // ---------------------------------------------------------------------------
  page_t        slot_page_r;
  ma_t          arena_addr_r;
  ma_t          hdr_base_r;
  pa_t          leaf_read_base_r;
  ma_t          leaf_node_base_r;
  ma_t          leaf_hdr_base_r;
  gen_t         gen_r;
  node_t        int_count_r;
  node_t        leaf_count_r;
  logic  [23:0] slot_pages;
  logic  [20:0] arena_page;
  logic  [20:0] stride;

  assign slot_pages = i_cfg.meta_slot_pages;
  assign stride = 21'(i_cfg.mram_arena_pages);
  assign arena_page = (i_arena[0] ? stride : '0) + (i_arena[1] ? {stride[19:0], 1'b0} : '0) +
      (i_arena[2] ? {stride[18:0], 2'b0} : '0);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      slot_page_r  <= i_cfg.meta_base + ((i_slot == 2'd0) ? '0 :
                                         (i_slot == 2'd1) ? slot_pages : {slot_pages[22:0], 1'b0});
      arena_addr_r <= i_cfg.mram_arena_base + ma_t'({arena_page, 12'd0});
      gen_r <= i_gen;
      int_count_r <= i_int_count;
      leaf_count_r <= i_leaf_count;
    end
    hdr_base_r <= arena_addr_r + ma_t'({slot_pages, 12'd0});
  end

  // Leaf pool bases are taken off the address adders. They settle two cycles
  // after a start, long before the first leaf read or node write.
  always_ff @(posedge i_clk) begin
    leaf_read_base_r <= {slot_page_r, 12'd0} + PA_W'({i_cfg.meta_int_nodes, 10'd0});
    leaf_node_base_r <= arena_addr_r + ma_t'({i_cfg.meta_int_nodes, 10'd0});
    leaf_hdr_base_r  <= hdr_base_r + ma_t'({i_cfg.meta_int_nodes, 4'd0});
  end

  // ---------------------------------------------------------------------------
  // Walk sequencer
  // ---------------------------------------------------------------------------
  // Nodes reach the arena in post-order with the root last. An interior node
  // is read twice, once to fill its child list and again after its last
  // child to copy it. The copy is held until the next sibling's scan read is
  // out, so that the sibling's children are found while the copy streams.
  seq_e                         seq_r;
  logic  [            1:0]      list_r;
  // Child bits of the three lists share one vector indexed by {list, child},
  // because Icarus cannot take two variable selects of a packed array.
  logic  [      3*256-1:0]      nonzero_r;
  page_t [            2:0]      prefix_r;
  node_t [            2:0]      node_r;
  logic  [            7:0]      pick_idx_r;
  node_t                        child_r;
  logic                         pend_r;
  task_t                        copy_task_r;
  task_t                        list_task;
  logic                         fail_r;
  logic                         list_rd_en;
  logic  [LIST_ADDR_W-1:0]      list_rd_addr;
  logic  [           95:0]      list_rdata;
  logic                         any_child;
  logic  [            7:0]      first_child;
  logic                         list_full;
  logic                         issue_state;
  logic                         issue;
  task_t                        issue_task;
  logic  [            2:0][6:0] arrived_r;
  logic  [            1:0]      issue_list;
  logic                         check_bad;

  // The lowest child is found in two levels of 16, the group level reading a
  // registered summary with one bit per 16 children. The summary lags a
  // cleared bit by one cycle, which is harmless because a pick is always
  // followed by S_PICK and S_ISSUE before the next scan. Bits set by a list
  // write enter the summary in the same cycle as the list itself.
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = 256 / GROUP_W;

  // The top bit of four is never read, as it is the answer whenever the
  // lower three are clear
  function automatic logic [1:0] lowest4(input logic [2:0] bits);
    return bits[0] ? 2'd0 : (bits[1] ? 2'd1 : (bits[2] ? 2'd2 : 2'd3));
  endfunction

  // Index of the lowest set bit, built as a tree of four
  function automatic logic [3:0] lowest16(input logic [15:0] bits);
    logic [2:0]      quad_any;
    logic [3:0][1:0] quad_low;
    logic [1:0]      quad;
    for (int q = 0; q < 4; q++) quad_low[q] = lowest4(bits[q*4+:3]);
    for (int q = 0; q < 3; q++) quad_any[q] = |bits[q*4+:4];
    quad = lowest4(quad_any);
    return {quad, quad_low[quad]};
  endfunction

  logic [3*GROUPS-1:0] group_any_r;
  logic [3*GROUPS-1:0] group_any_nxt;
  logic [  GROUPS-1:0] list_groups;
  logic [ GROUP_W-1:0] group_bits;
  logic [         3:0] first_group;

  // Group summary
  always_comb begin
    for (int g = 0; g < 3 * GROUPS; g++) begin
      group_any_nxt[g] = |nonzero_r[g*GROUP_W+:GROUP_W];
    end
    if (list_wr_en && (r_data[95:0] != '0)) begin
      group_any_nxt[{wr_list, r_beat_r[5:2]}] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) group_any_r <= '0;
    else group_any_r <= group_any_nxt;
  end

  // Lowest child left in the list being scanned
  assign list_groups = group_any_r[{list_r, 4'd0}+:GROUPS];
  assign any_child   = |list_groups;
  assign first_group = lowest16(list_groups);
  assign group_bits  = nonzero_r[{list_r, first_group, 4'd0}+:GROUP_W];
  assign first_child = {first_group, lowest16(group_bits)};

  assign list_rd_en   = (seq_r == S_SCAN) && any_child;
  assign list_rd_addr = LIST_ADDR_W'({list_r, first_child[7:2]});
  assign list_full    = (arrived_r[list_r] == 7'(INT_SECTORS));

  // Copy of the node that owns the current list
  always_comb begin
    list_task        = '0;
    list_task.pool   = POOL_INT;
    list_task.node   = node_r[list_r];
    list_task.prefix = prefix_r[list_r];
    list_task.level  = (list_r == 2'd0) ? LVL_ROOT : ((list_r == 2'd1) ? LVL_L1 : LVL_L2);
  end

  // Task for the next read
  always_comb begin
    issue_task = '0;
    if (seq_r == S_ROOT) begin
      issue_task.scan  = 1'b1;
      issue_task.pool  = POOL_INT;
      issue_task.level = LVL_ROOT;
    end else if (seq_r == S_COPY) begin
      issue_task = copy_task_r;
    end else if (list_r == 2'd2) begin
      issue_task.pool   = POOL_LEAF;
      issue_task.level  = LVL_LEAF;
      issue_task.node   = child_r;
      issue_task.prefix = prefix_r[2] | page_t'(pick_idx_r);
    end else begin
      issue_task.scan = 1'b1;
      issue_task.pool = POOL_INT;
      issue_task.node = child_r;
      issue_task.level = (list_r == 2'd0) ? LVL_L1 : LVL_L2;
      issue_task.prefix = (list_r == 2'd0) ? {pick_idx_r, 16'd0} :
                                             (prefix_r[1] | {8'd0, pick_idx_r, 8'd0});
    end
  end

  logic                 task_room;
  logic [ CREDIT_W-1:0] credit_r;
  logic [HDR_CNT_W-1:0] hdr_credit_r;
  logic [ CREDIT_W-1:0] issue_beats;
  logic                 credit_ok;

  // Scan reads end in the child lists and need no store or header room
  assign issue_beats = (issue_task.pool == POOL_INT) ? INT_BEATS : LEAF_BEATS;
  assign credit_ok = task_room &&
      (issue_task.scan || ((credit_r >= issue_beats) && (hdr_credit_r != '0)));
  assign issue_state = (seq_r == S_ROOT) || (seq_r == S_ISSUE) || (seq_r == S_COPY);
  assign issue = issue_state && credit_ok && i_dram_ar_ready;
  assign issue_list = (seq_r == S_ROOT) ? 2'd0 : list_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r       <= S_IDLE;
      list_r      <= '0;
      nonzero_r   <= '0;
      prefix_r    <= '0;
      node_r      <= '0;
      pick_idx_r  <= '0;
      child_r     <= '0;
      pend_r      <= 1'b0;
      copy_task_r <= '0;
      arrived_r   <= '0;
    end else begin
      case (seq_r)
        S_IDLE: begin
          nonzero_r <= '0;
          pend_r    <= 1'b0;
          if (i_start) seq_r <= S_ROOT;
        end

        S_ROOT: begin
          list_r <= 2'd0;
          if (issue) seq_r <= S_SCAN;
        end

        // Children are taken as soon as their sector is in, and a list is
        // left only once its whole node has arrived
        S_SCAN: begin
          if (fail_r) begin
            seq_r <= S_DRAIN;
          end else if (any_child) begin
            nonzero_r[{list_r, first_child}] <= 1'b0;
            pick_idx_r <= first_child;
            seq_r <= S_PICK;
          end else if (!list_full) begin
            seq_r <= S_SCAN;
          end else if (pend_r) begin
            seq_r <= S_COPY;
          end else begin
            pend_r      <= 1'b1;
            copy_task_r <= list_task;
            if (list_r == 2'd0) seq_r <= S_COPY;
            else list_r <= list_r - 1'b1;
          end
        end

        S_PICK: begin
          case (pick_idx_r[1:0])
            2'd0: child_r <= list_rdata[23:0];
            2'd1: child_r <= list_rdata[47:24];
            2'd2: child_r <= list_rdata[71:48];
            default: child_r <= list_rdata[95:72];
          endcase
          seq_r <= S_ISSUE;
        end

        // A held copy follows the scan read of the next sibling
        S_ISSUE: begin
          if (issue) begin
            if (list_r != 2'd2) begin
              prefix_r[list_r+1] <= issue_task.prefix;
              node_r[list_r+1] <= child_r;
              list_r <= list_r + 1'b1;
              seq_r <= seq_e'(pend_r ? S_COPY : S_SCAN);
            end else begin
              seq_r <= S_SCAN;
            end
          end else if (fail_r && !o_dram_ar_valid) begin
            seq_r <= S_DRAIN;
          end
        end

        S_COPY: begin
          if (issue) begin
            pend_r <= 1'b0;
            seq_r  <= seq_e'((copy_task_r.level == LVL_ROOT) ? S_DRAIN : S_SCAN);
          end else if (fail_r && !o_dram_ar_valid) begin
            seq_r <= S_DRAIN;
          end
        end

        default: begin
          if (drained) seq_r <= S_IDLE;
        end
      endcase

      // Each scanned sector sets the bits of its children
      if (list_wr_en) begin
        arrived_r[wr_list] <= arrived_r[wr_list] + 1'b1;
        for (int e = 0; e < 4; e++) begin
          nonzero_r[{wr_list, r_beat_r, 2'(e)}] <= (r_data[e*24+:24] != '0);
        end
      end
      if (issue && issue_task.scan) arrived_r[issue_list] <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read issue and task queue
  // ---------------------------------------------------------------------------
  logic task_valid;
  logic task_pop;
  pa_t  read_addr;

  always_comb begin
    if (issue_task.pool == POOL_INT) begin
      read_addr = {slot_page_r, 12'd0} + PA_W'({issue_task.node, 10'd0});
    end else begin
      read_addr = leaf_read_base_r + PA_W'({issue_task.node, 9'd0});
    end
  end

  assign o_dram_ar_valid = issue_state && credit_ok;
  assign o_dram_ar.addr = read_addr;
  assign o_dram_ar.len = (issue_task.pool == POOL_INT) ? 8'(INT_SECTORS - 1) : 8'(LEAF_SECTORS - 1);
  assign o_dram_ar.id = '0;

  // Occupancy is not needed, o_ready covers it
  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(task_t)),
      .DEPTH(TASKS)
  ) u_tasks (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(task_room),
      .i_data (issue_task),
      .o_valid(task_valid),
      .i_ready(task_pop),
      .o_data (r_task),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Read data checks
  // ---------------------------------------------------------------------------
  logic                   r_last;
  sec_pos_t               sector_pos;
  logic                   sector_bad;
  logic                   entry_bad;
  crc_t                   node_crc_r;
  crc_t                   node_crc_nxt;
  logic                   hdr_pend_r;
  task_t                  hdr_task_r;
  node_t                  child_bound;
  logic     [MLINE_W-1:0] pool_top;

  assign r_data = i_dram_r.data[95:0];
  assign r_last = (r_task.pool == POOL_INT) ? (r_beat_r == 6'(INT_SECTORS - 1)) :
                                              (r_beat_r == 6'(LEAF_SECTORS - 1));
  assign task_pop = i_dram_r_valid && r_last;
  assign list_wr_en = i_dram_r_valid && r_task.scan;
  assign store_wr_en = i_dram_r_valid && !r_task.scan;
  assign child_bound = (r_task.level == LVL_L2) ? leaf_count_r : int_count_r;
  assign pool_top = MLINE_W'(i_cfg.mram_pool_lines);

  assign sector_pos = {r_task.pool, r_task.node, r_beat_r};
  assign sector_bad = i_dram_r.data[127:96] != sector_crc(r_data, sector_pos);

  always_comb begin
    entry_bad = 1'b0;
    if (r_task.pool == POOL_LEAF) begin
      for (int h = 0; h < 2; h++) begin
        if (r_data[h*48] && ((r_data[h*48+9+:24] == '0) || (r_data[h*48+9+:24] >= pool_top))) begin
          entry_bad = 1'b1;
        end
      end
    end else begin
      for (int e = 0; e < 4; e++) begin
        if ((r_data[e*24+:24] != '0) && (r_data[e*24+:24] >= child_bound)) entry_bad = 1'b1;
      end
    end
  end

  assign node_crc_nxt = crc32c_beat((r_beat_r == '0) ? CRC_INIT : node_crc_r, i_dram_r.data);

  assign check_bad = i_dram_r_valid &&
      (sector_bad || entry_bad || (i_dram_r.resp != AXI_OKAY && i_dram_r.resp != AXI_EXOKAY));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_beat_r   <= '0;
      hdr_pend_r <= 1'b0;
    end else begin
      if (i_dram_r_valid) r_beat_r <= r_last ? '0 : r_beat_r + 1'b1;
      hdr_pend_r <= task_pop && !r_task.scan;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dram_r_valid) node_crc_r <= node_crc_nxt;
    if (task_pop) hdr_task_r <= r_task;
  end

  // ---------------------------------------------------------------------------
  // Child lists
  // ---------------------------------------------------------------------------
  // One list per interior level. A word is read only after its sector has
  // been written, and a list is refilled only after it has been left, so
  // the two ports never meet on one word.
  assign wr_list = (r_task.level == LVL_ROOT) ? 2'd0 : ((r_task.level == LVL_L1) ? 2'd1 : 2'd2);

  // Scrubbing is not used, a list lives for one job
  /* verilator lint_off PINCONNECTEMPTY */
  fj_ram_1r1w #(
      .DATA_W(96),
      .DEPTH (LIST_DEPTH)
  ) u_lists (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_en       (list_wr_en),
      .i_wr_addr     (LIST_ADDR_W'({wr_list, r_beat_r})),
      .i_wdata       (r_data),
      .i_rd_en       (list_rd_en),
      .i_rd_addr     (list_rd_addr),
      .o_rdata       (list_rdata),
      .o_rdata_raw   (),
      .o_rd_single   (),
      .o_rd_double   (list_double),
      .o_init_done   (list_init),
      .i_scrub_tick  (1'b0),
      .o_scrub_corr  (),
      .o_scrub_uncorr()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Headers
  // ---------------------------------------------------------------------------
  node_hdr_t hdr_beat;
  logic      beat_pop;
  logic      beat_double;
  logic      store_init;
  logic      hdr_pop;
  logic      wr_int;
  logic      wr_idle;
  ma_t       wr_node_addr;
  ma_t       wr_hdr_addr;

  always_comb begin
    hdr_beat        = '0;
    hdr_beat.level  = hdr_task_r.level;
    hdr_beat.prefix = hdr_task_r.prefix;
    hdr_beat.node   = hdr_task_r.node;
    hdr_beat.gen    = gen_r;
    hdr_beat.crc    = crc32c_beat(node_crc_r, beat_t'(hdr_beat)) ^ CRC_XOROUT;
  end

  assign wr_int = (hdr_task_r.pool == POOL_INT);
  assign wr_node_addr = wr_int ? (arena_addr_r + ma_t'({hdr_task_r.node, 10'd0})) :
      (leaf_node_base_r + ma_t'({hdr_task_r.node, 9'd0}));
  assign wr_hdr_addr = (wr_int ? hdr_base_r : leaf_hdr_base_r) + ma_t'({hdr_task_r.node, 4'd0});

  // ---------------------------------------------------------------------------
  // Beat store and MRAM writes
  // ---------------------------------------------------------------------------
  fj_commit_node_wr #(
      .DATA_DEPTH(DATA_DEPTH),
      .HEADERS   (HEADERS)
  ) u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_beat_valid   (store_wr_en),
      .i_beat         ({r_last, i_dram_r.data}),
      .o_beat_pop     (beat_pop),
      .o_beat_double  (beat_double),
      .o_init_done    (store_init),
      .i_node_valid   (hdr_pend_r),
      .i_hdr          (beat_t'(hdr_beat)),
      .i_node_addr    (wr_node_addr),
      .i_hdr_addr     (wr_hdr_addr),
      .i_int          (wr_int),
      .o_hdr_pop      (hdr_pop),
      .o_idle         (wr_idle),
      .o_mram_aw_valid(o_mram_aw_valid),
      .i_mram_aw_ready(i_mram_aw_ready),
      .o_mram_aw      (o_mram_aw),
      .o_mram_w_valid (o_mram_w_valid),
      .i_mram_w_ready (i_mram_w_ready),
      .o_mram_w       (o_mram_w),
      .i_mram_b_valid (i_mram_b_valid)
  );

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // Read data cannot be refused, so a copy or leaf read is issued only when
  // the store and the header queue hold room for all of it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r     <= CREDIT_W'(DATA_DEPTH);
      hdr_credit_r <= HDR_CNT_W'(HEADERS);
    end else begin
      credit_r <= credit_r - ((issue && !issue_task.scan) ? issue_beats : '0) + CREDIT_W'(beat_pop);
      hdr_credit_r <= hdr_credit_r - HDR_CNT_W'(issue && !issue_task.scan) + HDR_CNT_W'(hdr_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  logic err_r;

  assign drained = !task_valid && !hdr_pend_r && wr_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r       <= 1'b0;
      err_r        <= 1'b0;
      o_done       <= 1'b0;
      o_check_fail <= 1'b0;
      o_mram_err   <= 1'b0;
    end else begin
      o_done <= (seq_r == S_DRAIN) && drained;
      if (i_start) begin
        fail_r <= 1'b0;
        err_r  <= 1'b0;
      end else begin
        if (check_bad || beat_double || ((seq_r == S_PICK) && list_double)) fail_r <= 1'b1;
        if (i_mram_b_valid && (i_mram_b.resp != AXI_OKAY) && (i_mram_b.resp != AXI_EXOKAY)) begin
          err_r <= 1'b1;
        end
      end
      if ((seq_r == S_DRAIN) && drained) begin
        o_check_fail <= fail_r;
        o_mram_err   <= err_r;
      end
    end
  end

  assign o_ready = (seq_r == S_IDLE) && list_init && store_init;

  // Inputs and fields that this unit does not need
  logic unused_inputs;

  assign unused_inputs = ^{i_cfg, i_dram_r.id, i_dram_r.last, i_mram_b.id, hdr_task_r.scan};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  logic [3*GROUPS-1:0] group_check;

  always_comb begin
    for (int g = 0; g < 3 * GROUPS; g++) group_check[g] = |nonzero_r[g*GROUP_W+:GROUP_W];
  end

  a_group_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (seq_r == S_SCAN) |-> (group_any_r == group_check))
  else $error("fj_commit_node: child group summary out of step");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_ready)
  else $error("fj_commit_node: start while busy");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dram_r_valid |-> task_valid)
  else $error("fj_commit_node: read data with no read open");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dram_r_valid |-> (i_dram_r.last == r_last))
  else $error("fj_commit_node: read burst length mismatch");

  a_copy_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (seq_r == S_COPY) |-> pend_r)
  else $error("fj_commit_node: copy read with no node held");

  a_leaf_after_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue && (issue_task.pool == POOL_LEAF)) |-> !pend_r)
  else $error("fj_commit_node: leaf read ahead of a held parent copy");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dram_ar_valid && !i_dram_ar_ready) |=> (o_dram_ar_valid && $stable(
      o_dram_ar
  )))
  else $error("fj_commit_node: DRAM AR changed while stalled");
`endif

endmodule
