#!/bin/bash
# run one top-level test: dv/run_top.sh <name> <generator> [generator options] [-- plusargs]
# dv/run_top.sh --build only makes the shared build
set -u
name=$1
generator=${2:-}
shift $(($# < 2 ? $# : 2))
options=()
plusargs=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  options+=("$1")
  shift
done
[ $# -gt 0 ] && shift
plusargs=("$@")

python=${PYTHON:-python3}
obj=build/top/obj
build_log=build/top/build.log
out=build/top/$name
coverage_build=
coverage_run=()
if [ "${COVERAGE:-0}" != 0 ]; then
  obj=build/top/obj_cov
  build_log=build/top/build_cov.log
  coverage_build="--coverage-line --coverage-user dv/coverage/coverage.vlt"
  coverage_run=(+verilator+coverage+file+"$out/coverage.dat")
fi
if [ "$name" != --build ]; then
  mkdir -p "$out"
  rm -f "$out/result" "$out/coverage.dat"
fi
status=FAIL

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

# One build serves every top-level test. It takes every core, because the
# tests wait for it. TOP_CXX_OPT sets its C++ optimization. The C++ files are
# kept apart rather than joined per compile job, so that after an RTL change
# ccache compiles only the files that changed.
if [ -z "${OBJCACHE+set}" ] && command -v ccache > /dev/null; then
  export OBJCACHE=ccache
fi
# The shared build is made again when a source is newer than it. Only the build
# step checks, because the tests that follow share the build.
if [ "$name" = --build ] && [ -x "$obj/tb_top" ] &&
    [ -n "$(find rtl dv/tb dv/bfm -name '*.sv*' -newer "$obj/tb_top" -print -quit)" ]; then
  rm -f "$obj/tb_top"
fi
if [ ! -x "$obj/tb_top" ]; then
  mkdir -p "$obj"
  step "top_build $name" flock "$obj.lock" bash -c "[ -x $obj/tb_top ] || verilator --binary --timing --assert -Wno-fatal -Werror-USERERROR -Werror-USERFATAL -Wno-lint -Wno-style \
    -j ${JOBS:-$(nproc)} --output-groups 0 -MAKEFLAGS OPT_FAST=${TOP_CXX_OPT:--Os} $coverage_build -f rtl/bnc_top.f -f dv/tb/tb.f --top-module tb_top -Mdir $obj -o tb_top > $build_log 2>&1"
fi
if [ "$name" = --build ]; then
  [ -x "$obj/tb_top" ]
  exit
fi

if [ ! -x "$obj/tb_top" ]; then
  echo "build failed" > "$out/run.log"
elif ! step "top_gen $name" $python "$generator" "$out" "${options[@]}" > "$out/gen.log" 2>&1; then
  echo "generator failed" > "$out/run.log"
elif step "top_sim $name" timeout ${TOP_TIMEOUT:-3000} "$obj/tb_top" +outdir="$out" "${plusargs[@]}" "${coverage_run[@]}" > "$out/run.log" 2>&1 \
    && grep -q '^TEST PASSED' "$out/run.log"; then
  status=PASS
fi

# a generator that leaves post_check in the test folder also checks the run's monitor logs
if [ "$status" = PASS ] && [ -f "$out/post_check" ] \
    && ! step "top_check $name" $python "$generator" "$out" --check > "$out/check.log" 2>&1; then
  status=FAIL
fi

mkdir -p build/unit/$name
echo "run $SECONDS seconds" > "$out/time"
times >> "$out/time"
echo "$status" > "$out/result"
cp "$out/result" build/unit/$name/result
echo "$status $name"
