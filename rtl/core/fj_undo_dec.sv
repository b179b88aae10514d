// =============================================================================
// fj_undo_dec.sv : forward decisions joined to record buffers
// =============================================================================

module fj_undo_dec
  import fj_cpr_pkg::*;
#(
    parameter  int unsigned BUFFERS = 8,
    localparam int unsigned ENTS    = WR_ENTRIES + HINT_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decisions from the trie walker
    input logic  i_fwd_valid,
    input ent_t  i_fwd_ent,
    input logic  i_fwd,
    input mptr_t i_fwd_ptr,
    input logic  i_stop,

    // Buffer being allocated
    input  logic  i_alloc_valid,
    input  ent_t  i_alloc_ent,
    output logic  o_alloc_known,
    output logic  o_alloc_do,
    output mptr_t o_alloc_ptr,

    // Buffers waiting for their decision
    input  logic [BUFFERS-1:0] i_buf_wait,
    input  ent_t               i_buf_ent [BUFFERS],
    output logic [BUFFERS-1:0] o_buf_hit,

    output logic o_idle
);

  // A decision that arrives before its request is held by entry, and moves
  // into the buffer when the request is allocated. A later one finds its
  // buffer by entry among the buffers still waiting.
  logic  [ENTS-1:0] early_valid_r;
  logic  [ENTS-1:0] early_do_r;
  mptr_t            early_ptr_r   [ENTS];
  logic             to_alloc;
  logic             early;

  assign to_alloc = i_fwd_valid && i_alloc_valid && (i_fwd_ent == i_alloc_ent);

  always_comb begin
    o_buf_hit = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      o_buf_hit[b] = i_fwd_valid && i_buf_wait[b] && (i_buf_ent[b] == i_fwd_ent);
    end
  end

  assign early = i_fwd_valid && !to_alloc && (o_buf_hit == '0);

  always_comb begin
    o_alloc_known = early_valid_r[i_alloc_ent] || to_alloc;
    o_alloc_do    = to_alloc ? i_fwd : early_do_r[i_alloc_ent];
    o_alloc_ptr   = to_alloc ? i_fwd_ptr : early_ptr_r[i_alloc_ent];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_valid_r <= '0;
      early_do_r    <= '0;
    end else begin
      if (i_alloc_valid) early_valid_r[i_alloc_ent] <= 1'b0;
      if (early) begin
        early_valid_r[i_fwd_ent] <= 1'b1;
        early_do_r[i_fwd_ent]    <= i_fwd;
      end
      if (i_stop) early_do_r <= '0;
    end
  end

  // The pointer is written for every decision, because an entry has at most
  // one decision in flight and its slot is unused unless the decision is
  // early. This keeps the request decision off the enable.
  always_ff @(posedge i_clk) begin
    if (i_fwd_valid) early_ptr_r[i_fwd_ent] <= i_fwd_ptr;
  end

  assign o_idle = (early_valid_r == '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_one_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_buf_hit))
  else $error("fj_undo_dec: decision matches more than one buffer");

  a_early_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !early || !early_valid_r[i_fwd_ent])
  else $error("fj_undo_dec: second early decision for one entry");
`endif

endmodule
