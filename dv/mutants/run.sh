#!/usr/bin/env bash
# Apply each mutant of the table to a copy and run its test
set -u

build=$(realpath -m "${BUILD:-build}")/mutants
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
killed=0
survived=0
broken=0
waived=0

[ -f "$table" ] || { echo "no mutant table"; exit 1; }
mkdir -p "$build"

while IFS=$'\t' read -r id file line kind old new test; do
  [ "$id" = id ] && continue
  work="$build/$id"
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
    echo "$id: line changed, row is stale"
    broken=$((broken + 1))
    continue
  fi

  # Build the test's simulator, then run it
  case "$test" in
    unit-*) target="build/${test}/sim" ;;
    *) target="build/top/sim" ;;
  esac
  if ! make -C "$work" -s "$target" BUILD=build > "$work/build.txt" 2>&1; then
    echo "$id: does not build"
    broken=$((broken + 1))
    continue
  fi
  case "$test" in
    unit-*) command=(make -C "$work" -s "$test" BUILD=build) ;;
    *) command=("$work/build/top/sim" +test="${test%:*}" +seed="${test#*:}") ;;
  esac
  if timeout 600 "${command[@]}" > "$work/run.txt" 2>&1; then
    if grep -q "^$id	" "$waivers" 2>/dev/null; then
      echo "$id: survived, waived"
      waived=$((waived + 1))
    else
      echo "$id: SURVIVED ($file:$line, $test)"
      survived=$((survived + 1))
    fi
  elif [ $? -eq 124 ]; then
    echo "$id: wall-clock time-out, not a kill"
    survived=$((survived + 1))
  else
    echo "$id: killed by $test"
    killed=$((killed + 1))
  fi
done < "$table"

echo "waived: $waived, stale or not building: $broken"
echo "$killed passed, $((survived + broken)) failed"
[ $((survived + broken)) -eq 0 ]
