#!/bin/bash
# Consolidator unit test on Verilator and Icarus
set -e
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-$root/build/unit/consol}
mkdir -p "$build"
build="$(cd "$build" && pwd)"

# Sources are named from the top of the tree, so that the generated C++ is the
# same in every copy of the tree and the compiler cache can serve mutant builds
cd "$root"

src=(
  "rtl/common/fj_cpr_pkg.sv"
  "rtl/core/fj_consol_pkg.sv"
  "rtl/common/fj_secded_enc.sv"
  "rtl/common/fj_secded_dec.sv"
  "rtl/common/fj_ram_1r1w.sv"
  "rtl/common/fj_fifo.sv"
  "rtl/common/fj_rr_arb.sv"
  "rtl/core/fj_consol_rd.sv"
  "rtl/core/fj_consol_chk.sv"
  "rtl/core/fj_consol_wr.sv"
  "rtl/core/fj_consol.sv"
  "dv/unit/freelist/tb_mram.sv"
  "dv/unit/consol/tb_consol.sv"
)
seeds=(1 2 3)

status=0

verilator --binary --timing -j 2 --unroll-count 4 -Wno-fatal -Wno-lint -Wno-style -DFJ_ASSERT --assert \
  --top-module tb_consol -Mdir "$build/verilator" -o tb_consol "${src[@]}" > "$build/verilator_build.log" 2>&1 \
  || { echo "FAIL: Verilator build (see $build/verilator_build.log)"; exit 1; }
for seed in "${seeds[@]}"; do
  log="$build/verilator_seed$seed.log"
  if "$build/verilator/tb_consol" +seed=$seed > "$log" 2>&1 && grep -q "^PASS" "$log"; then
    echo "verilator seed $seed: $(grep -E '^PASS|rate:' "$log" | tr '\n' ' ')"
  else
    echo "FAIL: Verilator run, seed $seed (see $log)"; status=1; [ -z "${FJ_STOP_AT_FAIL:-}" ] || exit 1
  fi
done

# Icarus runs four fault cases; the others and the rate are left to Verilator
iverilog -g2012 -o "$build/tb_consol.vvp" -s tb_consol "${src[@]}" > "$build/icarus_build.log" 2>&1 \
  || { echo "FAIL: Icarus build (see $build/icarus_build.log)"; exit 1; }
log="$build/icarus_seed1.log"
if vvp -n "$build/tb_consol.vvp" +seed=1 +quick > "$log" 2>&1 && grep -q "^PASS" "$log"; then
  echo "icarus seed 1: $(grep -E '^PASS' "$log" | tr '\n' ' ')"
else
  echo "FAIL: Icarus run, seed 1 (see $log)"; status=1; [ -z "${FJ_STOP_AT_FAIL:-}" ] || exit 1
fi

exit $status
