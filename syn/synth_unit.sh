#!/bin/bash
# syn/synth_unit.sh <top> <file list> [param=value ...]: synthesis at the slow corner and timing
# in OpenROAD, results in $SYN_OUT/<top> (build/syn by default), for example
#   syn/synth_unit.sh bnc_cordic syn/weights.f VECTORING=1 PREROTATE=1 COMPENSATE=1
set -eu
top=$1
filelist=$2
shift 2
out=${SYN_OUT:-build/syn}/$top
libdir=${SYN_OUT:-build/syn}/lib
mkdir -p "$out" "$libdir"

for group in AO INVBUF OA SIMPLE SEQ; do
  src=$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib* | head -1)
  dst=$libdir/${group}_RVT_SS.lib
  [ -f "$dst" ] || { case $src in *.gz) zcat "$src" > "$dst" ;; *) cp "$src" "$dst" ;; esac; }
done

export TOP=$top FILELIST=$filelist OUT=$out PARAMS="$*"
export LIBERTY="$(ls $libdir/*.lib | tr '\n' ' ')"
yosys -q -l "$out/yosys.log" -c syn/synth_unit.tcl
openroad -no_init -exit syn/sta_unit.tcl > "$out/sta.log" 2>&1
grep -E "^(synthesized|after|worst slack|tns)" "$out/sta.log"
grep -m1 "Chip area" "$out/$top.stat"
