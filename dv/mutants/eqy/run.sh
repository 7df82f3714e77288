#!/usr/bin/env bash
# Usage: dv/mutants/eqy/run.sh id [build folder]
# Runs <id>.eqy with eqy, or else a SymbiYosys miter, either written by miter.py from <id>.miter
# or given as <id>.sby with <id>_miter.sv.
# JOBS=n runs that many eqy partitions at once (default 2), LIMIT is the wall-clock limit in seconds.
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
id=${1:?mutant id}
config=$root/dv/mutants/eqy/$id.eqy
miter=$root/dv/mutants/eqy/$id.sby
generated=$root/dv/mutants/eqy/$id.miter
table=$root/dv/mutants/table.tsv
build=$(mkdir -p "${2:-$root/build/eqy}" && cd "${2:-$root/build/eqy}" && pwd)
dir=$build/$id
export TMPDIR=${TMPDIR:-/tmp}

if [ ! -f "$config" ] && [ ! -f "$miter" ] && [ ! -f "$generated" ]; then
  echo "FAIL $id (no $config, $miter or $generated)"
  exit 1
fi
IFS=$'\t' read -r _ _ file line _ _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "${file:-}" ]; then
  echo "FAIL $id (no row in $table)"
  exit 1
fi

# gold is the working tree, gate a copy with the fault on the drawn line or the nearest that holds it
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"
cp -r "$root/rtl" "$dir/gold/"
cp -r "$root/rtl" "$dir/gate/"
if ! OLD=$old NEW=$new awk -v target="$line" -f "$root/dv/mutants/apply.awk" "$dir/gate/$file"; then
  echo "FAIL $id (line gone)"
  exit 1
fi
mv "$dir/gate/$file.mutant" "$dir/gate/$file"
echo "$id: $file line $(cat "$dir/gate/$file.line")"

start=$SECONDS
if [ -f "$config" ]; then
  diff "$dir/gold/$file" "$dir/gate/$file"
  (cd "$dir" && timeout "${LIMIT:-3600}" eqy -f -j "${JOBS:-2}" -d work "$config") >"$dir/eqy.log" 2>&1
  rc=$?
  seconds=$((SECONDS - start))

  # eqy writes PASS only when every partition is proved
  if [ $rc -eq 0 ] && [ -f "$dir/work/PASS" ] && grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"; then
    partitions=$(grep -c 'Successfully proved equivalence of partition' "$dir/eqy.log")
    echo "PASS $id equivalent, $partitions partitions ($seconds s)"
  else
    echo "FAIL $id (rc $rc, $seconds s, see $dir/eqy.log)"
    grep -m 5 'Failed to prove\|ERROR' "$dir/eqy.log"
    exit 1
  fi
  exit 0
fi

# The miter holds both copies, so the mutated module is renamed to <module>_gate, and the
# diff must show that line and the fault only.
module=$(basename "$file" .v)
sed -i "s/^module $module\([ #(]\)/module ${module}_gate\1/" "$dir/gate/$file"
diff "$dir/gold/$file" "$dir/gate/$file"
if [ "$(diff "$dir/gold/$file" "$dir/gate/$file" | grep -c '^[<>]')" -ne 4 ]; then
  echo "FAIL $id (gate copy differs in more than the module name and the fault)"
  exit 1
fi
if [ -f "$generated" ]; then
  if ! python3 "$root/dv/mutants/eqy/miter.py" "$generated" "$dir"; then
    echo "FAIL $id (miter not written, see $dir/design_list.log)"
    exit 1
  fi
else
  cp "$miter" "$root/dv/mutants/eqy/${id}_miter.sv" "$dir/"
fi
(cd "$dir" && timeout "${LIMIT:-3600}" sby -f -d work "$id.sby") >"$dir/sby.log" 2>&1
rc=$?
seconds=$((SECONDS - start))

# sby ends with DONE (PASS) only when the base case and the induction step are both proved
if [ $rc -eq 0 ] && [ -f "$dir/work/PASS" ] && grep -q 'DONE (PASS, rc=0)' "$dir/sby.log"; then
  echo "PASS $id equivalent, miter proved by induction ($seconds s)"
else
  echo "FAIL $id (rc $rc, $seconds s, see $dir/sby.log)"
  grep -m 5 'Assert failed\|ERROR\|DONE' "$dir/sby.log"
  exit 1
fi
