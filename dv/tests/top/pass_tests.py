import bisect
import json
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bnc_model import channel, chest_interval, coding, detect, frame, front, host, passes, receiver, scenario  # noqa: E402
from bnc_model import schedule  # noqa: E402
from bnc_model.codes import table_writes  # noqa: E402

WINDOW_STRIDE = 0x100_0000
WINDOW_SIZE = 0x10_0000
FRAME_STRIDE = 0x2_0000
SETUP_TIMEOUT = 20000

EVENT_FRAME_START = 0
EVENT_FRAME_END = 3


def window(user):
    base = 0x04_0000_0000 + user * WINDOW_STRIDE
    return base, base + WINDOW_SIZE


@dataclass
class JobPlan:
    descriptor: host.Descriptor
    job: frame.Job
    # redundancy version the receiver is told, which differs from the sent one for a job that must fail
    decode_rv: int = None
    on_air: bool = True
    codewords: list = field(default_factory=list)
    checks: dict = field(default_factory=dict)
    note: str = ""

    @property
    def tag(self):
        return self.descriptor.tag


@dataclass
class FramePlan:
    frame_id: int
    config: frame.FrameConfig
    jobs: list
    taps: object = None
    signal: frame.FrameSignal = None
    spectra: np.ndarray = None
    entry: detect.WeightEntry = None
    first: tuple = None
    gap: int = 0


@dataclass
class Plan:
    frames: list
    users: dict
    codes: dict
    snr_db: float
    seed: int
    tap_window: int
    noise_floor: int = host.NOISE_FLOOR_RESET
    watchdog: int = None
    lead: int = 64
    stream: frame.Stream = None
    pop_lag: int = 1
    aborts: list = field(default_factory=list)
    # TAG of an aborted job: address of the write burst that its abort waits for instead of a delay
    abort_triggers: dict = field(default_factory=dict)
    # TAG of a job: cycles the host waits before it pushes the job
    push_delays: dict = field(default_factory=dict)
    errors: list = field(default_factory=list)
    latency_limit: float = None
    replay: bool = True

    @property
    def jobs(self):
        return [job for plan_frame in self.frames for job in plan_frame.jobs]


