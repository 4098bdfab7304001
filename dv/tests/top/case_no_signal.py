#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bnc_model import channel, coding, frame, host, scenario  # noqa: E402
from bnc_model.codes import project_code  # noqa: E402

WINDOW_BASE = 0x01_0000_0000
WINDOW_STRIDE = 0x100_0000
WINDOW_SIZE = 0x10_0000

# one payload bit, so a codeword with few received bits decodes to a block of zeros
ONE_BIT_CODE = coding.Code(np.array([[3, 17]]), 25, k0=(0, 12, 25, 37), max_iterations=8, name="bg_1x2_z25")


def user_job(user, tag, layer_mask, k, code, entry, codewords, length):
    base = WINDOW_BASE + user * WINDOW_STRIDE
    descriptor = host.Descriptor(
        tag=tag, user=user, frame_id=1, qm=2, code=entry, rv=0, new_data=1, layer_mask=layer_mask,
        ranges=[(0, k - 1)], pass_weight=4, max_passes=1, num_cw=codewords, length=length,
        harq_in=base + 0x8_0000, harq_out=base + 0x4_0000, out_addr=base)
    job = frame.Job(user, descriptor.ranges, layer_mask, 2, code, codewords, length)
    return scenario.UserJob(descriptor, job)


def users(numbers):
    return {user: host.User(enable=1, quota=128, window_base=WINDOW_BASE + user * WINDOW_STRIDE,
                            window_limit=WINDOW_BASE + user * WINDOW_STRIDE + WINDOW_SIZE)
            for user in numbers}


def silent_user(seed):
    # user 1 owns layer 1 and sends neither pilot nor data, so its layer has no path to any antenna
    config = frame.FrameConfig(n=512, ncp=32, k=448, symbols=1, num_layers=2, nzc=443, root=5)
    taps = channel.kronecker_taps(np.random.default_rng(seed + 1000))
    taps.matrices[:, :, 1] = 0
    jobs = [user_job(0, 0x0A00, 0b01, config.k, ONE_BIT_CODE, 0, 8, 112),
            user_job(1, 0x1A01, 0b10, config.k, ONE_BIT_CODE, 0, 64, 14)]
    return scenario.Scenario(config=config, frame_id=1, tap_window=32, codes={0: ONE_BIT_CODE}, users=users((0, 1)),
                             jobs=jobs, taps=taps, snr_db=55.0, seed=seed, check_failures=True)


def dead_layer(seed):
    # layer l reaches antenna l alone and antenna 1 delivers zeros, so layer 1 is not heard at all
    config = frame.FrameConfig(n=512, ncp=32, k=448, symbols=2, num_layers=2, nzc=443, root=5)
    code = project_code("bg_4x24_z30")
    matrix = np.zeros((channel.NUM_ANT, 2), dtype=complex)
    matrix[0, 0] = 1
    matrix[1, 1] = 1
    jobs = [user_job(0, 0x0B00, 0b01, config.k, code, 0, 2, 896),
            user_job(1, 0x1B01, 0b10, config.k, code, 0, 2, 896)]
    return scenario.Scenario(config=config, frame_id=1, tap_window=32, codes={0: code}, users=users((0, 1)),
                             jobs=jobs, taps=channel.flat_taps(matrix), snr_db=60.0, seed=seed,
                             dead_antennas=(1,), check_failures=True)


CASES = {"silent_user": (silent_user, 4), "dead_layer": (dead_layer, 1)}


def main():
    parser = argparse.ArgumentParser(description="jobs of a layer that no antenna hears")
    parser.add_argument("outdir")
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    parser.add_argument("--seed", type=int)
    args = parser.parse_args()

    build, seed = CASES[args.case]
    setup = build(seed if args.seed is None else args.seed)
    setup.config.check()
    run = scenario.run_model(setup)

    for result in run.jobs:
        descriptor = result.entry.descriptor
        passed = sum(codeword.received.crc_pass for codeword in result.codewords)
        robust = sum(codeword.robust for codeword in result.codewords)
        failed = sum(codeword.certain_fail for codeword in result.codewords)
        zero = sum(not np.any(codeword.received.l_in) for codeword in result.codewords)
        print(f"user {descriptor.user}: {passed} of {descriptor.num_cw} codewords pass in the model, "
              f"{robust} with margin, {failed} fail in every trial, {zero} with every LLR zero")

    heard, unheard = run.jobs
    problems = []
    if not all(codeword.robust for codeword in heard.codewords):
        problems.append("user 0: not every codeword decodes with margin")
    if not all(codeword.certain_fail for codeword in unheard.codewords):
        problems.append("user 1: not every codeword fails in every trial")
    if problems:
        print("\n".join(problems), file=sys.stderr)
        return 1

    frame_cycles = 4 * (setup.config.symbols + 1) * setup.config.symbol_length
    scenario.write_files(run, args.outdir, timeout=20 * frame_cycles + 100000)
    return 0


if __name__ == "__main__":
    sys.exit(main())
