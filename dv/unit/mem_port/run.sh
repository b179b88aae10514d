#!/usr/bin/env bash
# Build and run the memory master port unit testbench on Verilator and Icarus
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/unit/mem_port}"
mkdir -p "$build"
build="$(cd "$build" && pwd)"

# Sources are named from the top of the tree, so that the generated C++ is the
# same in every copy of the tree and the compiler cache can serve mutant builds
cd "$root"
rtl=(
  "rtl/common/fj_cpr_pkg.sv"
  "rtl/common/fj_secded_enc.sv"
  "rtl/common/fj_secded_dec.sv"
  "rtl/common/fj_ram_sp.sv"
  "rtl/common/fj_ram_1r1w.sv"
  "rtl/common/fj_fifo.sv"
  "rtl/common/fj_skid.sv"
  "rtl/common/fj_rr_arb.sv"
  "rtl/core/fj_mem_port_wr.sv"
  "rtl/core/fj_mem_port_rd.sv"
  "rtl/core/fj_mem_port.sv"
)
tb="dv/unit/mem_port/tb_mem_port.sv"

verilator --binary --timing -j 2 -Wno-fatal -DFJ_ASSERT --assert --top-module tb_mem_port \
  --Mdir "$build/obj_vl" "${rtl[@]}" "$tb" > "$build/verilator_build.log" 2>&1 ||
  { cat "$build/verilator_build.log"; exit 1; }
"$build/obj_vl/Vtb_mem_port" | tee "$build/verilator_run.log"
grep -q "^PASS" "$build/verilator_run.log"

iverilog -g2012 -o "$build/tb_mem_port.vvp" -s tb_mem_port "${rtl[@]}" "$tb"
vvp -n "$build/tb_mem_port.vvp" | tee "$build/icarus_run.log"
grep -q "^PASS" "$build/icarus_run.log"