def job_plan(user, frame_id, tag, ranges, layer_mask, qm, code_entry, code, length, config, weight=4,
             max_passes=1, rv=0, decode_rv=None, slot=0, note=""):
    width = sum(last - first + 1 for first, last in ranges)
    capacity = config.symbols * width * bin(layer_mask).count("1") * qm
    if capacity % length:
        raise ValueError(f"user {user}: E = {length} does not divide the capacity {capacity}")
    base = window(user)[0] + slot * FRAME_STRIDE
    descriptor = host.Descriptor(
        tag=tag, user=user, frame_id=frame_id, qm=qm, code=code_entry,
        rv=rv if decode_rv is None else decode_rv, new_data=1, layer_mask=layer_mask, ranges=ranges,
        pass_weight=weight, max_passes=max_passes, num_cw=capacity // length, length=length,
        harq_in=base + 0x1_8000, harq_out=base + 0x4000, out_addr=base)
    job = frame.Job(user, ranges, layer_mask, qm, code, capacity // length, length, rv=rv)
    return JobPlan(descriptor, job, decode_rv=descriptor.rv, note=note)


# model

def transmit(plan):
    rng = np.random.default_rng(plan.seed)
    signals = []
    for plan_frame in plan.frames:
        on_air = [job.job for job in plan_frame.jobs if job.on_air]
        grid, transmissions = frame.data_grid(plan_frame.config, on_air, rng)
        if plan_frame.taps is None:
            plan_frame.taps = channel.kronecker_taps(rng)
        plan_frame.signal = frame.FrameSignal(plan_frame.config, plan_frame.taps, grid, transmissions)
        for job in plan_frame.jobs:
            sent = next((item for item in transmissions if item.job is job.job), None)
            job.sent = sent
        signals.append(plan_frame.signal)
    plan.stream = build_stream(plan, signals, rng)
    return rng


def build_stream(plan, signals, rng):
    # frames back to back, except where a frame asks for empty samples ahead of it
    position = plan.lead
    for plan_frame, signal in zip(plan.frames, signals):
        position += plan_frame.gap
        signal.start = position
        position += signal.config.length
    stream = frame.build_stream(signals, 10 ** (-plan.snr_db / 10), rng, lead=plan.lead)
    if any(plan_frame.gap for plan_frame in plan.frames):
        raise ValueError("gaps between frames are not supported")
    return stream


def first_pass(plan):
    """Weights and first-pass detector output of every frame, as the model receiver computes them."""
    for plan_frame in plan.frames:
        config = plan_frame.config
        spectra = scenario.fixed_spectra(config, plan.stream.samples, plan_frame.signal.start)
        # the estimator works on the intervals of the jobs that validation admits
        admitted = []
        users = [plan.users.get(user, host.User()) for user in range(16)]
        for job in plan_frame.jobs:
            if host.validate(job.descriptor, config, users, plan.codes, admitted) == host.REASON_NONE:
                admitted.append(job.descriptor)
        ranges = [r for descriptor in admitted for r in descriptor.ranges]
        estimate = chest_interval.estimate(spectra[0], config.n, config.k, config.num_layers, config.nzc,
                                           config.root, plan.tap_window, ranges)
        sigma2 = receiver.floored_noise(estimate.channel, estimate.subcarrier_noise_var, plan.noise_floor)
        plan_frame.entry = detect.weight_entry(receiver.mmse_weights(estimate.channel, sigma2))
        outputs = [detect.detect(plan_frame.entry, spectrum.T, config.num_layers) for spectrum in spectra[1:]]
        symbols = np.stack([output.s for output in outputs])
        plan_frame.spectra = spectra
        plan_frame.first = (symbols, np.broadcast_to(outputs[0].bias, symbols.shape),
                            np.broadcast_to(outputs[0].noise, symbols.shape))


def pass_receiver(plan, plan_frame, jobs=None):
    config = plan_frame.config
    jobs = plan_frame.jobs if jobs is None else jobs
    pass_jobs = []
    for job in jobs:
        descriptor = job.descriptor
        truth = None
        if getattr(job, "sent", None) is not None:
            truth = np.concatenate([codeword.symbols for codeword in job.sent.codewords])
        pass_jobs.append(passes.PassJob(job.job.code, job.job.qm, descriptor.rv, job.job.length, descriptor.num_cw,
                                        descriptor.max_passes, weight=descriptor.pass_weight,
                                        elements=job.job.resource_elements(config), truth=truth))
    symbols = np.stack([spectrum.T for spectrum in plan_frame.spectra[1:]])
    weights = passes.EntryWeights.from_entry(plan_frame.entry, config.num_layers)
    return passes.PassReceiver(symbols, weights, config.num_layers, pass_jobs, plan_frame.first)


@dataclass
class Outcome:
    """What the model predicts for one codeword over its variants."""
    passes: tuple
    crc: tuple
    info: list
    harq: list

    @property
    def crc_certain(self):
        return len(set(self.crc)) == 1

    @property
    def passes_certain(self):
        return len(set(self.passes)) == 1


def predict(plan, plan_frame, variants, aborted=(), jobs=None):
    """Run the frame's pass loop under every variant (order, noise factor) and collect the outcomes."""
    jobs = plan_frame.jobs if jobs is None else jobs
    runs = []
    for order, factor, seed in variants:
        loop = pass_receiver(plan, plan_frame, jobs)
        for index, job in enumerate(jobs):
            if job.tag in aborted:
                loop.abort(index)
        loop.run_rounds(noise_factor=factor, rng=np.random.default_rng(seed), order=order)
        runs.append(loop.codewords)
    outcomes = []
    for position, state in enumerate(runs[0]):
        outcomes.append(Outcome(tuple(run[position].passes for run in runs),
                                tuple(run[position].crc_pass for run in runs),
                                [run[position].decoded[-1] for run in runs],
                                [run[position].harq for run in runs]))
    # group by job
    grouped = []
    start = 0
    for job in jobs:
        grouped.append(outcomes[start:start + job.descriptor.num_cw])
        start += job.descriptor.num_cw
    return grouped


# register scripts

def setup_script(plan):
    script = host.Script()
    script.comment("identity and global registers")
    script.read(host.ID, host.ID_VALUE)
    script.write(host.CRC_POLY, coding.CRC_POLY_RESET)
    script.write(host.NOISE_FLOOR, plan.noise_floor)
    if plan.watchdog is not None:
        script.write(host.WATCHDOG, plan.watchdog)
    for user, entry in sorted(plan.users.items()):
        script.comment(f"user {user}")
        script.writes(entry.writes(user))
    for entry, code in sorted(plan.codes.items()):
        script.comment(f"code table entry {entry}, {code.name}")
        script.writes(table_writes(code, entry))
        script.write(host.CODE_CTRL, entry | host.CODE_VALIDATE << 8)
        script.poll(host.CODE_STATUS, 1 << entry | 0xF << 16, 1 << entry, 1000)
    commit(script, plan, plan.frames[0])
    for job in plan.frames[0].jobs:
        push(script, job)
    script.comment("every job of the first frame leaves the queue before the frame starts")
    script.poll(host.JOB_LEVEL, 0x1F, 0, SETUP_TIMEOUT)
    script.poll(host.STATUS, 0x18, 0, SETUP_TIMEOUT)
    script.read(host.ERR_STATUS, 0)
    script.write(host.CTRL, 1)
    return script


def commit(script, plan, plan_frame):
    script.comment(f"frame {plan_frame.frame_id} configuration")
    for index, word in enumerate(host.frame_words(plan_frame.config, plan_frame.frame_id, plan.tap_window)):
        script.write(host.FRAME_CFG0 + 4 * index, word)
    script.write(host.FRAME_COMMIT, 1)
    script.read(host.FRAME_ARMED, host.FRAME_VALID | plan_frame.frame_id, host.FRAME_VALID | 0xFF)


def push(script, job):
    descriptor = job.descriptor
    script.comment(f"user {descriptor.user}, frame {descriptor.frame_id}, tag {descriptor.tag:04x} {job.note}")
    for index, word in enumerate(descriptor.pack()[:13]):
        script.write(host.JOB_DESC + 4 * index, word)
    script.write(host.JOB_PUSH, 1)


def pop(script, count, timeout):
    """Collect completions whose order is free, each against its TAG's exact fields; the ranges
    are checked from the monitor log."""
    if count:
        script.collect(count, timeout)


def completion_lines(plan):
    lines = ["# tag word0 mask0 ... word7 mask7, fields the model predicts exactly"]
    for job in plan.jobs:
        exact = {name: value[0] for name, value in job.checks.items()
                 if isinstance(name, str) and name != "codewords" and value[0] == value[1]}
        completion = host.Completion(tag=job.tag, **exact)
        lines.append(host.completion_line(completion, ["tag"] + sorted(exact)))
    return lines


def buffer_lines(plan):
    lines = ["# tag first last, the buffers each job writes"]
    for job in plan.jobs:
        lines += host.buffer_lines(job.descriptor, job.job.code)
    return lines


def frame_cycles(config):
    return 4 * (config.symbols + 1) * config.symbol_length


def run_script(plan):
    """Each frame start arms the next frame and pushes its jobs, then the completions of the frame
    pop_lag frames back are popped, so that the ring and the job table never fill."""
    script = host.Script()
    frames = plan.frames
    longest = max(frame_cycles(plan_frame.config) for plan_frame in frames)
    timeout = 40 * longest + 400000
    popped = 0
    for index, plan_frame in enumerate(frames):
        script.comment(f"frame {plan_frame.frame_id} starts")
        script.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | plan_frame.frame_id,
                    timeout)
        for abort_frame, tag, delay in plan.aborts:
            if abort_frame == plan_frame.frame_id:
                if tag in plan.abort_triggers:
                    script.wait_write(plan.abort_triggers[tag], timeout)
                else:
                    script.idle(delay)
                script.comment(f"abort of tag {tag:04x}")
                script.write(host.JOB_ABORT, tag)
        if index + 1 < len(frames):
            commit(script, plan, frames[index + 1])
            for job in frames[index + 1].jobs:
                if job.tag in plan.push_delays:
                    script.idle(plan.push_delays[job.tag])
                push(script, job)
        done = index - plan.pop_lag
        if done >= 0:
            count = len(frames[done].jobs)
            script.comment(f"completions of frame {frames[done].frame_id}")
            pop(script, count, timeout)
            popped += count
    script.comment("the remaining completions")
    pop(script, len(plan.jobs) - popped, timeout)
    script.comment("nothing left over, no overflow and no dropped frame")
    script.read(host.COMPL_LEVEL, 0, 0x3F)
    script.read(host.JOB_LEVEL, 0, 0x1F)
    script.read(host.OVERFLOWS, 0)
    script.read(host.FRAME_DROPS, 0)
    expected_errors = 1 << 4 if any(tag is None for _, tag, _ in plan.aborts) else 0
    script.read(host.ERR_STATUS, expected_errors)
    return script


