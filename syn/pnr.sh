#!/bin/bash
# make pnr: the OpenROAD flow's layout of units of bnc_top from syn/config.mk and syn/asap7.sdc, then the checks
set -eu -o pipefail
work=${PNR_WORK:-/tmp/bnc_pnr}
units=${PNR_UNITS:-"bnc_dma bnc_symbol_store"}
cores=${PNR_CORES:-2}
# a stage of the flow to stop after (cts, for example), so that a unit can be
# timed after clock tree synthesis when routing does not fit the time or memory
target=${PNR_TARGET:-finish}
python=${PYTHON:-python3}

# the flow writes thousands of files, so it runs on a copy outside the repository
mkdir -p "$work"
rm -rf "$work/src"
mkdir -p "$work/src"
cp -r rtl syn "$work/src/"

for unit in $units; do
  design=${unit%%.*}
  flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$work/src/syn/config.mk" BNC_ROOT="$work/src"
    WORK_HOME="$work" DESIGN_NAME="$design" FLOW_VARIANT="$unit" NUM_CORES="$cores")
  rm -rf "$work"/{logs,objects,reports,results}/asap7/bancroft/$unit
  if ! /usr/bin/time -v -o "$work/$unit.time" nice -n 10 "${flow[@]}" "$target" > "$work/$unit.flow.log" 2>&1; then
    echo "FAIL layout $unit (see $work/$unit.flow.log)"
  fi

  # a run that stopped after clock tree synthesis is still timed there
  results=$work/results/asap7/bancroft/$unit
  for stage in cts final; do
    database=$results/4_cts.odb
    if [ $stage = final ]; then
      database=$results/6_final.odb
    fi
    if [ ! -f "$database" ]; then
      echo "FAIL timing $unit $stage (no $database)"
      continue
    fi
    BNC_STAGE=$stage nice -n 10 "${flow[@]}" run RUN_SCRIPT="$work/src/syn/sta_layout.tcl" \
      RUN_LOG_NAME_STEM=sta_$stage > "$work/$unit.sta_$stage.log" 2>&1 ||
      echo "FAIL timing $unit $stage (see $work/$unit.sta_$stage.log)"
  done
  echo "done $unit"
done

$python syn/pnr_check.py "$work" $units | tee "$work/report.txt"
