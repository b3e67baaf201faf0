#!/usr/bin/env bash
# Prove a surviving mutant equal to the design with eqy, at proof size
set -eu

id=$1
module=$2
build=$(realpath -m "${BUILD:-build}")/mutants
gate_dir=$build/$id
job=$build/$id-equiv
sizes="-G NumRegions=8 -G NumWindows=4 -G NumTags=8 -G NumFaultSlots=8 -G NumReadLines=8 -G NumOrderSets=2 -G NumOrderWays=2 -G RxDepth=4 -G WdbDepth=4 -G DqDepth=8"
gold=$(sed "s#^#$PWD/#" rtl/arn_firewall.f | tr '\n' ' ')
gate=$(sed "s#^#$gate_dir/#" rtl/arn_firewall.f | tr '\n' ' ')
probe=$PWD/dv/mutants/arn_equiv_probe.sv

# Modules of the row kept as black boxes on both sides. Their inputs are still compared,
# and only a row whose line lies outside them may name them.
black_boxes=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' dv/mutants/equivalent.tsv 2>/dev/null)

# Read one side and flatten the compared module below it
side() {
  local name=$1 top=$2 module=$3 sources=$4 boxes=${5:-}
  printf '[%s]\nread_slang %s --top %s --keep-hierarchy\nhierarchy -top \\%s\n' "$name" "$sources" "$top" "$module"
  [ -z "$boxes" ] || printf 'blackbox %s\n' "$boxes"
  printf 'rename \\%s dut\nprep -flatten -top dut\nmemory_map\n\n' "$module"
}

# Prove all bits of a net in one partition, because a Yosys process per bit (several
# thousand in the tracker) takes three to six times the CPU time. Registers matched by
# name cut the module into partitions, and each partition is proved by k-induction in
# SymbiYosys. Do not use the sat strategy of eqy: it asks for undefined initial states
# and defined formal values at once, which no trace satisfies once a register has no
# initial value, so it passes every partition that holds a register. The time limit
# per partition is about ten times the longest seen, and a partition past it fails.
strategy() {
  printf '[collect *]\njoin *\n\n[strategy sby]\nuse sby\ndepth 5\nengine smtbmc yices\ntimeout 300\n'
}

# Run one eqy job and print pass, fail (a partition has a counterexample) or error
run_eqy() {
  local folder=$1 status=0
  (cd "$folder" && eqy -f -j 2 equiv.eqy > eqy.log 2>&1) || status=$?
  if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$folder/eqy.log"; then
    echo pass
  elif cat "$folder"/equiv/strategies/*/*/status 2>/dev/null | grep -qx FAIL; then
    echo fail
  else
    echo error
  fi
}

# Check the proof on one fault of the probe module
check_probe() {
  local name=$1 fault=$2 expected=$3 folder=$job/probe/$1 verdict
  mkdir -p "$folder"
  {
    side gold arn_equiv_probe arn_equiv_probe "$probe"
    side gate arn_equiv_probe arn_equiv_probe "$probe ${fault:+-G $fault=1}"
    strategy
  } > "$folder/equiv.eqy"
  verdict=$(run_eqy "$folder")
  echo "  probe $name: $verdict, expected $expected"
  [ "$verdict" = "$expected" ]
}

rm -rf "$job"
mkdir -p "$job"

# Show that the proof passes an identical module and finds every probe fault, before
# a pass on the mutant is trusted
echo "checking the proof on the probe module"
failed=0
check_probe identity "" pass || failed=1
check_probe held-inverted HeldInverted fail || failed=1
check_probe sampled-inverted SampledInverted fail || failed=1
check_probe reset-changed ResetChanged fail || failed=1
check_probe enable-changed EnableChanged fail || failed=1
check_probe gated-inverted GatedInverted fail || failed=1
if [ "$failed" -ne 0 ]; then
  echo "the proof does not tell the probe faults apart, so $id is not proved"
  exit 1
fi

# Compare the mutated module of port 0 alone
echo "proving $id equivalent in $module"
{
  side gold arn_firewall "$module" "$gold $sizes" "$black_boxes"
  side gate arn_firewall "$module" "$gate $sizes" "$black_boxes"
  strategy
} > "$job/equiv.eqy"
verdict=$(run_eqy "$job")
grep "DONE" "$job/eqy.log" | tail -n 1
grep "Failed to prove equivalence" "$job/eqy.log" || true
find "$job/equiv/strategies" -name trace.vcd | sed 's/^/counterexample: /'
echo "$id: $verdict"
[ "$verdict" = pass ]
