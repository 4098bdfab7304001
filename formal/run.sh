#!/bin/bash
# scheduler proofs, then the same properties in Verilator: formal/run.sh [ci | task ...]
set -u
out=build/formal
mkdir -p "$out"

# task, proof file
proofs="drr_prove:bnc_drr dispatch_prove:bnc_dispatch watchdog_prove:bnc_job_table
completion_prove:bnc_job_account unique_prove:bnc_completion queue_prove:bnc_pass_queue
owner_prove:bnc_codeword_owner owner_bmc:bnc_codeword_owner owner_cover:bnc_codeword_owner
watchdog_long_prove:bnc_job_table drr_cover:bnc_drr dispatch_cover:bnc_dispatch
completion_cover:bnc_job_account unique_cover:bnc_completion queue_cover:bnc_pass_queue
bmc:bnc_scheduler bmc_one:bnc_scheduler cover:bnc_scheduler
cover_pass:bnc_scheduler cover_one:bnc_scheduler progress:bnc_scheduler"
ci_tasks="drr_prove dispatch_prove watchdog_prove completion_prove unique_prove queue_prove owner_bmc owner_prove"
full_tasks="bmc bmc_one cover cover_pass $ci_tasks watchdog_long_prove drr_cover dispatch_cover
completion_cover unique_cover queue_cover owner_cover"

case "${1:-}" in
  ci)
    tasks=$ci_tasks limit=${FORMAL_LIMIT:-300} progress_seeds=20 unique_seeds=20 scheduler_seeds=10
    ;;
  "")
    tasks=$full_tasks limit=${FORMAL_LIMIT:-600} progress_seeds=50 unique_seeds=50 scheduler_seeds=50
    ;;
  *)
    tasks=$* limit=${FORMAL_LIMIT:-600} progress_seeds=0 unique_seeds=0 scheduler_seeds=0
    ;;
esac
# the scheduler-wide tasks and the ownership tasks read and prepare the whole scheduler, so they get
# limits of their own
scheduler_limit=${SCHEDULER_LIMIT:-1800}
owner_limit=${OWNER_LIMIT:-600}
status=0

run_task() {
  local task=$1 file=$2 limit=$3 start=$SECONDS
  timeout -k 10 "$limit" sby -f -d "$out/$task" "formal/$file.sby" "$task" > "$out/$task.log" 2>&1
  echo $? > "$out/$task.rc"
  echo $((SECONDS - start)) > "$out/$task.time"
}
export -f run_task
export out

# two tasks at a time, each stopped at the limit
jobs=""
for task in $tasks; do
  file=$(printf '%s\n' $proofs | grep "^$task:" | cut -d: -f2)
  rm -f "$out/$task.rc"
  if [ -z "$file" ]; then
    echo "FAIL $task (no such task)"
    status=1
  else
    task_limit=$limit
    if [ -z "${FORMAL_LIMIT:-}" ]; then
      case "$file" in
        bnc_scheduler) task_limit=$scheduler_limit ;;
        bnc_codeword_owner) task_limit=$owner_limit ;;
      esac
    fi
    jobs="$jobs $task $file $task_limit"
  fi
done
printf '%s\n' $jobs | xargs -r -P 2 -n 3 bash -c 'run_task "$@"' _

for task in $tasks; do
  [ -f "$out/$task.rc" ] || continue
  rc=$(cat "$out/$task.rc")
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    result=TIMEOUT
  elif grep -q 'DONE (PASS' "$out/$task.log"; then
    result=PASS
  else
    result=FAIL
  fi
  [ "$result" = PASS ] || status=1
  echo "$result $task ($(cat "$out/$task.time") s)"
done

