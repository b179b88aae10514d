#!/usr/bin/env bash
# Build and run the trie walker unit testbench on Verilator and Icarus
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/unit/trie}"
mkdir -p "$build"
build="$(cd "$build" && pwd)"

# Sources are named from the top of the tree, so that the generated C++ is the
# same in every copy of the tree and the compiler cache can serve mutant builds
cd "$root"
rtl=(
  "rtl/common/fj_cpr_pkg.sv"
  "rtl/core/fj_trie_pkg.sv"
  "rtl/common/fj_secded_enc.sv"
  "rtl/common/fj_secded_dec.sv"
  "rtl/common/fj_ram_1r1w.sv"
  "rtl/common/fj_fifo.sv"
  "rtl/common/fj_rr_arb.sv"
  "rtl/core/fj_trie_pool.sv"
  "rtl/core/fj_trie_wb.sv"
  "rtl/core/fj_trie_fill.sv"
  "rtl/core/fj_trie_cache.sv"
  "rtl/core/fj_trie_fmt.sv"
  "rtl/core/fj_trie_walk_step.sv"
  "rtl/core/fj_trie_walk_slots.sv"
  "rtl/core/fj_trie_walk_ctx.sv"
  "rtl/core/fj_trie_walk_pipe.sv"
  "rtl/core/fj_trie_walk.sv"
  "rtl/core/fj_trie.sv"
)
tb="dv/unit/trie/tb_trie.sv"

for redo in on off; do
  defs=()
  if [ "$redo" = off ]; then defs=(-DTB_REDO_OFF); fi
  obj="$build/obj_vl_$redo"
  verilator --binary --timing -j 2 -Wno-fatal -DFJ_ASSERT --assert "${defs[@]}" \
    --top-module tb_trie --Mdir "$obj" "${rtl[@]}" "$tb" > "$build/verilator_build_$redo.log" 2>&1 ||
    { cat "$build/verilator_build_$redo.log"; exit 1; }
  "$obj/Vtb_trie" | tee "$build/verilator_run_$redo.log"
  grep -q "^PASS" "$build/verilator_run_$redo.log"

  iverilog -g2012 "${defs[@]}" -o "$build/tb_trie_$redo.vvp" -s tb_trie "${rtl[@]}" "$tb" \
    2> "$build/icarus_build_$redo.log" || { cat "$build/icarus_build_$redo.log"; exit 1; }
  vvp -n "$build/tb_trie_$redo.vvp" +intervals=6 | tee "$build/icarus_run_$redo.log"
  grep -q "^PASS" "$build/icarus_run_$redo.log"
done
