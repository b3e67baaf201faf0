#!/usr/bin/env bash
# Run the unit and top-level tests and summarize
set -u

build=${BUILD:-build}
slots=${JOBS:-$(nproc)}
[ "$slots" -ge 1 ] || slots=1
passed=0
failed=0
expected_fail=0
failures=()

# Look up a run's wall-clock limit in seconds, from the first line of the limit list that
# matches its name
limits=dv/time_limits.txt
limit_of() {
  local pattern seconds
  while read -r pattern seconds; do
    [[ -z "$pattern" || "$pattern" == \#* ]] && continue
    # shellcheck disable=SC2053
    if [[ "$1" == $pattern ]]; then
      echo "$seconds"
      return 0
    fi
  done < "$limits"
  return 1
}

# Run one test under its limit and leave its verdict beside its log
run_one() {
  local name=$1
  shift
  local log="$build/logs/$name.log"
  local TIMEFORMAT='%0R s, cpu %0U+%0S s' verdict=pass status limit note=""
  echo "   started $name"
  if ! limit=$(limit_of "$name"); then
    echo "no wall-clock limit for $name in $limits" > "$log"
    echo "fail" > "$log.verdict"
    echo "0 s" > "$log.seconds"
    echo "   finished $name: fail (no wall-clock limit)"
    return
  fi
  { time timeout -k 10 "$limit" "$@" > "$log" 2>&1; } 2> "$log.seconds"
  status=$?
  [ "$status" -eq 0 ] || verdict=fail

  # Name the limit in the log, where the report shows the tail of a failed run
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo "TIMEOUT: stopped at its wall-clock limit of $limit s" >> "$log"
    note=", timed out at $limit s"
  fi

  # Pass a test only on its summary line with at least one check and none failed
  if [ "$verdict" = pass ] && [ "$name" != top-build ] \
    && ! grep -qE "^[1-9][0-9]* passed, 0 failed" "$log"; then
    echo "no summary line with a passed check and none failed" >> "$log"
    verdict=fail
  fi
  echo "$verdict" > "$log.verdict"
  echo "   finished $name: $verdict ($(cat "$log.seconds")$note)"
}

# Report one test against its expectation
report_one() {
  local name=$1 expect=$2
  local log="$build/logs/$name.log"
  local verdict seconds
  verdict=$(cat "$log.verdict" 2>/dev/null || echo missing)
  seconds=$(cat "$log.seconds" 2>/dev/null || echo "?")
  echo "-- $name (${seconds})"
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

# Free the slots of finished tasks
declare -A task_slots=()
used=0
reap() {
  local running pid
  running=" $(jobs -rp | tr '\n' ' ') "
  for pid in "${!task_slots[@]}"; do
    if [[ "$running" != *" $pid "* ]]; then
      used=$((used - task_slots[$pid]))
      unset "task_slots[$pid]"
    fi
  done
}

# Start a task in the background once enough job slots are free
start_task() {
  local need=$1
  shift
  reap
  while [ "$used" -gt 0 ] && [ $((used + need)) -gt "$slots" ]; do
    wait -n
    reap
  done
  "$@" &
  task_slots[$!]=$need
  used=$((used + need))
}

# Fail on a missing test list or a line without its seed rather than skip tests
if [ ! -f dv/tb/tests.txt ]; then
  echo "no top-level test list dv/tb/tests.txt"
  exit 1
fi
if awk '/^[^#]/ && NF != 2 { print "tests.txt line " NR ": " $0; bad = 1 } END { exit !bad }' \
  dv/tb/tests.txt; then
  exit 1
fi

# Fail on a missing or malformed limit list rather than run without limits
if [ ! -f "$limits" ]; then
  echo "no wall-clock limit list $limits"
  exit 1
fi
if awk '/^[^#]/ && NF && (NF != 2 || $2 !~ /^[1-9][0-9]*$/) { print FILENAME " line " NR ": " $0; bad = 1 }
  END { exit !bad }' "$limits"; then
  exit 1
fi

mkdir -p "$build/logs"
rm -f "$build"/logs/*.verdict "$build"/logs/*.seconds

# Coverage data, one file per run, read by make coverage
mkdir -p "$build/coverage"
rm -f "$build"/coverage/*.dat

# Start the top-level tests that run longer than 20 s first, longest first, so that none of
# them starts near the end. Keep this list in the order of the run times that make test prints.
long_tests="log_flood intake_one_line xlat_throughput throughput_full_flits throughput_key_space
  throughput throughput_one_stream throughput_one_stream_writes reg_throughput register_map
  reg_no_overpolicing reg_conformance key_space_scale reg_isolation reg_isolation_handshake
  log_drain order_set_pressure intake_random_mix log_reset"

echo "== $slots jobs"

# Top-level build first, because it and the longest test after it set the total time. It
# compiles with every job but holds only half the slots, so that the unit testbenches fill
# the cores that its largest files leave idle.
top_slots=$(( slots > 1 ? slots / 2 : 1 ))
unit_jobs=$(( slots > 2 ? 2 : 1 ))
start_task "$top_slots" run_one top-build make --no-print-directory -s "$build/top/sim" \
  BUILD="$build" JOBS="$slots"
top_pid=$!

# Unit testbenches beside it, each built with a few jobs, the two longest builds first
long_units="range_matcher rsp_merger"
ordered=()
for unit in $long_units; do
  [ -f "dv/unit/$unit/tb.f" ] && ordered+=("$unit")
done
for list in dv/unit/*/tb.f; do
  [ -f "$list" ] || continue
  unit=$(basename "$(dirname "$list")")
  [[ " $long_units " == *" $unit "* ]] || ordered+=("$unit")
done
units=()
for unit in "${ordered[@]}"; do
  start_task "$unit_jobs" run_one "unit-$unit" make --no-print-directory -s unit-"$unit" \
    BUILD="$build" JOBS="$unit_jobs"
  units+=("unit-$unit")
done

# Top-level tests, one job each, the long ones first
names=()
wait "$top_pid"
reap
if [ "$(cat "$build/logs/top-build.log.verdict")" != pass ]; then
  echo "top-level testbench did not build"
  tail -n 40 "$build/logs/top-build.log"
  failed=$((failed + 1))
  failures+=("top-level build")
else
  while read -r test seed; do
    start_task 1 run_one "top-$test-$seed" make --no-print-directory -s top-run \
      BUILD="$build" TEST="$test" SEED="$seed"
    names+=("top-$test-$seed")
  done < <(awk -v first="$long_tests" 'BEGIN { count = split(first, names, " "); for (i = 1; i <= count; i++) rank[names[i]] = i }
    /^[^#]/ && NF >= 2 { print ($1 in rank ? rank[$1] : 1000), NR, $1, $2 }' dv/tb/tests.txt | sort -k1,1n -k2,2n | cut -d " " -f 3-)
fi
wait

echo
for name in "${units[@]}" "${names[@]}"; do
  report_one "$name" "$(expectation "$name")"
done

echo
for name in "${failures[@]}"; do
  echo "FAILED: $name"
done
echo "known failures: $expected_fail"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
