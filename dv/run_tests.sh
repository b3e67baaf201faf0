#!/usr/bin/env bash
# Run the unit and top-level tests and summarize
set -u

build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
passed=0
failed=0
expected_fail=0
failures=()

# Run one test and count it against its expectation
run_one() {
  local name=$1 expect=$2
  shift 2
  local log="$build/logs/$name.log"
  echo "-- $name"
  if "$@" > "$log" 2>&1; then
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

mkdir -p "$build/logs"

# Unit testbenches
for list in dv/unit/*/tb.f; do
  [ -f "$list" ] || continue
  unit=$(basename "$(dirname "$list")")
  expect=pass
  grep -qx "unit-$unit" dv/known_failures.txt 2>/dev/null && expect=xfail
  run_one "unit-$unit" "$expect" make --no-print-directory -s unit-"$unit" BUILD="$build" JOBS="$jobs"
done

# Top-level tests
if [ -f dv/tb/tests.txt ]; then
  if ! make --no-print-directory -s "$build/top/sim" BUILD="$build" JOBS="$jobs"; then
    echo "top-level testbench did not build"
    failed=$((failed + 1))
    failures+=("top-level build")
  else
    while read -r test seed; do
      case "$test" in ''|\#*) continue ;; esac
      expect=pass
      grep -qx "top-$test-$seed" dv/known_failures.txt 2>/dev/null && expect=xfail
      run_one "top-$test-$seed" "$expect" "$build/top/sim" +verilator+rand+reset+2 \
        +verilator+seed+"$seed" +test="$test" +seed="$seed"
    done < dv/tb/tests.txt
  fi
fi

echo
for name in "${failures[@]}"; do
  echo "FAILED: $name"
done
echo "known failures: $expected_fail"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