# memory

def memory_files(plan):
    preload = []
    expected = []
    for job in plan.jobs:
        descriptor = job.descriptor
        code = job.job.code
        data_stride = coding.decoded_stride(code)
        harq_stride = coding.harq_stride(code)
        preload += scenario.memory_lines(descriptor.out_addr,
                                         scenario.fill_pattern(descriptor.out_addr, data_stride * descriptor.num_cw))
        preload += scenario.memory_lines(descriptor.harq_out,
                                         scenario.fill_pattern(descriptor.harq_out, harq_stride * descriptor.num_cw))
        for index in range(descriptor.num_cw):
            address = descriptor.out_addr + index * data_stride
            harq_address = descriptor.harq_out + index * harq_stride
            label = f"# tag {descriptor.tag:04x} codeword {index}"
            data, harq = job.checks.get(("memory", index), (None, None))
            if isinstance(data, str):
                expected.append(f"{label}: data untouched")
                expected += scenario.memory_lines(address, scenario.fill_pattern(address, data_stride),
                                                  b"\xff" * data_stride)
            elif data is not None:
                expected.append(f"{label}: transmitted bits")
                expected += scenario.memory_lines(address, coding.decoded_image(data), b"\xff" * data_stride)
            else:
                expected.append(f"{label}: data not predicted")
                expected += scenario.memory_lines(address, bytes(data_stride), bytes(data_stride))
            if harq == "untouched":
                expected.append(f"{label}: HARQ output untouched")
                expected += scenario.memory_lines(harq_address, scenario.fill_pattern(harq_address, harq_stride),
                                                  b"\xff" * harq_stride)
            else:
                expected.append(f"{label}: HARQ output not predicted")
                expected += scenario.memory_lines(harq_address, bytes(harq_stride), bytes(harq_stride))
    return preload, expected


