#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import numpy as np  # noqa: E402

import pass_tests  # noqa: E402
from pass_tests import FramePlan, Plan, channel, frame, host, job_plan  # noqa: E402
from bnc_model.codes import project_code  # noqa: E402

CODE_ENTRY = 0
CODE = project_code("bg_4x24_z30")
MAX_PASSES = 4
SNR_DB = 19.0
MARGIN_DB = 0.5

# receive and transmit correlation of the test channel
CORRELATION = (0.9, 0.9)

# user, ranges, layer mask, Qm, E, pass weight: one user per layer over the whole band
USERS = [
    (1, [(0, 383)], 0b0001, 2, 1536, 4),
    (2, [(0, 383)], 0b0010, 4, 1536, 8),
    (3, [(0, 383)], 0b0100, 2, 1536, 4),
    (4, [(0, 383)], 0b1000, 4, 1536, 8),
]

DEAD_SNR_DB = 40.0
DEAD_MAX_PASSES = 6
DEAD_USERS = [
    (1, [(0, 383)], 0b0001, 2, 1536, 4),
    (2, [(0, 383)], 0b0010, 2, 1536, 4),
    (3, [(0, 383)], 0b0100, 4, 1536, 8),
    (4, [(0, 383)], 0b1000, 4, 1536, 8),
]


# (order, noise factor) of the model variants that every checked outcome must agree on
def variants(margin_db):
    factor = 10 ** (margin_db / 10)
    return [("jacobi", 1.0, 1), ("serial", 1.0, 2), ("reverse", 1.0, 3), ("jacobi", factor, 4),
            ("serial", 1 / factor, 5), ("reverse", factor, 6), ("jacobi", 1 / factor, 7), ("serial", factor, 8),
            ("reverse", 1 / factor, 9), ("stale", 1.0, 10), ("stale", factor, 11), ("stale", 1 / factor, 12)]


def build(seed, symbols=2, snr_db=SNR_DB, max_passes=MAX_PASSES, users=USERS, frames=1, layers=4, dead=None):
    config = frame.FrameConfig(n=512, ncp=32, k=384, symbols=symbols, num_layers=layers, nzc=389, root=5)
    config.check()
    table = {}
    for user, *_ in users:
        base, limit = pass_tests.window(user)
        table[user] = host.User(enable=1, quota=32, window_base=base, window_limit=limit)
    plan_frames = []
    for index in range(frames):
        frame_id = 11 + index
        jobs = [job_plan(user, frame_id, 0x2000 + frame_id * 16 + user, ranges, mask, qm, CODE_ENTRY, CODE, length,
                         config, weight=weight, max_passes=max_passes, slot=index)
                for user, ranges, mask, qm, length, weight in users]
        receive, transmit = CORRELATION
        taps = channel.kronecker_taps(np.random.default_rng(seed * 100 + index),
                                      channel.exponential_correlation(4, receive),
                                      channel.exponential_correlation(4, transmit))
        if dead is not None:
            taps = channel.dead_antenna(taps, dead)
        plan_frames.append(FramePlan(frame_id, config, jobs, taps=taps))
    return Plan(frames=plan_frames, users=table, codes={CODE_ENTRY: CODE}, snr_db=snr_db, seed=seed,
                tap_window=32, pop_lag=1)


def classify(plan, margin_db=MARGIN_DB, aborted=()):
    """Fill each job's checks from the model variants; returns per-codeword outcome summaries."""
    summary = []
    for plan_frame in plan.frames:
        grouped = pass_tests.predict(plan, plan_frame, variants(margin_db), aborted=aborted)
        for job, outcomes in zip(plan_frame.jobs, grouped):
            if job.tag in aborted:
                continue
            summary += fill_checks(job, outcomes)
    return summary


def fill_checks(job, outcomes):
    descriptor = job.descriptor
    num_cw = descriptor.num_cw
    low_pass = high_pass = low_crc = high_crc = 0
    per_codeword = []
    summary = []
    for index, outcome in enumerate(outcomes):
        sent = job.sent.codewords[index].info
        certain = outcome.crc_certain and outcome.passes_certain
        if certain:
            passes = outcome.passes[0]
            crc = int(outcome.crc[0])
            low, high = passes, passes
            failed = (passes - crc, passes - crc)
        elif outcome.crc_certain and outcome.crc[0]:
            low, high = min(outcome.passes), max(outcome.passes)
            crc = 1
            failed = (low - 1, high - 1)
        else:
            low, high = 1, descriptor.max_passes
            crc = None
            failed = (0, descriptor.max_passes)
        low_pass += low
        high_pass += high
        low_crc += 1 if crc == 1 else 0
        high_crc += 0 if crc == 0 else 1
        data_right = crc == 1 and all((decoded == sent).all() for decoded in outcome.info)
        if data_right:
            job.checks[("memory", index)] = (sent, "untouched" if high == 1 else None)
        per_codeword.append(dict(passes=[low, high], failed=list(failed)))
        kind = ("first pass" if crc == 1 and high == 1 else
                f"after {low - 1} to {high - 1} extra passes" if crc == 1 else
                "never" if crc == 0 else "not predicted")
        summary.append((descriptor.user, index, kind, outcome.passes, outcome.crc))
    job.checks.update(
        user=(descriptor.user,) * 2, frame_id=(descriptor.frame_id,) * 2, num_cw=(num_cw,) * 2,
        crc_pass=(low_crc, high_crc), decode_fail=(num_cw - high_crc, num_cw - low_crc),
        passes=(low_pass, high_pass), extra_passes=(low_pass - num_cw, high_pass - num_cw),
        overflow_count=(0, 0), drop_count=(0, 0), window_count=(0, 0), read_error_count=(0, 0),
        write_error_count=(0, 0), invalid_reason=(0, 0), input_error=(0, 0), data_valid=(1, 1),
        harq_valid=(1, 1), status=(host.OK, host.OK) if low_crc == num_cw else
        (host.DECODE_FAIL,) * 2 if high_crc < num_cw else (host.OK, host.DECODE_FAIL))
    job.checks["codewords"] = per_codeword
    return summary


def main():
    parser = argparse.ArgumentParser(description="interference-cancellation pass test files")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--case", choices=("ic", "dead"), default="ic")
    parser.add_argument("--check", action="store_true", help="check the monitor logs of a finished run")
    args = parser.parse_args()
    if args.check:
        return pass_tests.main_check(args.outdir)

    if args.case == "dead":
        # antenna 3 carries nothing and the noise is tiny, so the four layers cannot be separated
        # by the filter alone and later passes must cancel
        plan = build(4 if args.seed is None else args.seed, snr_db=DEAD_SNR_DB, dead=3, users=DEAD_USERS,
                     max_passes=DEAD_MAX_PASSES)
        plan.noise_floor = 1
        wanted = 2
    else:
        plan = build(1 if args.seed is None else args.seed)
        wanted = 1
    pass_tests.transmit(plan)
    pass_tests.first_pass(plan)
    summary = classify(plan)
    for user, index, kind, passes, crc in summary:
        print(f"user {user} codeword {index}: decodes {kind} (passes {passes}, CRC {crc})")
    # the first variant is the nominal one
    deepest = max((passes[0] - 1 for _, _, kind, passes, _ in summary if kind.startswith("after")), default=0)
    if deepest < wanted:
        print(f"no codeword decodes after {wanted} extra passes with {MARGIN_DB} dB margin")
        return 1
    pass_tests.write_files(plan, args.outdir, pass_tests.expectations(plan))
    return 0


if __name__ == "__main__":
    sys.exit(main())
