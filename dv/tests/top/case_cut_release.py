#!/usr/bin/env python3
import argparse
import sys
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from bnc_model import frame, host  # noqa: E402
from case_events import CutCase  # noqa: E402
from gen_corners import noise_report  # noqa: E402
from gen_errors import POLL_TIMEOUT, SETUP_TIMEOUT, FramePlan, ended_before_decoding, expect_reason, plan, \
    unpredicted, window  # noqa: E402

SAMPLE_CYCLES = 4
# every job has its own output and HARQ buffers, because users are shared by several frames
BUFFER_STRIDE = 0x1000
FRAME_CUT = 1 << 8
STATUS_QUIET = host.STATUS_JOB_BUSY | host.STATUS_JOB_WAIT | host.STATUS_COMPL_FULL | host.STATUS_RECORDS_FULL

# idle cycles after the last completion, after which the records must still read free
QUIET_CYCLES = 20000

# The decoded job of "weights" would wait for ever for its weights, so the watchdog ends it
# well inside the poll timeout. A decode needs far less.
WEIGHTS_WATCHDOG = 80000

# The final frame of the record cases keeps K = 64 but carries six data symbols, because one
# data symbol (E = 128) is too short for the code's 576 information bits.
FINAL_SYMBOLS = 6


@dataclass
class Stimulus:
    cut_frames: int
    # sample of each cut frame, from its frame start, that carries the next frame's TUSER
    cut_at: int
    symbols: int = 1
    ncp: int = 32
    k: int = 64
    nzc: int = 67
    # a job in every frame, or only in the final one
    every_frame: bool = True

    def config(self, symbols=None):
        return frame.FrameConfig(n=512, ncp=self.ncp, k=self.k, symbols=symbols or self.symbols, num_layers=1,
                                 nzc=self.nzc, root=5)

    @property
    def pilot_received(self):
        return self.cut_at >= self.config().symbol_length

    @property
    def data_received(self):
        """Data symbols of a cut frame that arrive whole."""
        return max(self.cut_at // self.config().symbol_length - 1, 0)


# With a cut frame that never releases its record, the job of the sixteenth frame is the first
# that waits, so twenty cut frames show it in every record case.
CASES = {
    "after_pilot": Stimulus(20, 546),
    "pilot": Stimulus(20, 300),
    "pilot_end": Stimulus(20, 530),
    "data": Stimulus(20, 800),
    "second_data": Stimulus(20, 2 * 544 + 32 + 256, symbols=2),
    "weights": Stimulus(7, 530, ncp=16, k=448, nzc=443, every_frame=False),
}


def user_of(frame_id):
    return 1 + (frame_id - 1) % 8


def job_of(frame_id, config):
    base, _ = window(user_of(frame_id))
    return plan(f"frame {frame_id}", user_of(frame_id), frame_id, 0x8100 + frame_id, [(0, config.k - 1)], 0b1, 2, 1,
                2 * config.k * config.symbols, out_addr=base + frame_id * BUFFER_STRIDE,
                harq_out=base + 0x4_0000 + frame_id * BUFFER_STRIDE)


def build(stimulus, seed):
    final = stimulus.cut_frames + 1
    configs = {frame_id: stimulus.config() for frame_id in range(1, final)}
    configs[final] = stimulus.config(FINAL_SYMBOLS if stimulus.every_frame else None)
    case = CutCase({user_of(frame_id): host.BUDGET_OFF for frame_id in configs}, seed)
    jobs = {frame_id: job_of(frame_id, config) for frame_id, config in configs.items()
            if stimulus.every_frame or frame_id == final}
    frames = [FramePlan(frame_id, config, [jobs[frame_id]] if frame_id in jobs else [])
              for frame_id, config in configs.items()]
    case.transmit(frames)
    case.left_out = [(item.signal.start + stimulus.cut_at, item.signal.start + item.config.length)
                     for item in frames[:-1]]

    for frame_id, job in jobs.items():
        expect_reason(case, job, configs[frame_id], host.REASON_NONE)
        if frame_id == final:
            continue
        job.completion.input_error = 1
        if stimulus.data_received:
            # a pass may have begun on the received data symbol, so the decode fields are left open
            job.completion.status = host.INPUT_ERROR
            unpredicted(job, ["crc_pass", "decode_fail", "passes", "data_valid", "harq_valid"])
            case.harq_expect[job.descriptor.tag] = [None] * job.descriptor.num_cw
        else:
            ended_before_decoding(case, job, host.INPUT_ERROR)
            job.codewords = [None] * job.descriptor.num_cw
    return case, frames, jobs


def arm(case, script, plan_entry, period, running=None):
    case.commit(script, plan_entry)
    for job in plan_entry.jobs:
        case.push(script, job)
        script.poll(host.JOB_LEVEL, 0x1F, 0, period)
        script.poll(host.STATUS, host.STATUS_JOB_BUSY | host.STATUS_JOB_WAIT, 0, period)
        if running is not None:
            # A job that waits for a record leaves the queue as LATE at its frame start, so the
            # polls alone would pass. The frame before must still be the current one.
            script.comment(f"frame {plan_entry.frame_id}'s job admitted while frame {running} runs")
            script.read(host.FRAME_CURRENT, host.FRAME_VALID | running, host.FRAME_VALID | 0xFF)


def generate(stimulus, seed):
    case, frames, jobs = build(stimulus, seed)
    final = frames[-1].frame_id
    period = SAMPLE_CYCLES * stimulus.cut_at

    case.base_setup()
    setup = case.setup
    if not stimulus.every_frame:
        setup.write(host.WATCHDOG, WEIGHTS_WATCHDOG)
    arm(case, setup, frames[0], SETUP_TIMEOUT)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)

    run = case.run
    for plan_entry in frames[1:]:
        previous = plan_entry.frame_id - 1
        run.comment(f"frame {previous} has started, frame {plan_entry.frame_id} cuts it at sample {stimulus.cut_at}")
        run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | previous, SETUP_TIMEOUT)
        arm(case, run, plan_entry, period, previous)
        run.read(host.FRAME_REFUSALS, 0)
        run.read(host.STATUS, 0, host.STATUS_RECORDS_FULL)
        if previous - 1 in jobs:
            case.check(run, jobs[previous - 1].completion)

    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | final, SETUP_TIMEOUT)
    if final - 1 in jobs:
        case.check(run, jobs[final - 1].completion)
    case.check(run, jobs[final].completion, POLL_TIMEOUT)

    run.comment("no frame start refused and every record free again")
    run.read(host.FRAME_REFUSALS, 0)
    run.read(host.FRAME_DROPS, 0)
    run.read(host.OVERFLOWS, 0)
    run.read(host.STATUS, 0, STATUS_QUIET)
    estimated = final if stimulus.pilot_received else 1
    noise_report(run, frames[-1], estimated)
    run.idle(QUIET_CYCLES)
    run.read(host.STATUS, 0, STATUS_QUIET)
    case.finish(err_status=FRAME_CUT)
    return case


def main():
    parser = argparse.ArgumentParser(description="frames cut back to back, whose records and weight-ring regions "
                                                 "must be released")
    parser.add_argument("outdir")
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    case = generate(CASES[args.case], args.seed)
    case.summary()
    problems = case.fragile()
    if problems:
        print("\n".join(problems), file=sys.stderr)
        return 1
    case.write(args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
