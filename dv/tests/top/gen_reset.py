#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from bnc_model import frame, host  # noqa: E402
from gen_errors import POLL_TIMEOUT, Case, FramePlan, expect_reason, plan, small_config, window  # noqa: E402

# empty slots between the frame that reset interrupts and the next one, long enough for the
# whole setup to be written again
RESET_GAP = 6000

# run.regs idles until reset cuts it
IDLE_UNTIL_RESET = 400000


def build(seed, enabled=False):
    case = Case({2: host.BUDGET_OFF, 3: host.BUDGET_OFF}, seed)
    long_config = frame.FrameConfig(n=512, ncp=32, k=384, symbols=8, num_layers=1, nzc=389, root=5)
    config = small_config(1)
    cut = [plan("decoding when reset comes", 2, 1, 0x2E01, [(0, 191)], 0b1, 2, 4, 768),
           plan("decoding when reset comes", 3, 1, 0x3E02, [(192, 383)], 0b1, 2, 4, 768)]
    after = [plan("first frame after reset", 2, 2, 0x2E03, [(0, 191)], 0b1, 2, 1, 768,
                  out_addr=window(2)[0] + 0x1000, harq_out=window(2)[0] + 0x5_0000),
             plan("first frame after reset", 3, 2, 0x3E04, [(192, 383)], 0b1, 2, 1, 768,
                  out_addr=window(3)[0] + 0x1000, harq_out=window(3)[0] + 0x5_0000)]
    frames = [FramePlan(1, long_config, cut), FramePlan(2, config, after, gap=RESET_GAP)]
    case.transmit(frames)
    for job in cut:
        expect_reason(case, job, long_config, host.REASON_NONE)
    for job in after:
        expect_reason(case, job, config, host.REASON_NONE)

    # jobs of the interrupted frame never complete, and what they wrote before reset is not predicted
    for job in cut:
        job.completion = None
        job.codewords = [None] * job.descriptor.num_cw
        case.harq_expect[job.descriptor.tag] = [None] * job.descriptor.num_cw

    case.base_setup()
    setup = case.setup
    case.commit(setup, frames[0])
    for job in cut:
        case.push(setup, job)
    case.wait_queue(setup)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)
    case.run.idle(IDLE_UNTIL_RESET)

    # after reset: every register at its reset value again, then the whole setup
    saved = case.setup
    case.setup = host.Script()
    script = case.setup
    script.comment("reset cleared the queue, the ring, the armed configuration and the user table")
    if enabled:
        script.comment("CTRL.ENABLE was written in the first cycle after reset")
    for address, value in ((host.CTRL, int(enabled)), (host.STATUS, 0), (host.ERR_STATUS, 0), (host.JOB_LEVEL, 0),
                           (host.COMPL_LEVEL, 0), (host.FRAME_ARMED, 0), (host.FRAME_CURRENT, 0),
                           (host.CODE_STATUS, 0), (host.IRQ_STATUS, 0), (host.CRC_POLY, 0x864CFB)):
        script.read(address, value)
    for user in (2, 3):
        script.read(host.user_register(user, host.USER_CTRL), 0)
        script.read(host.user_register(user, host.USER_ERRORS0), 0)
    case.base_setup()
    case.commit(script, frames[1])
    for job in after:
        case.push(script, job)
    case.wait_queue(script)
    script.read(host.ERR_STATUS, 0)
    script.write(host.CTRL, 1)
    case.check_any_order(script, after, POLL_TIMEOUT)
    script.read(host.COMPL_LEVEL, 0, 0x3F)
    script.read(host.ERR_STATUS, 0)
    case.check_counters(script, after)
    case.after_reset = script
    case.setup = saved
    case.jobs = cut + after
    return case


def main():
    parser = argparse.ArgumentParser(description="reset in mid-traffic and the frame after it")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--enabled", action="store_true",
                        help="the testbench writes CTRL.ENABLE in the first cycle after reset (+reset_write)")
    args = parser.parse_args()

    case = build(args.seed, args.enabled)
    case.summary()
    case.write(args.outdir, check=False)
    case.after_reset.save(Path(args.outdir) / "after_reset.regs")
    return 0


if __name__ == "__main__":
    sys.exit(main())
