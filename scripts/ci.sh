#!/usr/bin/env bash
# =============================================================================
# ci.sh : every CI target of one test tier
# =============================================================================
# The tests start at once. Lint, elab and then the proofs run beside them in
# one chain at a lower priority, filling the cores that the builds and the
# last long tests leave idle. Coverage reads the test run's files when it
# ends, and the mutants then run at full priority, because beside the tests
# at a low priority their runs were starved past their time-outs. The proofs
# have a CPU budget, so a low priority only delays them.
set -u
tier=${1:-ci}
case $tier in
  ci | regress) ;;
  *) echo "ci.sh: unknown tier $tier"; exit 2 ;;
esac
cd "$(dirname "$0")/.."
mkdir -p build
targets=(lint elab test coverage formal mutants)
for target in "${targets[@]}"; do rm -f "build/$target.rc" "build/$target.log"; done
start=$(date +%s)
cores=$(nproc)
make=(make --no-print-directory)

# ---- beside the tests --------------------------------------------------------
(
  nice -n 5 "${make[@]}" lint >build/lint.log 2>&1
  echo $? >build/lint.rc
  nice -n 5 "${make[@]}" elab >build/elab.log 2>&1
  echo $? >build/elab.rc
  FORMAL_JOBS=$(( cores / 4 > 1 ? cores / 4 : 1 )) \
    nice -n 5 "${make[@]}" formal >build/formal.log 2>&1
  echo $? >build/formal.rc
) &
side=$!

# ---- tests, coverage, mutants --------------------------------------------------
"${make[@]}" test TIER="$tier" 2>&1 | tee build/test.log
echo "${PIPESTATUS[0]}" >build/test.rc
echo "test target: $(( $(date +%s) - start )) s"
"${make[@]}" coverage >build/coverage.log 2>&1
echo $? >build/coverage.rc
"${make[@]}" mutants TIER="$tier" >build/mutants.log 2>&1
echo $? >build/mutants.rc
wait "$side"

# ---- summary ------------------------------------------------------------------
for target in lint elab coverage formal mutants; do
  echo "---- $target"
  cat "build/$target.log"
done

# Each target ends in its own count. One without it, or failing with no
# failure counted, counts as one failure.
status=0
summary=""
passed=0
failed=0
for target in "${targets[@]}"; do
  rc=$(cat "build/$target.rc" 2>/dev/null || echo none)
  summary="$summary$target rc $rc, "
  [ "$rc" = 0 ] || status=1
  count=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "build/$target.log" 2>/dev/null | tail -n 1)
  if [ -z "$count" ]; then
    failed=$((failed + 1))
    continue
  fi
  read -r p _ f _ <<<"$count"
  passed=$((passed + p))
  failed=$((failed + f))
  [ "$rc" = 0 ] || [ "$f" -gt 0 ] || failed=$((failed + 1))
done
[ "$failed" -eq 0 ] || status=1
echo "$summary$tier tier, $(( $(date +%s) - start )) s in all on $cores cores"
echo "$passed passed, $failed failed"
exit $status
