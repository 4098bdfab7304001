#!/bin/bash
# run every unit testbench, the model self-tests and the top-level tests
set -u
python=${PYTHON:-python3}
jobs=${JOBS:-$(nproc)}
known=dv/known_failures.txt
mkdir -p build

top_tests=()
if [ -f dv/tests/top/tests.txt ]; then
  while read -r name rest; do
    case "$name" in '' | '#'*) continue ;; esac
    top_tests+=("$name")
  done < dv/tests/top/tests.txt
fi

# one pool slot per core, each job waiting for free memory
slots=$jobs
source "$(dirname "$0")/memory_wait.sh"
export VERILATOR_JOBS=${VERILATOR_JOBS:-1}

# The shared top-level build is the longest single step, so it starts at once
# with every core, and the model self-tests run beside it.
if [ ${#top_tests[@]} -gt 0 ]; then
  dv/run_top.sh --build &
fi
rm -f build/model_tests.result
if [ -d dv/model/tests ]; then
  (
    timer=()
    [ -x /usr/bin/time ] && timer=(/usr/bin/time -a -o build/steps.log -f "pytest model %e %U %S %M")
    if "${timer[@]}" $python -m pytest -q --durations=25 dv/model/tests > build/model_tests.log 2>&1; then
      echo PASS > build/model_tests.result
    else
      echo FAIL > build/model_tests.result
    fi
  ) &
fi

# The pool takes the longest jobs first (by their CPU time in CI), so the last
# ones to finish are short. The top-level tests follow the unit tests, which
# keep the pool busy while the top-level build runs.
long_units="scheduler front_ingress host front_chest_noise front_chest_spread lib_recip front_chest_spread_n64 front_chest"
long_tops="top_slot_reuse top_quota_admission top_frames_full_ring top_frames_full_repeat top_frames_full top_slot_reuse_short top_harq_rv top_harq_retx top_err_overflow top_fair_short"
run_one() {
  wait_for_memory
  if [ "$1" = unit ]; then
    dv/run_unit.sh "$2" "${SEED:-1}"
  else
    shift
    dv/run_top.sh "$@"
  fi
}
export -f run_one
{
  for name in $long_units; do
    if printf '%s\n' "$@" | grep -qx "$name"; then
      echo "unit $name"
    fi
  done
  for name in "$@"; do
    grep -qw -- "$name" <<< "$long_units" || echo "unit $name"
  done
  if [ ${#top_tests[@]} -gt 0 ]; then
    grep -v -e '^#' -e '^[[:space:]]*$' dv/tests/top/tests.txt > build/top_tests.txt
    for name in $long_tops; do
      grep "^$name " build/top_tests.txt | sed 's/^/top /'
    done
    for name in "${top_tests[@]}"; do
      grep -qw -- "$name" <<< "$long_tops" || grep "^$name " build/top_tests.txt | sed 's/^/top /'
    done
  fi
} | OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 xargs -P "$slots" -L 1 bash -c 'run_one "$@"' _
wait

results=()
for name in "$@" "${top_tests[@]}"; do
  results+=("$name $(cat build/unit/$name/result 2>/dev/null || echo FAIL)")
done

# With COVERAGE=1 every test leaves its coverage file, and make coverage reports
# from the list of this run, so a file of an earlier run is never counted.
rm -f build/coverage/tests.txt
if [ "${COVERAGE:-0}" != 0 ]; then
  mkdir -p build/coverage
  for name in "$@"; do
    echo "$name $(cat build/unit/$name/result 2>/dev/null || echo FAIL) build/unit/$name/coverage.dat"
  done > build/coverage/tests.txt
  for name in "${top_tests[@]}"; do
    echo "$name $(cat build/unit/$name/result 2>/dev/null || echo FAIL) build/top/$name/coverage.dat"
  done >> build/coverage/tests.txt
fi

if [ -d dv/model/tests ]; then
  results+=("model_selftest $(cat build/model_tests.result 2>/dev/null || echo FAIL)")
  tail -3 build/model_tests.log
fi

passed=0
failed=0
known_failed=0
unexpected=0
for line in "${results[@]}"; do
  name=${line% *}
  status=${line##* }
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if [ -f "$known" ] && grep -q "^$name\b" "$known"; then
      known_failed=$((known_failed + 1))
      echo "known failure: $name"
    else
      unexpected=$((unexpected + 1))
      echo "FAILED: $name (logs in build/unit/$name/)"
    fi
  fi
done

echo "known failures that ran and failed: $known_failed (each listed with its reason in $known)"
echo "$passed passed, $unexpected failed"
[ "$unexpected" -eq 0 ]
