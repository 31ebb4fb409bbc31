#!/usr/bin/env bash
# =============================================================================
# formal.sh : run every SymbiYosys proof under dv/formal
# =============================================================================

# An optional argument keeps only the proofs whose name matches it. A proof is
# named folder_file, with _task added for each task of a file.
set -u
filter=${1:-}
root=$(cd "$(dirname "$0")/.." && pwd)
budget=${FORMAL_BUDGET:-600}
jobs=${FORMAL_JOBS:-$(nproc)}
export TMPDIR=/tmp
out="$root/build/formal"

shopt -s nullglob
sby_files=("$root"/dv/formal/*/*.sby)
if [ ${#sby_files[@]} -eq 0 ]; then
  echo "no proofs found under dv/formal"
  exit 1
fi
mkdir -p "$out"

# ---- proof list -------------------------------------------------------------
names=()
dirs=()
files=()
tasks=()
for sby_file in "${sby_files[@]}"; do
  dir=$(dirname "$sby_file")
  file=$(basename "$sby_file")
  base=$(basename "$dir")_$(basename "$sby_file" .sby)
  file_tasks=$(awk '/^\[/ {inside = ($0 == "[tasks]"); next}
    inside && NF && $1 !~ /^#/ {print $1}' "$sby_file")
  for task in ${file_tasks:-.}; do
    name=$base
    [ "$task" != "." ] && name=${base}_$task
    if [ -n "$filter" ] && ! [[ "$name" =~ $filter ]]; then
      continue
    fi
    names+=("$name")
    dirs+=("$dir")
    files+=("$file")
    tasks+=("$task")
  done
done
if [ ${#names[@]} -eq 0 ]; then
  echo "no proof selected"
  exit 1
fi

# ---- one proof --------------------------------------------------------------
# Every solver runs in the process group of timeout, so the whole proof is
# stopped at its budget. An undecided proof leaves no PASS and fails.
run_one() {
  local name=$1 dir=$2 file=$3 task=$4
  local work="$out/$name" start code status secs result
  rm -rf "$work" "$out/$name.result"
  [ "$task" = "." ] && task=""
  start=$(date +%s)
  (cd "$dir" && timeout -k 10 "$budget" sby -f -d "$work" "$file" $task \
    > "$out/$name.log" 2>&1)
  code=$?
  secs=$(($(date +%s) - start))
  status=$(awk '{print $1}' "$work/status" 2>/dev/null)

  if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
    result="FAIL     $(printf '%-36s %5d s' "$name" "$secs")  undecided at the ${budget} s budget"
  elif [ "$code" -eq 0 ] && [ "$status" = "PASS" ]; then
    result="pass     $(printf '%-36s %5d s' "$name" "$secs")"
  else
    result="FAIL     $(printf '%-36s %5d s' "$name" "$secs")  ${status:-ERROR}, see build/formal/$name.log"
  fi
  echo "$result" > "$out/$name.result"
  echo "$result"
}

# ---- side by side -----------------------------------------------------------
echo "${#names[@]} proofs, $jobs at a time, ${budget} s each"
running=0
for index in "${!names[@]}"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_one "${names[$index]}" "${dirs[$index]}" "${files[$index]}" \
    "${tasks[$index]}" &
  running=$((running + 1))
done
wait

# ---- summary ----------------------------------------------------------------
passed=0
failed=0
for name in "${names[@]}"; do
  if grep -q '^pass ' "$out/$name.result" 2>/dev/null; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
