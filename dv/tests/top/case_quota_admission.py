#!/usr/bin/env python3
import argparse
import json
import os
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import case_abort_publish  # noqa: E402
import gen_fair  # noqa: E402
import pass_tests  # noqa: E402
from pass_tests import job_plan  # noqa: E402

# user 2 (weight 15) takes extra passes of one-page codewords in frames 21 to 23, and its job of
# frame 24 has one codeword of two pages
USER = 2
FRAMES = 4
LARGE_FRAME = 3
LARGE_LENGTH = 768
# the calibration run pushes the large job this long after the others, past the grants it picks from
CALIBRATION_DELAY = 4000
# cycles from the admission to the grant in the real run, inside the three in which room settles
GRANT_AFTER_ADMISSION = 1


def build(seed):
    plan = gen_fair.build(FRAMES, gen_fair.WEIGHTS["unequal"], seed)
    plan_frame = plan.frames[LARGE_FRAME]
    index, job = next((index, job) for index, job in enumerate(plan_frame.jobs) if job.descriptor.user == USER)
    descriptor = job.descriptor
    large = job_plan(USER, plan_frame.frame_id, descriptor.tag, descriptor.ranges, descriptor.layer_mask, 2,
                     gen_fair.CODE_ENTRY, gen_fair.CODE, LARGE_LENGTH, plan_frame.config,
                     weight=descriptor.pass_weight, max_passes=gen_fair.MAX_PASSES, rv=0, decode_rv=2,
                     slot=LARGE_FRAME)
    # pushed last, so that the delay before its push moves nothing else
    plan_frame.jobs.pop(index)
    plan_frame.jobs.append(large)
    return plan, large


def admission(events, tag):
    cycles = [event.cycle for event in events if event.kind == "I" and event.fields[0] == tag and not event.fields[3]]
    if len(cycles) != 1:
        raise RuntimeError(f"tag {tag:04x} was admitted {len(cycles)} times")
    return cycles[0]


def calibrate(plan, large, outdir):
    """Admission cycle of the large job pushed CALIBRATION_DELAY cycles late, and the cycles in which
    the round robin raised a request for a pass of the user before it."""
    directory = Path(outdir) / "calibration"
    plan.push_delays = {large.tag: CALIBRATION_DELAY}
    pass_tests.write_files(plan, directory, pass_tests.expectations(plan))
    arguments = [str(case_abort_publish.simulator(outdir)), f"+outdir={directory}"]
    if os.environ.get("COVERAGE", "0") != "0":
        arguments.append(f"+verilator+coverage+file+{directory}/coverage.dat")
    with open(directory / "run.log", "w") as log:
        subprocess.run(arguments, stdout=log, stderr=subprocess.STDOUT,
                       timeout=case_abort_publish.CALIBRATION_TIMEOUT, check=False)
    events, _ = pass_tests.read_logs(directory)
    admitted = admission(events, large.tag)
    requests = [cycle for cycle in user_requests(events) if cycle < admitted]
    return admitted, requests


def user_requests(events):
    """Cycles in which an extra pass of the user was first offered to the detector."""
    owners = {}
    requests = []
    for event in events:
        if event.kind == "J" and event.fields[1]:
            owners[event.fields[0]] = event.fields[2]
        if event.kind == "V" and event.fields[2] and owners.get(event.fields[1]) == USER:
            requests.append(event.cycle)
    return requests


def check(outdir, report=print):
    outdir = Path(outdir)
    failures = pass_tests.check(outdir, report)
    expect = json.loads((outdir / "expect.json").read_text())
    case = expect["quota_admission"]
    events, _ = pass_tests.read_logs(outdir)
    try:
        admitted = admission(events, case["tag"])
    except RuntimeError as error:
        return failures + [str(error)]
    report(f"large job admitted in cycle {admitted}, planned {case['admission']}; the run without it raised a "
           f"request for user {USER} in cycle {case['request']}")
    if admitted != case["admission"]:
        failures.append(f"the large job was admitted in cycle {admitted}, not {case['admission']}, so the case under "
                        "test did not arise")
    later = [cycle for cycle in user_requests(events) if cycle > admitted]
    report(f"first request for user {USER} after the admission in cycle {later[0] if later else None}")
    return failures


def main():
    parser = argparse.ArgumentParser(description="a job admitted while its user's extra passes are granted")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check", action="store_true", help="check the monitor logs of a finished run")
    args = parser.parse_args()
    if args.check:
        failures = check(args.outdir)
        for text in failures:
            print(f"CHECK FAILED: {text}")
        print("POST CHECK PASSED" if not failures else f"POST CHECK FAILED ({len(failures)})")
        return 0 if not failures else 1

    plan, large = build(args.seed)
    pass_tests.transmit(plan)
    gen_fair.expect(plan)
    admitted, requests = calibrate(plan, large, args.outdir)
    # the latest request that the push can still reach, with the grant one cycle after the admission
    earliest = admitted - CALIBRATION_DELAY + 200
    chosen = [cycle for cycle in requests if cycle - 1 - GRANT_AFTER_ADMISSION >= earliest]
    if not chosen:
        print(f"no request for user {USER} between cycle {earliest} and the admission in cycle {admitted}")
        return 1
    request = chosen[0]
    target = request - 1 - GRANT_AFTER_ADMISSION
    plan.push_delays = {large.tag: CALIBRATION_DELAY - (admitted - target)}
    case = dict(tag=large.tag, admission=target, request=request)
    pass_tests.write_files(plan, args.outdir, pass_tests.expectations(plan, dict(quota_admission=case)))
    print(f"user {USER}: job of {LARGE_LENGTH}-bit codewords pushed to be admitted in cycle {target}, one cycle before "
          f"the grant that the run without it made in cycle {request - 1}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
