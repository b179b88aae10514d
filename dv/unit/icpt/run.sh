#!/usr/bin/env bash
# Unit test of fj_icpt on Verilator and Icarus; $1 is the build folder
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/unit/icpt}"
seed="${SEED:-1}"
mkdir -p "$build"

sources=(
  "$root/rtl/common/fj_cpr_pkg.sv"
  "$root/rtl/core/fj_icpt_pkg.sv"
  "$root/rtl/common/fj_secded_enc.sv"
  "$root/rtl/common/fj_secded_dec.sv"
  "$root/rtl/common/fj_ram_1r1w.sv"
  "$root/rtl/common/fj_fifo.sv"
  "$root/rtl/common/fj_rr_arb.sv"
  "$root/rtl/core/fj_icpt_cam.sv"
  "$root/rtl/core/fj_icpt_wbuf.sv"
  "$root/rtl/core/fj_icpt_wr.sv"
  "$root/rtl/core/fj_icpt_rd.sv"
  "$root/rtl/core/fj_icpt.sv"
  "$here/icpt_dram_model.sv"
  "$here/tb_icpt.sv"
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
