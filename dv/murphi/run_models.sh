#!/usr/bin/env bash
# ============================================================================
# run_models.sh
# Build and check the bank protocol models
# ============================================================================
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-/tmp/murphi_build}
limit=${MURPHI_LIMIT:-300}
mkdir -p "$build"

failed=0
for model in "$here"/*.m; do
  name=$(basename "$model" .m)
  rumur --output "$build/$name.c" "$model"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

  if timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1 \
    && grep -q "No error found" "$build/$name.log"; then
    echo "$name: $(grep -Eo '[0-9]+ states, [0-9]+ rules fired in [0-9]+s' "$build/$name.log")"
  else
    echo "$name: failed, see $build/$name.log" >&2
    failed=1
  fi
done
exit "$failed"
