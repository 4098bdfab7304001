#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from bnc_model import coding, frame, host  # noqa: E402
from gen_errors import (CODE, CODE_ENTRY, LOW_SNR_DB, POLL_TIMEOUT, SETUP_TIMEOUT, Case, FramePlan,  # noqa: E402
                        ended_before_decoding, error_bit, error_bits, expect_reason, plan, small_config,
                        unpredicted, window)
from gen_corners import noise_report  # noqa: E402
import gen_harq  # noqa: E402
import gen_reset  # noqa: E402

IRQ_ERROR = 1 << 1
IRQ_FRAME_END = 1 << 3
PIN_FRAME = 1 << 2
JOB_BUSY = 1 << 3
JOB_WAIT = 1 << 4
FRAME_CUT_BIT = 8
CHANNEL_LOST_BIT = 10

# WATCHDOG of the job that expires while it waits for its frame, and the wait before the
# antennas start, which is longer than the limit and the 40 cycles of detection lag
WATCHDOG_WAITING = 2000
WAIT_BEFORE_FRAME = 3000

# idle sample slots ahead of the frame after the lost one, so that its estimate comes well after
# the noise status is read
LOST_GAP = 4000


class CutCase(Case):
    """Case whose antenna files leave out runs of samples, so that the next frame starts early."""

    def __init__(self, users, seed):
        super().__init__(users, seed)
        self.left_out = []

    def antenna_files(self, outdir):
        super().antenna_files(outdir)
        for antenna in range(4):
            path = Path(outdir) / f"ant{antenna}.hex"
            lines = path.read_text().splitlines()
            kept = []
            index = 0
            for line in lines:
                if line[0] in "GP":
                    kept.append(line)
                    continue
                if not any(first <= index < last for first, last in self.left_out):
                    kept.append(line)
                index += 1
            path.write_text("\n".join(kept) + "\n")


def case_stages(seed):
    # user 4 ends by watchdog before its frame starts, user 1 is aborted before the frame starts,
    # user 2 once the frame's last data symbol has arrived, and user 3 decodes
    case = Case({user: host.BUDGET_OFF for user in (1, 2, 3, 4)}, seed)
    config = frame.FrameConfig(n=512, ncp=32, k=384, symbols=4, num_layers=2, nzc=389, root=5)
    waiting = plan("watchdog expires before the frame", 4, 1, 0x4C04, [(0, 127)], 0b10, 2, 1, 1024)
    early = plan("aborted before the frame", 1, 1, 0x1C01, [(0, 127)], 0b01, 2, 1, 1024)
    late = plan("aborted after the last symbol", 2, 1, 0x2C02, [(128, 255)], 0b11, 2, 1, 2048)
    other = plan("other user, same frame", 3, 1, 0x3C03, [(256, 383)], 0b11, 2, 2, 1024)
    jobs = [waiting, early, late, other]
    frames = [FramePlan(1, config, jobs)]
    case.transmit(frames)
    for job in jobs:
        expect_reason(case, job, config, host.REASON_NONE)
    ended_before_decoding(case, waiting, host.WATCHDOG_STATUS)
    ended_before_decoding(case, early, host.ABORT)
    # the one codeword of user 2 takes LLRs from the last data symbol, whose detection cannot
    # have ended when the frame end is signalled
    ended_before_decoding(case, late, host.ABORT)

    case.base_setup()
    setup = case.setup
    setup.write(host.IRQ_ENABLE, IRQ_FRAME_END)
    case.commit(setup, frames[0])
    setup.write(host.WATCHDOG, WATCHDOG_WAITING)
    case.push(setup, waiting)
    case.wait_queue(setup)
    setup.idle(WAIT_BEFORE_FRAME)
    setup.write(host.WATCHDOG, 0)
    for job in (early, late, other):
        case.push(setup, job)
    case.wait_queue(setup)
    setup.comment("abort of an admitted job whose frame has not started")
    setup.write(host.JOB_ABORT, early.descriptor.tag)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)

    run = case.run
    run.comment("abort as the frame's last data symbol arrives")
    run.wait_interrupts(PIN_FRAME, PIN_FRAME, POLL_TIMEOUT)
    run.write(host.JOB_ABORT, late.descriptor.tag)
    run.read(host.IRQ_STATUS, IRQ_FRAME_END, IRQ_FRAME_END)
    run.write(host.IRQ_STATUS, IRQ_FRAME_END | 1 << 2)
    case.check_any_order(run, jobs, POLL_TIMEOUT)
    case.finish()
    return case


