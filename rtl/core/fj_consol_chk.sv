// =============================================================================
// fj_consol_chk.sv : line merge, tag checks, returns and lost lines
// =============================================================================

module fj_consol_chk
  import fj_cpr_pkg::*;
  import fj_consol_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_start,
    input  ma_t  i_pool_base,
    input  ma_t  i_tag_base,
    output logic o_end,

    // Older trie A and newer trie B
    input  logic   i_a_valid,
    output logic   o_a_ready,
    input  cline_t i_a,
    input  logic   i_a_end,
    input  logic   i_b_valid,
    output logic   o_b_ready,
    input  cline_t i_b,
    input  logic   i_b_end,

    // Result lines
    output logic   o_res_valid,
    input  logic   i_res_ready,
    output rline_t o_res,

    // Lost lines
    output logic      o_fold_valid,
    input  logic      i_fold_ready,
    output fold_req_t o_fold,
    output logic      o_lost,
    output line_t     o_lost_line,

    // Returns
    output logic  o_ret_valid,
    input  logic  i_ret_ready,
    output mptr_t o_ret_ptr,

    // MRAM reads
    output logic   o_ar_valid,
    input  logic   i_ar_ready,
    output mem_a_t o_ar,
    input  logic   i_r_valid,
    input  mem_r_t i_r
);

  localparam int unsigned COUNT_W = $clog2(CHECK_LINES + 1);

  typedef struct packed {
    line_t line;
    mptr_t ptr;
  } check_t;

  // ---------------------------------------------------------------------------
  // Merge of the two line streams
  // ---------------------------------------------------------------------------
  logic   take_a;
  logic   take_b;
  logic   merge_go;
  mline_t merged;
  logic   queue_ready;
  logic   check_ready;
  logic   need_check;
  logic   a_first;
  logic   b_first;

  assign a_first = i_a_valid && (i_b_valid ? (i_a.line <= i_b.line) : i_b_end);
  assign b_first = i_b_valid && (i_a_valid ? (i_b.line <= i_a.line) : i_a_end);
  assign need_check = b_first ? (i_b.kind == LK_VALID) : (i_a.kind == LK_VALID);
  assign merge_go = (a_first || b_first) && queue_ready && (!need_check || check_ready);
  assign take_a = merge_go && a_first;
  assign take_b = merge_go && b_first;
  assign o_a_ready = take_a;
  assign o_b_ready = take_b;

  // A line held by both takes B, and A's pointer goes back to the pool
  always_comb begin
    merged.line      = b_first ? i_b : i_a;
    merged.ret_valid = a_first && b_first && (i_a.kind == LK_VALID);
    merged.ret_ptr   = i_a.ptr;
  end

  // ---------------------------------------------------------------------------
  // Line queue in address order
  // ---------------------------------------------------------------------------
  logic   head_valid;
  mline_t head;
  logic   head_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(mline_t)),
      .DEPTH(CHECK_LINES)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(merge_go),
      .o_ready(queue_ready),
      .i_data (merged),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Tag checks: a 4-beat line read and a 1-beat tag read per kept line
  // ---------------------------------------------------------------------------
  check_t               issue_head;
  logic                 issue_valid;
  logic                 issue_tag_r;
  logic                 ar_take;
  logic                 issue_pop;
  logic   [COUNT_W-1:0] issue_count;
  check_t               fresh;

  assign fresh.line = merged.line.line;
  assign fresh.ptr  = merged.line.ptr;

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(check_t)),
      .DEPTH(4)
  ) u_issue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(merge_go && need_check),
      .o_ready(check_ready),
      .i_data (fresh),
      .o_valid(issue_valid),
      .i_ready(issue_pop),
      .o_data (issue_head),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_ar_valid = issue_valid;
  assign ar_take    = o_ar_valid && i_ar_ready;
  assign issue_pop  = ar_take && issue_tag_r;

  ma_t tag_addr;
  ma_t line_addr;

  assign tag_addr  = i_tag_base + ma_t'({issue_head.ptr, 4'd0});
  assign line_addr = i_pool_base + ma_t'({issue_head.ptr, 6'd0});

  always_comb begin
    o_ar      = '0;
    o_ar.id   = IID_W'(CID_CHECK);
    o_ar.addr = issue_tag_r ? pa_t'(tag_addr) : pa_t'(line_addr);
    o_ar.len  = issue_tag_r ? 8'd0 : 8'(LINE_BEATS - 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_tag_r <= 1'b0;
    end else if (ar_take) begin
      issue_tag_r <= !issue_tag_r;
    end
  end

  // Checks in flight, in issue order
  check_t       fl_head;
  logic         fl_valid;
  logic         fl_pop;
  logic   [2:0] rbeat_r;
  crc_t         rcrc_r;
  logic         rbad_r;
  logic         tag_beat;
  mtag_t        tag;
  crc_t         tag_crc;
  logic         tag_ok;
  logic         res_valid;
  logic         res_ok;
  logic         res_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH($bits(check_t)),
      .DEPTH(CHECK_LINES)
  ) u_flight (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue_pop),
      .o_ready(),
      .i_data (issue_head),
      .o_valid(fl_valid),
      .i_ready(fl_pop),
      .o_data (fl_head),
      .o_count(issue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign tag_beat = i_r_valid && (rbeat_r == 3'(LINE_BEATS));
  assign fl_pop = tag_beat;
  assign tag = mtag_t'(i_r.data);
  assign tag_crc = crc32c_beat(rcrc_r, {32'd0, i_r.data[95:0]}) ^ CRC_XOROUT;
  assign tag_ok   = !rbad_r && (i_r.resp == AXI_OKAY) && (tag.crc == tag_crc) &&
      (tag.line == fl_head.line) && (tag.ptr == fl_head.ptr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rbeat_r <= '0;
    end else if (tag_beat) begin
      rbeat_r <= '0;
    end else if (i_r_valid) begin
      rbeat_r <= rbeat_r + 3'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid && !tag_beat) begin
      rcrc_r <= crc32c_beat((rbeat_r == '0) ? CRC_INIT : rcrc_r, i_r.data);
      rbad_r <= ((rbeat_r == '0) ? 1'b0 : rbad_r) || (i_r.resp != AXI_OKAY);
    end
  end

  // Every result has its line in the queue, so the result FIFO never fills
  /* verilator lint_off PINCONNECTEMPTY */
  fj_fifo #(
      .WIDTH(1),
      .DEPTH(CHECK_LINES)
  ) u_result (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tag_beat),
      .o_ready(),
      .i_data (tag_ok),
      .o_valid(res_valid),
      .i_ready(res_pop),
      .o_data (res_ok),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Output of the queue head
  // ---------------------------------------------------------------------------
  logic head_checked;
  logic head_ready;
  logic head_lost;
  logic own_ret;
  logic res_done_r;
  logic fold_done_r;
  logic ret_a_done_r;
  logic ret_own_done_r;
  logic res_take;
  logic fold_take;
  logic ret_a_take;
  logic ret_own_take;
  logic res_done;
  logic fold_done;
  logic ret_a_done;
  logic ret_own_done;

  assign head_checked = (head.line.kind == LK_VALID);
  assign head_ready = head_valid && (!head_checked || res_valid);
  assign head_lost = (head.line.kind == LK_UNKNOWN) || (head_checked && !res_ok);
  assign own_ret = head_checked && !res_ok;

  assign o_res_valid = head_ready && !res_done_r;
  assign o_res.line = head.line.line;
  assign o_res.ptr = (head_checked && res_ok) ? head.line.ptr : '0;
  assign res_take = o_res_valid && i_res_ready;

  assign o_fold_valid = head_ready && head_lost && !fold_done_r;
  assign o_fold.page = line_page(head.line.line);
  assign o_fold.sector = head.line.line[5:1];
  assign o_fold.mask = head.line.line[0] ? 2'b10 : 2'b01;
  assign fold_take = o_fold_valid && i_fold_ready;
  assign o_lost = fold_take;
  assign o_lost_line = head.line.line;

  // Two returns of one line go out A's first
  assign o_ret_valid  = head_ready && ((head.ret_valid && !ret_a_done_r) ||
      (own_ret && !ret_own_done_r));
  assign o_ret_ptr = (head.ret_valid && !ret_a_done_r) ? head.ret_ptr : head.line.ptr;
  assign ret_a_take = o_ret_valid && i_ret_ready && head.ret_valid && !ret_a_done_r;
  assign ret_own_take = o_ret_valid && i_ret_ready && !ret_a_take;

  assign res_done = res_done_r || res_take;
  assign fold_done = fold_done_r || fold_take || !head_lost;
  assign ret_a_done = ret_a_done_r || ret_a_take || !head.ret_valid;
  assign ret_own_done = ret_own_done_r || ret_own_take || !own_ret;
  assign head_pop = head_ready && res_done && fold_done && ret_a_done && ret_own_done;
  assign res_pop = head_pop && head_checked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || head_pop) begin
      res_done_r     <= 1'b0;
      fold_done_r    <= 1'b0;
      ret_a_done_r   <= 1'b0;
      ret_own_done_r <= 1'b0;
    end else begin
      if (res_take) res_done_r <= 1'b1;
      if (fold_take) fold_done_r <= 1'b1;
      if (ret_a_take) ret_a_done_r <= 1'b1;
      if (ret_own_take) ret_own_done_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // End of the merge
  // ---------------------------------------------------------------------------
  logic active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_start) begin
      active_r <= 1'b1;
    end
  end

  assign o_end = active_r && i_a_end && i_b_end && !head_valid && !issue_valid && !fl_valid &&
      !i_start;

  // Only the routing and payload bits of a beat are used here
  logic unused_inputs;

  assign unused_inputs = ^{i_r.id, i_r.last, tag.rsvd, tag.rsvd0, issue_count};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(
      o_ar
  )))
  else $error("fj_consol_chk: AR changed while stalled");

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> fl_valid)
  else $error("fj_consol_chk: R beat with no check in flight");

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> (i_r.last == ((rbeat_r == 3'(LINE_BEATS - 1)) || tag_beat)))
  else $error("fj_consol_chk: R last does not match the burst length");

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (take_a && take_b) |-> (i_a.line == i_b.line))
  else $error("fj_consol_chk: two lines taken at once");

  a_res_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_res_valid && !i_res_ready) |=> (o_res_valid && $stable(
      o_res
  )))
  else $error("fj_consol_chk: result changed while stalled");

  a_fold_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fold_valid && !i_fold_ready) |=> (o_fold_valid && $stable(
      o_fold
  )))
  else $error("fj_consol_chk: fold changed while stalled");

  a_ret_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ret_valid && !i_ret_ready) |=> (o_ret_valid && $stable(
      o_ret_ptr
  )))
  else $error("fj_consol_chk: return changed while stalled");

  a_ret_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid |-> (o_ret_ptr != '0))
  else $error("fj_consol_chk: pointer 0 returned");

  a_res_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_beat |-> head_valid)
  else $error("fj_consol_chk: check result with no line queued");
`endif

endmodule
