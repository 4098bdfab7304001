#!/bin/bash
# build and run one unit testbench: dv/run_unit.sh <name> [seed]
set -u
name=$1
seed=${2:-1}
dir=dv/unit/$name
out=build/unit/$name
python=${PYTHON:-python3}
mkdir -p "$out"
rm -f "$out/result"

status=FAIL
if [ -f "$dir/gen.py" ] && ! $python "$dir/gen.py" "$out" > "$out/gen.log" 2>&1; then
  echo "gen.py failed" >> "$out/gen.log"
elif ! verilator --binary --timing --assert -Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-lint -Wno-style -j ${VERILATOR_JOBS:-2} \
    -f "$dir/tb.f" --top-module "tb_$name" -Mdir "$out/obj" -o "tb_$name" \
    > "$out/build.log" 2>&1; then
  echo "build failed" >> "$out/build.log"
elif ! (timeout 1800 "$out/obj/tb_$name" +outdir="$out" +verilator+seed+"$seed" \
    +seed="$seed" > "$out/run.log" 2>&1); then
  :
elif grep -q '^TEST PASSED' "$out/run.log"; then
  status=PASS
fi

echo "$status" > "$out/result"
echo "$status $name"