def case_cut(seed):
    # frame 1 loses its last two data symbols, so frame 2 starts inside it
    case = CutCase({5: host.BUDGET_OFF, 6: host.BUDGET_OFF}, seed)
    config = frame.FrameConfig(n=512, ncp=32, k=384, symbols=4, num_layers=1, nzc=389, root=5)
    cut = plan("frame cut after two data symbols", 5, 1, 0x5D01, [(0, 383)], 0b1, 2, 4, 768)
    after = plan("frame that cuts it", 6, 2, 0x6D02, [(0, 191)], 0b1, 2, 1, 768)
    frames = [FramePlan(1, config, [cut]), FramePlan(2, small_config(1), [after])]
    case.transmit(frames)
    start = frames[0].signal.start
    case.left_out = [(start + 3 * config.symbol_length, start + config.length)]
    expect_reason(case, cut, config, host.REASON_NONE)

    completion = cut.completion
    completion.input_error = 1
    completion.status = host.INPUT_ERROR
    unpredicted(cut, ["crc_pass", "decode_fail", "passes", "data_valid", "harq_valid"])
    case.harq_expect[cut.descriptor.tag] = [None] * cut.descriptor.num_cw

    case.base_setup()
    setup = case.setup
    setup.write(host.IRQ_ENABLE, IRQ_ERROR)
    case.commit(setup, frames[0])
    case.push(setup, cut)
    case.wait_queue(setup)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)

    run = case.run
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 1, SETUP_TIMEOUT)
    case.commit(run, frames[1])
    expect_reason(case, after, small_config(1), host.REASON_NONE)
    case.push(run, after)
    case.wait_queue(run)
    case.check_any_order(run, [cut, after], POLL_TIMEOUT)
    run.read(host.FRAME_DROPS, 0)
    error_bit(run, FRAME_CUT_BIT)
    case.finish()
    return case


def case_harq_write(seed):
    # every codeword fails, and the HARQ output of codeword 0 answers SLVERR
    case = Case({5: host.BUDGET_OFF}, seed)
    case.snr_db = LOW_SNR_DB
    config = small_config(1)
    failing = plan("HARQ output answers SLVERR", 5, 1, 0x5E31, [(0, 383)], 0b1, 2, 2, 768)
    frames = [FramePlan(1, config, [failing])]
    case.transmit(frames)
    expect_reason(case, failing, config, host.REASON_NONE)
    if any(codeword.received.crc_pass for codeword in failing.codewords):
        raise ValueError("a codeword decodes in the model")
    for codeword in failing.codewords:
        codeword.robust = True
    first = failing.descriptor.harq_out
    case.errors.append((first, first + coding.harq_stride(CODE) - 1))

    completion = failing.completion
    completion.write_error_count = 1
    completion.harq_valid = 0
    completion.status = host.completion_status(completion)
    case.harq_expect[failing.descriptor.tag] = [None] * failing.descriptor.num_cw
    unpredicted(failing, [])

    case.base_setup()
    setup = case.setup
    case.commit(setup, frames[0])
    case.push(setup, failing)
    case.wait_queue(setup)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)
    case.check(case.run, failing.completion, POLL_TIMEOUT)
    case.finish()
    return case


def case_harq_rv(seed):
    """A failing first transmission, a retransmission with RV 1 that fails and one with RV 0 that passes."""
    case = Case({5: host.BUDGET_OFF}, seed)
    config = small_config(1)
    base, limit = window(5)
    first = plan("first transmission, CRC fails", 5, 1, 0x5A11, [(0, 383)], 0b1, 2, 2, 768,
                 harq_out=base + 0x4_0000, harq_in=limit + 0x10_0000)
    frame.fill_payloads(first.job, case.rng)
    second = gen_harq.retransmission(first, "retransmission RV 1, CRC fails", 2, 0x5A12, 1, base + 0x4_0000,
                                     base + 0x5_0000)
    third = gen_harq.retransmission(second, "retransmission RV 0, CRC passes", 3, 0x5A13, 0, base + 0x5_0000,
                                    base + 0x6_0000)
    third.descriptor.out_addr = base + 0x2000

    frames = [FramePlan(1, config, [first]), FramePlan(2, config, [second], gap=gen_harq.LONG_GAP),
              FramePlan(3, config, [third], gap=gen_harq.LONG_GAP)]
    case.transmit(frames)
    users = [case.users.get(user, host.User()) for user in range(16)]
    for job in (first, second, third):
        case.jobs.append(job)
        if host.validate(job.descriptor, config, users, {CODE_ENTRY: CODE}, []) != host.REASON_NONE:
            raise ValueError(f"{job.note}: not valid")

    images = gen_harq.decode_with_prior(case, first, gen_harq.OTHER_POLY)
    priors = [coding.harq_prior(image, CODE.ncb) for image in images]
    images = gen_harq.decode_with_prior(case, second, gen_harq.OTHER_POLY, priors)
    priors = [coding.harq_prior(image, CODE.ncb) for image in images]
    gen_harq.decode_with_prior(case, third, gen_harq.SENT_POLY, priors)
    if any(item.received.crc_pass for item in first.codewords + second.codewords):
        raise ValueError("a pass meant to fail its CRC passes")
    if not all(item.received.crc_pass for item in third.codewords):
        raise ValueError("the last retransmission does not pass its CRC")

    case.base_setup()
    setup = case.setup
    setup.write(host.CRC_POLY, gen_harq.OTHER_POLY)
    gen_harq.start_frame(case, setup, frames[0], [first])
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)

    run = case.run
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 1, SETUP_TIMEOUT)
    case.check(run, first.completion, POLL_TIMEOUT)
    gen_harq.start_frame(case, run, frames[1], [second])
    case.check(run, second.completion, POLL_TIMEOUT)
    run.write(host.CRC_POLY, gen_harq.SENT_POLY)
    gen_harq.start_frame(case, run, frames[2], [third])
    case.check(run, third.completion, POLL_TIMEOUT)
    case.finish()
    return case


