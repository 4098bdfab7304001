#!/usr/bin/env python3
import argparse
import json
import os
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_isolation  # noqa: E402
import pass_tests  # noqa: E402

# the calibration run writes a TAG that no job carries, at a delay well before the report
CALIBRATION_DELAY = 3000
UNMATCHED_TAG = 0x7FFF
CALIBRATION_TIMEOUT = 1800
# two codewords, so that the job is still open when the first one's report comes and an abort a
# cycle or two later finds it
STRONG_LENGTH = 768

SOFT_NONE = 0
SOFT_PUBLISHED = 1
SOFT_ABORTED = 2


def simulator(outdir):
    """The top-level testbench that dv/run_top.sh built before it called this generator."""
    if os.environ.get("TB_TOP"):
        return Path(os.environ["TB_TOP"])
    build = "obj_cov" if os.environ.get("COVERAGE", "0") != "0" else "obj"
    return Path(outdir).resolve().parent / build / "tb_top"


def strong_codewords(events, user):
    slots = {event.fields[0]: (event.fields[4], event.fields[5]) for event in events
             if event.kind == "J" and event.fields[1] and event.fields[2] == user}
    if len(slots) != 1:
        raise RuntimeError(f"user {user} was admitted into {len(slots)} job slots")
    base, count = next(iter(slots.values()))
    return [(base + index) % 512 for index in range(count)]


def calibrate(plan, job, outdir):
    """Cycle of the abort's arrival at the scheduler for CALIBRATION_DELAY, and cycle of the job's
    publish report, from a run in which the abort matches no job. The stimulus up to the abort
    is the same as in the real run, so both cycles carry over."""
    directory = Path(outdir) / "calibration"
    plan.aborts[:] = [(plan.frames[0].frame_id, UNMATCHED_TAG, CALIBRATION_DELAY)]
    saved = dict(job.checks)
    job.checks.clear()
    job.checks.update({name: saved[name] for name in ("user", "frame_id", "num_cw")})
    pass_tests.write_files(plan, directory, pass_tests.expectations(plan))
    job.checks.clear()
    job.checks.update(saved)
    arguments = [str(simulator(outdir)), f"+outdir={directory}"]
    if os.environ.get("COVERAGE", "0") != "0":
        arguments.append(f"+verilator+coverage+file+{directory}/coverage.dat")
    with open(directory / "run.log", "w") as log:
        subprocess.run(arguments, stdout=log, stderr=subprocess.STDOUT, timeout=CALIBRATION_TIMEOUT, check=False)
    events, _ = pass_tests.read_logs(directory)
    arrivals = [event.cycle for event in events if event.kind == "A"]
    if len(arrivals) != 1:
        raise RuntimeError(f"the calibration run logged {len(arrivals)} aborts")
    codewords = strong_codewords(events, job.descriptor.user)
    reports = [(event.cycle, event.fields[0]) for event in events
               if event.kind == "P" and event.fields[0] in codewords and event.fields[3]]
    if not reports:
        raise RuntimeError(f"the calibration run has no flipped publish report of codewords {codewords}")
    return arrivals[0], reports[0][0], reports[0][1]


