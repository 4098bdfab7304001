#!/bin/bash
# run one top-level test on a copy of the tree with a deliberate test bug planted in its RTL
# dv/tests/top/planted.sh <fault> <test name>, with the test as listed in dv/tests/top/tests.txt
# faults:
#   abort_late  the scheduler takes each host abort two cycles late, so a publish report in the stop
#               cycle or the cycle after it still flips the version
set -euo pipefail
fault=$1
test=$2
root=$PWD
copy=$root/build/planted/$fault
line=$(grep -E "^$test " dv/tests/top/tests.txt) || { echo "no test $test in tests.txt"; exit 1; }

rm -rf "$copy"
mkdir -p "$copy"
cp -r rtl dv "$copy/"
python=${PYTHON:-python3}

case $fault in
  abort_late)
    FAULT_FILE=$copy/rtl/top/bnc_top.sv $python - << 'EOF'
import os
import re

path = os.environ["FAULT_FILE"]
text = open(path).read()
instance = re.search(r"bnc_scheduler\s+u_scheduler\s*\(.*?\n\s*\);", text, re.S)
block = instance.group(0)
nets = {}
for port in ("i_abort_valid", "i_abort_tag"):
    pattern = re.compile(r"\." + port + r"\s*\(\s*([\w.]+)\s*\)")
    found = pattern.findall(block)
    if len(found) != 1:
        raise SystemExit(f"port {port} connected {len(found)} times in u_scheduler")
    nets[port] = found[0]
    block = pattern.sub(f".{port}(planted_{port}[1])", block)
text = text[:instance.start()] + block + text[instance.end():]
header = re.search(r"module bnc_top\b.*?\n\);\n", text, re.S)
declarations = ("\n  logic [1:0] planted_i_abort_valid;\n"
                "  logic [1:0][15:0] planted_i_abort_tag;\n")
text = text[:header.end()] + declarations + text[header.end():]
body = ("\n  always_ff @(posedge i_clk) begin\n"
        "    if (!i_rst_n) planted_i_abort_valid <= '0;\n"
        f"    else planted_i_abort_valid <= {{planted_i_abort_valid[0], {nets['i_abort_valid']}}};\n"
        f"    planted_i_abort_tag <= {{planted_i_abort_tag[0], {nets['i_abort_tag']}}};\n"
        "  end\n\n")
end = text.rindex("endmodule")
text = text[:end] + body + text[end:]
open(path, "w").write(text)
EOF
    ;;
  *)
    echo "unknown fault $fault"
    exit 1
    ;;
esac

cd "$copy"
# shellcheck disable=SC2086
dv/run_top.sh $line || true
result=$(cat "build/top/$test/result" 2> /dev/null || echo FAIL)
if [ "$result" = PASS ]; then
  echo "MISSED $fault by $test"
  exit 1
fi
# a build that fails, a generator that fails or a time-out catches nothing
logs=()
for log in run.log check.log; do
  [ -f "build/top/$test/$log" ] && logs+=("build/top/$test/$log")
done
if [ ${#logs[@]} -eq 0 ] || ! grep -h -m 3 -e "Assertion failed" -e "CHECK FAILED" "${logs[@]}"; then
  echo "NO_RUN $fault by $test: $(head -c 200 "build/top/$test/run.log" 2> /dev/null)"
  exit 1
fi
echo "CAUGHT $fault by $test"