def case_channel_lost(seed):
    # Frames 1 and 2 end right after their pilots, so the pilots of frames 1 to 3 arrive back to
    # back. Frame 1 holds 1600 channel-ring entries until Gram has read each of them twice at one
    # read in four cycles, which cannot end before cycle 29437 from frame 1's start, while frame
    # 3's pilot reaches the FFT at cycle 23808. Frame 3 therefore finds 704 free entries for its
    # 896 and is lost, and frame 4 needs 384 and fits beside frames 1 and 2.
    case = CutCase({5: host.BUDGET_OFF, 6: host.BUDGET_OFF, 7: host.BUDGET_OFF}, seed)
    wide = frame.FrameConfig(n=2048, ncp=64, k=1600, symbols=1, num_layers=1, nzc=1601, root=7)
    cut = frame.FrameConfig(n=1024, ncp=32, k=896, symbols=1, num_layers=1, nzc=907, root=5)
    pilot_only = plan("frame cut after its pilot", 7, 2, 0x7F42, [(0, 383)], 0b1, 2, 1, 768)
    lost = plan("frame lost for channel-ring room", 5, 3, 0x5F43, [(0, 383)], 0b1, 2, 1, 768)
    after = plan("frame after the lost one", 6, 4, 0x6F44, [(0, 191)], 0b1, 2, 1, 768)
    frames = [FramePlan(1, wide, []), FramePlan(2, cut, [pilot_only]), FramePlan(3, cut, [lost]),
              FramePlan(4, small_config(1), [after], gap=LOST_GAP)]
    case.transmit(frames)
    case.left_out = [(item.signal.start + item.config.symbol_length, item.signal.start + item.config.length)
                     for item in frames[:2]]
    for job, config in ((pilot_only, cut), (lost, cut), (after, small_config(1))):
        expect_reason(case, job, config, host.REASON_NONE)
    for job in (pilot_only, lost):
        job.completion.input_error = 1
        ended_before_decoding(case, job, host.INPUT_ERROR)

    case.base_setup()
    setup = case.setup
    setup.write(host.IRQ_ENABLE, IRQ_ERROR)
    case.commit(setup, frames[0])
    setup.comment("jobs of frames 2 and 3 wait at the head until their frames are armed")
    case.push(setup, pilot_only)
    case.push(setup, lost)
    setup.poll(host.STATUS, JOB_BUSY | JOB_WAIT, JOB_BUSY | JOB_WAIT, SETUP_TIMEOUT)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)

    run = case.run
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 1, SETUP_TIMEOUT)
    case.commit(run, frames[1])
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 2, SETUP_TIMEOUT)
    case.commit(run, frames[2])
    case.wait_queue(run)
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 3, SETUP_TIMEOUT)
    case.commit(run, frames[3])
    case.push(run, after)
    case.wait_queue(run)

    case.check(run, pilot_only.completion, POLL_TIMEOUT)
    case.check(run, lost.completion, POLL_TIMEOUT)
    run.read(host.ERR_STATUS, 1 << FRAME_CUT_BIT | 1 << CHANNEL_LOST_BIT)
    run.comment("the lost frame leaves the noise status of frame 2")
    noise_report(run, frames[1], 2)
    case.check(run, after.completion, POLL_TIMEOUT)
    noise_report(run, frames[3], 3)
    error_bits(run, 1 << FRAME_CUT_BIT | 1 << CHANNEL_LOST_BIT)
    case.finish()
    return case


def case_reset_host(seed):
    # the reset test of gen_reset.py with the host reading ID until reset cuts the read
    case = gen_reset.build(seed)
    case.run = host.Script()
    case.run.comment("a read that never matches keeps the host port busy until reset")
    case.run.poll(host.ID, 0xFFFFFFFF, 0, gen_reset.IDLE_UNTIL_RESET)
    return case


CASES = {
    "stages": case_stages,
    "cut": case_cut,
    "harq_write": case_harq_write,
    "harq_rv": case_harq_rv,
    "reset_host": case_reset_host,
    "channel_lost": case_channel_lost,
}


def main():
    parser = argparse.ArgumentParser(description="top-level cases of abort and watchdog stages, cut frames, "
                                                 "HARQ and a reset during a host access")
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
    if args.case == "reset_host":
        case.write(args.outdir, check=False)
        case.after_reset.save(Path(args.outdir) / "after_reset.regs")
    else:
        case.write(args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
