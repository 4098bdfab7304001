#!/bin/bash
# dv/netlist/reset_x.sh <unit>... [-- plusargs]
# starts each unit's netlist from X in Icarus and checks its control outputs after reset
set -u
units=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  units+=("$1")
  shift
done
[ $# -gt 0 ] && shift
plusargs=("$@")
root=$PWD
python=${PYTHON:-python3}
source dv/netlist/netlists.sh

# bnc_control_pkg holds functions that Icarus cannot elaborate, and no unit
# port takes a type from it
packages=$(grep '_pkg\.sv$' rtl/bnc_top.f | grep -v bnc_control_pkg)
cells=$(cell_models) || exit 1

status=0
for unit in "${units[@]}"; do
  out=build/netlist/reset_x/$unit
  mkdir -p "$out"
  rm -f "$out/result"
  result=FAIL
  start=$SECONDS
  # a netlist of a parameter value (bnc_ldpc_engine.engine1) is checked as its module
  module=${unit%%.*}
  netlist=$(netlist_of "$unit")
  source_file=$(rtl_file_of "$module")
  if [ -z "$netlist" ]; then
    echo "no netlist of $unit in NETLIST_DIR" > "$out/run.log"
  elif ! black_box_files "$netlist" "$out" > "$out/boxes.txt" 2> "$out/run.log"; then
    echo "black boxes of $unit not found" >> "$out/run.log"
  elif [ -z "$source_file" ]; then
    echo "no RTL module $module" > "$out/run.log"
  elif ! grep -qE "^$module( |$)" dv/netlist/control_outputs.txt; then
    echo "$module has no line in dv/netlist/control_outputs.txt" > "$out/run.log"
  elif grep -qE "^$module +none *$" dv/netlist/control_outputs.txt; then
    echo "$module has no control output" > "$out/run.log"
    result=NONE
  elif ! $python dv/netlist/reset_x_tb.py "$module" "$netlist" "$source_file" dv/netlist/control_outputs.txt \
      "$out/tb_reset_x.sv" --idle dv/netlist/idle_inputs.txt > "$out/run.log" 2>&1; then
    echo "testbench not written" >> "$out/run.log"
  elif ! iverilog -g2012 -o "$out/tb_reset_x.vvp" -s tb_reset_x $packages $(cat syn/models.f) $cells \
      "$netlist" $(awk '{print $2, $3}' "$out/boxes.txt") "$out/tb_reset_x.sv" > "$out/build.log" 2>&1; then
    echo "Icarus build failed, see $out/build.log" >> "$out/run.log"
  elif grep -i "port.*expects" "$out/build.log" > "$out/port_warnings.txt"; then
    echo "port width mismatch, see $out/port_warnings.txt" >> "$out/run.log"
  elif vvp -n "$out/tb_reset_x.vvp" "${plusargs[@]}" >> "$out/run.log" 2>&1 \
      && grep -q "^PASS $module$" "$out/run.log"; then
    result=PASS
  fi
  echo "$netlist" > "$out/netlist.txt"
  echo "$((SECONDS - start)) s" > "$out/time"
  echo "$result" > "$out/result"
  echo "$result $unit ($((SECONDS - start)) s)"
  [ "$result" = FAIL ] && status=1
done
exit $status
