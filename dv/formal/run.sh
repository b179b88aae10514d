#!/usr/bin/env bash
# Run the SymbiYosys proofs and the Verilator twins of their properties
set -uo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../.." && pwd)"
build="${1:-$root/build/formal}"
mkdir -p "$build"
build="$(cd "$build" && pwd)"
export TMPDIR=/tmp

# Proofs, one sby file and task each
proofs=(
  "fifo d4"
  "fifo d3"
  "fifo d4c"
  "skid prf"
  "skid cvr"
  "rr_arb n4"
  "rr_arb n3"
  "rr_arb n4c"
  "mem_port bmc"
  "mem_port cvr"
)

failed=0
cd "$here"
printf "%-16s %-6s %-8s %6s\n" "proof" "task" "result" "secs"
for entry in "${proofs[@]}"; do
  read -r name task <<< "$entry"
  start=$(date +%s)
  sby -f --prefix "$build/$name" "$name.sby" "$task" > "$build/${name}_$task.log" 2>&1
  secs=$(($(date +%s) - start))
  # An undecided or errored run counts as a failure
  status="$(cat "$build/${name}_$task/status" 2>/dev/null | cut -d' ' -f1)"
  [ -n "$status" ] || status=ERROR
  printf "%-16s %-6s %-8s %6d\n" "$name" "$task" "$status" "$secs"
  [ "$status" = PASS ] || failed=1

  # Keep the status and the traces only
  rm -rf "$build/${name}_$task/model" "$build/${name}_$task/src"
done

# Verilator twins under random stimulus
rtl=(
  "rtl/common/fj_cpr_pkg.sv"
  "rtl/common/fj_fifo.sv"
  "rtl/common/fj_skid.sv"
  "rtl/common/fj_rr_arb.sv"
  "rtl/core/fj_mem_port_wr.sv"
  "rtl/core/fj_mem_port_rd.sv"
  "rtl/core/fj_mem_port.sv"
  "dv/formal/fj_fifo_fv.sv"
  "dv/formal/fj_skid_fv.sv"
  "dv/formal/fj_rr_arb_fv.sv"
  "dv/formal/fj_mem_port_fv.sv"
  "dv/formal/tb_formal.sv"
)
cd "$root"
if verilator --binary --timing -j 2 -Wno-fatal --assert --top-module tb_formal \
  --Mdir "$build/obj_vl" "${rtl[@]}" > "$build/verilator_build.log" 2>&1 &&
  "$build/obj_vl/Vtb_formal" > "$build/verilator_run.log" 2>&1 &&
  grep -q "^PASS" "$build/verilator_run.log"; then
  printf "%-16s %-6s %-8s\n" "sva_twins" "vl" "PASS"
else
  printf "%-16s %-6s %-8s\n" "sva_twins" "vl" "FAIL"
  tail -5 "$build/verilator_run.log" 2>/dev/null || tail -20 "$build/verilator_build.log"
  failed=1
fi
rm -rf "$build/obj_vl"/*.o "$build/obj_vl"/*.cpp "$build/obj_vl"/*.h

if [ "$failed" -ne 0 ]; then
  echo "FAIL"
  exit 1
fi
echo "PASS"
