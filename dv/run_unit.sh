#!/bin/bash
# build and run one unit testbench: dv/run_unit.sh <name> [seed]
set -u
name=$1
seed=${2:-1}
dir=dv/unit/$name
out=build/unit/$name
python=${PYTHON:-python3}
obj=$out/obj
mkdir -p "$out"
rm -f "$out/result"

# each step appends its wall, user and system seconds to build/steps.log
steps=${STEP_LOG:-$PWD/build/steps.log}
step() {
  local label=$1
  shift
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -a -o "$steps" -f "$label %e %U %S %M" "$@"
  else
    "$@"
  fi
}

# The model's C++ is compiled without optimization, because a unit test's
# build costs far more CPU time than its run. UNIT_CXX_OPT=-Os restores
# Verilator's default. ccache, where installed, keeps the runtime library and
# the files a mutant leaves unchanged, as long as the files are not joined.
# At -O0 the fast and slow files get the same flags, so the second precompiled
# header comes from the cache instead of another compile.
cxx_opt=${UNIT_CXX_OPT:--O0}
slow_opt=
[ "$cxx_opt" = -O0 ] && slow_opt=-O0
if [ -z "${OBJCACHE+set}" ] && command -v ccache > /dev/null; then
  export OBJCACHE=ccache
fi

# COVERAGE=1 builds an instrumented copy beside the plain one. Expression
# coverage is not collected, because it has no target and made up most of the
# points and of the instrumentation's cost.
coverage_build=()
coverage_run=()
if [ "${COVERAGE:-0}" != 0 ]; then
  obj=$out/obj_cov
  coverage_build=(--coverage-line --coverage-user dv/coverage/coverage.vlt)
  coverage_run=(+verilator+coverage+file+"$out/coverage.dat")
  rm -f "$out/coverage.dat"
fi

# UNIT_GEN_FROM names the folder of an earlier run of the same generator,
# whose inputs are copied instead of generated again (the mutant runs)
generate() {
  local target=$PWD/$out
  if [ -n "${UNIT_GEN_FROM:-}" ] && [ -s "$UNIT_GEN_FROM/gen.files" ] \
      && (cd "$UNIT_GEN_FROM" && cp --parents $(cat gen.files) "$target/"); then
    cp "$UNIT_GEN_FROM/gen.files" "$out/"
    echo "inputs copied from $UNIT_GEN_FROM" > "$out/gen.log"
    return
  fi
  rm -f "$out/gen.files"
  touch "$out/gen.start"
  step "unit_gen $name" $python "$dir/gen.py" "$out" > "$out/gen.log" 2>&1 || return 1
  (cd "$out" && find . -type f -newer gen.start ! -name gen.log ! -name gen.start ! -name gen.files | sed 's|^\./||' | sort > gen.files)
}

# The wall-clock limit only catches a hang that the testbench's own cycle
# watchdog misses. A run stopped by it is reported as TIMEOUT, never as a
# test failure, because a mutant must not count as killed by it.
limit=${UNIT_TIMEOUT:-3600}

status=FAIL
if [ -f "$dir/gen.py" ] && ! generate; then
  echo "gen.py failed" >> "$out/gen.log"
elif ! step "unit_build $name" verilator --binary --timing --assert -Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-lint -Wno-style -j ${VERILATOR_JOBS:-2} \
    --output-groups 0 -MAKEFLAGS "OPT_FAST=$cxx_opt" -MAKEFLAGS "OPT_SLOW=$slow_opt" "${coverage_build[@]}" -f "$dir/tb.f" --top-module "tb_$name" -Mdir "$obj" -o "tb_$name" \
    > "$out/build.log" 2>&1; then
  echo "build failed" >> "$out/build.log"
elif built=$SECONDS
  step "unit_run $name" timeout "$limit" "$obj/tb_$name" +outdir="$out" +verilator+seed+"$seed" \
    +seed="$seed" "${coverage_run[@]}" > "$out/run.log" 2>&1
  run_status=$?
  [ $run_status -ne 0 ]; then
  if [ $run_status -eq 124 ]; then
    status=TIMEOUT
    echo "stopped at the wall-clock limit of $limit s" >> "$out/run.log"
  fi
elif grep -q '^TEST PASSED' "$out/run.log"; then
  status=PASS
fi

echo "build ${built:-$SECONDS} run $((SECONDS - ${built:-$SECONDS})) seconds" > "$out/time"
times >> "$out/time"
echo "$status" > "$out/result"
echo "$status $name"
