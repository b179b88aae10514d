#!/usr/bin/env bash
# Build and run the register block testbench, both builds, both simulators
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/unit/regs}"
mkdir -p "$build"
build="$(cd "$build" && pwd)"

# Sources are named from the top of the tree, so that the generated C++ is the
# same in every copy of the tree and the compiler cache can serve mutant builds
cd "$root"
rtl=(
  "rtl/common/fj_cpr_pkg.sv"
  "rtl/core/fj_regs_pkg.sv"
  "rtl/common/fj_secded_enc.sv"
  "rtl/common/fj_secded_dec.sv"
  "rtl/common/fj_ram_sp.sv"
  "rtl/common/fj_fifo.sv"
  "rtl/common/fj_rr_arb.sv"
  "rtl/core/fj_regs_check.sv"
  "rtl/core/fj_regs_log.sv"
  "rtl/core/fj_regs_irq.sv"
  "rtl/core/fj_regs_dec.sv"
  "rtl/core/fj_regs_cmd.sv"
  "rtl/core/fj_regs.sv"
)
tb="dv/unit/regs/tb_regs.sv"

# Builds full, noconsol and undo
for params in "1 1" "1 0" "0 1"; do
  read -r redo consol <<< "$params"
  out="$build/redo${redo}_consol${consol}"
  mkdir -p "$out"
  verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style -DFJ_ASSERT --assert \
    --top-module tb_regs -GREDO_EN=$redo -GCONSOLIDATOR_EN=$consol --Mdir "$out/obj_vl" \
    "${rtl[@]}" "$tb" > "$out/verilator_build.log" 2>&1 ||
    { cat "$out/verilator_build.log"; exit 1; }
  "$out/obj_vl/Vtb_regs" | tee "$out/verilator_run.log"
  grep -q "^PASS" "$out/verilator_run.log"

  iverilog -g2012 -P tb_regs.REDO_EN=$redo -P tb_regs.CONSOLIDATOR_EN=$consol \
    -o "$out/tb_regs.vvp" -s tb_regs "${rtl[@]}" "$tb"
  vvp -n "$out/tb_regs.vvp" | tee "$out/icarus_run.log"
  grep -q "^PASS" "$out/icarus_run.log"
done
