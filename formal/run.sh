#!/bin/bash
# scheduler proofs, then the same properties in Verilator: formal/run.sh [task ...]
set -u
out=build/formal
tasks=${*:-bmc bmc_one cover cover_pass}
status=0
mkdir -p "$out"

# two tasks at a time, each stopped at 600 seconds
printf '%s\n' $tasks | xargs -P 2 -I {} sh -c \
  'timeout 600 sby -f -d "$1/{}" formal/bnc_scheduler.sby {} > "$1/{}.log" 2>&1' sh "$out"
for task in $tasks; do
  grep -q 'DONE (PASS' "$out/$task.log" || status=1
  result=$(grep -o 'DONE ([A-Z]*' "$out/$task.log" | tail -1 | cut -c7-)
  echo "${result:-TIMEOUT} $task"
done

# random stimulus within the proof's assumptions, more frames than the proof
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "${VERILATOR_JOBS:-2}" \
    rtl/pkg/bnc_pkg.sv rtl/lib/bnc_ram_1r1w.sv rtl/lib/bnc_fifo.sv rtl/control/bnc_control_pkg.sv \
    rtl/control/bnc_frame_table.sv rtl/control/bnc_edf_select.sv rtl/control/bnc_drr.sv \
    rtl/control/bnc_cw_table.sv rtl/control/bnc_pass_select.sv rtl/control/bnc_pass_control.sv \
    rtl/control/bnc_dispatch.sv rtl/control/bnc_job_table.sv rtl/control/bnc_job_account.sv \
    rtl/control/bnc_scheduler.sv formal/bnc_scheduler_fv.sv formal/tb_scheduler_fv.sv \
    --top-module tb_scheduler_fv -Mdir "$out/sim" -o tb_scheduler_fv > "$out/sim.log" 2>&1; then
  echo "FAIL sim build"
  exit 1
fi
failed=0
for seed in $(seq 1 50); do
  if ! "$out/sim/tb_scheduler_fv" +seed="$seed" > "$out/sim_$seed.log" 2>&1 ||
      ! grep -q '^TEST PASSED' "$out/sim_$seed.log"; then
    failed=$((failed + 1))
  fi
done
# the seeds together must grant extra passes, or the pass properties were never exercised
extra=$(cat "$out"/sim_*.log | awk '/^extra passes/ { total += $3 } END { print total + 0 }')
if [ "$failed" -ne 0 ]; then
  status=1
  echo "FAIL sim ($failed of 50 seeds)"
elif [ "$extra" -eq 0 ]; then
  status=1
  echo "FAIL sim (no extra pass granted in 50 seeds)"
else
  echo "PASS sim (50 seeds, $extra extra passes)"
fi
exit $status
