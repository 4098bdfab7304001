#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from bnc_model import frame, host  # noqa: E402
from gen_errors import POLL_TIMEOUT, SETUP_TIMEOUT, Case, FramePlan, expect_reason, plan, small_config  # noqa: E402

# a code table entry that the setup never loads
UNLOADED_ENTRY = 5


def rejected(note, user, tag, **changes):
    """A job on layer 0 of subcarriers 352 to 383, free of the admitted jobs, with one field broken."""
    job = plan(note, user, 1, tag, [(352, 383)], 0b01, 2, 1, 128, False)
    for name, value in changes.items():
        setattr(job.descriptor, name, value)
    return job


def case_reasons(seed):
    # two decoded jobs with three and four ranges, then one descriptor per remaining reason
    case = Case({user: host.BUDGET_OFF for user in range(1, 9)}, seed)
    config = small_config(2)
    three = plan("three ranges", 1, 1, 0x1701, [(0, 63), (128, 191), (256, 319)], 0b01, 2, 1, 768)
    four = plan("four ranges", 2, 1, 0x2702, [(0, 63), (96, 127), (192, 255), (320, 351)], 0b10, 2, 1, 768)
    pushes = [
        three,
        four,
        rejected("code entry not loaded", 3, 0x3703, code=UNLOADED_ENTRY),
        rejected("layer beyond the frame's layers", 4, 0x4704, layer_mask=0b100),
        rejected("C x E above the allocation", 5, 0x5705, num_cw=2),
        rejected("E not a multiple of Qm", 6, 0x6706, qm=4, length=130),
        rejected("MAX_PASSES 0", 7, 0x7707, max_passes=0),
        rejected("no codewords", 8, 0x8708, num_cw=0),
    ]
    reasons = [host.REASON_NONE, host.REASON_NONE, host.REASON_CODE, host.REASON_LAYERS, host.REASON_CAPACITY,
               host.REASON_LENGTH, host.REASON_PASSES, host.REASON_COUNT]
    frames = [FramePlan(1, config, pushes)]
    case.transmit(frames)
    for job, reason in zip(pushes, reasons):
        expect_reason(case, job, config, reason)

    case.base_setup()
    setup = case.setup
    case.commit(setup, frames[0])
    for job in pushes:
        case.push(setup, job)
    case.wait_queue(setup)
    case.check_immediate(setup, pushes[2:])
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)
    case.check_any_order(case.run, [three, four], POLL_TIMEOUT)
    case.finish()
    return case


def case_sizes(seed):
    # frames of 1024 points on three and four layers and of 2048 points on three layers, back to
    # back, the first with a 64-QAM job on three layers
    case = Case({1: host.BUDGET_OFF}, seed)
    case.snr_db = 32.0
    configs = [frame.FrameConfig(n=1024, ncp=64, k=384, symbols=2, num_layers=3, nzc=389, root=5),
               frame.FrameConfig(n=1024, ncp=64, k=384, symbols=1, num_layers=4, nzc=389, root=5),
               frame.FrameConfig(n=2048, ncp=64, k=384, symbols=1, num_layers=3, nzc=389, root=5)]
    job = plan("64-QAM on three layers", 1, 1, 0x1801, [(0, 63)], 0b111, 6, 3, 768)
    frames = [FramePlan(1, configs[0], [job]), FramePlan(2, configs[1], []), FramePlan(3, configs[2], [])]
    case.transmit(frames)
    expect_reason(case, job, configs[0], host.REASON_NONE)

    case.base_setup()
    setup = case.setup
    case.commit(setup, frames[0])
    case.push(setup, job)
    case.wait_queue(setup)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)

    run = case.run
    for previous, following in zip(frames, frames[1:]):
        run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | previous.frame_id, SETUP_TIMEOUT)
        case.commit(run, following)
    case.check(run, job.completion, POLL_TIMEOUT)
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 3, POLL_TIMEOUT)
    case.finish()
    return case


def case_sixteen(seed):
    # every user of the table in one frame, eight groups of 32 subcarriers on each of two layers
    case = Case({user: host.BUDGET_OFF for user in range(16)}, seed)
    config = frame.FrameConfig(n=512, ncp=32, k=256, symbols=13, num_layers=2, nzc=257, root=5)
    jobs = [plan(f"user {user} of sixteen", user, 1, 0x1900 | user, [(32 * (user // 2), 32 * (user // 2) + 31)],
                 1 << user % 2, 2, 1, 832) for user in range(16)]
    frames = [FramePlan(1, config, jobs)]
    case.transmit(frames)
    for job in jobs:
        expect_reason(case, job, config, host.REASON_NONE)

    case.base_setup()
    setup = case.setup
    case.commit(setup, frames[0])
    for job in jobs:
        case.push(setup, job)
    case.wait_queue(setup)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)
    case.check_any_order(case.run, jobs, POLL_TIMEOUT)
    case.finish()
    return case


def drop_empty_buffers(path):
    # a job with no codewords names no buffer, and the job tracker takes only ranges of one byte or more
    lines = path.read_text().splitlines()
    kept = [line for line in lines if line.startswith("#") or int(line.split()[1], 16) <= int(line.split()[2], 16)]
    path.write_text("\n".join(kept) + "\n")


CASES = {
    "reasons": case_reasons,
    "sizes": case_sizes,
    "sixteen": case_sixteen,
}


def main():
    parser = argparse.ArgumentParser(description="top-level cases of frame shapes, job shapes and reasons")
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
    drop_empty_buffers(Path(args.outdir) / "buffers.txt")
    return 0


if __name__ == "__main__":
    sys.exit(main())
