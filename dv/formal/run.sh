#!/usr/bin/env bash
# Usage: dv/formal/run.sh [build folder]
# JOBS=n runs that many proofs at once (default 2), PROOFS=regex selects them by name.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${1:-$root/build/formal}" && cd "${1:-$root/build/formal}" && pwd)
jobs=${JOBS:-2}
filter=${PROOFS:-.}
export TMPDIR=${TMPDIR:-/tmp}

# every proof is a .sby file, a file with tasks gives one proof per task
proofs=()
for sby in "$root"/dv/formal/*.sby; do
  name=$(basename "$sby" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$sby" | awk '{ print $1 }')
  if [ -z "$tasks" ]; then
    proofs+=("$name")
  else
    for task in $tasks; do proofs+=("$name:$task"); done
  fi
done

run_proof() {
  local proof=$1 name=${1%%:*} task=
  [ "$proof" = "$name" ] || task=${proof#*:}
  local dir=$build/${proof/:/_}
  local start=$SECONDS
  (cd "$root/dv/formal" && sby -f -d "$dir" "$name.sby" $task) > "$dir.log" 2>&1
  local rc=$?
  echo "$rc $((SECONDS - start))" > "$dir.result"
}

start=$SECONDS
for proof in "${proofs[@]}"; do
  echo "$proof" | grep -qE "$filter" || continue
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
  rm -f "$build/${proof/:/_}.result"
  run_proof "$proof" &
done
wait

# sby returns 0 only for a proof that passed, so an error, a time-out or an undecided
# induction fails here
failed=0
for proof in "${proofs[@]}"; do
  echo "$proof" | grep -qE "$filter" || continue
  result=$build/${proof/:/_}.result
  log=$build/${proof/:/_}.log
  if [ ! -f "$result" ]; then
    echo "FAIL $proof (no result)"
    failed=1
    continue
  fi
  read -r rc seconds < "$result"
  verdict=$(grep -o 'DONE ([A-Z]*' "$log" | tail -1 | cut -d'(' -f2)
  if [ "$rc" -eq 0 ] && [ "$verdict" = PASS ]; then
    echo "PASS $proof ($seconds s)"
  else
    echo "FAIL $proof (${verdict:-no verdict}, $seconds s, see $log)"
    grep -m 3 'failed assertion\|ERROR' "$log"
    # a proof listed among the known issues is reported and does not fail the target
    if grep -qE "^$proof[[:space:]]" "$root/dv/tests/known_issues.txt"; then
      echo "known issue: $proof"
    else
      failed=1
    fi
  fi
done
echo "formal: $((SECONDS - start)) s"
exit $failed
