#!/bin/bash
# Undo-log writer unit test on Verilator and Icarus
set -e
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-$root/build/unit/undo_wr}
mkdir -p "$build"
build="$(cd "$build" && pwd)"

# Sources are named from the top of the tree, so that the generated C++ is the
# same in every copy of the tree and the compiler cache can serve mutant builds
cd "$root"

src=(
  "rtl/common/fj_cpr_pkg.sv"
  "rtl/core/fj_undo_wr_pkg.sv"
  "rtl/common/fj_secded_enc.sv"
  "rtl/common/fj_secded_dec.sv"
  "rtl/common/fj_ram_1r1w.sv"
  "rtl/common/fj_skid.sv"
  "rtl/common/fj_rr_arb.sv"
  "rtl/core/fj_undo_seg.sv"
  "rtl/core/fj_undo_fwd.sv"
  "rtl/core/fj_undo_dec.sv"
  "rtl/core/fj_undo_early.sv"
  "rtl/core/fj_undo_trk.sv"
  "rtl/core/fj_undo_wr.sv"
  "dv/unit/undo_wr/tb_undo_wr.sv"
)

status=0

verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style -DFJ_ASSERT --assert \
  --top-module tb_undo_wr -Mdir "$build/verilator" -o tb_undo_wr "${src[@]}" > "$build/verilator_build.log" 2>&1 \
  || { echo "FAIL: Verilator build (see $build/verilator_build.log)"; exit 1; }
if "$build/verilator/tb_undo_wr" > "$build/verilator.log" 2>&1 && grep -q "^PASS" "$build/verilator.log"; then
  echo "verilator: $(grep -E '^PASS|rate:' "$build/verilator.log" | tr '\n' ' ')"
else
  # The result is decided, so Icarus is not run
  echo "FAIL: Verilator run (see $build/verilator.log)"; exit 1
fi

iverilog -g2012 -o "$build/tb_undo_wr.vvp" -s tb_undo_wr "${src[@]}" > "$build/icarus_build.log" 2>&1 \
  || { echo "FAIL: Icarus build (see $build/icarus_build.log)"; exit 1; }
if vvp -n "$build/tb_undo_wr.vvp" > "$build/icarus.log" 2>&1 && grep -q "^PASS" "$build/icarus.log"; then
  echo "icarus: $(grep -E '^PASS|rate:' "$build/icarus.log" | tr '\n' ' ')"
else
  echo "FAIL: Icarus run (see $build/icarus.log)"; status=1
fi

exit $status
