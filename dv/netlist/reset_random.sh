#!/bin/bash
# dv/netlist/reset_random.sh <unit> [seeds]
# runs the testbench of dv/netlist/reset_x.sh in Verilator from random
# two-valued states and compares the control outputs between the seeds
set -u
unit=$1
seeds=${2:-"1 2 3 4"}
source dv/netlist/netlists.sh

out=build/netlist/reset_random/$unit
tb=build/netlist/reset_x/$unit/tb_reset_x.sv
mkdir -p "$out"
rm -f "$out/result"
netlist=$(netlist_of "$unit") || { echo "FAIL $unit: no netlist in NETLIST_DIR"; exit 1; }
[ -f "$tb" ] || { echo "FAIL $unit: run dv/netlist/reset_x.sh $unit first"; exit 1; }
cells=$(cell_models verilator) || exit 1

if ! verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
    -j "${JOBS:-2}" -MAKEFLAGS "OPT_FAST=-O0" $(grep '_pkg\.sv$' rtl/bnc_top.f) $(cat syn/models.f) $cells \
    "$netlist" $(awk '{print $2, $3}' "$(dirname "$tb")/boxes.txt") "$tb" --top-module tb_reset_x -Mdir "$out/obj" -o tb > "$out/build.log" 2>&1; then
  echo "FAIL $unit: build failed, see $out/build.log"
  echo FAIL > "$out/result"
  exit 1
fi

# every seed must give the same control outputs from the first reset edge on
first=
result=PASS
for seed in $seeds; do
  "$out/obj/tb" +trace +verilator+rand+reset+2 +verilator+seed+"$seed" > "$out/seed$seed.log" 2>&1
  grep '^V ' "$out/seed$seed.log" > "$out/seed$seed.values"
  if [ ! -s "$out/seed$seed.values" ]; then
    result=FAIL
  elif [ -z "$first" ]; then
    first=$seed
  elif ! cmp -s "$out/seed$first.values" "$out/seed$seed.values"; then
    result=FAIL
    diff "$out/seed$first.values" "$out/seed$seed.values" | head -5 > "$out/seed$seed.diff"
  fi
done
echo "$result" > "$out/result"
echo "$result $unit (seeds $seeds)"
[ "$result" = PASS ]
