#!/usr/bin/env bash
# Apply each mutant of the table to a copy and run its test
set -u

build=$(realpath -m "${BUILD:-build}")/mutants
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
equivalent=dv/mutants/equivalent.tsv
# Run a copy per core within the memory the machine has free, less 2 GB for the rest. A copy
# reserves a bound on its build with two compiler jobs. A top-level build holds its translated
# design while it compiles, and five of them side by side needed about 32 GB before the C++ was
# compiled in fixed groups.
workers=${MUTANT_JOBS:-$(nproc)}
budget=$(awk '/^MemAvailable:/ { print int($2 / 1048576) - 2 }' /proc/meminfo)
top_memory=5
unit_memory=3

[ -f "$table" ] || { echo "no mutant table"; exit 1; }
mkdir -p "$build/tmp"

# Keep the compiler's temporary files beside the builds, because a small or shared /tmp
# fails a build for reasons that have nothing to do with its mutant
export TMPDIR="$build/tmp"

# Share one compiler cache with the test step, so that a mutant build recompiles
# only the C++ groups that its changed line reaches
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(dirname "$build")/ccache}
else
  echo "ccache not found: every mutant build compiles in full"
fi

# Apply one fault on its line, or fail when the line no longer holds the old text
apply_fault() {
  python3 - "$@" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(1)
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
}

# Run one mutant in a shared tree and leave its verdict in its own folder
run_mutant() {
  local tree=$1 id=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local work="$build/$id"
  rm -rf "$work"
  mkdir -p "$work"

  if ! apply_fault "$tree/$file" "$line" "$old" "$new"; then
    echo "stale" > "$work/verdict"
    return
  fi
  cp -r "$tree/rtl" "$work/rtl"

  # Build the test's simulator, then run it: unit-NAME is a unit testbench, top-NAME a
  # top-level test run on its first seed in the test list
  local target=$test sim="build/${test}/sim"
  if [[ "$test" == top-* ]]; then
    local name=${test#top-} seed
    seed=$(awk -v name="$name" '$1 == name { print $2; exit }' dv/tb/tests.txt)
    target="top-run TEST=$name SEED=$seed"
    sim=build/top/sim
  fi
  local TIMEFORMAT='%0R s, cpu %0U+%0S s' status
  rm -f "$tree/$sim"
  { time make -C "$tree" -s "$sim" BUILD=build JOBS=2 > "$work/build.txt" 2>&1; } 2> "$work/build.time"
  status=$?
  echo "build $(cat "$work/build.time")" > "$work/seconds"
  if [ "$status" -ne 0 ]; then
    echo "no-build" > "$work/verdict"
    tail -n 15 "$work/build.txt" | sed 's/^/      /'
    return
  fi
  # shellcheck disable=SC2086
  { time timeout 900 make -C "$tree" -s $target BUILD=build JOBS=2 > "$work/run.txt" 2>&1; } 2> "$work/run.time"
  status=$?
  echo "run $(cat "$work/run.time"), exit $status" >> "$work/seconds"
  # Count a kill only on a failed check, assertion or cycle watchdog, not on a crash
  case $status in
    0) echo "survived" > "$work/verdict" ;;
    124) echo "timeout" > "$work/verdict" ;;
    *)
      if grep -qE 'Assertion failed|%Fatal|watchdog|FAIL|[1-9][0-9]* failed' "$work/run.txt"; then
        echo "killed" > "$work/verdict"
      else
        echo "crashed" > "$work/verdict"
        tail -n 15 "$work/run.txt" | sed 's/^/      /'
      fi
      ;;
  esac

  # Prove a listed survivor equivalent beside the tree, which goes on with its next mutant
  local module
  module=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$equivalent" 2>/dev/null)
  if [ "$status" -eq 0 ] && [ -n "$module" ]; then
    echo "proving" > "$work/verdict"
    prove "$id" "$module" &
  fi
}

# Prove one survivor equivalent to the design from its own copy of the sources
prove() {
  local id=$1 module=$2
  local work="$build/$id" TIMEFORMAT='%0R s, cpu %0U+%0S s' status
  { time BUILD="$(dirname "$build")" bash dv/mutants/equiv.sh "$id" "$module" > "$work/equiv.txt" 2>&1; } 2> "$work/equiv.time"
  status=$?
  echo "eqy $(cat "$work/equiv.time")" >> "$work/seconds"
  if [ "$status" -eq 0 ]; then
    echo "equivalent" > "$work/verdict"
  else
    echo "not-equivalent" > "$work/verdict"
  fi
  echo "   $id $(cat "$work/verdict"), $(tail -n 1 "$work/seconds")"
}