# build one simulation and run its seeds: name, seeds, top, sources
simulate() {
  local name=$1 seeds=$2 top=$3 failed=0
  shift 3
  [ "$seeds" -gt 0 ] || return 0
  if ! timeout -k 10 "$limit" verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -j "${VERILATOR_JOBS:-2}" "$@" --top-module "$top" -Mdir "$out/$name" -o "$top" \
      > "$out/$name.log" 2>&1; then
    echo "FAIL $name (build)"
    status=1
    return 1
  fi
  for seed in $(seq 1 "$seeds"); do
    if ! timeout 60 "$out/$name/$top" +seed="$seed" > "$out/${name}_$seed.log" 2>&1 ||
        ! grep -q '^TEST PASSED' "$out/${name}_$seed.log"; then
      failed=$((failed + 1))
    fi
  done
  if [ "$failed" -ne 0 ]; then
    echo "FAIL $name ($failed of $seeds seeds)"
    status=1
    return 1
  fi
}

# random stimulus within the progress harnesses' environments
if simulate progress_sim "$progress_seeds" tb_progress_fv \
    rtl/pkg/bnc_pkg.sv rtl/control/bnc_control_pkg.sv rtl/lib/bnc_ram_1r1w.sv rtl/lib/bnc_fifo.sv \
    rtl/control/bnc_drr.sv rtl/control/bnc_edf_select.sv rtl/control/bnc_dispatch.sv \
    rtl/control/bnc_job_table.sv rtl/control/bnc_job_account.sv formal/bnc_drr_fv.sv \
    formal/bnc_dispatch_fv.sv formal/bnc_job_table_fv.sv formal/bnc_job_account_fv.sv \
    formal/tb_progress_fv.sv && [ "$progress_seeds" -gt 0 ]; then
  echo "PASS progress_sim ($progress_seeds seeds)"
fi

# random stimulus within the completion and pass-queue harnesses' environments
if simulate unique_sim "$unique_seeds" tb_unique_fv \
    rtl/pkg/bnc_pkg.sv rtl/control/bnc_control_pkg.sv rtl/lib/bnc_ram_1r1w.sv rtl/lib/bnc_fifo.sv \
    rtl/control/bnc_edf_select.sv rtl/control/bnc_dispatch.sv rtl/control/bnc_job_table.sv \
    rtl/control/bnc_job_account.sv formal/bnc_completion_fv.sv formal/bnc_pass_queue_fv.sv \
    formal/tb_unique_fv.sv && [ "$unique_seeds" -gt 0 ]; then
  echo "PASS unique_sim ($unique_seeds seeds)"
fi

# random stimulus within the scheduler wrapper's assumptions, more frames than the proof
if simulate scheduler_sim "$scheduler_seeds" tb_scheduler_fv \
    rtl/pkg/bnc_pkg.sv rtl/lib/bnc_ram_1r1w.sv rtl/lib/bnc_fifo.sv rtl/lib/bnc_reset_stage.sv \
    rtl/control/bnc_control_pkg.sv \
    rtl/control/bnc_frame_table.sv rtl/control/bnc_edf_select.sv rtl/control/bnc_drr.sv \
    rtl/control/bnc_cw_table.sv rtl/control/bnc_pass_select.sv rtl/control/bnc_pass_control.sv \
    rtl/control/bnc_dispatch.sv rtl/control/bnc_job_table.sv rtl/control/bnc_job_account.sv \
    rtl/control/bnc_scheduler.sv formal/bnc_codeword_owner_sva.sv formal/bnc_scheduler_fv.sv \
    formal/tb_scheduler_fv.sv &&
    [ "$scheduler_seeds" -gt 0 ]; then
  # the seeds together must grant extra passes, or the pass properties were never exercised
  extra=$(cat "$out"/scheduler_sim_*.log | awk '/^extra passes/ { total += $3 } END { print total + 0 }')
  if [ "$extra" -eq 0 ]; then
    status=1
    echo "FAIL scheduler_sim (no extra pass granted in $scheduler_seeds seeds)"
  else
    echo "PASS scheduler_sim ($scheduler_seeds seeds, $extra extra passes)"
  fi
fi
exit $status
