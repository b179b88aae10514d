#!/usr/bin/env bash
# ==============================================================================
# run.sh : build and run one Murphi model with rumur
# ==============================================================================
# Usage: run.sh MODEL [BUILD_DIR] [NAME=VALUE ...]
# NAME=VALUE replaces the value of a constant in the model, for example
# FIX_GRANT=0 to reproduce a counterexample.

set -euo pipefail

model=${1:?usage: run.sh MODEL [BUILD_DIR] [NAME=VALUE ...]}
shift
build=$(cd "$(dirname "$0")/.." && pwd)/build/model
if [[ $# -gt 0 && $1 != *=* ]]; then
  build=$1
  shift
fi

here=$(cd "$(dirname "$0")" && pwd)
source_file=$here/$model.m
[[ -f $source_file ]] || { echo "FAIL: no model $source_file"; exit 1; }
command -v rumur >/dev/null || { echo "FAIL: rumur not installed (apt-get install rumur)"; exit 1; }

# ------------------------------------------------------------------------------
# Apply constant overrides
# ------------------------------------------------------------------------------
tag=$model
for setting in "$@"; do
  tag=${tag}_${setting%%=*}_${setting#*=}
done
mkdir -p "$build"
work=$build/$tag.m
cp "$source_file" "$work"
for setting in "$@"; do
  name=${setting%%=*}
  value=${setting#*=}
  grep -Eq "^  $name *:" "$work" || { echo "FAIL: no constant $name"; exit 1; }
  sed -Ei "s/^(  $name *: *)[0-9]+;/\1$value;/" "$work"
done

# ------------------------------------------------------------------------------
# Generate, compile, check
# ------------------------------------------------------------------------------
# Each model has an idle rule that is enabled only when nothing is in flight,
# so a stuck state is a deadlock.
threads=${THREADS:-2}
rumur --deadlock-detection stuck --colour off --threads "$threads" \
  --output "$build/$tag.c" "$work"
gcc -std=c11 -O2 -mcx16 -o "$build/$tag" "$build/$tag.c" -lpthread

log=$build/$tag.log
start=$(date +%s)
set +e
"$build/$tag" >"$log" 2>&1
status=$?
set -e
elapsed=$(( $(date +%s) - start ))

# ------------------------------------------------------------------------------
# Report
# ------------------------------------------------------------------------------
plain=$build/$tag.trace
sed 's/\x1b\[[0-9;]*m//g' "$log" | grep -av "states explored" >"$plain"
states=$(grep -aoE "^[[:space:]]*[0-9]+ states, [0-9]+ rules fired" "$plain" | tail -n 1 | xargs)

if [[ $status -ne 0 ]] || ! grep -q "No error found" "$plain"; then
  grep -aE "failed|deadlock|Rule .* fired|error" "$plain" || tail -n 40 "$plain"
  echo "FAIL: $tag (${states:-no summary}, ${elapsed}s, log $log)"
  exit 1
fi
echo "PASS: $tag ($states, ${elapsed}s)"
