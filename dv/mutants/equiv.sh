#!/bin/bash
# prove surviving mutants equivalent to the product with eqy: dv/mutants/equiv.sh [id ...]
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
