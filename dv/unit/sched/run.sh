#!/bin/bash
# Interval scheduler unit test on Verilator and Icarus
set -e
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-$root/build/unit/sched}
mkdir -p "$build"
build="$(cd "$build" && pwd)"

# Sources are named from the top of the tree, so that the generated C++ is the
# same in every copy of the tree and the compiler cache can serve mutant builds
cd "$root"

src=(
  "rtl/common/fj_cpr_pkg.sv"
  "rtl/core/fj_sched.sv"
  "dv/unit/sched/tb_sched.sv"
)

status=0

verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style -DFJ_ASSERT --assert \
  --top-module tb_sched -Mdir "$build/verilator" -o tb_sched "${src[@]}" > "$build/verilator_build.log" 2>&1 \
  || { echo "FAIL: Verilator build (see $build/verilator_build.log)"; exit 1; }
if "$build/verilator/tb_sched" > "$build/verilator.log" 2>&1 && grep -q "^PASS" "$build/verilator.log"; then
  echo "verilator: $(grep -E '^PASS' "$build/verilator.log")"
else
  # The result is decided, so Icarus is not run
  echo "FAIL: Verilator run (see $build/verilator.log)"; exit 1
fi

iverilog -g2012 -o "$build/tb_sched.vvp" -s tb_sched "${src[@]}" > "$build/icarus_build.log" 2>&1 \
  || { echo "FAIL: Icarus build (see $build/icarus_build.log)"; exit 1; }
if vvp -n "$build/tb_sched.vvp" > "$build/icarus.log" 2>&1 && grep -q "^PASS" "$build/icarus.log"; then
  echo "icarus: $(grep -E '^PASS' "$build/icarus.log")"
else
  echo "FAIL: Icarus run (see $build/icarus.log)"; status=1
fi

exit $status
