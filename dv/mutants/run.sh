#!/bin/bash
# apply each mutant of dv/mutants/mutants.tsv whose test is enabled to a copy and run that test
# dv/mutants/run.sh [id ...] runs only the rows named
set -uo pipefail
table=dv/mutants/mutants.tsv
enabled=dv/mutants/enabled.txt
waivers=dv/mutants/waivers.txt
known=dv/mutants/known_survivors.txt
equivalent=dv/mutants/equivalent.txt
root=$PWD
work=$root/build/mutants
jobs=${JOBS:-$(nproc)}
only="$*"
mkdir -p "$work"

if [ ! -f "$table" ]; then
  echo "no mutant table: $table"
  exit 1
fi

run_one() {
  wait_for_memory
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/formal" "$copy/"
  # a line that moved is found again by its text, when the text is unique in the file
  local current matches
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    matches=$(OLD="$old" awk '{ text = $0; sub(/^[[:space:]]+/, "", text) } text == ENVIRON["OLD"] { print NR }' "$copy/$file")
    if [ "$(echo "$matches" | grep -c .)" -ne 1 ]; then
      echo "$id LINE_GONE"
      return
    fi
    line=$matches
  fi
  local indent
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^[:space:]].*//')
  NEW="$indent$new" LINE=$line awk 'NR == ENVIRON["LINE"] { print ENVIRON["NEW"]; next } { print }' \
    "$copy/$file" > "$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"
  local timer=()
  [ -x /usr/bin/time ] && timer=(/usr/bin/time -a -o "$root/build/steps.log" -f "mutant $id $test %e %U %S %M")

  # the inputs of the unit's own run are reused while no generator or model source is newer
  local inputs=$root/build/unit/$test
  if [ ! -f "$inputs/gen.files" ] || [ -n "$(find "$root/dv" -name '*.py' -newer "$inputs/gen.files" | head -1)" ]; then
    inputs=
  fi
  (cd "$copy" && UNIT_GEN_FROM=$inputs "${timer[@]}" dv/run_unit.sh "$test" 1 > /dev/null 2>&1)
  if [ -f "$copy/build/unit/$test/build.log" ] && grep -q "build failed" "$copy/build/unit/$test/build.log"; then
    echo "$id NO_BUILD"
  elif [ "$(cat "$copy/build/unit/$test/result" 2>/dev/null)" = TIMEOUT ]; then
    echo "$id TIMEOUT"
  elif [ "$(cat "$copy/build/unit/$test/result" 2>/dev/null)" = PASS ]; then
    echo "$id SURVIVED"
  else
    echo "$id KILLED"
  fi
}
export -f run_one
export work root

# one slot per core, each job waiting for free memory, and one compiler per build
slots=$jobs
source "$root/dv/memory_wait.sh"
export VERILATOR_JOBS=${VERILATOR_JOBS:-1}

# rows whose test takes longest go first
long_tests="scheduler front_ingress"
tail -n +2 "$table" | while IFS=$'\t' read -r id file line kind old new test; do
  rank=9
  if grep -qw -- "$test" <<< "$long_tests"; then
    rank=0
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$rank" "$id" "$file" "$line" "$kind" "$old" "$new" "$test"
done | sort -s -t$'\t' -k1,1n | cut -f2- | while IFS=$'\t' read -r id file line kind old new test; do
  if [ -n "$only" ] && ! grep -qw -- "$id" <<< "$only"; then
    continue
  fi
  if grep -qx "$test" "$enabled" 2>/dev/null; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  fi
done | xargs -0 -r -n 6 -P "$slots" bash -c 'run_one "$@"' _ | sort > "$work/results.txt"

cat "$work/results.txt"
total=$(wc -l < "$work/results.txt")
killed=$(grep -c ' KILLED$' "$work/results.txt")
survivors=$(grep ' SURVIVED$' "$work/results.txt" | cut -d' ' -f1)
unwaived=0
for id in $survivors; do
  if grep -q "^$id " "$waivers" 2>/dev/null; then
    echo "waived survivor: $(grep "^$id " "$waivers")"
  elif grep -q "^$id " "$equivalent" 2>/dev/null; then
    echo "equivalent survivor: $(grep "^$id " "$equivalent")"
  elif grep -q "^$id " "$known" 2>/dev/null; then
    echo "known survivor: $(grep "^$id " "$known")"
  else
    echo "SURVIVED: $id"
    unwaived=$((unwaived + 1))
  fi
done
echo "mutants run: $total, killed: $killed, survivors: $(echo $survivors | wc -w), of which unlisted: $unwaived"
[ "$total" -gt 0 ] && [ "$unwaived" -eq 0 ] && ! grep -q -e ' NO_BUILD$' -e ' LINE_GONE$' -e ' TIMEOUT$' "$work/results.txt"
