#!/usr/bin/env bash
# Build and run the control cluster testbench on Verilator and Icarus
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/unit/ctl}"
mkdir -p "$build"
build="$(cd "$build" && pwd)"

# Sources are named from the top of the tree, so that the generated C++ is the
# same in every copy of the tree and the compiler cache can serve mutant builds
cd "$root"
rtl=(
  "rtl/common/fj_cpr_pkg.sv"
  "rtl/core/fj_undo_wr_pkg.sv"
  "rtl/core/fj_recov_pkg.sv"
  "rtl/core/fj_regs_pkg.sv"
  "rtl/common/fj_secded_enc.sv"
  "rtl/common/fj_secded_dec.sv"
  "rtl/common/fj_ram_sp.sv"
  "rtl/common/fj_fifo.sv"
  "rtl/common/fj_rr_arb.sv"
  "rtl/core/fj_sched.sv"
  "rtl/core/fj_recov_intake.sv"
  "rtl/core/fj_recov_replay.sv"
  "rtl/core/fj_recov_avail.sv"
  "rtl/core/fj_recov_server.sv"
  "rtl/core/fj_recov_restore.sv"
  "rtl/core/fj_recov.sv"
  "rtl/core/fj_regs_check.sv"
  "rtl/core/fj_regs_log.sv"
  "rtl/core/fj_regs_dec.sv"
  "rtl/core/fj_regs_irq.sv"
  "rtl/core/fj_regs_cmd.sv"
  "rtl/core/fj_regs.sv"
  "rtl/top/fj_cpr_ctl.sv"
)
tb="dv/unit/ctl/tb_ctl.sv"

verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style -DFJ_ASSERT --assert \
  --top-module tb_ctl --Mdir "$build/obj_vl" "${rtl[@]}" "$tb" \
  > "$build/verilator_build.log" 2>&1 || { cat "$build/verilator_build.log"; exit 1; }
"$build/obj_vl/Vtb_ctl" | tee "$build/verilator_run.log"
grep -q "^PASS" "$build/verilator_run.log"
! grep -q "Assertion failed\|%Error" "$build/verilator_run.log"

iverilog -g2012 -o "$build/tb_ctl.vvp" -s tb_ctl "${rtl[@]}" "$tb"
vvp -n "$build/tb_ctl.vvp" | tee "$build/icarus_run.log"
grep -q "^PASS" "$build/icarus_run.log"
