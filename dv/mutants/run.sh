#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [-j jobs] [-u "units"] [-t seconds] [-r revision] [id ...]
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
out=${MUTANT_OUT:-$root/build/mutants}
jobs=2
units=""
limit=2400
revision=HEAD
# compile jobs of one whole-block build
top_build_jobs=${MUTANT_BUILD_JOBS:-2}
while getopts "j:u:t:r:" option; do
  case $option in
    j) jobs=$OPTARG ;;
    u) units=$OPTARG ;;
    t) limit=$OPTARG ;;
    r) revision=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
mkdir -p "$out"

# every copy comes from one commit, even if a commit lands during the run
revision=$(git rev-parse --verify "$revision^{commit}") || exit 2
echo "revision $revision"

# the rows, waivers and open survivors are read from that commit too
table=$out/table.tsv
waivers=$out/waivers.txt
open_list=$out/open.txt
git show "$revision:dv/mutants/table.tsv" >"$table" || exit 2
git show "$revision:dv/mutants/waivers.txt" >"$waivers" 2>/dev/null || : >"$waivers"
equivalent=$out/equivalent.txt
git show "$revision:dv/mutants/equivalent.txt" >"$equivalent" 2>/dev/null || : >"$equivalent"
git show "$revision:dv/mutants/open.txt" >"$open_list" 2>/dev/null || : >"$open_list"

# rows to run
selected=()
while IFS=$'\t' read -r id unit _; do
  [[ $id == id || $id == \#* ]] && continue
  if [ $# -gt 0 ]; then
    [[ " $* " == *" $id "* ]] && selected+=("$id")
  elif [ -z "$units" ] || [[ " $units " == *" $unit "* ]]; then
    selected+=("$id")
  fi
done <"$table"

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1/tree"
  git archive "$revision" | tar -x -C "$1/tree"
}

# A test is a unit script, optionally followed by the benches of that script it runs, or the
# top-level script followed by one entry of its list.
top_script=dv/tb/run.sh
# Every unit test is built as make coverage builds it, so the objects of that step come from
# ccache and its results are the baselines. These scripts run there without coverage.
plain=${MUTANT_PLAIN-dv/unit/lookup/run.sh}
# A fault in the whole block changes the headers that every file of its build includes, so
# ccache has nothing to offer there, and the build is made at -O0 instead.
top_opt=-O0

# Runs a test in a copy and sorts the outcome. A failure counts as a kill only
# when the log shows no build or lint failure, because those are not kills.
build_failure='^FAIL.*(build\.log|[ /]build$|\(build failed\)$)|^FAIL:? lint'
run_test() {
  local dir=$1 test=$2 fail_fast=${3:-}
  local script=${test%% *} args=""
  [ "$script" = "$test" ] || args=${test#* }
  local timer=()
  [ -x /usr/bin/time ] && timer=(/usr/bin/time -f "%e %U %S" -o "$dir/time")
  if [ "$script" = "$top_script" ]; then
    echo "$args" >"$dir/list.txt"
    (cd "$dir/tree" && OPT=$top_opt LIST="$dir/list.txt" BUILD_JOBS=$top_build_jobs JOBS=1 \
      CCACHE_STATSLOG="$dir/ccache.log" ${timer[@]+"${timer[@]}"} timeout "$limit" \
      bash "$script" "$dir/out") >"$dir/test.log" 2>&1
    local rc=$?
    # the verdict is read from the entry's own line, because a known issue exits 0
    if [ $rc -eq 124 ]; then
      echo timeout
    else
      entry_verdict "$dir/out/results.txt" "$args"
    fi
    return
  fi
  local coverage=1
  [[ " $plain " != *" $script "* ]] || coverage=0
  (cd "$dir/tree" && COVERAGE=$coverage BENCHES=$args FAIL_FAST=$fail_fast CCACHE_STATSLOG="$dir/ccache.log" \
    ${timer[@]+"${timer[@]}"} timeout "$limit" bash "$script" "$dir/out") >"$dir/test.log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ]; then
    echo passed
  elif [ $rc -eq 124 ]; then
    echo timeout
  elif grep -qE "$build_failure" "$dir/test.log" &&
    ! grep -vE "$build_failure" "$dir/test.log" | grep -qE '^FAIL|Assertion failed'; then
    echo build-error
  else
    echo failed
  fi
}

# CPU-seconds of a finished test: all, builds, Verilator alone, then compiles and ccache hits
cost() {
  local dir=$1
  local total build verilate compiles hits
  # GNU time puts a line on the exit status before its figures when the command failed
  total=$(awk '$1 ~ /^[0-9.]+$/ { printf "%.0f", $2 + $3 }' "$dir/time" 2>/dev/null)
  build=$(find "$dir/out" \( -name '*build*.time' -o -name time.txt \) -exec cat {} + 2>/dev/null |
    awk '$1 ~ /^[0-9.]+$/ { sum += $2 + $3 } END { printf "%.0f", sum }')
  verilate=$(grep -rhs -- '- Verilator: Walltime' "$dir/out" | sed -n 's/.*; cpu \([0-9.]*\) s.*/\1/p' |
    awk '{ sum += $1 } END { printf "%.0f", sum }')
  compiles=$(grep -c '^#' "$dir/ccache.log" 2>/dev/null)
  hits=$(grep -cE '^(direct|preprocessed)_cache_hit' "$dir/ccache.log" 2>/dev/null)
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "${total:-?}" "${build:-0}" "${verilate:-0}" "${compiles:-0}" "${hits:-0}" \
    "$(awk '$1 ~ /^[0-9.]+$/ { printf "%.0f", $1 }' "$dir/time" 2>/dev/null)"
}

# outcome of one list entry in the results of dv/tb/run.sh
entry_verdict() {
  local results=$1 name params seed line
  read -r name params seed _ <<<"$2"
  line=$(grep -E "^(PASS|FAIL) $name $params seed $seed " "$results" 2>/dev/null | head -1)
  case $line in
    PASS*) echo passed ;;
    *"(build failed)") echo build-error ;;
    FAIL*) echo failed ;;
    *) echo build-error ;;
  esac
}

