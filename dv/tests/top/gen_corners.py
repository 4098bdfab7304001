#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from bnc_model import channel, frame, host, receiver  # noqa: E402
from gen_errors import (POLL_TIMEOUT, SETUP_TIMEOUT, Case, FramePlan, expect_reason,  # noqa: E402
                        plan, range_word)


class CornerCase(Case):
    """Case with its own SNR, fixed channel taps per frame and antennas whose samples are zero."""

    def __init__(self, users, seed, snr_db, taps=None, dead=()):
        super().__init__(users, seed)
        self.snr_db = snr_db
        self.fixed_taps = taps
        self.dead = dead

    def frame_taps(self):
        return self.fixed_taps if self.fixed_taps is not None else super().frame_taps()

    def receive(self, stream):
        for antenna in self.dead:
            stream.samples[antenna] = 0


def noise_report(script, plan_entry, count, timeout=None):
    """NOISE_FRAME and NOISE_VAR of one frame against the model, read as a consistent pair."""
    word = host.noise_frame_word(plan_entry.frame_id, count)
    script.comment(f"pooled noise variance of frame {plan_entry.frame_id}, {plan_entry.noise_var} in the model")
    if timeout is None:
        script.read(host.NOISE_FRAME, word)
    else:
        script.poll(host.NOISE_FRAME, 0xFFFFFFFF, word, timeout)
    script.read(host.NOISE_VAR, plan_entry.noise_var)
    script.read(host.NOISE_FRAME, word)


def print_intervals(plan_entry):
    estimate = plan_entry.estimate
    for block in estimate.blocks:
        print(f"frame {plan_entry.frame_id} interval {block.first} to {block.first + block.length - 1}: "
              f"noise_var {block.noise_var}")
    print(f"frame {plan_entry.frame_id} pooled noise_var {estimate.noise_var}")


def one_frame(case, config, jobs):
    frames = [FramePlan(1, config, jobs)]
    case.transmit(frames)
    for job in jobs:
        expect_reason(case, job, config, host.REASON_NONE)
    case.base_setup()
    case.commit(case.setup, frames[0])
    for job in jobs:
        case.push(case.setup, job)
    case.wait_queue(case.setup)
    case.setup.read(host.ERR_STATUS, 0)
    case.setup.write(host.CTRL, 1)
    case.check_any_order(case.run, jobs, POLL_TIMEOUT)
    noise_report(case.run, frames[0], 1)
    case.finish()
    print_intervals(frames[0])
    return frames


def case_dead_antenna(seed):
    # antenna 3 delivers exact zeros and the other three see a flat channel with no noise beyond
    # quantization, so sigma^2 is as small as the estimator makes it and H has a zero row
    rng = np.random.default_rng(seed + 100)
    matrix = channel.complex_gaussian(rng, (channel.NUM_ANT, 3)) / np.sqrt(3)
    case = CornerCase({5: host.BUDGET_OFF, 6: host.BUDGET_OFF}, seed, snr_db=200.0, taps=channel.flat_taps(matrix),
                      dead=(3,))
    config = frame.FrameConfig(n=512, ncp=32, k=384, symbols=2, num_layers=3, nzc=389, root=5)
    jobs = [plan("two layers, dead antenna", 5, 1, 0x5D01, [(0, 191)], 0b011, 2, 2, 768),
            plan("third layer, dead antenna", 6, 1, 0x6D02, [(0, 383)], 0b100, 2, 2, 768)]
    frames = one_frame(case, config, jobs)
    estimate = frames[0].estimate
    if np.any(estimate.channel[:, 3, :]):
        raise ValueError("the estimate of the dead antenna is not zero")
    sigma2 = receiver.floored_noise(estimate.channel, estimate.subcarrier_noise_var, host.NOISE_FLOOR_RESET)
    unfloored = estimate.subcarrier_noise_var * 2.0 ** -receiver.NOISE_VAR_FRAC
    floored = int(np.sum(sigma2 > unfloored))
    print(f"{floored} of {config.k} subcarriers have sigma^2 at NOISE_FLOOR {host.NOISE_FLOOR_RESET}")
    return case


