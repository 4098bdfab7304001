#!/bin/bash
# prove surviving mutants equivalent to the product with eqy, or from reset with a miter: dv/mutants/equiv.sh [id ...]
# with no ids, every row of dv/mutants/equivalent.txt is proved again
set -uo pipefail
table=dv/mutants/mutants.tsv
setup=dv/mutants/equiv.tsv
listed=dv/mutants/equivalent.txt
root=$PWD
work=$root/build/mutants/equiv
jobs=${JOBS:-2}
ids="$*"
if [ -z "$ids" ]; then
  ids=$(grep -v '^#' "$listed" | cut -d' ' -f1)
fi
mkdir -p "$work"

# A row whose top is a miter in dv/mutants is proved from reset by k-induction,
# once per parameter setting in its options, and the miter's testbench then
# runs the same properties in Verilator from random initial state.
prove_from_reset() {
  local id=$1 top=$2 dir=$3 source=$4 module setting run sources failed=0
  shift 4
  module=$(basename "$source" .sv)
  sed "s/^module $module\b/module ${module}_mutant/" "$source" > "$dir/${module}_mutant.sv"
  for setting in "$@"; do
    run=$dir/${setting/=/_}
    mkdir -p "$run"
    sources="-f $dir/gold.f $dir/${module}_mutant.sv $root/dv/mutants/$top.sv"

    # the RAM line reads what it wrote DEPTH cycles before, so the induction must span more
    cat > "$run/$top.sby" << EOF
[options]
mode prove
depth 72

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G $setting --top $top $sources
prep -top $top
memory_map
opt -fast
EOF
    (cd "$run" && timeout "${EQY_TIMEOUT:-3600}" sby -f "$top.sby" > sby.log 2>&1)
    if ! grep -q 'DONE (PASS' "$run/sby.log"; then
      echo "$id NOT_PROVED ($setting, see $run/sby.log)"
      failed=1
      continue
    fi

    # simulation
    if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
        -G"$setting" $sources "$root/dv/mutants/tb_${top#bnc_}.sv" --top-module "tb_${top#bnc_}" \
        -Mdir "$run/sim" -o tb > "$run/sim.log" 2>&1; then
      echo "$id NOT_SIMULATED ($setting, see $run/sim.log)"
      failed=1
      continue
    fi
    for seed in 1 2 3; do
      if ! "$run/sim/tb" +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 > "$run/sim_$seed.log" 2>&1 ||
          ! grep -q '^TEST PASSED' "$run/sim_$seed.log"; then
        echo "$id SIMULATION_FAILED ($setting, seed $seed, see $run/sim_$seed.log)"
        failed=1
      fi
    done
  done
  [ "$failed" -eq 0 ] && echo "$id PROVED (from reset at $*)"
  return $failed
}

status=0
for id in $ids; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  top=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$setup")
  options=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$setup")
  if [ -z "$row" ] || [ -z "$top" ]; then
    echo "$id NO_SETUP"
    status=1
    continue
  fi
  IFS=$'\t' read -r _ file line _ old new _ <<< "$row"
  dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/gate"

  # the mutant as run.sh applies it, found again by its text if the line moved
  current=$(sed -n "${line}p" "$dir/gate/${file#rtl/}" | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    matches=$(OLD="$old" awk '{ text = $0; sub(/^[[:space:]]+/, "", text) } text == ENVIRON["OLD"] { print NR }' \
      "$dir/gate/${file#rtl/}")
    if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
      echo "$id LINE_GONE"
      status=1
      continue
    fi
    line=$matches
  fi
  indent=$(sed -n "${line}p" "$dir/gate/${file#rtl/}" | sed 's/[^[:space:]].*//')
  NEW="$indent$new" LINE=$line awk 'NR == ENVIRON["LINE"] { print ENVIRON["NEW"]; next } { print }' \
    "$dir/gate/${file#rtl/}" > "$dir/mutant.sv" && mv "$dir/mutant.sv" "$dir/gate/${file#rtl/}"

  sed "s|^rtl/|$root/rtl/|" "$root/rtl/bnc_top.f" > "$dir/gold.f"
  sed "s|^rtl/|$dir/gate/|" "$root/rtl/bnc_top.f" > "$dir/gate.f"

  if [ -f "$root/dv/mutants/$top.sv" ]; then
    prove_from_reset "$id" "$top" "$dir" "$dir/gate/${file#rtl/}" $options || status=1
    continue
  fi

  # every net joined into the partition of its driver keeps the partition count near one per register
  # a partition left unknown by a strategy goes on to the next
  cat > "$dir/$id.eqy" << EOF
[gold]
read_slang --ignore-assertions --top $top $options -f $dir/gold.f
prep -top $top

[gate]
read_slang --ignore-assertions --top $top $options -f $dir/gate.f
prep -top $top

[collect *]
join *

[strategy bitwuzla]
use sby
engine smtbmc bitwuzla
depth 2
timeout 300

[strategy pdr]
use sby
engine abc pdr
timeout 900
EOF

  (cd "$dir" && timeout "${EQY_TIMEOUT:-3600}" eqy -f -j "$jobs" "$id.eqy" > eqy.log 2>&1)
  result=$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' "$dir/eqy.log" | tail -n 1)
  partitions=$(grep -c "Proved equivalence of partition" "$dir/eqy.log")
  if [ "$result" = PASS ]; then
    echo "$id PROVED ($partitions partitions)"
  else
    echo "$id NOT_PROVED (${result:-no result}, $partitions partitions proved, see $dir/eqy.log)"
    status=1
  fi
done
exit $status
