#!/usr/bin/env python3
import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from bnc_model import frame, host  # noqa: E402
from case_events import CutCase  # noqa: E402
from gen_errors import POLL_TIMEOUT, SETUP_TIMEOUT, FramePlan, expect_reason, plan  # noqa: E402

SAMPLE_CYCLES = 4
FRAME_CUT = 1 << 8
FRAME_DROP = 1 << 7
IRQ_FRAME_START = 1 << 2

# The memory gives no write response until this long after the start of the last frame that
# must find 16 records in use. The next frame starts 4352 cycles after it, and by then the held
# jobs must have completed, the 16 records must be released and the next job admitted.
RELEASE_AFTER = 2000

# samples of the cut frame's data symbol that are sent before the next frame starts
CUT_KEPT = 300


@dataclass
class Stimulus:
    frames: int
    # user of the one job of each frame that has one
    users: dict
    # frames armed with no room, frames never armed, and the frame that the next one cuts
    refused: list
    unarmed: list = field(default_factory=list)
    cut: int = None
    # frames whose job waits for a record and is not admitted
    late: list = field(default_factory=lambda: [16, 17])
    # hold the records with a full completion ring instead of held write responses
    ring: bool = False
    # a frame whose record leaves before this frame starts, because its completion is formed
    formed_before: dict = field(default_factory=dict)

    @property
    def release_before(self):
        return max(self.refused + self.unarmed) + 1


# A job is admitted while at most 14 records are in use, so with frame 1 held frame 15's job is
# the last that finds room and frame 16's waits and is late. Frame 17 is refused with its job
# waiting, so that job and one pushed after the refusal are input errors. In "repeat" frame 17
# also cuts frame 16, frame 18 is refused and frame 19, armed with nothing, is dropped while
# the records are still full. In "ring" software fills the completion ring before frame 1. The
# output stage in front of the ring still forms one completion, frame 1's, so frame 1's record
# leaves and frame 18 is the one refused. Eight entries are popped after that.
CASES = {
    "hold": Stimulus(19, {1: 1, 2: 2, 8: 3, 15: 4, 16: 5, 17: 6, 18: 7, 19: 8}, [17]),
    "repeat": Stimulus(21, {1: 1, 2: 2, 8: 3, 15: 4, 16: 5, 17: 6, 20: 7, 21: 8}, [17, 18], [19], 16),
    "ring": Stimulus(20, {1: 1, 2: 2, 8: 3, 15: 4, 19: 7, 20: 8}, [18], late=[], ring=True, formed_before={5: 1}),
}

RING_ENTRIES = 32
QUEUE_ENTRIES = 16
RING_POPS = 8
# a user whose USER_CTRL.ENABLE is 0, so that its jobs complete at once as INVALID
DISABLED_USER = 10


def config():
    # K = 128 keeps 16 held frames inside the 3200 weight-ring entries
    return frame.FrameConfig(n=512, ncp=32, k=128, symbols=1, num_layers=4, nzc=131, root=5)


class RecordCase(CutCase):
    """Frames back to back, with one frame's data symbol cut short when the stimulus asks for it."""

    def __init__(self, users, seed):
        super().__init__(users, seed)
        self.left_out = [(0, 0)]

    def cycle_of(self, sample):
        first, last = self.left_out[0]
        return SAMPLE_CYCLES * (sample - (last - first if sample >= last else 0))


