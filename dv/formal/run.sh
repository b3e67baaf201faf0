#!/usr/bin/env bash
# Run every SymbiYosys proof under dv/formal and summarize
set -u

build=${BUILD:-build}/formal
jobs=${JOBS:-2}
mkdir -p "$build"

# Wall-clock limit in seconds of the harness simulation with its build. Each proof task has
# its own in the timeout option of its file.
sim_limit=720

# Simulate a proof harness with its checks as concurrent assertions, as name, top module and
# sources. It runs beside the proofs and leaves its verdict and time in files.
run_harness_sim() {
  local name=$1 top=$2
  shift 2
  local started=$SECONDS result=FAIL status=0 left
  echo "-- ${name%_sim} harness simulation started"
  timeout -k 10 "$sim_limit" verilator --binary --assert -Wno-fatal -Wno-lint -Wno-style -j 1 \
    +define+ARN_FORMAL_SIM -Mdir "$build/$name" -o sim --top-module "$top" "$@" \
    > "$build/$name.log" 2>&1 || status=$?

  # Run it in what is left of the limit
  if [ "$status" -eq 0 ]; then
    left=$((started + sim_limit - SECONDS))
    [ "$left" -ge 1 ] || left=1
    timeout -k 10 "$left" "$build/$name/sim" +verilator+seed+1 +verilator+rand+reset+2 \
      >> "$build/$name.log" 2>&1 || status=$?
  fi
  if [ "$status" -eq 0 ]; then
    result=PASS
  elif [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    result=TIMEOUT
    echo "TIMEOUT: stopped at its wall-clock limit of $sim_limit s" >> "$build/$name.log"
  fi
  echo "$((SECONDS - started))" > "$build/$name.seconds"
  echo "$result" > "$build/$name.result"
  echo "-- ${name%_sim} harness simulation finished: $result"
}

# Matcher harness
matcher_sim_files="rtl/arn_pkg.sv rtl/arn_table_if.sv rtl/arn_req_if.sv rtl/arn_xlat_if.sv rtl/arn_epoch_if.sv
  rtl/arn_dec_if.sv rtl/arn_rate_if.sv rtl/arn_src_check.sv rtl/arn_addr_translate.sv rtl/arn_range_matcher.sv
  dv/formal/arn_formal_pkg.sv dv/formal/arn_formal_matcher_pkg.sv dv/formal/arn_formal_matcher.sv
  dv/formal/arn_formal_matcher_sim.sv"

# Deny and response harnesses of the port proofs, on one stream
port_sim_files="-f rtl/arn_firewall.f -f rtl/arn_checkers.f dv/formal/arn_formal_pkg.sv
  dv/formal/arn_formal_source.sv dv/formal/arn_formal_subordinate.sv dv/formal/arn_formal_sink.sv
  dv/formal/arn_formal_table.sv dv/formal/arn_formal_rate.sv dv/formal/arn_formal_env.sv
  dv/formal/arn_formal_follow.sv dv/formal/arn_formal_deny.sv dv/formal/arn_formal_response.sv
  dv/formal/arn_formal_port_sim.sv"
rm -f "$build"/*.seconds "$build"/*.result

# Collect the tasks of every proof file, named file.task
proofs=()
for sby_file in dv/formal/*.sby; do
  file=$(basename "$sby_file" .sby)
  tasks=$(sby --dumptasks "$sby_file") || { echo "formal: cannot read $sby_file"; exit 1; }
  for task in $tasks; do
    proofs+=("$file.$task")
  done
done
if [ "${#proofs[@]}" -eq 0 ]; then
  echo "formal: no proofs found"
  exit 1
fi

# Start the longest proofs first, so that none of them starts near the end, and the harness
# simulation right after the longest. Keep this list in the order of the times that the
# summary prints.
long_proofs="port.deny port.owner port.sim port.response tracker.line matcher.sim bridge.bursts merger.once
  port.order merger.order matcher.decision merger.answer merger.fault_idle merger.fault"
declare -A known=([matcher.sim]=1 [port.sim]=1)
for proof in "${proofs[@]}"; do
  known[$proof]=1
done
ordered=()
for proof in $long_proofs; do
  if [ -n "${known[$proof]:-}" ]; then
    ordered+=("$proof")
    unset "known[$proof]"
  fi
done
for proof in "${proofs[@]}" matcher.sim port.sim; do
  [ -n "${known[$proof]:-}" ] && ordered+=("$proof")
done

# Run one proof and leave its verdict and time beside its log
run_one() {
  local proof=$1
  local file=${proof%%.*} task=${proof#*.}
  local started=$SECONDS limit result
  echo "-- $proof started"
  rm -f "$build/$proof.result"
  limit=$(sby --dumpcfg "dv/formal/$file.sby" "$task" | awk '$1 == "timeout" {print $2}')
  if [ -z "$limit" ]; then
    echo "no timeout option for $proof" > "$build/$proof.log"
    echo "ERROR" > "$build/$proof.result"
    echo "0" > "$build/$proof.seconds"
    echo "-- $proof finished: ERROR (no wall-clock limit)"
    return
  fi

  # Stop SymbiYosys a minute after its own limit in case it hangs while it stops
  timeout -k 10 $((limit + 60)) sby -f -d "$build/$proof" "dv/formal/$file.sby" "$task" \
    > "$build/$proof.log" 2>&1
  echo "$((SECONDS - started))" > "$build/$proof.seconds"
  result=$(awk '{print $1}' "$build/$proof/status" 2>/dev/null)

  # A limit that falls before the design is read leaves no status, so judge it by the time
  if [ -z "$result" ] && [ $((SECONDS - started)) -ge "$limit" ]; then
    result=TIMEOUT
  fi
  echo "${result:-ERROR}" > "$build/$proof.result"
  echo "-- $proof finished: ${result:-ERROR}"
}

running=0
for proof in "${ordered[@]}"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  if [ "$proof" = matcher.sim ]; then
    run_harness_sim matcher_sim arn_formal_matcher_sim $matcher_sim_files &
  elif [ "$proof" = port.sim ]; then
    run_harness_sim port_sim arn_formal_port_sim $port_sim_files &
  else
    run_one "$proof" &
  fi
  running=$((running + 1))
done
wait

# Report each proof, and fail on anything but a pass
failed=0
printf "\n%-22s %-8s %-18s %-12s %-6s %-8s %s\n" proof result engine kind depth seconds property
for proof in "${proofs[@]}"; do
  file=${proof%%.*}
  task=${proof#*.}
  sby_file=dv/formal/$file.sby
  config=$(sby --dumpcfg "$sby_file" "$task")
  mode=$(echo "$config" | awk '$1 == "mode" {print $2}')
  depth=$(echo "$config" | awk '$1 == "depth" {print $2}')
  engine=$(echo "$config" | awk '/^\[engines\]/ {getline; print $1 "-" $2; exit}')
  case "$mode:$engine" in
    prove:abc-pdr) kind=pdr ;;
    prove:*) kind=k-induction ;;
    cover:*) kind=cover ;;
    *) kind=bounded ;;
  esac
  property=$(sed -n "s/^# $task: //p" "$sby_file" | head -n 1)
  result=$(cat "$build/$proof.result" 2>/dev/null)
  result=${result:-ERROR}
  seconds=$(cat "$build/$proof.seconds" 2>/dev/null || echo "?")
  printf "%-22s %-8s %-18s %-12s %-6s %-8s %s\n" "$proof" "$result" "$engine" "$kind" "${depth:--}" \
    "$seconds" "${property:-(no description)}"
  if [ "$result" != PASS ]; then
    failed=$((failed + 1))
    grep -E "Assert failed|summary: .*failed assertion|ERROR|timeout|UNKNOWN" "$build/$proof.log" | head -n 3 \
      | sed 's/^/   /'
    if [ "$result" = TIMEOUT ]; then
      echo "   TIMEOUT: stopped at its wall-clock limit of $(echo "$config" | awk '$1 == "timeout" {print $2}') s"
    fi
  fi
done

# Report a harness simulation with the count line of its log, and fail on anything but a pass
report_sim() {
  local name=$1 count=$2 result seconds
  result=$(cat "$build/$name.result" 2>/dev/null || echo FAIL)
  seconds=$(cat "$build/$name.seconds" 2>/dev/null || echo "?")
  printf "%-22s %-8s %-18s %-12s %-6s %-8s %s\n" "${name%_sim}.sim" "$result" verilator simulation - \
    "$seconds" "$(grep -h "$count" "$build/$name.log" | tail -n 1)"
  if [ "$result" != PASS ]; then
    grep -E "%Error|fatal|wall-clock limit" "$build/$name.log" | head -n 3 | sed 's/^/   /'
  fi
}
report_sim matcher_sim "^matcher sim: [0-9]* decisions"
report_sim port_sim "^port sim: [0-9]* traces"
sim_result=$(cat "$build/matcher_sim.result" 2>/dev/null || echo FAIL)
port_result=$(cat "$build/port_sim.result" 2>/dev/null || echo FAIL)

if [ "$failed" -ne 0 ] || [ "$sim_result" != PASS ] || [ "$port_result" != PASS ]; then
  echo "formal: $failed of ${#proofs[@]} proofs did not pass, harness simulations $sim_result and $port_result"
  exit 1
fi
echo "formal: all ${#proofs[@]} proofs passed, harness simulations passed"
