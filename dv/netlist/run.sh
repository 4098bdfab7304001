#!/bin/bash
# make netlist: the runs of dv/netlist/top_runs.txt, then the start from X of
# every unit in NETLIST_UNITS (all units of dv/netlist/control_outputs.txt)
set -u
known=dv/known_failures.txt
if [ -z "${NETLIST_DIR:-}" ]; then
  echo "NETLIST_DIR must name the folders that hold the netlists"
  exit 1
fi
# with the netlists of dv/netlist/parameters.txt that are not a unit's own
units=${NETLIST_UNITS:-$(grep -v '^#' dv/netlist/control_outputs.txt | awk 'NF {print $1}' | uniq)
  $(grep -v '^#' dv/netlist/parameters.txt | awk 'NF && $4 != $1 {print $4}')}
mkdir -p build/netlist
summary=build/netlist/summary.txt
: > "$summary"

while read -r name test list; do
  case "$name" in '' | '#'*) continue ;; esac
  dv/netlist/run_top.sh "$name" "$test" $list
  echo "$(cat build/netlist/top/$name/result 2> /dev/null || echo FAIL) $name $test $list" \
    "($(tr '\n' ' ' < build/netlist/top/$name/summary.txt))" >> "$summary"
done < dv/netlist/top_runs.txt

dv/netlist/reset_x.sh $units
for unit in $units; do
  echo "$(cat build/netlist/reset_x/$unit/result 2> /dev/null || echo FAIL) reset_x_$unit" \
    "($(grep -m1 -E '^no netlist|^FAIL' build/netlist/reset_x/$unit/run.log 2> /dev/null))" >> "$summary"
done

# a failure listed in dv/known_failures.txt is reported and does not fail the
# target, unless its netlist was missing
status=0
while read -r result name rest; do
  if [ "$result" = FAIL ]; then
    if grep -q "^$name\b" "$known" && ! echo "$rest" | grep -q "no netlist"; then
      echo "known failure: $name"
    else
      status=1
    fi
  fi
done < "$summary"
cat "$summary"
exit $status
