#!/bin/bash
# dv/netlist/run_top.sh <label> <test> <unit>...
# runs a top-level test of dv/tests/top with the named units as their netlists
set -u
label=$1
test=$2
shift 2
units=("$@")
root=$PWD
source dv/netlist/netlists.sh

run=build/netlist/top/$label
obj=$run/build/top/obj
mkdir -p "$run/build/top"
rm -f "$run/result" "$run/netlists.txt"
fail() {
  echo "$1" >> "$run/summary.txt"
  echo FAIL > "$run/result"
  echo "FAIL $label $test ($1)"
  exit 1
}
: > "$run/summary.txt"

# the test's own line, from the lists of dv/run_top.sh
line=$(awk -v name="$test" '$1 == name' dv/tests/top/tests.txt dv/tests/top/load.txt | head -1)
[ -n "$line" ] || fail "no test $test in dv/tests/top/tests.txt or load.txt"

# design files with the units' RTL replaced by their netlists
files=$run/files.f
defines=()
port_files=(rtl/top/bnc_top.sv _wrapper.sv)
grep -v '^#' rtl/bnc_top.f | grep . > "$files.rtl"
cp "$files.rtl" "$files"
rtl_modules=$(grep -ho '^module [A-Za-z0-9_]*' $(cat "$files.rtl") | awk '{print $2}')

# drops a module's RTL file; a hierarchical netlist must not bring a module
# that the RTL still defines
replace_rtl() {
  local name=$1 netlist=$2 source_file module
  source_file=$(rtl_file_of "$name")
  [ -n "$source_file" ] || fail "no RTL module $name"
  grep -vx "$source_file" "$files" > "$files.tmp"
  mv "$files.tmp" "$files"
  for module in $(grep -o '^module [^ (]*' "$netlist" | awk '{print $2}'); do
    if [ "$module" != "$name" ] && echo "$rtl_modules" | grep -qx "$module"; then
      fail "netlist of $name defines RTL module $module"
    fi
  done
}

parameterized=()
for unit in "${units[@]}"; do
  if grep -q "^${unit%%.*} " dv/netlist/parameters.txt; then
    parameterized+=("${unit%%.*}")
    continue
  fi
  netlist=$(netlist_of "$unit") || fail "no netlist of $unit in NETLIST_DIR"
  replace_rtl "$unit" "$netlist"
  grep -q "^module $unit(" "$netlist" || fail "netlist $netlist has no module $unit"
  echo "$unit $netlist $(stat -c %y "$netlist" | cut -d. -f1)" >> "$run/netlists.txt"

  # the black boxes of a shell replace their own RTL too
  black_box_files "$netlist" "$run" > "$run/boxes_$unit.txt" 2> "$run/boxes_$unit.log" \
    || fail "black boxes of $unit: $(cat "$run/boxes_$unit.log")"
  while read -r box box_netlist adapter; do
    replace_rtl "$box" "$box_netlist"
    echo "$box $box_netlist $(stat -c %y "$box_netlist" | cut -d. -f1)" >> "$run/netlists.txt"
    echo "$box_netlist" >> "$files"
    echo "$adapter" >> "$files"
    port_files+=("$netlist" "$adapter")
  done < "$run/boxes_$unit.txt"
  for define in $(awk -v unit="$unit" '$1 == unit {print $2}' dv/netlist/defines.txt); do
    defines+=("+define+$define")
    echo "define $define" >> "$run/summary.txt"
  done
  if grep -q "^$unit " dv/netlist/internal_signals.txt; then
    ${PYTHON:-python3} dv/netlist/wrapper.py "$unit" "$netlist" dv/netlist/internal_signals.txt "$run" \
      > "$run/wrapper_$unit.log" 2>&1 || fail "no wrapper for $unit, see $run/wrapper_$unit.log"
    echo "$run/${unit}_netlist.v" >> "$files"
    echo "$run/${unit}_wrapper.sv" >> "$files"
  else
    echo "$netlist" >> "$files"
  fi
done