# Run mutants in sequence in one copied tree, putting the source line back after each
run_tree() {
  local tree=$1
  shift
  rm -rf "$tree"
  mkdir -p "$tree"
  cp -r rtl dv Makefile "$tree/"
  local row id file line kind old new test
  for row in "$@"; do
    IFS=$'\t' read -r id file line kind old new test <<< "$row"
    echo "-- $id $file:$line ($kind) against $test"
    run_mutant "$tree" "$id" "$file" "$line" "$old" "$new" "$test"
    echo "   $id $(cat "$build/$id/verdict"), $(paste -sd ' ' "$build/$id/seconds" 2>/dev/null)"
    cp "$file" "$tree/$file"
  done
  wait
  rm -rf "$tree/build"
}

# Give every mutant its own tree, so that the rows of one long test build side by side. The
# compiler cache makes a tree of one row cost no more than the next row of a shared tree.
# Start the top-level rows first, then the units whose mutant builds took the most CPU time
# per row in the last run, each in table order.
long_units="unit-range_matcher unit-viol_logger unit-region_table unit-rsp_merger unit-axi_bridge
  unit-req_tracker"
mapfile -t rows < <(tail -n +2 "$table" | grep -v '^$')
mapfile -t ordered < <(printf '%s\n' "${rows[@]}" \
  | awk -F'\t' -v long="$long_units" 'BEGIN { count = split(long, names, " "); for (i = 1; i <= count; i++) rank[names[i]] = i }
      { print ($7 ~ /^top-/ ? 0 : ($7 in rank ? rank[$7] : 100)) "\t" NR "\t" $0 }' \
  | sort -t $'\t' -k1,1n -k2,2n | cut -f 3-)
echo "== ${#rows[@]} mutants, at most $workers at a time within $budget GB"

# Count compiler cache hits from here on
if [ -n "${OBJCACHE:-}" ]; then
  ccache --zero-stats > /dev/null
fi

# Free the memory of finished copies
declare -A tree_memory=()
reserved=0
reap() {
  local running pid
  running=" $(jobs -rp | tr '\n' ' ') "
  for pid in "${!tree_memory[@]}"; do
    if [[ "$running" != *" $pid "* ]]; then
      reserved=$((reserved - tree_memory[$pid]))
      unset "tree_memory[$pid]"
    fi
  done
}

# Start the first waiting row that fits, in the order above, and wait for a copy to finish
# when none does. A copy always starts on an idle machine, whatever it reserves.
pending=("${ordered[@]}")
while [ "${#pending[@]}" -gt 0 ]; do
  reap
  started=0
  for index in "${!pending[@]}"; do
    row=${pending[$index]}
    test=${row##*$'\t'}
    need=$unit_memory
    [[ "$test" == top-* ]] && need=$top_memory
    if [ "${#tree_memory[@]}" -ge "$workers" ]; then
      break
    fi
    if [ "${#tree_memory[@]}" -eq 0 ] || [ $((reserved + need)) -le "$budget" ]; then
      run_tree "$build/tree-${row%%$'\t'*}" "$row" &
      tree_memory[$!]=$need
      reserved=$((reserved + need))
      unset "pending[$index]"
      started=1
    fi
  done
  pending=("${pending[@]}")
  if [ "$started" -eq 0 ]; then
    wait -n
  fi
done
wait

# Build each mutant that failed to build once more alone, to tell a fault in the
# mutant from a machine that ran out of memory, disk or temporary space
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line kind old new test <<< "$row"
  if [ "$(cat "$build/$id/verdict" 2>/dev/null)" = "no-build" ]; then
    mv "$build/$id/build.txt" "$build/$id.first-build.txt"
    echo "-- $id did not build beside the others, building it alone"
    run_tree "$build/tree-retry-$id" "$row"
    echo "first attempt: no-build" >> "$build/$id/seconds"
  fi
done

# Report every verdict
killed=0
failed=0
waived=0
echo
echo "== mutant verdicts"
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id file line kind old new test <<< "$row"
  verdict=$(cat "$build/$id/verdict" 2>/dev/null || echo missing)
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    equivalent)
      verdict="survived, proved equivalent by eqy"
      killed=$((killed + 1))
      ;;
    not-equivalent)
      verdict="survived, eqy found no proof"
      failed=$((failed + 1))
      ;;
    survived)
      if grep -q "^$id	" "$waivers" 2>/dev/null; then
        verdict="survived, waived"
        waived=$((waived + 1))
      else
        failed=$((failed + 1))
      fi
      ;;
    *) failed=$((failed + 1)) ;;
  esac
  echo "$id $verdict ($file:$line, $test)"
  sed 's/^/   /' "$build/$id/seconds" 2>/dev/null
done

# Show how many compilations the cache answered
if [ -n "${OBJCACHE:-}" ]; then
  echo "compiler cache: $(ccache --print-stats | awk '$1 == "direct_cache_hit" || $1 == "preprocessed_cache_hit" { hits += $2 }
    $1 == "cache_miss" { misses = $2 } END { print hits + 0 " hits, " misses + 0 " misses" }')"
fi
echo "waived: $waived (at most 2 allowed)"
[ "$waived" -le 2 ] || failed=$((failed + 1))
echo "$killed passed, $failed failed"
[ "$failed" -eq 0 ]
