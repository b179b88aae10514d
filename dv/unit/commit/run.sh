#!/bin/bash
# Commit controller unit test on Verilator
set -e
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-$root/build/unit/commit}
mkdir -p "$build"

src=(
  "$root/rtl/common/fj_cpr_pkg.sv"
  "$root/rtl/core/fj_copier_pkg.sv"
  "$root/rtl/core/fj_commit_pkg.sv"
  "$root/rtl/core/fj_consol_pkg.sv"
  "$root/rtl/common/fj_secded_enc.sv"
  "$root/rtl/common/fj_secded_dec.sv"
  "$root/rtl/common/fj_ram_1r1w.sv"
  "$root/rtl/common/fj_fifo.sv"
  "$root/rtl/common/fj_rr_arb.sv"
  "$root/rtl/core/fj_freelist.sv"
  "$root/rtl/core/fj_commit_mux.sv"
  "$root/rtl/core/fj_commit_ev.sv"
  "$root/rtl/core/fj_commit_sb.sv"
  "$root/rtl/core/fj_commit_node_wr.sv"
  "$root/rtl/core/fj_commit_node.sv"
  "$root/rtl/core/fj_commit_chain.sv"
  "$root/rtl/core/fj_commit_exh.sv"
  "$root/rtl/core/fj_commit_cons.sv"
  "$root/rtl/core/fj_commit_step.sv"
  "$root/rtl/core/fj_commit_meta.sv"
  "$root/rtl/core/fj_commit_ctl.sv"
  "$root/rtl/core/fj_consol_rd.sv"
  "$root/rtl/core/fj_consol_chk.sv"
  "$root/rtl/core/fj_consol_wr.sv"
  "$root/rtl/core/fj_consol.sv"
  "$root/rtl/core/fj_commit.sv"
  "$here/tb_commit.sv"
)

tests=(normal node_err sb_err bad_sector exhaust exhaust_bad exhaust_empty overrun rb_progress rb_abort rb_same rb_halted rb_fold rb_committed lost reset apply_err copy_status status fwd_dirty fwd_exh_idle ring_err sb_stop perf dense dense_perf stop_copy stop_commit resume resume_exhaust release keep_apply keep_final release_again drop_restore drop_lost)
consol_tests=(consol consol_lost consol_err resume release release_again)
seeds=(1 2 3)

# A compile level given by the runner is raised to -Og. With loops unrolled
# four deep the build costs about the same, and the runs take a quarter.
[ -z "${FJ_COMPILE_OPT:-}" ] || export FJ_COMPILE_OPT=-Og

# FJ_TESTS runs only the named tests, for a mutant row
if [ -n "${FJ_TESTS:-}" ]; then
  pick() { local t; for t in "$@"; do [[ " $FJ_TESTS " != *" $t "* ]] || echo "$t"; done; }
  mapfile -t tests < <(pick "${tests[@]}")
  mapfile -t consol_tests < <(pick "${consol_tests[@]}")
fi
variants=()
[ ${#tests[@]} -eq 0 ] || variants+=(0)
[ ${#consol_tests[@]} -eq 0 ] || variants+=(1)
[ ${#variants[@]} -ne 0 ] || { echo "FJ_TESTS names no test of this unit"; exit 2; }

# One build without and one with the consolidator
for variant in "${variants[@]}"; do
  verilator --binary --timing -j 2 --unroll-count 4 -Wno-fatal -Wno-lint -Wno-style -DFJ_ASSERT --assert \
    --top-module tb_commit -GCONSOL=$variant -Mdir "$build/verilator$variant" -o tb_commit "${src[@]}" \
    > "$build/verilator_build$variant.log" 2>&1 \
    || { echo "FAIL: Verilator build CONSOL=$variant (see $build/verilator_build$variant.log)"; exit 1; }
done

status=0
run() {
  local variant=$1 t=$2 s=$3 log="$build/$2.$3.log"
  if "$build/verilator$variant/tb_commit" +TEST="$t" +SEED="$s" > "$log" 2>&1 && grep -q "^PASS" "$log"; then
    echo "verilator $t seed $s: $(grep -E '^PASS|^rate:' "$log" | tr '\n' ' ')"
  else
    echo "FAIL: Verilator $t seed $s (see $log)"; status=1; [ -z "${FJ_STOP_AT_FAIL:-}" ] || exit 1
  fi
}

for t in "${tests[@]}"; do
  for s in "${seeds[@]}"; do run 0 "$t" "$s"; done
done
for t in "${consol_tests[@]}"; do
  for s in "${seeds[@]}"; do run 1 "$t" "$s"; done
done

exit $status