def build(stimulus, seed):
    case = RecordCase({user: host.BUDGET_OFF for user in stimulus.users.values()}, seed)
    jobs = {frame_id: plan(f"frame {frame_id}", user, frame_id, 0x7100 + frame_id, [(0, 127)], 0b1111, 2, 1, 1024)
            for frame_id, user in stimulus.users.items()}
    frames = [FramePlan(frame_id, config(), [jobs[frame_id]] if frame_id in jobs else [])
              for frame_id in range(1, stimulus.frames + 1)]

    # the model's frame records decide which jobs are admitted and which frames are refused
    records = host.FrameRecords()
    admitted = {}
    outcome = {}
    for frame_id in range(1, stimulus.frames + 1):
        if frame_id == stimulus.release_before:
            # the held responses or the full ring end, and every frame that frame 1 held is done
            records.release(max(identifier for identifier, started in records.records))
        if frame_id in stimulus.formed_before:
            records.release(stimulus.formed_before[frame_id])
        if frame_id in jobs:
            admitted[frame_id] = records.admit(frame_id)
        outcome[frame_id] = records.start(frame_id, armed=frame_id not in stimulus.unarmed)
    refused = [frame_id for frame_id, result in outcome.items() if result == host.START_REFUSED]
    dropped = [frame_id for frame_id, result in outcome.items() if result == host.START_DROPPED]
    if refused != stimulus.refused or dropped != stimulus.unarmed:
        raise ValueError(f"the model refuses frames {refused} and drops {dropped}")
    late = [frame_id for frame_id, result in admitted.items() if not result]
    if late != stimulus.late:
        raise ValueError(f"the model makes the jobs of frames {late} late")
    for frame_id in late:
        jobs[frame_id].late = True
    case.transmit(frames)
    if stimulus.cut:
        start = frames[stimulus.cut - 1].signal.start
        case.left_out = [(start + config().symbol_length + CUT_KEPT, start + config().length)]

    # a job that reaches binding after its frame was refused is an input error, otherwise late
    statuses = {frame_id: records.late_status(frame_id) for frame_id in late + stimulus.refused}
    return case, frames, jobs, late, outcome, statuses


def late_job(case, job, status):
    case.late(job)
    job.completion.status = status
    job.completion.input_error = int(status == host.INPUT_ERROR)


def push(case, script, plan_entry, job, status):
    """Arm the frame and push its job, which is validated now or, with a status, completes at the frame start."""
    case.commit(script, plan_entry)
    if job is None:
        return
    if status is not None:
        late_job(case, job, status)
        case.push(script, job)
        script.comment("the job waits at the head of the queue for a frame record, JOB_BUSY and JOB_WAIT")
        waiting = host.STATUS_JOB_WAIT | host.STATUS_JOB_BUSY
        script.poll(host.STATUS, waiting, waiting, SETUP_TIMEOUT)
        return
    expect_reason(case, job, plan_entry.config, host.REASON_NONE)
    case.push(script, job)


def clear_frame_start(script):
    script.write(host.IRQ_STATUS, IRQ_FRAME_START)
    script.read(host.IRQ_STATUS, 0, IRQ_FRAME_START)