# baseline folder of a test, one per script and list entry
base_name() {
  echo "$1" | sed -e 's|^dv/||' -e 's|/run\.sh||' -e 's|[^A-Za-z0-9_.=-]\+|_|g'
}

# a finished copy keeps its logs only, because forty copies with their objects fill a small disk
prune() {
  rm -rf "$1/tree"
  if [ -d "$1/out" ]; then
    find "$1/out" -type f \( -name '*.o' -o -name '*.a' -o -name '*.gch' -o -name '*.cpp' \
      -o -name '*.h' -o -name '*.d' -o -name '*.dat' \) -delete
  fi
}

run_mutant() {
  local id=$1 leader=${2:-} unit file line class operator old new test status
  IFS=$'\t' read -r id unit file line class operator old new test status < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  local dir=$out/$id
  copy_tree "$dir"

  # the first row of a test builds alone, so the others take its unchanged objects from ccache
  if [ -n "$leader" ]; then
    while [ ! -f "$out/$leader/result" ]; do sleep 2; done
  fi

  # Apply on the drawn line, or on the nearest line that still holds the old text. A mutant that
  # does not compile fails the test's own build, which counts as a build error.
  if ! OLD=$old NEW=$new awk -v target="$line" -f "$root/dv/mutants/apply.awk" "$dir/tree/$file" ||
    cmp -s "$dir/tree/$file" "$dir/tree/$file.mutant"; then
    status=line-gone
  else
    mv "$dir/tree/$file.mutant" "$dir/tree/$file"
    mv "$dir/tree/$file.line" "$dir/line"
    if [ "$(cat "$out/base/$(base_name "$test").result" 2>/dev/null)" != passed ]; then
      status=no-baseline
    else
      status=$(run_test "$dir" "$test" 1)
      status=${status/passed/survived}
      status=${status/failed/killed}
      printf '%s\t%s\t%s\t%s\n' "$id" "$test" "$status" "$(cost "$dir")" >"$dir/cost"
    fi
  fi
  printf '%s\t%s\t%s\n' "$id" "$unit" "$status" | tee "$dir/result.part"
  prune "$dir"
  mv "$dir/result.part" "$dir/result"
}

throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
}

# A unit script that make test or make coverage ran whole on this same commit, with rtl and dv
# unmodified, and that passed there serves as its own baseline, whichever of its benches a row
# names. So does a top-level entry that passed in make coverage on this commit, whose build the
# rows share. Every other test gets an unmutated copy first.
reused_baseline() {
  local test=$1 script=${1%% *} name
  if [ "$script" = "$top_script" ]; then
    [ -n "${MUTANT_TOP_BASELINE:-}" ] || return 1
    [ "$(cat "$MUTANT_TOP_BASELINE/top.revision" 2>/dev/null)" = "$revision" ] || return 1
    [ "$(entry_verdict "$MUTANT_TOP_BASELINE/results.txt" "${test#* }")" = passed ]
    return
  fi
  [ -n "${MUTANT_BASELINE:-}" ] || return 1
  [[ $script == dv/unit/*/run.sh ]] || return 1
  name=$(basename "$(dirname "$script")")
  [ "$(cat "$MUTANT_BASELINE/$name.status" 2>/dev/null)" = 0 ] &&
    [ "$(cat "$MUTANT_BASELINE/$name.revision" 2>/dev/null)" = "$revision" ]
}

mapfile -t tests < <(for id in "${selected[@]}"; do awk -F'\t' -v id="$id" '$1 == id { print $9 }' "$table"; done | sort -u)
mkdir -p "$out/base"

# Every top-level entry without a baseline runs in one unmodified copy, which builds each
# configuration once.
top_entries=()
for test in "${tests[@]}"; do
  [ "${test%% *}" = "$top_script" ] || continue
  if reused_baseline "$test"; then
    echo passed >"$out/base/$(base_name "$test").result"
    echo "baseline $test: passed in make coverage at $revision"
  else
    top_entries+=("$test")
  fi
done
if [ ${#top_entries[@]} -gt 0 ]; then
  throttle
  (
    copy_tree "$out/base/top"
    printf '%s\n' "${top_entries[@]#* }" >"$out/base/top/list.txt"
    timer=()
    [ -x /usr/bin/time ] && timer=(/usr/bin/time -f "%e %U %S" -o "$out/base/top/time")
    (cd "$out/base/top/tree" && OPT=$top_opt LIST="$out/base/top/list.txt" BUILD_JOBS=$top_build_jobs \
      JOBS=$top_build_jobs ${timer[@]+"${timer[@]}"} timeout "$limit" bash "$top_script" "$out/base/top/out") \
      >"$out/base/top/test.log" 2>&1
    rc=$?
    for test in "${top_entries[@]}"; do
      if [ $rc -eq 124 ]; then result=timeout; else result=$(entry_verdict "$out/base/top/out/results.txt" "${test#* }"); fi
      echo "$result" >"$out/base/$(base_name "$test").result"
      echo "baseline $test: $result"
    done
    prune "$out/base/top"
  ) &
fi

for test in "${tests[@]}"; do
  name=$(base_name "$test")
  [ "${test%% *}" = "$top_script" ] && continue
  if reused_baseline "$test"; then
    echo passed >"$out/base/$name.result"
    echo "baseline $test: passed in make test at $revision"
    continue
  fi
  throttle
  (
    copy_tree "$out/base/$name"
    run_test "$out/base/$name" "$test" >"$out/base/$name.result"
    echo "baseline $test: $(cat "$out/base/$name.result")"
    prune "$out/base/$name"
  ) &
done
wait

# Top-level rows take longest, so they start first. The first row of each unit test follows,
# and the other rows of that test wait for it.
declare -A leader=()
ordered=()
while read -r id test; do
  if [ "${test%% *}" = "$top_script" ]; then
    ordered=("$id" ${ordered[@]+"${ordered[@]}"})
  elif [ -z "${leader[$test]:-}" ]; then
    leader[$test]=$id
    ordered+=("$id")
  fi
done < <(for id in "${selected[@]}"; do awk -F'\t' -v id="$id" '$1 == id { print id "\t" $9 }' "$table"; done)
while read -r id test; do
  [ "${test%% *}" = "$top_script" ] || [ "${leader[$test]}" = "$id" ] && continue
  ordered+=("$id:${leader[$test]}")
done < <(for id in "${selected[@]}"; do awk -F'\t' -v id="$id" '$1 == id { print id "\t" $9 }' "$table"; done)
for entry in "${ordered[@]}"; do
  throttle
  run_mutant "${entry%%:*}" "$(echo "$entry" | cut -s -d: -f2)" &
done
wait

# cost of each row, with the sum
{
  printf 'id\ttest\tresult\tcpu_s\tbuild_cpu_s\tverilator_cpu_s\tcompiles\tccache_hits\twall_s\n'
  for id in "${selected[@]}"; do cat "$out/$id/cost" 2>/dev/null; done
} >"$out/cost.tsv"
awk -F'\t' 'NR > 1 { cpu += $4; build += $5; hits += $8; compiles += $7 }
  END { printf "mutant rows: %d CPU-seconds, %d in builds, %d of %d compiles from ccache\n", cpu, build, hits, compiles }' \
  "$out/cost.tsv"
cat "$out"/base/*/time 2>/dev/null | awk '$1 ~ /^[0-9.]+$/ { cpu += $2 + $3 } END { printf "baselines: %d CPU-seconds\n", cpu }'

# survivors and time-outs fail unless waived, at most two waivers
waived=$(grep -v '^#' "$waivers" 2>/dev/null | awk 'NF > 1 { print $1 }')
if [ "$(echo "$waived" | grep -c .)" -gt 2 ]; then
  echo "more than two waivers in $waivers"
  exit 1
fi
# survivors proved equivalent pass, and are no waivers
proved=$(grep -v '^#' "$equivalent" 2>/dev/null | awk 'NF > 1 { print $1 }')
# survivors still waiting for a test are listed as known issues and reported,
# but do not fail the run
open_rows=$(grep -v '^#' "$open_list" 2>/dev/null | awk 'NF > 1 { print $1 }')
failed=0
: >"$out/results.tsv"
for id in "${selected[@]}"; do
  cat "$out/$id/result" >>"$out/results.tsv"
  result=$(cut -f3 "$out/$id/result")
  case $result in
    killed | build-error | line-gone) ;;
    *)
      if [ "$result" = survived ] && echo "$proved" | grep -qx "$id"; then
        echo "$id survived, proved equivalent"
      elif echo "$open_rows" | grep -qx "$id"; then
        echo "$id $result, listed as an open survivor"
      elif echo "$waived" | grep -qx "$id"; then
        echo "$id $result, waived"
      else
        failed=1
      fi
      ;;
  esac
done

# counts over the rows of this run
awk -F'\t' -v proved=" $(echo $proved) " -v waived=" $(echo $waived) " '
  { rows++; result[$3]++ }
  $3 == "survived" && index(proved, " " $1 " ") { equivalent++ }
  $3 != "killed" && index(waived, " " $1 " ") { excused++ }
  END {
    printf "mutant counts: %d rows, %d killed, %d survived (%d proved equivalent, %d waived), %d build-error, %d line-gone, %d other\n",
      rows, result["killed"], result["survived"], equivalent, excused, result["build-error"], result["line-gone"],
      rows - result["killed"] - result["survived"] - result["build-error"] - result["line-gone"]
  }' "$out/results.tsv"
exit $failed
