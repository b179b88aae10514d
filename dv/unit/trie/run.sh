#!/usr/bin/env bash
# Build and run the trie walker unit testbench on Verilator and Icarus
set -euo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="${1:-$root/build/unit/trie}"
# Parts to run, a comma list of verilator-on, verilator-off, icarus-on and
# icarus-off (on and off give the redo setting), every part by default
parts=",${2:-verilator-on,verilator-off,icarus-on,icarus-off},"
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

# A compile level given by the runner is raised to -Og. With loops unrolled
# four deep the build costs about the same, and the runs take a quarter.
[ -z "${FJ_COMPILE_OPT:-}" ] || export FJ_COMPILE_OPT=-Og

status=0
summary=()

# Each part is run and reported on its own, so that a failure on one
# simulator does not hide the other. FJ_SIM_ARGS adds plusargs to every run.
part() {
  local name=$1 log=$2
  local plusargs=()
  shift 2
  read -ra plusargs <<< "${FJ_SIM_ARGS:-}"
  if "$@" "${plusargs[@]}" > "$log" 2>&1 && grep -q "^PASS" "$log"; then
    echo "$name: $(grep -E '^PASS' "$log")"
    summary+=("$name pass")
  else
    grep -E '^(FAIL|ERROR)|Assertion failed' "$log" | head -5 || true
    echo "FAIL: $name (see $log)"
    summary+=("$name FAIL")
    status=1
    [ -z "${FJ_STOP_AT_FAIL:-}" ] || exit 1
  fi
}

# Verilator runs the full sweep of 24 intervals. Icarus runs the first 6,
# which hold a fold, a claim window, the abort and a new generation, because
# the fixed part of its run alone takes over ten minutes.
for redo in on off; do
  defs=()
  if [ "$redo" = off ]; then defs=(-DTB_REDO_OFF); fi

  if [[ "$parts" == *",verilator-$redo,"* ]]; then
    obj="$build/obj_vl_$redo"
    verilator --binary --timing -j 2 --unroll-count 4 -Wno-fatal -DFJ_ASSERT --assert "${defs[@]}" \
      --top-module tb_trie --Mdir "$obj" "${rtl[@]}" "$tb" > "$build/verilator_build_$redo.log" 2>&1 ||
      { cat "$build/verilator_build_$redo.log"; echo "FAIL: Verilator build, redo $redo"; exit 1; }
    part "verilator redo $redo" "$build/verilator_run_$redo.log" "$obj/Vtb_trie"
  fi

  if [[ "$parts" == *",icarus-$redo,"* ]]; then
    iverilog -g2012 "${defs[@]}" -o "$build/tb_trie_$redo.vvp" -s tb_trie "${rtl[@]}" "$tb" \
      2> "$build/icarus_build_$redo.log" ||
      { cat "$build/icarus_build_$redo.log"; echo "FAIL: Icarus build, redo $redo"; exit 1; }
    part "icarus redo $redo" "$build/icarus_run_$redo.log" vvp -n "$build/tb_trie_$redo.vvp" +intervals=6
  fi
done

if [ ${#summary[@]} -eq 0 ]; then
  echo "FAIL: no part named in ${2:-}"
  exit 1
fi

# One line for the runner, which reports the last line of a failing script
echo "parts: $(printf '%s, ' "${summary[@]}" | sed 's/, $//')"
exit $status
