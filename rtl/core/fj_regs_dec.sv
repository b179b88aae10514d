// =============================================================================
// fj_regs_dec.sv : APB register address decode
// =============================================================================

module fj_regs_dec
  import fj_cpr_pkg::*;
  import fj_regs_pkg::*;
#(
    localparam int unsigned MAP_WORDS = int'(REG_RESTORE_SEQ_HI[11:2]) + 1
) (
    input  logic [         11:0] i_paddr,
    output logic                 o_is_region,
    output logic                 o_is_policy,
    output logic                 o_is_counter,
    output logic                 o_is_log,
    output logic                 o_is_rw_star,
    output logic                 o_mapped,
    output logic [MAP_WORDS-1:0] o_word_sel
);

  logic       aligned;
  logic [3:0] counter;

  assign counter = 4'(i_paddr[5:2]);
  assign aligned = (i_paddr[1:0] == 2'b0);
  assign o_is_region = aligned && (i_paddr[11:6] == REG_REGION0[11:6]) && (i_paddr[3:2] != 2'd3);
  assign o_is_policy = aligned && (i_paddr[11:4] == REG_POLICY0[11:4]);
  assign o_is_counter = aligned && (i_paddr[11:6] == REG_CNT0[11:6]) &&
      (5'(counter) < 5'(NUM_COUNTERS));
  assign o_is_log = aligned &&
      (i_paddr[11:2] >= REG_ERRLOG_DATA0[11:2]) &&
      (i_paddr[11:2] <= REG_ERRLOG_DATA0[11:2] + 10'd3);

  always_comb begin
    o_is_rw_star = o_is_region;
    unique case (i_paddr)
      REG_UNDO_PERIOD, REG_REDO_RATIO, REG_CONSOL_RATIO, REG_RING_BASE_LO, REG_RING_BASE_HI,
      REG_RING_PAGES, REG_META_BASE_LO, REG_META_BASE_HI, REG_META_SLOT_PAGES, REG_META_INT_NODES,
      REG_MRAM_BASE_IMAGE, REG_MRAM_ARENA_BASE, REG_MRAM_ARENA_PAGES, REG_MRAM_RING_BASE,
      REG_MRAM_RING_PAGES, REG_MRAM_POOL_BASE, REG_MRAM_POOL_LINES, REG_MRAM_TAG_BASE:
      o_is_rw_star = 1'b1;
      default: ;
    endcase
  end

  always_comb begin
    o_mapped = o_is_rw_star || o_is_policy || o_is_counter || o_is_log;
    unique case (i_paddr)
      REG_ID, REG_BUILD, REG_CTRL, REG_CMD, REG_STATUS, REG_PROG_ERR, REG_GIN, REG_GEN,
      REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_QUIESCE_TIMEOUT, REG_SCRUB_PERIOD, REG_ERR_MASK,
      REG_ERRLOG_STATUS, REG_ERRLOG_INDEX, REG_ERRLOG_CLEAR, REG_REDO_STATUS, REG_SB_SEQ_LO,
      REG_SB_SEQ_HI, REG_REDO_GEN, REG_FREE_PLACES, REG_RESTORE_STATUS, REG_RESTORE_SEQ_LO,
      REG_RESTORE_SEQ_HI:
      o_mapped = 1'b1;
      default: ;
    endcase
  end

  // One select per register word
  for (genvar w = 0; w < MAP_WORDS; w++) begin : g_word
    assign o_word_sel[w] = aligned && (i_paddr[11:2] == 10'(w));
  end

endmodule
