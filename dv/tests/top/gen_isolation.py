#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_ic  # noqa: E402
import pass_tests  # noqa: E402
from pass_tests import coding, host  # noqa: E402

# the faulty user, whose codewords never decode, so its soft symbols carry little and the others
# keep their outcome whether they see them or a zero prior
FAULTY = 2
FAULTS = ("invalid", "window", "abort", "watchdog", "quota", "axi", "abort_in_decode", "abort_publish", "abort_at", "none")

# user 1 decodes in its first pass, so its soft symbols would carry much, and it is pushed last so
# that its first-pass decode comes after those of the others (ties in deadline go to the lower slot)
STRONG = 1

# cycles after the frame start at which the abort is written
ABORT_DELAY = 3000

# the stop notice on o_abort_job follows the abort's arrival at the scheduler by this many cycles
STOP_LAG = 2


def faulty_user(fault):
    # "none" is the stimulus of the abort_ cases without the abort
    return STRONG if fault.startswith("abort_") or fault == "none" else FAULTY


def build(fault, seed, abort_delay=ABORT_DELAY):
    plan = gen_ic.build(seed)
    job = next(job for job in plan.frames[0].jobs if job.descriptor.user == faulty_user(fault))
    descriptor = job.descriptor
    if fault == "invalid":
        # ranges out of order, so the descriptor fails validation while the user stays on air
        descriptor.ranges = [(200, 383), (0, 199)]
        job.note = "ranges out of order"
    elif fault == "window":
        descriptor.out_addr = plan.users[FAULTY].window_limit - 16
        job.note = "output buffer past the window"
    elif fault == "abort":
        plan.aborts.append((plan.frames[0].frame_id, descriptor.tag, ABORT_DELAY))
    elif fault == "watchdog":
        # every other job ends within a few frame lengths, the faulty one runs to MAX_PASSES
        descriptor.max_passes = 15
        plan.watchdog = 24000
    elif fault == "quota":
        plan.users[FAULTY].quota = coding.llr_pages(descriptor.length, descriptor.qm)
    elif fault == "axi":
        stride = coding.decoded_stride(job.job.code)
        plan.errors.append((descriptor.out_addr, descriptor.out_addr + stride - 1, "W"))
    elif fault == "abort_in_decode":
        jobs = plan.frames[0].jobs
        # the abort follows the first decoded data of user 4, the fourth of six first-pass decodes
        plan.aborts.append((plan.frames[0].frame_id, descriptor.tag, 0))
        plan.abort_triggers[descriptor.tag] = next(other.descriptor.out_addr for other in jobs
                                                   if other.descriptor.user == 4)
    elif fault == "abort_publish":
        # the abort follows the job's own first decoded data, while its extrinsic stream is published
        plan.aborts.append((plan.frames[0].frame_id, descriptor.tag, 0))
        plan.abort_triggers[descriptor.tag] = descriptor.out_addr
    elif fault == "abort_at":
        plan.aborts.append((plan.frames[0].frame_id, descriptor.tag, abort_delay))
    return plan, job


def faulty_checks(fault, job):
    descriptor = job.descriptor
    num_cw = descriptor.num_cw
    user = job.descriptor.user
    common = dict(user=(user, user), frame_id=(descriptor.frame_id,) * 2, num_cw=(num_cw, num_cw))
    job.checks.clear()
    job.checks.update(common)
    if fault in ("invalid", "window"):
        reason = host.REASON_RANGES if fault == "invalid" else host.REASON_WINDOW
        job.checks.update(status=(host.INVALID,) * 2, invalid_reason=(reason, reason), passes=(0, 0))
        # a rejected job writes nothing
        for index in range(num_cw):
            job.checks[("memory", index)] = ("untouched", "untouched")
        job.checks["codewords"] = [dict(passes=[0, 0], failed=[0, 0])] * num_cw
    elif fault in ("abort", "abort_in_decode"):
        job.checks.update(status=(host.ABORT,) * 2, crc_pass=(0, 0))
    elif fault in ("abort_publish", "abort_at"):
        # the decode result may be taken before the abort
        job.checks.update(status=(host.ABORT,) * 2)
    elif fault == "watchdog":
        job.checks.update(status=(host.WATCHDOG_STATUS,) * 2, crc_pass=(0, 0))
    elif fault == "quota":
        job.checks.update(status=(host.QUOTA,) * 2, drop_count=(1, num_cw - 1), crc_pass=(0, 0))
    elif fault == "axi":
        job.checks.update(status=(host.AXI_ERROR,) * 2, write_error_count=(1, 255), data_valid=(0, 0))