def case_zero_element(seed):
    # layer 1 reaches no antenna, so at subcarriers where its whole estimate rounds to zero the
    # Gram element between layers 0 and 1 is an exact zero that the QR must eliminate
    matrix = np.zeros((channel.NUM_ANT, 2), dtype=complex)
    matrix[:, 0] = [0.9 + 0.3j, -0.4 + 0.7j, 0.5 - 0.6j, -0.8 - 0.2j]
    case = CornerCase({5: host.BUDGET_OFF}, seed, snr_db=200.0, taps=channel.flat_taps(matrix))
    config = frame.FrameConfig(n=512, ncp=32, k=384, symbols=2, num_layers=2, nzc=389, root=5)
    jobs = [plan("layer 0 beside an empty layer 1", 5, 1, 0x5D11, [(0, 383)], 0b01, 2, 2, 768)]
    frames = one_frame(case, config, jobs)
    layer = frames[0].estimate.channel[:, :, 1]
    zero_columns = int(np.sum(np.all(layer == 0, axis=1)))
    print(f"{zero_columns} subcarriers with an all-zero layer-1 estimate, "
          f"{int(np.sum(layer == 0))} zero elements in H")
    if zero_columns == 0:
        raise ValueError("no subcarrier has an exact zero to eliminate")
    return case


def case_fft_change(seed):
    # back-to-back frames of 2048, 512 and 1024 points, one data symbol each
    case = CornerCase({4: host.BUDGET_OFF, 5: host.BUDGET_OFF, 6: host.BUDGET_OFF}, seed, snr_db=30.0)
    configs = [frame.FrameConfig(n=2048, ncp=64, k=384, symbols=1, num_layers=1, nzc=389, root=5),
               frame.FrameConfig(n=512, ncp=32, k=384, symbols=1, num_layers=1, nzc=389, root=5),
               frame.FrameConfig(n=1024, ncp=64, k=384, symbols=1, num_layers=1, nzc=389, root=5)]
    jobs = [plan(f"{config.n}-point frame", 4 + index, 1 + index, 0x4F01 + index, [(0, 383)], 0b1, 2, 1, 768)
            for index, config in enumerate(configs)]
    frames = [FramePlan(1 + index, config, [job]) for index, (config, job) in enumerate(zip(configs, jobs))]
    case.transmit(frames)

    case.base_setup()
    setup = case.setup
    case.commit(setup, frames[0])
    expect_reason(case, jobs[0], configs[0], host.REASON_NONE)
    case.push(setup, jobs[0])
    case.wait_queue(setup)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)

    run = case.run
    for index in (1, 2):
        run.comment(f"frame {index + 1} is armed while frame {index} arrives")
        run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | index, SETUP_TIMEOUT * 4)
        case.commit(run, frames[index])
        expect_reason(case, jobs[index], configs[index], host.REASON_NONE)
        case.push(run, jobs[index])
        case.wait_queue(run)

    # The 2048-point pilot leaves the FFT after the 512-point frame has started, so the
    # reports are polled only once every frame is armed, to avoid making frame 3 late.
    noise_report(run, frames[0], 1, POLL_TIMEOUT)
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 3, SETUP_TIMEOUT * 4)
    noise_report(run, frames[1], 2, POLL_TIMEOUT)
    case.check_any_order(run, jobs, POLL_TIMEOUT)
    noise_report(run, frames[2], 3)
    case.finish()
    for plan_entry in frames:
        print_intervals(plan_entry)
    return case


