#!/usr/bin/env bash
# Unit test of fj_icpt on Verilator and Icarus; $1 is the build folder
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/unit/icpt}"
seed="${SEED:-1}"
mkdir -p "$build"
build="$(cd "$build" && pwd)"

# Sources are named from the top of the tree, so that the generated C++ is the
# same in every copy of the tree and the compiler cache can serve mutant builds
cd "$root"

sources=(
  "rtl/common/fj_cpr_pkg.sv"
  "rtl/core/fj_icpt_pkg.sv"
  "rtl/common/fj_secded_enc.sv"
  "rtl/common/fj_secded_dec.sv"
  "rtl/common/fj_ram_1r1w.sv"
  "rtl/common/fj_fifo.sv"
  "rtl/common/fj_rr_arb.sv"
  "rtl/core/fj_icpt_cam.sv"
  "rtl/core/fj_icpt_wbuf.sv"
  "rtl/core/fj_icpt_wr.sv"
  "rtl/core/fj_icpt_rd.sv"
  "rtl/core/fj_icpt.sv"
  "dv/unit/icpt/icpt_dram_model.sv"
  "dv/unit/icpt/tb_icpt.sv"
)

status=0

# Verilator
verilator --binary --timing --timescale 1ns/1ps -j 2 -Wno-fatal -Wno-lint -Wno-style --assert -DFJ_ASSERT \
  --top-module tb_icpt -Mdir "$build/vl" -o tb_icpt "${sources[@]}" > "$build/vl_build.log" 2>&1 \
  || { echo "FAIL: Verilator build, see $build/vl_build.log"; exit 1; }
if "$build/vl/tb_icpt" +seed="$seed" | tee "$build/vl_run.log" | grep -q "^PASS"; then
  echo "Verilator: PASS"
else
  # A failure on Verilator decides the result, so Icarus is not run to its
  # much slower watchdog.
  echo "Verilator: FAIL"
  exit 1
fi

# Icarus runs a shorter random phase because it is much slower, and it
# skips the concurrent assertions
iverilog -g2012 -gsupported-assertions -DFJ_ASSERT -s tb_icpt -o "$build/tb_icpt.vvp" "${sources[@]}" \
  > "$build/iv_build.log" 2>&1 || { echo "FAIL: Icarus build, see $build/iv_build.log"; exit 1; }
if vvp -n "$build/tb_icpt.vvp" +seed="$seed" +scale="${IV_SCALE:-10}" | tee "$build/iv_run.log" | grep -q "^PASS"; then
  echo "Icarus: PASS"
else
  echo "Icarus: FAIL"
  status=1
fi

exit "$status"