def classify(plan, faulty_tag, margin_db=gen_ic.MARGIN_DB):
    """Outcomes of the other users, which must not depend on whether the faulty user's soft symbols
    are seen or read as zero prior."""
    plan_frame = plan.frames[0]
    plain = pass_tests.predict(plan, plan_frame, gen_ic.variants(margin_db))
    faulty = pass_tests.predict(plan, plan_frame, gen_ic.variants(margin_db), aborted=(faulty_tag,))
    problems = []
    summary = []
    for job, first, second in zip(plan_frame.jobs, plain, faulty):
        if job.tag == faulty_tag:
            continue
        merged = [pass_tests.Outcome(a.passes + b.passes, a.crc + b.crc, a.info + b.info, a.harq + b.harq)
                  for a, b in zip(first, second)]
        summary += gen_ic.fill_checks(job, merged)
        for index, (outcome, alone, hit) in enumerate(zip(merged, first, second)):
            # a pass count without margin is checked as a range, a decode outcome never
            if not outcome.crc_certain or alone.passes[0] != hit.passes[0]:
                problems.append(f"user {job.descriptor.user} codeword {index} depends on the fault or lacks "
                                f"margin (passes {outcome.passes}, CRC {outcome.crc})")
    return summary, problems


def calibrate(plan, job, outdir):
    """Print the abort delay for the stimulus of plan, from a run on the testbench that dv/run_top.sh
    built, in which the abort matches no job and so leaves the publish report in its cycle."""
    import case_abort_publish

    arrival, report, codeword = case_abort_publish.calibrate(plan, job, outdir)
    delay = case_abort_publish.CALIBRATION_DELAY + report - arrival - STOP_LAG - 1
    print(f"abort written {case_abort_publish.CALIBRATION_DELAY} cycles after the frame start reaches the scheduler "
          f"in cycle {arrival}, publish report of codeword {codeword} in cycle {report}")
    print(f"--abort-delay {delay} puts the arrival in cycle {report - STOP_LAG - 1} and the stop notice in cycle "
          f"{report - 1}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="isolation test files, one fault per run")
    parser.add_argument("outdir")
    parser.add_argument("--fault", choices=FAULTS, default="invalid")
    parser.add_argument("--seed", type=int, default=2)
    parser.add_argument("--abort-delay", type=int, default=ABORT_DELAY,
                        help="cycles from the frame start seen by the host to the abort, for --fault abort_at")
    parser.add_argument("--publish-within", type=int,
                        help="the aborted job's publish report must follow its abort within this many cycles")
    parser.add_argument("--calibrate", action="store_true",
                        help="for --fault abort_at, run the testbench with an abort that matches no job and print the "
                             "--abort-delay that puts the stop notice one cycle before the publish report")
    parser.add_argument("--check", action="store_true", help="check the monitor logs of a finished run")
    args = parser.parse_args()
    if args.check:
        return pass_tests.main_check(args.outdir)
    if args.calibrate and args.fault != "abort_at":
        parser.error("--calibrate needs --fault abort_at")

    plan, job = build(args.fault, args.seed, args.abort_delay)
    pass_tests.transmit(plan)
    if faulty_user(args.fault) == STRONG:
        # pushed last once the payloads are drawn
        plan.frames[0].jobs.remove(job)
        plan.frames[0].jobs.append(job)
    pass_tests.first_pass(plan)
    summary, problems = classify(plan, None if args.fault == "none" else job.tag)
    for user, index, kind, passes, crc in summary:
        print(f"user {user} codeword {index}: decodes {kind}")
    for text in problems:
        print(text)
    if problems:
        return 1
    if args.fault != "none":
        faulty_checks(args.fault, job)
    if args.calibrate:
        return calibrate(plan, job, args.outdir)
    extra = None
    if args.fault.startswith("abort_"):
        extra = dict(abort_check=(job.tag, args.fault == "abort_in_decode"))
        if args.publish_within is not None:
            extra["abort_publish_within"] = args.publish_within
    expectations = pass_tests.expectations(plan, extra)
    pass_tests.write_files(plan, args.outdir, expectations)
    print(f"fault {args.fault} on user {job.descriptor.user}, tag {job.tag:04x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
