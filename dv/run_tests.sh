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

# The shared top-level build is the longest single step, so it starts at once
# beside the unit tests, and the model self-tests run beside both.
if [ ${#top_tests[@]} -gt 0 ]; then
  dv/run_top.sh --build &
fi
rm -f build/model_tests.result
if [ -d dv/model/tests ]; then
  (
    if /usr/bin/time -a -o build/steps.log -f "pytest model %e %U %S" \
        $python -m pytest -q --durations=25 dv/model/tests > build/model_tests.log 2>&1; then
      echo PASS > build/model_tests.result
    else
      echo FAIL > build/model_tests.result
    fi
  ) &
fi

# one pool takes the unit tests and then the top-level tests, which wait for their build
run_one() {
  if [ "$1" = unit ]; then
    dv/run_unit.sh "$2" "${SEED:-1}"
  else
    shift
    dv/run_top.sh "$@"
  fi
}
export -f run_one
{
  printf 'unit %s\n' "$@"
  if [ ${#top_tests[@]} -gt 0 ]; then
    grep -v -e '^#' -e '^[[:space:]]*$' dv/tests/top/tests.txt | sed 's/^/top /'
  fi
} | OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 xargs -P "$(((jobs + 1) / 2))" -L 1 bash -c 'run_one "$@"' _
wait

results=()
for name in "$@" "${top_tests[@]}"; do
  results+=("$name $(cat build/unit/$name/result 2>/dev/null || echo FAIL)")
done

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
