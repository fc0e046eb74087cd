#!/usr/bin/env bash
# Lints the full-size and the layout build with Verilator -Wall and slang.
set -euo pipefail
cd "$(dirname "$0")/.."
status=0

for build in full layout; do
  params=""
  [ "$build" = layout ] && params="-GNUM_CORES=2 -GNUM_SLICES=2"

  echo "== verilator -Wall ($build)"
  if ! verilator --lint-only -Wall $params rtl/lint_waivers.vlt -f rtl/pst_full.f --top-module pst_top; then
    status=1
  fi

  echo "== slang ($build)"
  sparams=""
  [ "$build" = layout ] && sparams="-G NUM_CORES=2 -G NUM_SLICES=2"
  if ! slang --quiet $sparams -f rtl/pst_full.f --top pst_top; then
    status=1
  fi
done

[ $status -eq 0 ] && echo "lint: clean" || echo "lint: FAILED"
exit $status