def check(outdir, report=print):
    outdir = Path(outdir)
    failures = pass_tests.check(outdir, report)
    expect = json.loads((outdir / "expect.json").read_text())
    case = expect["abort_publish"]
    events, _ = pass_tests.read_logs(outdir)
    offset, report_cycle = case["offset"], case["report"]
    arrivals = [event.cycle for event in events if event.kind == "A"]
    if len(arrivals) != 1:
        return failures + [f"{len(arrivals)} aborts reached the scheduler, expected one"]
    stop = arrivals[0]
    try:
        codewords = strong_codewords(events, case["user"])
    except RuntimeError as error:
        return failures + [str(error)]
    cw = case["codeword"]
    if cw not in codewords:
        failures.append(f"codeword {cw} of the calibration is not one of the aborted job's codewords {codewords}")
    report(f"abort reaches the scheduler in cycle {stop}, publish report of the run without it in cycle "
           f"{report_cycle}, stop cycle less report {stop - report_cycle}")
    if stop - report_cycle != offset:
        failures.append(f"stop cycle {stop} is {stop - report_cycle} cycles from the report, not {offset}, so the "
                        "case under test did not arise")
        return failures

    # state of the codeword as the scheduler drives it, by cycle
    changes = [(event.cycle, event.fields[1], event.fields[2]) for event in events
               if event.kind == "Q" and event.fields[0] == cw]
    before = [(cycle, state, version) for cycle, state, version in changes if cycle <= report_cycle]
    version = before[-1][2] if before else None
    after = [(cycle, state, version) for cycle, state, version in changes if cycle > report_cycle]
    reports = [event for event in events if event.kind == "P" and event.fields[0] == cw]
    if offset > 0:
        # report before the stop cycle: published from the next cycle, aborted after the stop cycle
        flips = [entry for entry in after if entry[1] == SOFT_PUBLISHED]
        if not flips or flips[0][0] != report_cycle + 1:
            failures.append(f"codeword {cw} not published in cycle {report_cycle + 1} (state changes {after[:4]})")
        elif version is not None and flips[0][2] == version:
            failures.append(f"codeword {cw} published without a version flip")
    else:
        if any(state == SOFT_PUBLISHED for _, state, _ in after):
            failures.append(f"codeword {cw} published in or after its stop cycle {stop} (state changes {after[:4]})")
        if any(version is not None and entry_version != version for _, _, entry_version in after):
            failures.append(f"codeword {cw} changed its version bit in or after its stop cycle {stop}")
    for other in codewords:
        aborted = [event.cycle for event in events if event.kind == "Q" and event.fields[0] == other
                   and event.fields[1] == SOFT_ABORTED and event.cycle > stop - 3]
        if not aborted or aborted[0] != stop + 1:
            failures.append(f"codeword {other} not aborted in cycle {stop + 1} (aborted in cycles {aborted[:2]})")
    if len(reports) != 1:
        failures.append(f"codeword {cw} has {len(reports)} publish reports, expected one")

    # other users' extra passes must have read the aborted layer
    reads = None
    log = outdir / "run.log"
    for line in log.read_text().splitlines() if log.exists() else []:
        if line.startswith("soft checker:"):
            reads = int(line.split(",")[-1].split()[0])
    report(f"{reads} priors of the aborted layer read after its stop notice")
    if not reads:
        failures.append("no extra pass read the aborted layer after the stop notice, so the checker saw no case")
    return failures


def main():
    parser = argparse.ArgumentParser(description="host abort swept around the aborted job's publish report")
    parser.add_argument("outdir")
    parser.add_argument("--offset", type=int, choices=range(-2, 3), default=0,
                        help="cycle in which the abort reaches the scheduler, less the cycle of the report")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--check", action="store_true", help="check the monitor logs of a finished run")
    args = parser.parse_args()
    if args.check:
        failures = check(args.outdir)
        for text in failures:
            print(f"CHECK FAILED: {text}")
        print("POST CHECK PASSED" if not failures else f"POST CHECK FAILED ({len(failures)})")
        return 0 if not failures else 1

    plan, job = gen_isolation.build("abort_at", args.seed, CALIBRATION_DELAY)
    descriptor = job.descriptor
    strong = pass_tests.job_plan(descriptor.user, descriptor.frame_id, descriptor.tag, descriptor.ranges,
                                 descriptor.layer_mask, descriptor.qm, descriptor.code, job.job.code, STRONG_LENGTH,
                                 plan.frames[0].config, weight=descriptor.pass_weight,
                                 max_passes=descriptor.max_passes, slot=0)
    jobs = plan.frames[0].jobs
    jobs[jobs.index(job)] = strong
    job = strong
    pass_tests.transmit(plan)
    plan.frames[0].jobs.remove(job)
    plan.frames[0].jobs.append(job)
    pass_tests.first_pass(plan)
    summary, problems = gen_isolation.classify(plan, job.tag)
    for text in problems:
        print(text)
    if problems:
        return 1
    gen_isolation.faulty_checks("abort_at", job)

    arrival, report_cycle, cw = calibrate(plan, job, args.outdir)
    delay = CALIBRATION_DELAY + report_cycle + args.offset - arrival
    plan.aborts[:] = [(plan.frames[0].frame_id, job.tag, delay)]
    case = dict(offset=args.offset, report=report_cycle, codeword=cw, user=job.descriptor.user)
    extra = dict(abort_check=(job.tag, False), abort_publish=case)
    pass_tests.write_files(plan, args.outdir, pass_tests.expectations(plan, extra))
    print(f"abort of user {job.descriptor.user} (tag {job.tag:04x}) written {delay} cycles after the frame start is "
          f"seen, to reach the scheduler {args.offset} cycles from the publish report in cycle {report_cycle}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
