#!/usr/bin/env bash
# Apply each mutant of the table to a copy and run its test
set -u

build=$(realpath -m "${BUILD:-build}")/mutants
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
equivalent=dv/mutants/equivalent.tsv
parallel=${MUTANT_JOBS:-4}

[ -f "$table" ] || { echo "no mutant table"; exit 1; }
mkdir -p "$build"

# Run one mutant and leave its verdict in a file
run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work="$build/$id"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv Makefile "$work/"

  # Apply the fault on its line, or report the row as stale
  if ! python3 - "$work/$file" "$line" "$old" "$new" <<'PY'; then
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(1)
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
    echo "stale" > "$work/verdict"
    return
  fi

  # Build the test's simulator, then run it: unit-NAME is a unit testbench, top-NAME a
  # top-level test run on its first seed in the test list
  local target=$test sim="build/${test}/sim"
  if [[ "$test" == top-* ]]; then
    local name=${test#top-} seed
    seed=$(awk -v name="$name" '$1 == name { print $2; exit }' dv/tb/tests.txt)
    target="top-run TEST=$name SEED=$seed"
    sim=build/top/sim
  fi
  if ! make -C "$work" -s "$sim" BUILD=build JOBS=2 > "$work/build.txt" 2>&1; then
    echo "no-build" > "$work/verdict"
    return
  fi
  # shellcheck disable=SC2086
  timeout 900 make -C "$work" -s $target BUILD=build JOBS=2 > "$work/run.txt" 2>&1
  case $? in
    0) echo "survived" > "$work/verdict" ;;
    124) echo "timeout" > "$work/verdict" ;;
    *) echo "killed" > "$work/verdict" ;;
  esac
}

# Run the table, a few mutants at a time
while IFS=$'\t' read -r id file line kind old new test; do
  [ "$id" = id ] && continue
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  echo "-- $id $file:$line ($kind) against $test"
  run_mutant "$id" "$file" "$line" "$old" "$new" "$test" &
done < "$table"
wait

# Report every verdict
killed=0
failed=0
waived=0
while IFS=$'\t' read -r id file line kind old new test; do
  [ "$id" = id ] && continue
  verdict=$(cat "$build/$id/verdict" 2>/dev/null || echo missing)
  module=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$equivalent" 2>/dev/null)
  if [ "$verdict" = survived ] && [ -n "$module" ]; then
    if bash dv/mutants/equiv.sh "$id" "$module" > /dev/null; then
      verdict="survived, proved equivalent by eqy"
      killed=$((killed + 1))
    else
      verdict="survived, eqy found no proof"
      failed=$((failed + 1))
    fi
  elif [ "$verdict" = survived ] && grep -q "^$id	" "$waivers" 2>/dev/null; then
    verdict="survived, waived"
    waived=$((waived + 1))
  elif [ "$verdict" = killed ]; then
    killed=$((killed + 1))
  else
    failed=$((failed + 1))
  fi
  echo "$id $verdict ($file:$line, $test)"
done < "$table"

echo "waived: $waived (at most 2 allowed)"
[ "$waived" -le 2 ] || failed=$((failed + 1))
echo "$killed passed, $failed failed"
[ "$failed" -eq 0 ]
