#!/usr/bin/env bash
# Prove a surviving mutant equal to the design with eqy, at proof size
set -eu

id=$1
module=$2
build=$(realpath -m "${BUILD:-build}")/mutants
gate_dir=$build/$id
sizes="-G NumRegions=8 -G NumWindows=4 -G NumTags=8 -G NumFaultSlots=8 -G NumReadLines=8 -G NumOrderSets=2 -G NumOrderWays=2 -G RxDepth=4 -G WdbDepth=4 -G DqDepth=8"
gold=$(sed "s#^#$PWD/#" rtl/arn_firewall.f | tr '\n' ' ')
gate=$(sed "s#^#$gate_dir/#" rtl/arn_firewall.f | tr '\n' ' ')

# Compare the mutated module of port 0 alone, flattened below it
job=$build/$id-equiv
mkdir -p "$job"
for side in gold gate; do
  files=$gold
  [ "$side" = gate ] && files=$gate
  printf '[%s]\nread_slang %s --top arn_firewall --keep-hierarchy %s\nhierarchy -top \\%s\nrename \\%s dut\nprep -flatten -top dut\nmemory_map\n\n' \
    "$side" "$files" "$sizes" "$module" "$module"
done > "$job/equiv.eqy"

# Prove all bits of a net in one partition, because a Yosys process per bit (several
# thousand in the tracker) takes three to six times the CPU time
printf '[collect *]\njoin *\n\n[strategy sat]\nuse sat\ndepth 5\n' >> "$job/equiv.eqy"

echo "proving $id equivalent in $module"
cd "$job"
eqy -f -j "$(nproc)" equiv.eqy > eqy.log 2>&1
tail -n 1 eqy.log
grep -q "DONE (PASS" eqy.log
