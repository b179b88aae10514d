#!/bin/bash
# Restore engine unit test on Verilator and Icarus
set -e
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-$root/build/unit/restore}
mkdir -p "$build"
build="$(cd "$build" && pwd)"

# Sources are named from the top of the tree, so that the generated C++ is the
# same in every copy of the tree and the compiler cache can serve mutant builds
cd "$root"

src=(
  "rtl/common/fj_cpr_pkg.sv"
  "rtl/core/fj_restore_pkg.sv"
  "rtl/common/fj_secded_enc.sv"
  "rtl/common/fj_secded_dec.sv"
  "rtl/common/fj_ram_1r1w.sv"
  "rtl/common/fj_fifo.sv"
  "rtl/core/fj_restore_crc.sv"
  "rtl/core/fj_restore_sb.sv"
  "rtl/core/fj_restore_walk.sv"
  "rtl/core/fj_restore_leaf.sv"
  "rtl/core/fj_restore_line.sv"
  "rtl/core/fj_restore_ar.sv"
  "rtl/core/fj_restore_run.sv"
  "rtl/core/fj_restore_choice.sv"
  "rtl/core/fj_restore.sv"
  "dv/unit/freelist/tb_mram.sv"
  "dv/unit/restore/tb_restore_dram.sv"
  "dv/unit/restore/tb_restore.sv"
)
seeds=(1 2 3)

# The tests run from one initial block of 45 MB of C++, which keeps the
# runner's level. The rest of the model is compiled at -O1, because its
# evaluation takes nearly all of the run time. Each file is compiled on its
# own so that the two levels can differ.
[ -z "${FJ_COMPILE_OPT:-}" ] || export FJ_MODEL_COMPILE_OPT=-O1

status=0

verilator --binary --timing -j 2 --unroll-count 4 --output-groups 0 -Wno-fatal -Wno-lint -Wno-style -DFJ_ASSERT --assert \
  --top-module tb_restore -Mdir "$build/verilator" -o tb_restore "${src[@]}" > "$build/verilator_build.log" 2>&1 \
  || { echo "FAIL: Verilator build (see $build/verilator_build.log)"; exit 1; }
for seed in "${seeds[@]}"; do
  log="$build/verilator_seed$seed.log"
  if "$build/verilator/tb_restore" +seed=$seed > "$log" 2>&1 && grep -q "^PASS" "$log"; then
    echo "verilator seed $seed: $(grep -E '^PASS' "$log")"
    grep -E '^rate:' "$log" || true
  else
    echo "FAIL: Verilator run, seed $seed (see $log)"; status=1; [ -z "${FJ_STOP_AT_FAIL:-}" ] || exit 1
  fi
done

# Detection sweep: a sample here, every bit with SWEEP=full
sweep=${SWEEP:-sample}
log="$build/verilator_sweep.log"
if "$build/verilator/tb_restore" +seed=1 +sweep=$sweep > "$log" 2>&1 && grep -q "^PASS" "$log"; then
  grep -E '^sweep:' "$log"
else
  echo "FAIL: Verilator detection sweep (see $log)"; grep -E '^sweep:' "$log" || true; status=1; [ -z "${FJ_STOP_AT_FAIL:-}" ] || exit 1
fi

# Icarus runs the directed cases on four of the nine protected pages; the
# random, throughput and sweep runs are left to Verilator
iverilog -g2012 -o "$build/tb_restore.vvp" -s tb_restore "${src[@]}" > "$build/icarus_build.log" 2>&1 \
  || { echo "FAIL: Icarus build (see $build/icarus_build.log)"; exit 1; }
log="$build/icarus_seed1.log"
if vvp -n "$build/tb_restore.vvp" +seed=1 +quick > "$log" 2>&1 && grep -q "^PASS" "$log"; then
  echo "icarus seed 1: $(grep -E '^PASS' "$log")"
else
  echo "FAIL: Icarus run, seed 1 (see $log)"; status=1; [ -z "${FJ_STOP_AT_FAIL:-}" ] || exit 1
fi

exit $status
