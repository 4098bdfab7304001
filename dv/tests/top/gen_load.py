#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import pass_tests  # noqa: E402
from pass_tests import FramePlan, Plan, frame, host, job_plan, scenario  # noqa: E402
from bnc_model.codes import project_code  # noqa: E402

CODE_ENTRY = 2
CODE = project_code("bg_4x24_z128")
USERS = 8
# six users of 192 and two of 224 subcarriers fill the 1600 on the 32-subcarrier allocation grid
WIDTHS = (192, 224, 192, 192, 224, 192, 192, 192)
QUOTA = 512 // USERS
LATENCY_TARGET = 4.0


def build(frames, symbols, fail, seed):
    """Full load: N = 2048, K = 1600, four layers, 256-QAM and the rate-5/6 code, eight users of
    192 or 224 subcarriers on every layer, two codewords per user and data symbol."""
    users = {}
    for user in range(1, USERS + 1):
        base, limit = pass_tests.window(user)
        users[user] = host.User(enable=1, quota=QUOTA, window_base=base, window_limit=limit)
    plan_frames = []
    for index in range(frames):
        frame_id = 1 + index
        config = frame.FrameConfig(n=2048, ncp=64, k=1600, symbols=symbols, num_layers=4, nzc=1601, root=7)
        config.check()
        jobs = []
        first = 0
        for position, user in enumerate(range(1, USERS + 1)):
            width = WIDTHS[position]
            # a job that must fail is told a redundancy version two away from the one sent
            jobs.append(job_plan(user, frame_id, 0x1000 + frame_id * 16 + user, [(first, first + width - 1)], 0b1111, 8,
                                 CODE_ENTRY, CODE, 16 * width, config, weight=4 if fail else 0,
                                 max_passes=4 if fail else 1, rv=0, decode_rv=2 if fail else None,
                                 slot=index % 8))
            first += width
        plan_frames.append(FramePlan(frame_id, config, jobs))
    plan = Plan(frames=plan_frames, users=users, codes={CODE_ENTRY: CODE}, snr_db=40.0, seed=seed,
                tap_window=64, pop_lag=1 if symbols >= 4 else 3, latency_limit=LATENCY_TARGET)
    return plan


def expect(plan, fail, margin_db=3.0):
    rng = np.random.default_rng(plan.seed + 7)
    decodable = robust = 0
    for plan_frame in plan.frames:
        symbols, bias, noise = (value for value in plan_frame.first)
        setup = scenario.Scenario(config=plan_frame.config, frame_id=plan_frame.frame_id, tap_window=plan.tap_window,
                                  codes=plan.codes, users=plan.users, jobs=[], taps=None, snr_db=plan.snr_db, seed=0)
        for job in plan_frame.jobs:
            receive_job = frame.Job(job.job.user, job.job.ranges, job.job.layer_mask, job.job.qm, job.job.code,
                                    job.job.codewords, job.job.length, rv=job.descriptor.rv)
            entry = scenario.UserJob(job.descriptor, receive_job)
            results = scenario.decode_job(setup, entry, symbols, bias[0], noise[0], rng, margin_db)
            num_cw = job.descriptor.num_cw
            common = dict(user=(job.descriptor.user,) * 2, frame_id=(job.descriptor.frame_id,) * 2,
                          num_cw=(num_cw,) * 2, overflow_count=(0, 0), drop_count=(0, 0), window_count=(0, 0),
                          read_error_count=(0, 0), write_error_count=(0, 0), invalid_reason=(0, 0),
                          input_error=(0, 0), data_valid=(1, 1), harq_valid=(1, 1))
            job.checks.update(common)
            # every codeword's decoded data is written once per pass, so at least once
            max_passes = job.descriptor.max_passes
            if fail:
                job.checks["codewords"] = [dict(passes=[1, max_passes], failed=[1, max_passes])] * num_cw
            else:
                job.checks["codewords"] = [dict(passes=[1, 1], failed=[0, 0] if result.robust and result.received.crc_pass
                                                else [1, 1] if result.robust else [0, 1]) for result in results]
            if fail:
                if any(result.received.crc_pass for result in results):
                    raise RuntimeError("a codeword meant to fail passes its CRC in the model")
                job.checks.update(crc_pass=(0, 0), decode_fail=(num_cw, num_cw), status=(host.DECODE_FAIL,) * 2,
                                  passes=(num_cw, num_cw * job.descriptor.max_passes),
                                  extra_passes=(0, num_cw * (job.descriptor.max_passes - 1)))
            else:
                job.checks.update(passes=(num_cw, num_cw), extra_passes=(0, 0))
                passed = sum(result.received.crc_pass for result in results)
                decodable += passed
                if all(result.robust for result in results):
                    job.checks.update(crc_pass=(passed, passed), decode_fail=(num_cw - passed,) * 2)
                    if passed == num_cw:
                        job.checks["status"] = (host.OK, host.OK)
                for index, (result, sent) in enumerate(zip(results, job.sent.codewords)):
                    if result.robust:
                        robust += 1
                        job.checks[("memory", index)] = (sent.info, "untouched")
    return decodable, robust


def main():
    parser = argparse.ArgumentParser(description="full-load throughput and latency files")
    parser.add_argument("outdir")
    parser.add_argument("--frames", type=int, default=8)
    parser.add_argument("--symbols", type=int, default=13)
    parser.add_argument("--fail", action="store_true", help="every codeword fails its CRC")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check", action="store_true", help="check the monitor logs of a finished run")
    args = parser.parse_args()
    if args.check:
        return pass_tests.main_check(args.outdir)

    plan = build(args.frames, args.symbols, args.fail, args.seed)
    pass_tests.transmit(plan)
    pass_tests.first_pass(plan)
    decodable, robust = expect(plan, args.fail)
    pass_tests.write_files(plan, args.outdir, pass_tests.expectations(plan, dict(require_extra=args.fail)))
    total = sum(job.descriptor.num_cw for job in plan.jobs)
    print(f"{len(plan.frames)} frames of D = {args.symbols}, {len(plan.jobs)} jobs, {total} codewords, "
          f"{decodable} decode in the model, {robust} with margin")
    return 0


if __name__ == "__main__":
    sys.exit(main())