# A unit that bnc_top sets a parameter on runs as a wrapper that picks by the
# parameter the netlist of each value named in the run. Every other value keeps
# the unit's RTL under another name, and the run's summary says so.
for unit in $(printf '%s\n' "${parameterized[@]}" | sort -u); do
  source_file=$(rtl_file_of "$unit")
  [ -n "$source_file" ] || fail "no RTL module $unit"
  grep -vx "$source_file" "$files" > "$files.tmp"
  mv "$files.tmp" "$files"
  for define in $(awk -v unit="$unit" '$1 == unit {print $2}' dv/netlist/defines.txt); do
    defines+=("+define+$define")
    echo "define $define" >> "$run/summary.txt"
  done
  parameter=$(awk -v unit="$unit" '$1 == unit {print $2; exit}' dv/netlist/parameters.txt)
  choices=()
  while read -r value name; do
    if printf '%s\n' "${units[@]}" | grep -qx "$name"; then
      netlist=$(netlist_of "$name") || fail "no netlist $name of $unit in NETLIST_DIR"
      grep -q "^module $unit(" "$netlist" || fail "netlist $netlist has no module $unit"
      # only the top module is renamed, so a second netlist of a unit must be flat
      [ "$(grep -c '^module ' "$netlist")" = 1 ] || fail "netlist $netlist is not flat"
      echo "$name $netlist $(stat -c %y "$netlist" | cut -d. -f1)" >> "$run/netlists.txt"
      choices+=("$value=$netlist")
    else
      echo "rtl $unit $parameter $value" >> "$run/summary.txt"
      choices+=("$value=rtl")
    fi
  done < <(awk -v unit="$unit" '$1 == unit {print $3, $4}' dv/netlist/parameters.txt)
  ${PYTHON:-python3} dv/netlist/parameter_wrapper.py "$unit" "$parameter" "$source_file" "$run" "${choices[@]}" \
    > "$run/wrapper_$unit.log" 2>&1 || fail "no wrapper for $unit, see $run/wrapper_$unit.log"
  cat "$run/${unit}_files.f" >> "$files"
done
sed "s|^\([^/]\)|$root/\1|" "$files" > "$files.tmp"
mv "$files.tmp" "$files"
sed "s|^|$root/|" syn/models.f >> "$files"
sed "s|^|$root/|" dv/tb/tb.f >> "$files"
cell_models verilator >> "$files" || fail "ASAP7 cell models not found"

# The build keeps the warnings of the lint group, so that a port of a netlist
# whose width differs from its connection in bnc_top, or a black box's from its
# instance in the shell, is seen and fails the run.
start=$SECONDS
rm -rf "$obj"
mkdir -p "$obj"
verilator --binary --timing --assert -Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-style \
  -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -j "${JOBS:-2}" --output-groups 0 -MAKEFLAGS "OPT_FAST=${TOP_CXX_OPT:--Os}" \
  "${defines[@]}" -f "$files" --top-module tb_top -Mdir "$obj" -o tb_top > "$run/build.log" 2>&1
build_status=$?
echo "build $((SECONDS - start)) s" >> "$run/summary.txt"
[ $build_status -eq 0 ] && [ -x "$obj/tb_top" ] || fail "build failed, see $run/build.log"
if grep -E '^%(Warning|Error)-(WIDTH[A-Z]*|PINMISSING|PINNOTFOUND|PINCONNECTEMPTY)' "$run/build.log" \
    | grep -F "${port_files[@]/#/-e}" > "$run/port_warnings.txt"; then
  fail "port width or name mismatch at bnc_top or a black box, see $run/port_warnings.txt"
fi

# dv/run_top.sh runs the test unchanged in a folder whose build/top/obj is this build
ln -sfn "$root/dv" "$run/dv"
ln -sfn "$root/rtl" "$run/rtl"
start=$SECONDS
(cd "$run" && COVERAGE=0 dv/run_top.sh $line) > "$run/run_top.log" 2>&1
echo "run $((SECONDS - start)) s" >> "$run/summary.txt"
result=$(cat "$run/build/top/$test/result" 2> /dev/null)
[ "$result" = PASS ] || fail "test $test failed, see $run/build/top/$test/run.log"
echo PASS > "$run/result"
echo "PASS $label $test"