def generate(stimulus, seed):
    case, frames, jobs, late, outcome, statuses = build(stimulus, seed)
    case.base_setup()
    setup = case.setup
    filler = []
    if stimulus.ring:
        case.commit(setup, frames[0])
        setup.comment("the completion ring filled with INVALID completions")
        for index in range(RING_ENTRIES):
            job = plan(f"filler {index}", DISABLED_USER, 1, 0x7300 + index, [(0, 127)], 0b1111, 2, 1, 1024,
                       on_air=False)
            expect_reason(case, job, frames[0].config, host.REASON_USER)
            case.push(setup, job)
            filler.append(job)
            if index % QUEUE_ENTRIES == QUEUE_ENTRIES - 1:
                case.wait_queue(setup)
        setup.read(host.COMPL_LEVEL, RING_ENTRIES, 0x3F)
        setup.read(host.STATUS, host.STATUS_COMPL_FULL, host.STATUS_COMPL_FULL)
        expect_reason(case, jobs[1], frames[0].config, host.REASON_NONE)
        case.push(setup, jobs[1])
    else:
        push(case, setup, frames[0], jobs[1], None)
    case.wait_queue(setup)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)

    run = case.run
    held = [job for frame_id, job in jobs.items() if frame_id < 16]
    errors = 0
    for frame_id in range(2, stimulus.frames + 1):
        previous = frame_id - 1
        if previous in stimulus.unarmed:
            run.comment(f"frame {previous} starts with nothing armed and is dropped, not refused")
            run.poll(host.FRAME_DROPS, 0xFFFFFFFF, stimulus.unarmed.index(previous) + 1, POLL_TIMEOUT)
            errors |= FRAME_DROP
            run.read(host.ERR_STATUS, errors)
            run.read(host.FRAME_REFUSALS, len(stimulus.refused))
        else:
            run.comment(f"frame {previous} has started or been refused")
            run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | previous, POLL_TIMEOUT)
        if previous == stimulus.refused[0] - 1:
            run.comment("16 records in use: a frame start now is refused")
            if previous in late:
                case.check(run, jobs[previous].completion)
            run.poll(host.STATUS, host.STATUS_RECORDS_FULL, host.STATUS_RECORDS_FULL, SETUP_TIMEOUT)
            clear_frame_start(run)
        if previous in stimulus.refused:
            run.comment(f"frame {previous} refused: counted, its configuration used up")
            run.poll(host.FRAME_REFUSALS, 0xFFFFFFFF, stimulus.refused.index(previous) + 1, SETUP_TIMEOUT)
            errors |= host.ERR_FRAME_REFUSED
            if previous - 1 == stimulus.cut:
                errors |= FRAME_CUT
            run.read(host.ERR_STATUS, errors)
            run.read(host.FRAME_ARMED, 0, host.FRAME_VALID)
            run.read(host.FRAME_DROPS, len([item for item in stimulus.unarmed if item < previous]))
            run.read(host.STATUS, host.STATUS_RECORDS_FULL, host.STATUS_RECORDS_FULL)
            run.read(host.IRQ_STATUS, IRQ_FRAME_START, IRQ_FRAME_START)
            clear_frame_start(run)
            if previous in jobs:
                case.check(run, jobs[previous].completion)
            if not stimulus.ring:
                # with the ring full its completion could not be read here
                run.comment(f"a job pushed for frame {previous} after the refusal completes at once")
                after = plan(f"frame {previous} after its refusal", 9, previous, 0x7200 + previous, [(0, 127)],
                             0b1111, 2, 1, 1024, on_air=False)
                late_job(case, after, statuses[previous])
                case.push(run, after)
                case.check(run, after.completion)
        if frame_id in stimulus.unarmed:
            continue
        run.comment(f"frame {frame_id} is armed")
        push(case, run, frames[frame_id - 1], jobs.get(frame_id), statuses.get(frame_id) if frame_id in late else None)
        if frame_id in jobs and frame_id not in late:
            if frame_id == stimulus.release_before and stimulus.ring:
                run.comment(f"{RING_POPS} entries popped, so the held jobs form their completions and the records "
                            f"are freed before frame {frame_id}'s job is admitted")
                for job in filler[:RING_POPS]:
                    case.check(run, job.completion)
                run.poll(host.JOB_LEVEL, 0x1F, 0, POLL_TIMEOUT)
                run.poll(host.STATUS, 0x18, 0, SETUP_TIMEOUT)
                run.read(host.STATUS, 0, host.STATUS_RECORDS_FULL)
            elif frame_id == stimulus.release_before:
                run.comment(f"frame {frame_id}'s job waits until the held writes are answered and the records freed")
                run.poll(host.JOB_LEVEL, 0x1F, 0, POLL_TIMEOUT)
                run.poll(host.STATUS, 0x18, 0, SETUP_TIMEOUT)
                case.check_any_order(run, held, POLL_TIMEOUT)
                run.read(host.STATUS, 0, host.STATUS_RECORDS_FULL)
            else:
                case.wait_queue(run)
    decoded = [job for frame_id, job in jobs.items() if frame_id >= stimulus.release_before]
    if stimulus.ring:
        decoded += held + filler[RING_POPS:]
    case.check_any_order(run, decoded, POLL_TIMEOUT)

    # refused and dropped frames have no channel report
    started = [frame_id for frame_id, result in outcome.items() if result == host.START_RUN]
    run.comment(f"pooled noise variance of frame {started[-1]}, {frames[-1].noise_var} in the model")
    run.read(host.NOISE_FRAME, host.noise_frame_word(started[-1], len(started)))
    run.read(host.NOISE_VAR, frames[started[-1] - 1].noise_var)
    run.read(host.FRAME_REFUSALS, len(stimulus.refused))
    run.read(host.FRAME_DROPS, len(stimulus.unarmed))
    run.read(host.OVERFLOWS, 0)
    case.finish(err_status=errors)
    if not stimulus.ring:
        last_held = frames[stimulus.release_before - 2]
        hold = case.cycle_of(last_held.signal.start) + RELEASE_AFTER
        print(f"write responses held for {hold} cycles from the first sample (+mem_b_hold={hold})")
    return case


def main():
    parser = argparse.ArgumentParser(description="frame starts with every frame record in use")
    parser.add_argument("outdir")
    parser.add_argument("--case", choices=sorted(CASES), default="hold")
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
