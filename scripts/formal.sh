#!/usr/bin/env bash
# =============================================================================
# formal.sh : run every SymbiYosys proof under dv/formal
# =============================================================================

# An optional argument keeps only the proofs whose name matches it. A proof is
# named folder_file, with _task added for each task of a file. Proofs named in
# dv/formal/left_out.txt have not closed within their budget: they run only
# when a filter selects them.
set -u
filter=${1:-}
root=$(cd "$(dirname "$0")/.." && pwd)
budget=${FORMAL_BUDGET:-600}
wall=$((budget * 5))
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
left_out=$(sed 's/#.*//' "$root/dv/formal/left_out.txt" 2>/dev/null | awk 'NF {print $1}')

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
    if [ -z "$filter" ] && grep -qx "$base" <<<"$left_out"; then
      echo "left out   $name (dv/formal/left_out.txt)"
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
# The budget is CPU time, so a proof decides the same on a loaded machine.
# Every process of a proof gets it, and a solver that reaches it is killed,
# which leaves no PASS. A wall-clock limit of five budgets stops a hang.
run_one() {
  local name=$1 dir=$2 file=$3 task=$4
  local work="$out/$name" start code status secs cpu result
  rm -rf "$work" "$out/$name.result" "$out/$name.cpu"
  [ "$task" = "." ] && task=""
  start=$(date +%s)
  (cd "$dir" && ulimit -t "$budget" && /usr/bin/time -f '%U %S' -o "$out/$name.cpu" \
    timeout -k 10 "$wall" sby -f -d "$work" "$file" $task > "$out/$name.log" 2>&1)
  code=$?
  secs=$(($(date +%s) - start))
  cpu=$(awk 'NF == 2 {printf "%d", $1 + $2}' "$out/$name.cpu" 2>/dev/null)
  status=$(awk '{print $1}' "$work/status" 2>/dev/null)
  result=$(printf '%-36s %5d s %6s CPU-s' "$name" "$secs" "${cpu:-?}")

  if [ "$code" -eq 0 ] && [ "$status" = "PASS" ]; then
    result="pass     $result"
  elif [ "$code" -eq 124 ] || [ "$code" -eq 137 ] \
    || grep -q 'returncode=-24\|returncode=-9\b' "$out/$name.log"; then
    result="FAIL     $result  undecided at the budget"
  else
    result="FAIL     $result  ${status:-ERROR}, see build/formal/$name.log"
  fi
  echo "$result" > "$out/$name.result"
  echo "$result"
}

# ---- side by side -----------------------------------------------------------
echo "${#names[@]} proofs, $jobs at a time, ${budget} CPU-s each"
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
