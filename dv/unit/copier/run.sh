#!/bin/bash
# Redo copier unit test on Verilator and Icarus
set -e
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-$root/build/unit/copier}
mkdir -p "$build"
build="$(cd "$build" && pwd)"

# Sources are named from the top of the tree, so that the generated C++ is the
# same in every copy of the tree and the compiler cache can serve mutant builds
cd "$root"

src=(
  "rtl/common/fj_cpr_pkg.sv"
  "rtl/core/fj_copier_pkg.sv"
  "rtl/common/fj_secded_enc.sv"
  "rtl/common/fj_secded_dec.sv"
  "rtl/common/fj_ram_1r1w.sv"
  "rtl/common/fj_fifo.sv"
  "rtl/common/fj_rr_arb.sv"
  "rtl/core/fj_copier_walk.sv"
  "rtl/core/fj_copier_line.sv"
  "rtl/core/fj_copier_mwr.sv"
  "rtl/core/fj_copier.sv"
  "dv/unit/copier/tb_copier.sv"
)
seeds=(1 2 3 4 5)

# A compile level given by the runner is raised to -Og. With loops unrolled
# four deep the build costs about the same, and the runs take a quarter.
[ -z "${FJ_COMPILE_OPT:-}" ] || export FJ_COMPILE_OPT=-Og

status=0

verilator --binary --timing -j 2 --unroll-count 4 -Wno-fatal -Wno-lint -Wno-style -DFJ_ASSERT --assert \
  --top-module tb_copier -Mdir "$build/verilator" -o tb_copier "${src[@]}" > "$build/verilator_build.log" 2>&1 \
  || { echo "FAIL: Verilator build (see $build/verilator_build.log)"; exit 1; }
for seed in "${seeds[@]}"; do
  log="$build/verilator_$seed.log"
  if "$build/verilator/tb_copier" +seed=$seed > "$log" 2>&1 && grep -q "^PASS" "$log"; then
    echo "verilator: $(grep -E '^PASS|^rate:' "$log" | tr '\n' ' ')"
  else
    echo "FAIL: Verilator seed $seed (see $log)"; status=1; [ -z "${FJ_STOP_AT_FAIL:-}" ] || exit 1
  fi
done

# Icarus reads no concurrent assertions, so it builds without FJ_ASSERT. A
# quick run with a quarter of the trie pages still takes over 200 s of CPU
# on Icarus, so it runs the first two seeds only, side by side.
icarus_seeds=(1 2)
iverilog -g2012 -o "$build/tb_copier.vvp" -s tb_copier "${src[@]}" > "$build/icarus_build.log" 2>&1 \
  || { echo "FAIL: Icarus build (see $build/icarus_build.log)"; exit 1; }
for seed in "${icarus_seeds[@]}"; do
  vvp -n "$build/tb_copier.vvp" +seed=$seed +quick > "$build/icarus_$seed.log" 2>&1 &
done
wait
for seed in "${icarus_seeds[@]}"; do
  log="$build/icarus_$seed.log"
  if grep -q "^PASS" "$log"; then
    echo "icarus: $(grep -E '^PASS|^rate:' "$log" | tr '\n' ' ')"
  else
    echo "FAIL: Icarus seed $seed (see $log)"; status=1
  fi
done

exit $status
