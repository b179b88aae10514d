// =============================================================================
// fj_icpt_cam.sv : line hazard sets for interceptor entries
// =============================================================================

module fj_icpt_cam
  import fj_cpr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocations, one-hot, at most one per kind and cycle
    input logic  [   WR_ENTRIES-1:0] i_wr_alloc,
    input line_t                     i_wr_line,
    input logic  [ HINT_ENTRIES-1:0] i_hint_alloc,
    input line_t                     i_hint_line,
    input logic  [CLAIM_ENTRIES-1:0] i_claim_alloc,
    input line_t                     i_claim_line,
    input logic  [   RD_ENTRIES-1:0] i_rd_alloc,
    input line_t                     i_rd_line,

    // Retirements
    input  logic [   WR_ENTRIES-1:0] i_wr_retire,
    input  logic [ HINT_ENTRIES-1:0] i_hint_retire,
    input  logic [CLAIM_ENTRIES-1:0] i_claim_retire,
    input  logic [   RD_ENTRIES-1:0] i_rd_retire,

    // Entries with no older entry left on their line
    output logic [   WR_ENTRIES-1:0] o_wr_clear,
    output logic [ HINT_ENTRIES-1:0] o_hint_clear,
    output logic [CLAIM_ENTRIES-1:0] o_claim_clear,
    output logic [   RD_ENTRIES-1:0] o_rd_clear,

    // Held lines
    output line_t                     o_wr_line    [WR_ENTRIES],
    output line_t                     o_rd_line    [RD_ENTRIES],
    output logic  [   WR_ENTRIES-1:0] o_wr_valid,
    output logic  [ HINT_ENTRIES-1:0] o_hint_valid,
    output logic  [CLAIM_ENTRIES-1:0] o_claim_valid,
    output logic  [   RD_ENTRIES-1:0] o_rd_valid
);

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  logic  [   WR_ENTRIES-1:0] wr_valid_r;
  logic  [ HINT_ENTRIES-1:0] hint_valid_r;
  logic  [CLAIM_ENTRIES-1:0] claim_valid_r;
  logic  [   RD_ENTRIES-1:0] rd_valid_r;

  line_t                     wr_line_r       [   WR_ENTRIES];
  line_t                     hint_line_r     [ HINT_ENTRIES];
  line_t                     claim_line_r    [CLAIM_ENTRIES];
  line_t                     rd_line_r       [   RD_ENTRIES];

  // Wait sets: a write waits on every kind, a hint on writes and hints,
  // claims and reads on writes only.
  logic  [   WR_ENTRIES-1:0] wr_on_wr_r      [   WR_ENTRIES];
  logic  [ HINT_ENTRIES-1:0] wr_on_hint_r    [   WR_ENTRIES];
  logic  [CLAIM_ENTRIES-1:0] wr_on_claim_r   [   WR_ENTRIES];
  logic  [   RD_ENTRIES-1:0] wr_on_rd_r      [   WR_ENTRIES];
  logic  [   WR_ENTRIES-1:0] hint_on_wr_r    [ HINT_ENTRIES];
  logic  [ HINT_ENTRIES-1:0] hint_on_hint_r  [ HINT_ENTRIES];
  logic  [   WR_ENTRIES-1:0] claim_on_wr_r   [CLAIM_ENTRIES];
  logic  [   WR_ENTRIES-1:0] rd_on_wr_r      [   RD_ENTRIES];

  // ---------------------------------------------------------------------------
  // Line compares
  // ---------------------------------------------------------------------------
  // Entries retiring this cycle are left out, and a write allocated in the
  // same cycle counts as older than a hint, claim or read of that cycle.
  logic  [   WR_ENTRIES-1:0] wr_match_wr;
  logic  [ HINT_ENTRIES-1:0] wr_match_hint;
  logic  [CLAIM_ENTRIES-1:0] wr_match_claim;
  logic  [   RD_ENTRIES-1:0] wr_match_rd;
  logic  [   WR_ENTRIES-1:0] hint_match_wr;
  logic  [ HINT_ENTRIES-1:0] hint_match_hint;
  logic  [   WR_ENTRIES-1:0] claim_match_wr;
  logic  [   WR_ENTRIES-1:0] rd_match_wr;
  logic  [   WR_ENTRIES-1:0] wr_live;
  logic  [ HINT_ENTRIES-1:0] hint_live;

  assign wr_live   = wr_valid_r & ~i_wr_retire;
  assign hint_live = hint_valid_r & ~i_hint_retire;

  always_comb begin
    for (int k = 0; k < WR_ENTRIES; k++) begin
      wr_match_wr[k] = wr_live[k] && (wr_line_r[k] == i_wr_line);
      hint_match_wr[k] = (wr_live[k] && (wr_line_r[k] == i_hint_line)) ||
          (i_wr_alloc[k] && (i_wr_line == i_hint_line));
      claim_match_wr[k] = (wr_live[k] && (wr_line_r[k] == i_claim_line)) ||
          (i_wr_alloc[k] && (i_wr_line == i_claim_line));
      rd_match_wr[k] = (wr_live[k] && (wr_line_r[k] == i_rd_line)) ||
          (i_wr_alloc[k] && (i_wr_line == i_rd_line));
    end
    for (int k = 0; k < HINT_ENTRIES; k++) begin
      wr_match_hint[k]   = hint_live[k] && (hint_line_r[k] == i_wr_line);
      hint_match_hint[k] = hint_live[k] && (hint_line_r[k] == i_hint_line);
    end
    for (int k = 0; k < CLAIM_ENTRIES; k++) begin
      wr_match_claim[k] = claim_valid_r[k] && !i_claim_retire[k] && (claim_line_r[k] == i_wr_line);
    end
    for (int k = 0; k < RD_ENTRIES; k++) begin
      wr_match_rd[k] = rd_valid_r[k] && !i_rd_retire[k] && (rd_line_r[k] == i_wr_line);
    end
  end

  // ---------------------------------------------------------------------------
  // Valid bits
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r    <= '0;
      hint_valid_r  <= '0;
      claim_valid_r <= '0;
      rd_valid_r    <= '0;
    end else begin
      wr_valid_r    <= (wr_valid_r & ~i_wr_retire) | i_wr_alloc;
      hint_valid_r  <= (hint_valid_r & ~i_hint_retire) | i_hint_alloc;
      claim_valid_r <= (claim_valid_r & ~i_claim_retire) | i_claim_alloc;
      rd_valid_r    <= (rd_valid_r & ~i_rd_retire) | i_rd_alloc;
    end
  end

  // ---------------------------------------------------------------------------
  // Lines
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < WR_ENTRIES; k++) begin
      if (i_wr_alloc[k]) wr_line_r[k] <= i_wr_line;
    end
    for (int k = 0; k < HINT_ENTRIES; k++) begin
      if (i_hint_alloc[k]) hint_line_r[k] <= i_hint_line;
    end
    for (int k = 0; k < CLAIM_ENTRIES; k++) begin
      if (i_claim_alloc[k]) claim_line_r[k] <= i_claim_line;
    end
    for (int k = 0; k < RD_ENTRIES; k++) begin
      if (i_rd_alloc[k]) rd_line_r[k] <= i_rd_line;
    end
  end

  // ---------------------------------------------------------------------------
  // Wait sets
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < WR_ENTRIES; k++) begin
        wr_on_wr_r[k]    <= '0;
        wr_on_hint_r[k]  <= '0;
        wr_on_claim_r[k] <= '0;
        wr_on_rd_r[k]    <= '0;
      end
      for (int k = 0; k < HINT_ENTRIES; k++) begin
        hint_on_wr_r[k]   <= '0;
        hint_on_hint_r[k] <= '0;
      end
      for (int k = 0; k < CLAIM_ENTRIES; k++) claim_on_wr_r[k] <= '0;
      for (int k = 0; k < RD_ENTRIES; k++) rd_on_wr_r[k] <= '0;
    end else begin
      for (int k = 0; k < WR_ENTRIES; k++) begin
        if (i_wr_alloc[k]) begin
          wr_on_wr_r[k]    <= wr_match_wr;
          wr_on_hint_r[k]  <= wr_match_hint;
          wr_on_claim_r[k] <= wr_match_claim;
          wr_on_rd_r[k]    <= wr_match_rd;
        end else begin
          wr_on_wr_r[k]    <= wr_on_wr_r[k] & ~i_wr_retire;
          wr_on_hint_r[k]  <= wr_on_hint_r[k] & ~i_hint_retire;
          wr_on_claim_r[k] <= wr_on_claim_r[k] & ~i_claim_retire;
          wr_on_rd_r[k]    <= wr_on_rd_r[k] & ~i_rd_retire;
        end
      end
      for (int k = 0; k < HINT_ENTRIES; k++) begin
        if (i_hint_alloc[k]) begin
          hint_on_wr_r[k]   <= hint_match_wr;
          hint_on_hint_r[k] <= hint_match_hint;
        end else begin
          hint_on_wr_r[k]   <= hint_on_wr_r[k] & ~i_wr_retire;
          hint_on_hint_r[k] <= hint_on_hint_r[k] & ~i_hint_retire;
        end
      end
      for (int k = 0; k < CLAIM_ENTRIES; k++) begin
        if (i_claim_alloc[k]) claim_on_wr_r[k] <= claim_match_wr;
        else claim_on_wr_r[k] <= claim_on_wr_r[k] & ~i_wr_retire;
      end
      for (int k = 0; k < RD_ENTRIES; k++) begin
        if (i_rd_alloc[k]) rd_on_wr_r[k] <= rd_match_wr;
        else rd_on_wr_r[k] <= rd_on_wr_r[k] & ~i_wr_retire;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < WR_ENTRIES; k++) begin
      o_wr_clear[k] = (wr_on_wr_r[k] == '0) && (wr_on_hint_r[k] == '0) &&
          (wr_on_claim_r[k] == '0) && (wr_on_rd_r[k] == '0);
      o_wr_line[k] = wr_line_r[k];
    end
    for (int k = 0; k < HINT_ENTRIES; k++) begin
      o_hint_clear[k] = (hint_on_wr_r[k] == '0) && (hint_on_hint_r[k] == '0);
    end
    for (int k = 0; k < CLAIM_ENTRIES; k++) o_claim_clear[k] = (claim_on_wr_r[k] == '0);
    for (int k = 0; k < RD_ENTRIES; k++) begin
      o_rd_clear[k] = (rd_on_wr_r[k] == '0);
      o_rd_line[k]  = rd_line_r[k];
    end
  end

  assign o_wr_valid    = wr_valid_r;
  assign o_hint_valid  = hint_valid_r;
  assign o_claim_valid = claim_valid_r;
  assign o_rd_valid    = rd_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FJ_ASSERT
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_wr_alloc & wr_valid_r) == '0) && ((i_hint_alloc & hint_valid_r) == '0) &&
      ((i_claim_alloc & claim_valid_r) == '0) && ((i_rd_alloc & rd_valid_r) == '0))
  else $error("fj_icpt_cam: allocation of a held entry");

  a_alloc_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_wr_alloc
  ) && $onehot0(
      i_hint_alloc
  ) && $onehot0(
      i_claim_alloc
  ) && $onehot0(
      i_rd_alloc
  ))
  else $error("fj_icpt_cam: more than one allocation of a kind");

  a_retire_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_wr_retire & ~wr_valid_r) == '0) && ((i_hint_retire & ~hint_valid_r) == '0) &&
      ((i_claim_retire & ~claim_valid_r) == '0) && ((i_rd_retire & ~rd_valid_r) == '0))
  else $error("fj_icpt_cam: retirement of a free entry");
`endif

endmodule
