#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration check of each shipped build
# =============================================================================
# Fails on any latch, combinational loop, undriven or multiply driven net.
# The builds are elaborated side by side, as many at once as the cores given
# to this process, and reported in order.
set -euo pipefail
cd "$(dirname "$0")/.."
command -v yosys >/dev/null || { echo "elab: yosys not found"; exit 1; }
mkdir -p build/elab

elab_one() {
  local flist=$1 name log
  name=$(basename "$flist" .f)
  log=build/elab/$name.log
  if yosys -q -l "$log" -p "
      read_slang -f $flist --top fzo_top
      hierarchy -check -top fzo_top
      proc
      flatten
      opt_clean
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
      check -assert -noinit
      write_rtlil build/elab/$name.il
    " >/dev/null 2>&1 && ! grep -qE "^  connect .*'[01]*x" build/elab/$name.il; then
    echo "elab $name: no latch, loop, undriven or multiply driven net"
  else
    echo "elab $name: FAILED, see $log"
    grep -iE "warning|error|assert" "$log" | head -20 || true
    # read_slang drives an undriven net with x, so such nets show as x connections
    grep -E "^  connect .*'[01]*x" "build/elab/$name.il" 2>/dev/null | head -20 || true
    return 1
  fi
}

jobs=$(nproc)
pids=()
for flist in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  name=$(basename "$flist" .f)
  elab_one "$flist" > "build/elab/$name.result" 2>&1 &
  pids+=($!)
done

status=0
failed=0
i=0
for flist in "$@"; do
  name=$(basename "$flist" .f)
  wait "${pids[$i]}" || { status=1; failed=$((failed + 1)); }
  cat "build/elab/$name.result"
  i=$((i + 1))
done
echo "$(($# - failed)) passed, $failed failed"
exit $status
