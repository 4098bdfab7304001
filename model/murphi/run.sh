#!/bin/sh
set -eu

here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../../build/murphi}
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -f "$out"/*.result
checks=""

# copy of a model with sed edits applied, which must change it
derive() {
  name=$1
  base=$2
  shift 2
  checks="$checks $name"
  sed "$@" "$here/$base.m" > "$out/$name.m"
  if cmp -s "$out/$name.m" "$here/$base.m"; then
    echo "FAIL    $name: edit did not apply" > "$out/$name.result"
    return 1
  fi
}

# optional third argument holds rumur options
run_model() {
  name=$1
  rumur --counterexample-trace full ${3:-} "$2" -o "$out/$name.c" > "$out/$name.rumur.log" 2>&1 &&
    cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread || return 1
  start=$(date +%s)
  status=0
  "$out/$name" > "$out/$name.log" 2>&1 || status=$?
  seconds=$(($(date +%s) - start))
  explored=$(grep 'rules fired' "$out/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//; s/\.$//')
}

expect_pass() {
  if ! run_model "$1" "$2"; then
    echo "FAIL    $1: does not build" > "$out/$1.result"
  elif [ "$status" -eq 0 ] && grep -q 'No error found' "$out/$1.log" &&
       ! grep -q '^[[:space:]]*0 states' "$out/$1.log"; then
    echo "pass    $1: $explored, $seconds s wall" > "$out/$1.result"
  else
    echo "FAIL    $1: see $out/$1.log" > "$out/$1.result"
  fi
}

# one thread gives the shortest trace, the same on every run
expect_fault() {
  if ! run_model "$1" "$2" "--threads 1 ${4:-}"; then
    echo "FAIL    $1: does not build" > "$out/$1.result"
  elif [ "$status" -ne 0 ] && grep -qF "$3" "$out/$1.log"; then
    steps=$(($(grep -c 'fired\.$' "$out/$1.log" || true) - 1))
    echo "caught  $1: $3 after $steps rules" > "$out/$1.result"
  else
    echo "FAIL    $1: expected \"$3\", see $out/$1.log" > "$out/$1.result"
  fi
}

# product models run alone so that their times mean something
checks="lifetime read_pipeline"
expect_pass lifetime "$here/lifetime.m"
expect_pass read_pipeline "$here/read_pipeline.m"
cat "$out/lifetime.result" "$out/read_pipeline.result"

# the faults run side by side, and aborts are switched off where they only
# shorten the trace
no_abort='s/^  rule "host abort"$/  rule "host abort" false \&/'
no_final_check='/^invariant "no pass in flight on a final codeword"/,/;$/d'

# codeword lifetime faults
if derive fault_final_at_release lifetime -e "$no_abort" -e "$no_final_check" \
    -e '/^function release_finalizes/,/^end;/s/return .*;/return true;/'; then
  expect_fault fault_final_at_release "$out/fault_final_at_release.m" \
    'data written after the job completion' &
fi

if derive fault_abort_final_in_flight lifetime \
    -e '/^function abort_finalizes/,/^end;/s/return .*;/return true;/'; then
  expect_fault fault_abort_final_in_flight "$out/fault_abort_final_in_flight.m" \
    'no pass in flight on a final codeword' &
fi

if derive fault_free_at_final lifetime -e "$no_abort" \
    -e '/^function index_releasable/,/^end;/s/return .*;/return codeword[i].final;/'; then
  expect_fault fault_free_at_final "$out/fault_free_at_final.m" \
    'owner map names a freed or reused codeword index' &
fi

if derive fault_remap_after_release lifetime -e "$no_abort" \
    -e '/^function remap_allowed/,/^end;/s/return .*;/return !frame[f].job[j].aborted;/'; then
  expect_fault fault_remap_after_release "$out/fault_remap_after_release.m" \
    'soft-store write into a slot that holds another frame' &
fi

if derive fault_flip_after_release lifetime -e "$no_abort" \
    -e 's/^  published := remap_allowed(f, j);$/  published := !frame[f].job[j].aborted;/'; then
  expect_fault fault_flip_after_release "$out/fault_flip_after_release.m" \
    'read returned a version other than the published one' &
fi

if derive fault_slot_reuse_before_grant lifetime -e "$no_abort" \
    -e '/^function slot_drained/,/^end;/{/grant\.valid/d;s/ &$/;/;}'; then
  expect_fault fault_slot_reuse_before_grant "$out/fault_slot_reuse_before_grant.m" \
    'detection read after its slot was reused' &
fi

if derive fault_admit_out_of_order lifetime -e "$no_abort" \
    -e '/^function older_frames_admitted/,/^end;/s/return false;/return true;/'; then
  expect_fault fault_admit_out_of_order "$out/fault_admit_out_of_order.m" \
    'deadlock' &
fi

# the same fault with deadlock detection off must fail the progress property
if derive fault_admit_out_of_order_progress lifetime -e "$no_abort" \
    -e '/^cover /,/;$/d' \
    -e '/^function older_frames_admitted/,/^end;/s/return false;/return true;/'; then
  expect_fault fault_admit_out_of_order_progress "$out/fault_admit_out_of_order_progress.m" \
    'liveness property "every frame drains" violated' --deadlock-detection=off &
fi

if derive fault_flip_one_write_early lifetime -e "$no_abort" \
    -e '/^rule "remap flip"/,/^==>/s/remapper\.step = LAYER_COUNT$/remapper.step = LAYER_COUNT - 1/' \
    -e '/^rule "remap write"/,/^==>/s/remapper\.step < LAYER_COUNT$/remapper.step < LAYER_COUNT - 1/'; then
  expect_fault fault_flip_one_write_early "$out/fault_flip_one_write_early.m" \
    'read saw a half-written version' &
fi

if derive fault_abort_after_completion lifetime \
    -e 's/^  if frame\[f\]\.open & !frame\[f\]\.job\[j\]\.complete then$/  if frame[f].open then/'; then
  expect_fault fault_abort_after_completion "$out/fault_abort_after_completion.m" \
    'second completion for one job' &
fi

# read pipeline timing, where the exact bounds pass and one cycle less fails
if derive gap_at_state_latency read_pipeline \
    -e 's/^  WRITE_GAP: .*;/  WRITE_GAP: STATE_LATENCY;/'; then
  expect_pass gap_at_state_latency "$out/gap_at_state_latency.m" &
fi

if derive flip_on_last_write read_pipeline \
    -e 's/^  FLIP_DELAY: .*;/  FLIP_DELAY: 0;/'; then
  expect_pass flip_on_last_write "$out/flip_on_last_write.m" &
fi

if derive fault_gap_short read_pipeline \
    -e 's/^  WRITE_GAP: .*;/  WRITE_GAP: STATE_LATENCY - 1;/'; then
  expect_fault fault_gap_short "$out/fault_gap_short.m" 'read mixed two passes' &
fi

if derive fault_read_unpublished read_pipeline \
    -e 's/^            read\[LOOKUP_STAGE\]\.version\[l\] := cw_version;$/            read[LOOKUP_STAGE].version[l] := 1 - cw_version;/'; then
  expect_fault fault_read_unpublished "$out/fault_read_unpublished.m" \
    'read returned a version other than the published one' &
fi

if derive fault_flip_from_first_write read_pipeline \
    -e '/-- flip timer/{n;s/writer\.layer = last_owned()/writer.layer = 0/;}'; then
  expect_fault fault_flip_from_first_write "$out/fault_flip_from_first_write.m" \
    'read saw a half-written version' &
fi

if derive fault_queue_overrun read_pipeline \
    -e 's/^    accepted := writer\.busy & !queue\[QUEUE_DEPTH - 1\]\.valid;$/    accepted := writer.busy;/'; then
  expect_fault fault_queue_overrun "$out/fault_queue_overrun.m" 'read saw a half-written version' &
fi

# the bypass is needed only when the flip follows the last write closely
if derive fault_no_bypass_on_last_write read_pipeline \
    -e 's/^  FLIP_DELAY: .*;/  FLIP_DELAY: 0;/' \
    -e 's/^            if queue\[q\]\.valid & queue\[q\]\.layer = l &$/            if false \&/'; then
  expect_fault fault_no_bypass_on_last_write "$out/fault_no_bypass_on_last_write.m" \
    'read saw a half-written version' &
fi

wait

failures=0
for name in $checks; do
  if [ ! -f "$out/$name.result" ]; then
    echo "FAIL    $name: no result" > "$out/$name.result"
  fi
  case $name in
    lifetime | read_pipeline) ;;
    *) cat "$out/$name.result" ;;
  esac
  if grep -q '^FAIL' "$out/$name.result"; then
    failures=$((failures + 1))
  fi
done
if [ "$failures" -ne 0 ]; then
  echo "$failures model check(s) failed"
  exit 1
fi
echo "all model checks passed"