def write_files(plan, outdir, expectations):
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    frame.write_antenna_files(plan.stream, str(outdir / "ant"))
    setup_script(plan).save(outdir / "setup.regs")
    run_script(plan).save(outdir / "run.regs")
    preload, expected = memory_files(plan)
    (outdir / "mem_preload.hex").write_text("\n".join(["# output and HARQ output buffers"] + preload) + "\n")
    (outdir / "mem_expect.hex").write_text("\n".join(["# expected after the run"] + expected) + "\n")
    lines = ["# no error ranges"] + [f"{low:010x} {high:010x} {kind}" for low, high, kind in plan.errors]
    (outdir / "errors.txt").write_text("\n".join(lines) + "\n")
    (outdir / "completions.txt").write_text("\n".join(completion_lines(plan)) + "\n")
    (outdir / "buffers.txt").write_text("\n".join(buffer_lines(plan)) + "\n")
    (outdir / "expect.json").write_text(json.dumps(expectations, indent=1, sort_keys=True) + "\n")
    (outdir / "post_check").write_text("the generator checks the monitor logs after the run\n")


def expectations(plan, extra=None):
    """Per-tag field ranges and the facts the post-run check needs."""
    jobs = {}
    for job in plan.jobs:
        fields = {name: list(value) for name, value in job.checks.items()
                  if isinstance(name, str) and name != "codewords"}
        jobs[f"{job.tag}"] = dict(user=job.descriptor.user, frame_id=job.descriptor.frame_id,
                                  weight=job.descriptor.pass_weight, max_passes=job.descriptor.max_passes,
                                  num_cw=job.descriptor.num_cw, out_addr=job.descriptor.out_addr,
                                  harq_out=job.descriptor.harq_out,
                                  out_stride=coding.decoded_stride(job.job.code),
                                  harq_stride=coding.harq_stride(job.job.code), fields=fields,
                                  codewords=job.checks.get("codewords"),
                                  pages=pages_per_codeword(job.descriptor),
                                  columns=job.descriptor.length // job.descriptor.qm)
    frames = {f"{plan_frame.frame_id}": dict(symbols=plan_frame.config.symbols, n=plan_frame.config.n,
                                             ncp=plan_frame.config.ncp, k=plan_frame.config.k)
              for plan_frame in plan.frames}
    quotas = {str(user): entry.quota for user, entry in plan.users.items()}
    result = dict(jobs=jobs, frames=frames, latency_limit=plan.latency_limit, replay=plan.replay, quotas=quotas)
    result.update(extra or {})
    return result


def pages_per_codeword(descriptor):
    """Pages the scheduler counts for one codeword: ceil(Qm ceil(C / 16) / 32) with C = E / Qm."""
    columns = descriptor.length // descriptor.qm
    return -(-descriptor.qm * -(-columns // 16) // 32)


# post-run check

COMPLETION_ORDER = ["tag", "user", "status", "frame_id", "num_cw", "crc_pass", "decode_fail", "passes",
                    "overflow_count", "drop_count", "window_count", "read_error_count", "write_error_count",
                    "invalid_reason", "harq_valid", "data_valid", "input_error", "first_pass_time",
                    "done_time", "extra_passes", "slot_drop_count"]


def read_logs(outdir):
    outdir = Path(outdir)
    events = schedule.read_log(outdir / "pass_log.txt")
    writes = []
    path = outdir / "write_log.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            parts = line.split()
            if parts and not parts[0].startswith("#"):
                writes.append((parts[0], int(parts[1]), [int(value, 0) for value in parts[2:]]))
    return events, writes


def time_to_cycle(events):
    stamps = [(event.fields[0], event.cycle) for event in events if event.kind == "T"]
    if len(stamps) < 2:
        return None
    (time0, cycle0), (time1, cycle1) = stamps[0], stamps[-1]
    period = (time1 - time0) / (cycle1 - cycle0)
    return lambda time: cycle0 + (time - time0) / period


def check(outdir, report=print):
    """Check completions, latency, write order and the pass sequence from the monitor logs.

    Returns the list of failures; an empty list is a pass.
    """
    outdir = Path(outdir)
    expect = json.loads((outdir / "expect.json").read_text())
    failures = []
    try:
        events, writes = read_logs(outdir)
    except FileNotFoundError as error:
        return [f"monitor log missing: {error}"]

    # the T lines carry (cycle, time); read_log put time in fields
    for event in events:
        if event.kind == "T":
            event.fields = [event.fields[0]]

    completions = {}
    for event in events:
        if event.kind == "C":
            record = dict(zip(COMPLETION_ORDER, event.fields))
            record["cycle"] = event.cycle
            tag = record["tag"]
            if tag in completions:
                failures.append(f"tag {tag:04x} completed twice")
            completions[tag] = record

    starts = {}
    for event in events:
        if event.kind == "F" and event.fields[0] == EVENT_FRAME_START:
            starts.setdefault(event.fields[1], event.cycle)

    latencies = {}
    first_ends = None
    for tag_text, job in expect["jobs"].items():
        tag = int(tag_text)
        record = completions.get(tag)
        if record is None:
            failures.append(f"tag {tag:04x} (user {job['user']}) has no completion")
            continue
        for name, (low, high) in job["fields"].items():
            value = record[name]
            if not low <= value <= high:
                failures.append(f"tag {tag:04x} user {job['user']}: {name} is {value}, expected "
                                + (f"{low}" if low == high else f"{low} to {high}"))
        # the admission bound keeps every detection read ahead of the ingress, so the data-slot
        # guard never acts in these runs
        if "slot_drop_count" not in record:
            failures.append(f"tag {tag:04x}: the completion log lacks SLOT_DROP_COUNT")
        elif record["slot_drop_count"] != 0:
            failures.append(f"tag {tag:04x}: SLOT_DROP_COUNT is {record['slot_drop_count']}, the "
                            "data-slot guard dropped a pass")
        # a codeword dropped for quota may still get its first pass as a retry
        first_passes = record["passes"] - record["extra_passes"]
        if not record["num_cw"] - record["drop_count"] <= first_passes <= record["num_cw"] \
                and record["status"] not in (host.ABORT, host.WATCHDOG_STATUS, host.INVALID, host.LATE):
            failures.append(f"tag {tag:04x}: PASSES {record['passes']} less EXTRA_PASSES {record['extra_passes']} "
                            f"is not between NUM_CW less DROP_COUNT and NUM_CW")
        timing = expect["frames"][str(job["frame_id"])]
        if expect.get("latency_limit") is not None:
            start = starts.get(job["frame_id"])
            if start is None:
                failures.append(f"frame {job['frame_id']} has no start event")
            elif record["first_pass_time"] == 0:
                failures.append(f"tag {tag:04x}: FIRST_PASS_TIME is 0")
            else:
                period = 4 * (timing["n"] + timing["ncp"])
                end = start + (timing["symbols"] + 1) * period
                latency = ((record["first_pass_time"] - end) % (1 << 32)) / period
                if record["extra_passes"]:
                    # FIRST_PASS_TIME counts the data writes of extra passes too, so it can come before
                    # the last first pass; the first passes' end is then taken from the write log
                    if first_ends is None:
                        first_ends = first_pass_ends(expect, events, writes)
                    if first_ends.get(tag) is None:
                        failures.append(f"tag {tag:04x}: the write log lacks the first-pass data of a codeword")
                        continue
                    latency = (first_ends[tag] - end) / period
                latencies[tag] = (job["frame_id"], job["user"], latency)
                if latency > expect["latency_limit"]:
                    failures.append(f"tag {tag:04x} user {job['user']} frame {job['frame_id']}: first-pass "
                                    f"data after {latency:.2f} T, target {expect['latency_limit']} T")
    for tag in completions:
        if str(tag) not in expect["jobs"]:
            failures.append(f"completion of unknown tag {tag:04x}")

    if expect.get("require_extra") and not sum(record["extra_passes"] for record in completions.values()):
        failures.append("no extra pass was granted, so first passes were never under extra-pass pressure")

    if latencies:
        worst = max(latencies.items(), key=lambda item: item[1][2])
        report(f"worst first-pass latency {worst[1][2]:.2f} T (tag {worst[0]:04x}, user {worst[1][1]}, "
               f"frame {worst[1][0]}) over {len(latencies)} jobs")

    failures += check_writes(expect, events, writes, completions)
    if expect.get("abort_check") is not None:
        failures += check_abort_flips(outdir, expect, events, report)

    if expect.get("replay"):
        descriptors = {(job["user"], job["frame_id"]): (int(tag), job["weight"], job["max_passes"],
                                                        job.get("pages", 0), job.get("columns", 0))
                       for tag, job in expect["jobs"].items()}
        quotas = {int(user): quota for user, quota in expect.get("quotas", {}).items()}
        frames = {int(frame_id): (timing["k"], timing["symbols"]) for frame_id, timing in expect["frames"].items()
                  if "k" in timing}
        result = schedule.replay(events, descriptors, quotas=quotas, frames=frames)
        report(f"{result.grants} extra-pass grants replayed, lags {dict(sorted(result.lags.items()))}, "
               f"per user {dict(sorted(result.extra_by_user.items()))}")
        if expect.get("release_in_flight"):
            report(f"{result.released_in_flight} passes were in flight when their frame became due for release")
            if result.released_in_flight == 0:
                failures.append("no pass was in flight when its frame became due for release, so the case "
                                "under test did not arise")
        failures += result.errors[:20]
        if len(result.errors) > 20:
            failures.append(f"{len(result.errors) - 20} more replay errors")
    return failures


def check_abort_flips(outdir, expect, events, report):
    """The aborted job flips no soft version after its abort (with "never", none at all), and another
    job's extra pass is granted after the abort and reads priors from the soft store, so its
    cancellation takes the aborted layers as zero prior."""
    tag, never = expect["abort_check"]
    job = expect["jobs"][str(tag)]
    slots = {}
    for event in events:
        if event.kind == "J" and event.fields[1] and event.fields[2:4] == [job["user"], job["frame_id"]]:
            slots.setdefault(event.fields[0], (event.fields[4], event.fields[5]))
    if len(slots) != 1:
        return [f"the aborted job of user {job['user']} was admitted into {len(slots)} slots"]
    slot, (base, count) = next(iter(slots.items()))
    codewords = range(base, base + count)
    aborts = [event.cycle for event in events if event.kind == "X" and event.fields[0] == slot]
    if not aborts:
        return ["the aborted job has no abort in the pass log"]
    abort = aborts[0]
    failures = []
    issued = [event.cycle for event in events if event.kind == "D" and event.fields[1] == slot]
    results = [event.cycle for event in events if event.kind == "R" and event.fields[2] == slot]
    flips = [event.cycle for event in events
             if event.kind == "P" and event.fields[0] in codewords and event.fields[3]]
    report(f"abort of slot {slot} at cycle {abort}, {sum(cycle < abort for cycle in issued)} of its decodes "
           f"issued before it, {len(results)} results, {len(flips)} flips")
    if never and flips:
        failures.append(f"the aborted job flipped a soft version at cycle {flips[0]}, so the case under test "
                        f"did not arise or its remap was published after the abort at {abort}")
    window = expect.get("abort_publish_within")
    if window is not None:
        reports = [event.cycle for event in events if event.kind == "P" and event.fields[0] in codewords]
        if not any(abort <= cycle <= abort + window for cycle in reports):
            failures.append(f"no publish report of the aborted job within {window} cycles after its abort at "
                            f"cycle {abort} (reports at {reports}), so the case under test did not arise")
    late_flips = [cycle for cycle in flips if cycle > abort]
    if late_flips:
        failures.append(f"the aborted job flipped a soft version at cycle {late_flips[0]}, after its abort at "
                        f"cycle {abort}")
    later = [event for event in events if event.kind == "G" and event.cycle > abort and event.fields[2]
             and event.fields[1] != slot]
    report(f"{len(later)} extra passes of other jobs granted after the abort")
    if not later:
        failures.append("no extra pass of another job was granted after the abort")
    log = Path(outdir) / "run.log"
    reads = None
    if log.exists():
        for line in log.read_text().splitlines():
            if line.startswith("soft checker:"):
                reads = int(line.split()[2])
    if not reads:
        failures.append("the soft checker saw no extra-pass read")
    return failures


def first_pass_ends(expect, events, writes):
    """Per job, the cycle by which the first pass of every codeword had written its decoded data
    with a response. A pass writes one stride per codeword, and a codeword's first pass writes
    before any later pass of it, so its first stride of beats is the first pass."""
    convert = time_to_cycle(events)
    if convert is None:
        return {}
    ranges = sorted((job["out_addr"], job["out_addr"] + job["num_cw"] * job["out_stride"], int(tag), job["out_stride"])
                    for tag, job in expect["jobs"].items())
    lows = [entry[0] for entry in ranges]
    open_bursts = {}
    beats = {}
    ends = {}
    for kind, time, values in writes:
        if kind == "AW":
            identifier, address, length = values
            open_bursts.setdefault(identifier, []).append((address, length + 1))
        elif kind == "B" and open_bursts.get(values[0]):
            address, count = open_bursts[values[0]].pop(0)
            index = bisect.bisect_right(lows, address) - 1
            if index < 0 or address >= ranges[index][1]:
                continue
            low, _, tag, stride = ranges[index]
            key = (tag, (address - low) // stride)
            if key in ends:
                continue
            beats[key] = beats.get(key, 0) + count
            if 16 * beats[key] >= stride:
                ends[key] = convert(time)
    result = {}
    for tag_text, job in expect["jobs"].items():
        tag = int(tag_text)
        cycles = [ends.get((tag, index)) for index in range(job["num_cw"])]
        result[tag] = None if None in cycles else max(cycles)
    return result


def check_writes(expect, events, writes, completions):
    """Every decoded-data and HARQ write of a job has its response before the job's completion."""
    failures = []
    convert = time_to_cycle(events)
    if convert is None or not writes:
        return ["write log or time stamps missing"] if expect.get("write_order", True) else []
    buffers = []
    for tag_text, job in expect["jobs"].items():
        buffers.append((job["out_addr"], job["out_addr"] + job["num_cw"] * job["out_stride"], int(tag_text)))
        buffers.append((job["harq_out"], job["harq_out"] + job["num_cw"] * job["harq_stride"], int(tag_text)))
    open_bursts = {}
    last_response = {}
    beats = {}
    for kind, time, values in writes:
        if kind not in ("AW", "B"):
            continue
        if kind == "AW":
            identifier, address, length = values
            owner = next((tag for low, high, tag in buffers if low <= address < high), None)
            open_bursts.setdefault(identifier, []).append(owner)
            for beat in range(length + 1):
                key = address + 16 * beat
                beats[key] = beats.get(key, 0) + 1
        elif kind == "B":
            identifier = values[0]
            if not open_bursts.get(identifier):
                failures.append(f"write response on ID {identifier} with no burst open")
                continue
            owner = open_bursts[identifier].pop(0)
            if owner is not None:
                last_response[owner] = max(last_response.get(owner, 0), convert(time))
    # writes per codeword, counted on the first beat of its data and HARQ buffers
    for tag_text, job in expect["jobs"].items():
        for index, bounds in enumerate(job.get("codewords") or []):
            data = beats.get(job["out_addr"] + index * job["out_stride"], 0)
            harq = beats.get(job["harq_out"] + index * job["harq_stride"], 0)
            low, high = bounds["passes"]
            if not low <= data <= high:
                failures.append(f"tag {int(tag_text):04x} codeword {index}: decoded data written {data} times, "
                                f"expected {low} to {high}")
            low, high = bounds["failed"]
            if not low <= harq <= high:
                failures.append(f"tag {int(tag_text):04x} codeword {index}: HARQ output written {harq} times, "
                                f"expected {low} to {high}")
    for tag, cycle in last_response.items():
        record = completions.get(tag)
        if record is not None and cycle > record["cycle"]:
            failures.append(f"tag {tag:04x}: a write response came {cycle - record['cycle']:.0f} cycles "
                            "after the completion")
    return failures


def main_check(outdir):
    failures = check(outdir)
    for text in failures:
        print(f"CHECK FAILED: {text}")
    print("POST CHECK PASSED" if not failures else f"POST CHECK FAILED ({len(failures)})")
    return 0 if not failures else 1
