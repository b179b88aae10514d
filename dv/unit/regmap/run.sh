#!/usr/bin/env bash
# Compare the C register header with the RTL package over DPI-C (Verilator only)
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/unit/regmap}"
mkdir -p "$build"

verilator --binary -j 2 -Wno-fatal --top-module tb_regmap --Mdir "$build/obj_vl" \
  -CFLAGS "-I$root/sw" "$root/rtl/common/fj_cpr_pkg.sv" \
  "$root/rtl/core/fj_regs_pkg.sv" "$here/tb_regmap.sv" \
  "$here/regmap_dpi.c" > "$build/verilator_build.log" 2>&1 ||
  { cat "$build/verilator_build.log"; exit 1; }
"$build/obj_vl/Vtb_regmap" | tee "$build/verilator_run.log"
grep -q "^PASS" "$build/verilator_run.log"
