#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of each shipped build
# =============================================================================
# The builds are linted side by side, as many at once as the cores given to
# this process, and reported in order.
set -uo pipefail
cd "$(dirname "$0")/.."
for tool in verilator slang; do
  command -v "$tool" >/dev/null || { echo "lint: $tool not found"; exit 1; }
done
mkdir -p build/lint
jobs=$(nproc)

lint_one() {
  local flist=$1 name
  name=$(basename "$flist" .f)
  echo "verilator -Wall $flist"
  verilator --lint-only -Wall --quiet-stats rtl/lint/waivers.vlt -f "$flist" \
    --top-module fzo_top || return 1
  echo "slang $flist"
  slang -q --top fzo_top -f "$flist" || return 1
}

pids=()
for flist in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  name=$(basename "$flist" .f)
  lint_one "$flist" >"build/lint/$name.log" 2>&1 &
  pids+=($!)
done

status=0
failed=0
i=0
for flist in "$@"; do
  name=$(basename "$flist" .f)
  wait "${pids[$i]}" || { status=1; failed=$((failed + 1)); echo "lint $name: FAILED"; }
  cat "build/lint/$name.log"
  i=$((i + 1))
done
[ $status -eq 0 ] && echo "lint passed on $# builds"
echo "$(($# - failed)) passed, $failed failed"
exit $status
