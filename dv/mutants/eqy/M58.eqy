# =============================================================================
# M58.eqy : mram_overlap_r reset value in fj_regs_check
# =============================================================================
# Run from the repository root: eqy -d <workdir> dv/mutants/eqy/M58.eqy
# The gate copy is the row of mutants.tsv applied by sed to the reset branch
# only, in /tmp.

[options]
splitnets off

[gold]
read_slang -DSYNTHESIS --top fj_regs_check rtl/common/fj_cpr_pkg.sv rtl/core/fj_regs_pkg.sv rtl/core/fj_regs_check.sv
prep -top fj_regs_check
opt_clean

[gate]
! sed "/if (!i_rst_n) begin/,/end else begin/ s/mram_overlap_r <= 1'b0;/mram_overlap_r <= 1'b1;/" rtl/core/fj_regs_check.sv > /tmp/fj_eqy_M58_gate.sv
read_slang -DSYNTHESIS --top fj_regs_check rtl/common/fj_cpr_pkg.sv rtl/core/fj_regs_pkg.sv /tmp/fj_eqy_M58_gate.sv
prep -top fj_regs_check
opt_clean

# The flag is read only in CK_FINAL, which is reached only through a start
# that clears it, so it and the sequencer's state and counters are left to
# the sequential proof. The combinational nets are not matched either, so
# each partition ends at a register or a port.
[match fj_regs_check]
gold-nomatch mram_overlap_r
gate-nomatch mram_overlap_r
gold-nomatch state_r
gate-nomatch state_r
gold-nomatch pair_idx_r
gate-nomatch pair_idx_r
gold-nomatch region_idx_r
gate-nomatch region_idx_r

gold-nomatch upper_nodes
gate-nomatch upper_nodes
gold-nomatch lower_nodes
gate-nomatch lower_nodes
gold-nomatch sum_region_pages
gate-nomatch sum_region_pages
gold-nomatch slot_nodes
gate-nomatch slot_nodes
gold-nomatch ring_places
gate-nomatch ring_places
gold-nomatch ring_needed
gate-nomatch ring_needed
gold-nomatch regions
gate-nomatch regions
gold-nomatch ratio_bad
gate-nomatch ratio_bad
gold-nomatch depth_bad
gate-nomatch depth_bad
gold-nomatch pool_small
gate-nomatch pool_small
gold-nomatch mram_unaligned
gate-nomatch mram_unaligned
gold-nomatch range_used
gate-nomatch range_used
gold-nomatch range_top
gate-nomatch range_top
gold-nomatch range_start
gate-nomatch range_start
gold-nomatch range_end
gate-nomatch range_end
gold-nomatch pair
gate-nomatch pair
gold-nomatch pair_a
gate-nomatch pair_a
gold-nomatch pair_b
gate-nomatch pair_b
gold-nomatch pair_overlap
gate-nomatch pair_overlap
gold-nomatch pair_past_top
gate-nomatch pair_past_top
gold-nomatch int_needed
gate-nomatch int_needed
gold-nomatch int_room
gate-nomatch int_room
gold-nomatch leaf_room
gate-nomatch leaf_room
gold-nomatch arena_needed
gate-nomatch arena_needed

[strategy sby]
use sby
depth 4
engine abc pdr
