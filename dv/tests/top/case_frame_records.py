#!/usr/bin/env python3
import argparse
import json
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
    # check what a frame that starts with 15 records in use does
    fifteen: bool = False
    # abort the job of the first refused frame while it waits, through its refusal and after it
    abort: bool = False

    @property
    def release_before(self):
        return max(self.refused + self.unarmed) + 1


# A job is admitted while at most 14 records are in use, so with frame 1 held frame 15's job is
# the last that finds room and frame 16's waits and is late. Frame 17 is refused with its job
# waiting, so that job and one pushed after the refusal are input errors. In "repeat" frame 17
# also cuts frame 16, frame 18 is refused and frame 19, armed with nothing, is dropped while
# the records are still full. In "ring" software fills the completion ring before frame 1. The
# output stage in front of the ring still forms one completion, frame 1's, so frame 1's record
# leaves and frame 18 is the one refused. Eight entries are popped after that. "fifteen" is "hold"
# with frame 16, which starts with 15 records in use, checked at the ports: a start then is not
# refused, a job pushed after it is late, and its pilot is estimated.
CASES = {
    "hold": Stimulus(19, {1: 1, 2: 2, 8: 3, 15: 4, 16: 5, 17: 6, 18: 7, 19: 8}, [17]),
    "repeat": Stimulus(21, {1: 1, 2: 2, 8: 3, 15: 4, 16: 5, 17: 6, 20: 7, 21: 8}, [17, 18], [19], 16),
    "ring": Stimulus(20, {1: 1, 2: 2, 8: 3, 15: 4, 19: 7, 20: 8}, [18], late=[], ring=True, formed_before={5: 1}),
    "fifteen": Stimulus(19, {1: 1, 2: 2, 8: 3, 15: 4, 16: 5, 17: 6, 18: 7, 19: 8}, [17], fifteen=True),
    "abort": Stimulus(19, {1: 1, 2: 2, 8: 3, 15: 4, 16: 5, 17: 6, 18: 7, 19: 8}, [17], abort=True),
}

RING_ENTRIES = 32
QUEUE_ENTRIES = 16
RING_POPS = 8
# JOB_ABORT writes of the refused frame's job from the time it waits at the head, and more after
# the frame interrupt shows the refusal. The host takes 3 to 10 cycles a write, about 6 with the
# default seed, so the first group runs through the refusal and both end before the held
# responses come. The post-run check requires an abort within ABORT_WINDOW cycles of it.
ABORTS_BEFORE = 720
ABORTS_AFTER = 30
ABORT_WINDOW = 8
EVENT_FRAME_REFUSED = 6
ABORT_MISS = 1 << 4
PIN_FRAME = 1 << 2
# a user whose USER_CTRL.ENABLE is 0, so that its jobs complete at once as INVALID
DISABLED_USER = 10
# user of the job pushed for a frame after it started with 15 records in use
AFTER_START_USER = 11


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
    if stimulus.abort:
        setup.write(host.IRQ_ENABLE, IRQ_FRAME_START)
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
            if stimulus.fifteen:
                run.comment(f"frame {previous} took the last record and was not refused, so a job pushed for it "
                            "now is late")
                run.read(host.FRAME_REFUSALS, 0)
                run.read(host.ERR_STATUS, errors)
                after = plan(f"frame {previous} after its start", AFTER_START_USER, previous, 0x7400 + previous,
                             [(0, 127)], 0b1111, 2, 1, 1024, on_air=False)
                late_job(case, after, host.LATE)
                case.push(run, after)
                case.check(run, after.completion)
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
        if stimulus.abort and frame_id == stimulus.refused[0]:
            tag = jobs[frame_id].descriptor.tag
            run.comment(f"an abort of tag {tag:04x} while its job waits at the head of the queue misses")
            run.write(host.JOB_ABORT, tag)
            errors |= ABORT_MISS
            run.read(host.ERR_STATUS, errors)
            run.read(host.STATUS, host.STATUS_JOB_WAIT, host.STATUS_JOB_WAIT)
            run.comment(f"aborts of tag {tag:04x} through frame {frame_id}'s refusal and while its job completes")
            for _ in range(ABORTS_BEFORE):
                run.write(host.JOB_ABORT, tag)
            run.wait_interrupts(PIN_FRAME, PIN_FRAME, SETUP_TIMEOUT)
            for _ in range(ABORTS_AFTER):
                run.write(host.JOB_ABORT, tag)
        if stimulus.fifteen and frame_id == stimulus.refused[0] - 1:
            run.comment(f"15 records in use: frame {frame_id}'s job waits, and a frame start now is not refused")
            run.read(host.STATUS, 0, host.STATUS_RECORDS_FULL)
        if stimulus.fifteen and previous == stimulus.refused[0]:
            # the estimate is reported after the refusal, and before the next frame's pilot is estimated
            started = stimulus.refused[0] - 1
            run.comment(f"frame {started} is estimated although it had no job and took the last record")
            run.poll(host.NOISE_FRAME, 0xFFFFFFFF, host.noise_frame_word(started, started), SETUP_TIMEOUT)
            run.read(host.NOISE_VAR, frames[started - 1].noise_var)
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


def abort_check(outdir):
    """The aborts reached the scheduler in the cycles around the refusal, so the case arose."""
    frame_id = json.loads((outdir / "abort_check.json").read_text())["frame_id"]
    refusals, aborts = [], []
    for line in (outdir / "pass_log.txt").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] == "F" and int(fields[2]) == EVENT_FRAME_REFUSED and int(fields[3]) == frame_id:
            refusals.append(int(fields[1]))
        elif fields and fields[0] == "A":
            aborts.append(int(fields[1]))
    if len(refusals) != 1 or not aborts:
        print(f"CHECK FAILED: {len(refusals)} refusal events of frame {frame_id} and {len(aborts)} aborts")
        return 1
    offsets = sorted(cycle - refusals[0] for cycle in aborts if abs(cycle - refusals[0]) <= ABORT_WINDOW)
    print(f"{len(aborts)} aborts, first {aborts[0] - refusals[0]} and last {aborts[-1] - refusals[0]} cycles from the "
          f"refusal event, {offsets} within {ABORT_WINDOW} cycles of it")
    if not offsets:
        print("CHECK FAILED: no abort reached the scheduler near the refusal, so the case under test did not arise")
        return 1
    print("POST CHECK PASSED")
    return 0


def main():
    parser = argparse.ArgumentParser(description="frame starts with every frame record in use")
    parser.add_argument("outdir")
    parser.add_argument("--case", choices=sorted(CASES), default="hold")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check", action="store_true", help="check the monitor log of a finished run")
    args = parser.parse_args()
    if args.check:
        return abort_check(Path(args.outdir))

    case = generate(CASES[args.case], args.seed)
    case.summary()
    problems = case.fragile()
    if problems:
        print("\n".join(problems), file=sys.stderr)
        return 1
    case.write(args.outdir)
    if CASES[args.case].abort:
        outdir = Path(args.outdir)
        (outdir / "abort_check.json").write_text(json.dumps(dict(frame_id=CASES[args.case].refused[0])) + "\n")
        (outdir / "post_check").write_text("the generator checks the monitor log after the run\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