def guard_jobs(config, frame_id, first_user, tag_base):
    """Jobs of one frame at the widest band that N allows, two of them against the guard band."""
    k = config.k
    symbols = config.symbols
    layers = config.num_layers
    mask = (1 << layers) - 1
    inner = [(32, k - 33)]
    inner_bits = symbols * (k - 64) * layers * 2
    edges = [(0, 31), (k - 32, k - 1)]
    length = next(length for length in (768, 1024) if inner_bits % length == 0)
    admitted = [
        plan(f"k = 0 to 31 and {k - 32} to {k - 1}", first_user, frame_id, tag_base + 1, edges, mask, 2, 1,
             symbols * 64 * layers * 2),
        plan("between the edge ranges", first_user + 1, frame_id, tag_base + 2, inner, mask, 2,
             inner_bits // length, length),
    ]
    # LAST at or above K reaches into the guard band, which validation refuses as RANGES
    rejected = [
        plan(f"range {k - 32} to {k + 31} across the band edge", first_user + 2, frame_id, tag_base + 3,
             [(k - 32, k + 31)], 0b1, 2, 1, symbols * 64 * 2, on_air=False),
        plan(f"range {k} to {k + 31} wholly in the guard band", first_user + 3, frame_id, tag_base + 4,
             [(k, k + 31)], 0b1, 2, 1, symbols * 32 * 2, on_air=False),
        plan("second range up to LAST 2047", first_user + 4, frame_id, tag_base + 5, [(0, 31), (k - 32, 2047)],
             0b1, 2, 1, symbols * 64 * 2, on_air=False),
        # off the grid as well, and RANGES comes first in the reason order
        plan(f"range {k - 32} to {k}, one subcarrier into the guard band", first_user + 5, frame_id, tag_base + 6,
             [(k - 32, k)], 0b1, 2, 1, symbols * 33 * 2, on_air=False),
    ]
    return admitted, rejected


def case_guard(seed, configs=None):
    # K = N - N/8 leaves the narrowest guard band, at 512 and 1024 points in back-to-back frames
    configs = configs or [frame.FrameConfig(n=512, ncp=32, k=448, symbols=6, num_layers=1, nzc=443, root=5),
                          frame.FrameConfig(n=1024, ncp=64, k=896, symbols=6, num_layers=1, nzc=887, root=7)]
    users = {user: host.BUDGET_OFF for user in range(1, 13)}
    case = Case(users, seed)
    groups = [guard_jobs(configs[0], 1, 1, 0x6A00), guard_jobs(configs[1], 2, 7, 0x6B00)]
    frames = [FramePlan(1 + index, config, admitted + rejected)
              for index, (config, (admitted, rejected)) in enumerate(zip(configs, groups))]
    case.transmit(frames)

    def validate(index):
        admitted, rejected = groups[index]
        for job in admitted:
            expect_reason(case, job, configs[index], host.REASON_NONE)
        for job in rejected:
            expect_reason(case, job, configs[index], host.REASON_RANGES)
        return admitted, rejected

    case.base_setup()
    setup = case.setup
    case.commit(setup, frames[0])
    admitted, rejected = validate(0)
    for job in admitted + rejected:
        case.push(setup, job)
    case.wait_queue(setup)
    case.check_immediate(setup, rejected)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)

    run = case.run
    run.comment("frame 2 is armed while frame 1 arrives")
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 1, SETUP_TIMEOUT * 4)
    case.commit(run, frames[1])
    admitted, rejected = validate(1)
    for job in admitted + rejected:
        case.push(run, job)
    case.wait_queue(run)
    run.comment(f"pooled noise variance of frame 1, {frames[0].noise_var} in the model")
    run.poll(host.NOISE_FRAME, 0xFFFFFFFF, host.noise_frame_word(1, 1), SETUP_TIMEOUT * 4)
    run.read(host.NOISE_VAR, frames[0].noise_var)
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 2, SETUP_TIMEOUT * 4)
    case.check_any_order(run, groups[0][0] + groups[1][0] + groups[1][1], POLL_TIMEOUT)
    case.finish()
    run.comment(f"pooled noise variance of frame 2, {frames[1].noise_var} in the model")
    run.read(host.NOISE_FRAME, host.noise_frame_word(2, 2))
    run.read(host.NOISE_VAR, frames[1].noise_var)
    for job in groups[0][1] + groups[1][1]:
        words = [range_word(first, last) for first, last in job.descriptor.ranges]
        print(f"{job.note}: range words {' '.join(f'{word:08x}' for word in words)}")
    return case


def case_guard_layers(seed):
    # the same allocations on four layers, two data symbols each
    return case_guard(seed, [frame.FrameConfig(n=512, ncp=32, k=448, symbols=2, num_layers=4, nzc=443, root=5),
                             frame.FrameConfig(n=1024, ncp=64, k=896, symbols=2, num_layers=4, nzc=887,
                                               root=7)])


CASES = {
    "dead_antenna": case_dead_antenna,
    "zero_element": case_zero_element,
    "fft_change": case_fft_change,
    "guard": case_guard,
    "guard_layers": case_guard_layers,
}


def main():
    parser = argparse.ArgumentParser(description="top-level corner cases")
    parser.add_argument("outdir")
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    case = CASES[args.case](args.seed)
    case.summary()
    problems = case.fragile()
    if problems:
        print("\n".join(problems), file=sys.stderr)
        return 1
    case.write(args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
