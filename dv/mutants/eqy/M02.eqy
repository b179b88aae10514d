# =============================================================================
# M02.eqy : scrub_stale_r reset value in fj_ram_1r1w
# =============================================================================
# Run from the repository root: eqy -d <workdir> dv/mutants/eqy/M02.eqy
# A small instance keeps the array in flops. The gate copy is the row of
# mutants.tsv applied by sed to the reset branch only, in /tmp.

[options]
splitnets on

[gold]
read_slang -DSYNTHESIS -G DATA_W=8 -G DEPTH=4 --top fj_ram_1r1w rtl/common/fj_cpr_pkg.sv rtl/common/fj_secded_enc.sv rtl/common/fj_secded_dec.sv rtl/common/fj_ram_1r1w.sv
prep -top fj_ram_1r1w
memory_map
opt_clean

[gate]
! sed 's/scrub_stale_r  <= 1.b0;/scrub_stale_r  <= 1\x27b1;/' rtl/common/fj_ram_1r1w.sv > /tmp/fj_eqy_M02_gate.sv
read_slang -DSYNTHESIS -G DATA_W=8 -G DEPTH=4 --top fj_ram_1r1w rtl/common/fj_cpr_pkg.sv rtl/common/fj_secded_enc.sv rtl/common/fj_secded_dec.sv /tmp/fj_eqy_M02_gate.sv
prep -top fj_ram_1r1w
memory_map
opt_clean

# The stale flag is read only two cycles after a scrub read, which loads it,
# so it and the two stages of its qualifier are left to the sequential proof
[match fj_ram_1r1w]
gold-nomatch scrub_stale_r
gate-nomatch scrub_stale_r
gold-nomatch scrub_check_r
gate-nomatch scrub_check_r
gold-nomatch scrub_load_r
gate-nomatch scrub_load_r

[strategy sby]
use sby
depth 4
engine smtbmc
