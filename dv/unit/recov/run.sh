#!/usr/bin/env bash
# Build and run the recovery sequencer testbench, both builds, both simulators
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/unit/recov}"
mkdir -p "$build"
build="$(cd "$build" && pwd)"

# Sources are named from the top of the tree, so that the generated C++ is the
# same in every copy of the tree and the compiler cache can serve mutant builds
cd "$root"
rtl=(
  "rtl/common/fj_cpr_pkg.sv"
  "rtl/core/fj_recov_pkg.sv"
  "rtl/common/fj_fifo.sv"
  "rtl/core/fj_recov_intake.sv"
  "rtl/core/fj_recov_replay.sv"
  "rtl/core/fj_recov_avail.sv"
  "rtl/core/fj_recov_server.sv"
  "rtl/core/fj_recov_restore.sv"
  "rtl/core/fj_recov.sv"
)
tb="dv/unit/recov/tb_recov.sv"

for redo in 1 0; do
  out="$build/redo$redo"
  mkdir -p "$out"
  verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style -DFJ_ASSERT --assert \
    --top-module tb_recov -GREDO_EN=$redo --Mdir "$out/obj_vl" "${rtl[@]}" "$tb" \
    > "$out/verilator_build.log" 2>&1 || { cat "$out/verilator_build.log"; exit 1; }
  "$out/obj_vl/Vtb_recov" | tee "$out/verilator_run.log"
  grep -q "^PASS" "$out/verilator_run.log"

  iverilog -g2012 -P tb_recov.REDO_EN=$redo -o "$out/tb_recov.vvp" -s tb_recov \
    "${rtl[@]}" "$tb"
  vvp -n "$out/tb_recov.vvp" | tee "$out/icarus_run.log"
  grep -q "^PASS" "$out/icarus_run.log"
done
