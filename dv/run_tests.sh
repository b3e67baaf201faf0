#!/usr/bin/env bash
# Run the unit and top-level tests and summarize
set -u

build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
parallel=$(( jobs > 1 ? jobs / 2 : 1 ))
passed=0
failed=0
expected_fail=0
failures=()

# Run one test and leave its verdict beside its log
run_one() {
  local name=$1
  shift
  local log="$build/logs/$name.log"
  local started=$SECONDS
  if "$@" > "$log" 2>&1; then
    echo pass > "$log.verdict"
  else
    echo fail > "$log.verdict"
  fi
  echo "$((SECONDS - started))" > "$log.seconds"
}

# Report one test against its expectation
report_one() {
  local name=$1 expect=$2
  local log="$build/logs/$name.log"
  local verdict seconds
  verdict=$(cat "$log.verdict" 2>/dev/null || echo missing)
  seconds=$(cat "$log.seconds" 2>/dev/null || echo "?")
  echo "-- $name (${seconds} s)"
  if [ "$verdict" = pass ]; then
    if [ "$expect" = xfail ]; then
      echo "   passed, but listed as a known failure: update the known-issues list"
      failures+=("$name (unexpected pass)")
      failed=$((failed + 1))
    else
      grep -E "^[0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1 | sed "s/^/   /"
      passed=$((passed + 1))
    fi
  else
    if [ "$expect" = xfail ]; then
      echo "   failed as listed in the known-issues list"
      expected_fail=$((expected_fail + 1))
    else
      tail -n 20 "$log" | sed 's/^/   /'
      failures+=("$name")
      failed=$((failed + 1))
    fi
  fi
}

expectation() {
  if grep -qx "$1" dv/known_failures.txt 2>/dev/null; then echo xfail; else echo pass; fi
}

mkdir -p "$build/logs"
rm -f "$build"/logs/*.verdict "$build"/logs/*.seconds

# Coverage data, one file per run, read by make coverage
mkdir -p "$build/coverage"
rm -f "$build"/coverage/*.dat

# Unit testbenches, one at a time because each build uses every job
for list in dv/unit/*/tb.f; do
  [ -f "$list" ] || continue
  unit=$(basename "$(dirname "$list")")
  echo "== unit-$unit"
  run_one "unit-$unit" make --no-print-directory -s unit-"$unit" BUILD="$build" JOBS="$jobs"
  report_one "unit-$unit" "$(expectation "unit-$unit")"
done

# Top-level tests, several at a time
if [ -f dv/tb/tests.txt ]; then
  echo "== build top-level testbench"
  if ! make --no-print-directory -s "$build/top/sim" BUILD="$build" JOBS="$jobs"; then
    echo "top-level testbench did not build"
    failed=$((failed + 1))
    failures+=("top-level build")
  else
    echo "== top-level tests, $parallel at a time"
    names=()
    while read -r test seed; do
      case "$test" in '' | \#*) continue ;; esac
      while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
        wait -n
      done
      echo "   started $test $seed"
      run_one "top-$test-$seed" "$build/top/sim" +verilator+rand+reset+2 \
        +verilator+seed+"$seed" +test="$test" +seed="$seed" \
        +verilator+coverage+file+"$build/coverage/top-$test-$seed.dat" &
      names+=("top-$test-$seed")
    done < dv/tb/tests.txt
    wait
    for name in "${names[@]}"; do
      report_one "$name" "$(expectation "$name")"
    done
  fi
fi

echo
for name in "${failures[@]}"; do
  echo "FAILED: $name"
done
echo "known failures: $expected_fail"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
