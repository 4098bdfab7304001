#!/bin/bash
# run every unit testbench, the model self-tests and the top-level tests
set -u
python=${PYTHON:-python3}
jobs=${JOBS:-$(nproc)}
known=dv/known_failures.txt
mkdir -p build

printf '%s\n' "$@" | xargs -P "$(( (jobs + 1) / 2 ))" -I{} dv/run_unit.sh {} "${SEED:-1}"

# top-level tests share one build, made by the first of them, and then run side by side
top_tests=()
if [ -f dv/tests/top/tests.txt ]; then
  while read -r name rest; do
    case "$name" in ''|'#'*) continue ;; esac
    top_tests+=("$name")
  done < dv/tests/top/tests.txt
  grep -v -e '^#' -e '^[[:space:]]*$' dv/tests/top/tests.txt \
    | xargs -P "$(( (jobs + 1) / 2 ))" -L 1 dv/run_top.sh
fi

results=()
for name in "$@" "${top_tests[@]}"; do
  results+=("$name $(cat build/unit/$name/result 2>/dev/null || echo FAIL)")
done

if [ -d dv/model/tests ]; then
  if $python -m pytest -q dv/model/tests > build/model_tests.log 2>&1; then
    results+=("model_selftest PASS")
  else
    results+=("model_selftest FAIL")
  fi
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
