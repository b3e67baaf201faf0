#!/usr/bin/env bash
# Run the formal proofs and summarize
set -u

build=${BUILD:-build}/formal
jobs=${JOBS:-2}
sby_file=dv/formal/arn_formal.sby
proofs=(deny response order owner)

declare -A property=(
  [deny]="No denied or malformed request reaches AR or AW"
  [response]="Exactly one response per request, with the specified fields, within the bound"
  [order]="Responses of an ordered key leave in request order"
  [owner]="One owner per AXI ID, tag, fault slot and read line"
)

mkdir -p "$build"

# Run one proof and leave its verdict and time beside its log
run_one() {
  local task=$1
  local started=$SECONDS
  echo "-- $task started"
  sby -f -d "$build/$task" "$sby_file" "$task" > "$build/$task.log" 2>&1
  echo "$((SECONDS - started))" > "$build/$task.seconds"
  echo "-- $task finished: $(awk '{print $1}' "$build/$task/status" 2>/dev/null || echo ERROR)"
}

running=0
for task in "${proofs[@]}"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_one "$task" &
  running=$((running + 1))
done
wait

# Report each proof, and fail on anything but a pass
failed=0
printf "\n%-9s %-8s %-18s %-9s %-6s %-8s %s\n" proof result engine kind depth seconds property
for task in "${proofs[@]}"; do
  config=$(sby --dumpcfg "$sby_file" "$task")
  mode=$(echo "$config" | awk '$1 == "mode" {print $2}')
  depth=$(echo "$config" | awk '$1 == "depth" {print $2}')
  engine=$(echo "$config" | awk '/^\[engines\]/ {getline; print $1 "-" $2; exit}')
  kind=$([ "$mode" = prove ] && echo k-induction || echo bounded)
  result=$(awk '{print $1}' "$build/$task/status" 2>/dev/null)
  result=${result:-ERROR}
  seconds=$(cat "$build/$task.seconds" 2>/dev/null || echo "?")
  printf "%-9s %-8s %-18s %-9s %-6s %-8s %s\n" "$task" "$result" "$engine" "$kind" "$depth" \
    "$seconds" "${property[$task]}"
  if [ "$result" != PASS ]; then
    failed=$((failed + 1))
    grep -E "Assert failed|summary: .*failed assertion|ERROR" "$build/$task.log" | head -n 3 | sed 's/^/   /'
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "formal: $failed of ${#proofs[@]} proofs did not pass"
  exit 1
fi
echo "formal: all ${#proofs[@]} proofs passed"
