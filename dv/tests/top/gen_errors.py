#!/usr/bin/env python3
import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bnc_model import channel, chest_interval, coding, detect, frame, host, receiver, scenario  # noqa: E402
from bnc_model.codes import project_code, table_writes  # noqa: E402

CODE_ENTRY = 0
CODE = project_code("bg_4x24_z30")
WINDOW_STRIDE = 0x100_0000
WINDOW_SIZE = 0x10_0000
QUOTA = 16
SNR_DB = 25.0
TAP_WINDOW = 32
LEAD = 64
SETUP_TIMEOUT = 20000
POLL_TIMEOUT = 150000

# empty sample slots ahead of a second frame, which keep the first frame's completions ahead of the second's
FRAME_GAP = 3000

CHECKED = [name for name in host.COMPLETION_FIELDS if name not in ("first_pass_time", "done_time")]
IMMEDIATE = CHECKED + ["first_pass_time"]


def small_config(layers):
    return frame.FrameConfig(n=512, ncp=32, k=384, symbols=2, num_layers=layers, nzc=389, root=5)


def window(user):
    base = 0x03_0000_0000 + user * WINDOW_STRIDE
    return base, base + WINDOW_SIZE


def range_word(first, last):
    return first & 0x7FF | (last & 0x7FF) << 16


@dataclass
class Planned:
    descriptor: host.Descriptor
    job: frame.Job
    note: str
    on_air: bool = True
    stale: dict = field(default_factory=dict)
    reason: int = host.REASON_NONE
    late: bool = False
    codewords: list = field(default_factory=list)
    completion: host.Completion = None
    # completion fields whose value the case cannot predict
    unchecked: tuple = ()

    @property
    def admitted(self):
        return not self.late and self.reason == host.REASON_NONE

    @property
    def output_size(self):
        return self.descriptor.num_cw * coding.decoded_stride(CODE)

    @property
    def harq_size(self):
        return self.descriptor.num_cw * coding.harq_stride(CODE)


def plan(note, user, frame_id, tag, ranges, layer_mask, qm, codewords, length, on_air=True, **addresses):
    base, _ = window(user)
    values = dict(out_addr=base, harq_out=base + 0x4_0000, harq_in=base + 0x8_0000)
    values.update(addresses)
    descriptor = host.Descriptor(
        tag=tag, user=user, frame_id=frame_id, qm=qm, code=CODE_ENTRY, rv=0, new_data=1, layer_mask=layer_mask,
        ranges=ranges, pass_weight=4, max_passes=1, num_cw=codewords, length=length, **values)
    job = frame.Job(user, ranges, layer_mask, qm, CODE, codewords, length) if on_air else None
    return Planned(descriptor, job, note, on_air)


@dataclass
class FramePlan:
    frame_id: int
    config: frame.FrameConfig
    jobs: list
    gap: int = 0
    signal: frame.FrameSignal = None
    detected: tuple = None
    # the model's pooled noise variance of the frame and its per-interval estimate
    noise_var: int = None
    estimate: chest_interval.IntervalEstimate = None


class Case:
    def __init__(self, users, seed):
        self.users = {user: host.User(enable=1, quota=QUOTA, window_base=window(user)[0],
                                      window_limit=window(user)[1], decode_budget=budget)
                      for user, budget in users.items()}
        self.rng = np.random.default_rng(seed)
        self.snr_db = SNR_DB
        self.frames = []
        self.jobs = []
        self.errors = []
        self.setup = host.Script()
        self.run = host.Script()
        self.stream = None

        # expected HARQ output per TAG, one entry per codeword: bytes, or None when not predicted
        self.harq_expect = {}
        # preloaded words beyond the buffers the jobs name, by address
        self.preload_extra = {}
        self.read_errors = []
        # decoded-data outputs per TAG that must stay untouched, by codeword index
        self.untouched_outputs = {}
        # stream samples from first up to last that arrive at one a cycle
        self.fast = None
        self.fast_period = 1

    # model

    def transmit(self, frames):
        self.frames = frames
        signals = []
        for plan_entry in frames:
            on_air = [job.job for job in plan_entry.jobs if job.on_air]
            grid, transmissions = frame.data_grid(plan_entry.config, on_air, self.rng)
            taps = self.frame_taps()
            plan_entry.signal = frame.FrameSignal(plan_entry.config, taps, grid, transmissions)
            signals.append(plan_entry.signal)
        self.stream = frame.build_stream(signals, 10 ** (-self.snr_db / 10), self.rng, lead=LEAD)
        self.receive(self.stream)
        for plan_entry in frames:
            config = plan_entry.config
            spectra = scenario.fixed_spectra(config, self.stream.samples, plan_entry.signal.start)
            estimate = chest_interval.estimate(spectra[0], config.n, config.k, config.num_layers, config.nzc,
                                               config.root, TAP_WINDOW, self.estimated_ranges(plan_entry))
            plan_entry.estimate = estimate
            plan_entry.noise_var = estimate.noise_var
            sigma2 = receiver.floored_noise(estimate.channel, estimate.subcarrier_noise_var, host.NOISE_FLOOR_RESET)
            entry = detect.weight_entry(receiver.mmse_weights(estimate.channel, sigma2))
            outputs = [detect.detect(entry, spectrum.T, config.num_layers) for spectrum in spectra[1:]]
            plan_entry.detected = (np.stack([output.s for output in outputs]), outputs[0].bias, outputs[0].noise)

    def frame_taps(self):
        return channel.kronecker_taps(self.rng)

    def receive(self, stream):
        """Changes to the antenna samples after the channel, none by default."""

    def estimated_ranges(self, plan_entry):
        """Ranges of the jobs that the frame admits before its pilot, as the estimator sees them."""
        users = [self.users.get(user, host.User()) for user in range(16)]
        admitted = []
        for job in plan_entry.jobs:
            if job.on_air and not job.late and host.validate(job.descriptor, plan_entry.config, users,
                                                             {CODE_ENTRY: CODE}, admitted) == host.REASON_NONE:
                admitted.append(job.descriptor)
        return [r for descriptor in admitted for r in descriptor.ranges]

    def frame_of(self, frame_id):
        return next(plan_entry for plan_entry in self.frames if plan_entry.frame_id == frame_id)

    def validate(self, job, config):
        users = [self.users.get(user, host.User()) for user in range(16)]
        admitted = [other.descriptor for other in self.jobs
                    if other.admitted and other.descriptor.frame_id == job.descriptor.frame_id]
        job.reason = host.validate(job.descriptor, config, users, {CODE_ENTRY: CODE}, admitted)
        self.jobs.append(job)
        if job.admitted:
            self.decode(job)
        else:
            job.completion = host.Completion(
                tag=job.descriptor.tag, user=job.descriptor.user, frame_id=job.descriptor.frame_id,
                num_cw=job.descriptor.num_cw, invalid_reason=job.reason, status=host.INVALID)
        return job.reason

    def late(self, job):
        job.late = True
        self.jobs.append(job)
        job.completion = host.Completion(tag=job.descriptor.tag, user=job.descriptor.user,
                                         frame_id=job.descriptor.frame_id, num_cw=job.descriptor.num_cw,
                                         status=host.LATE)

    def decode(self, job):
        plan_entry = self.frame_of(job.descriptor.frame_id)
        if not job.on_air:
            raise ValueError(f"{job.note}: an admitted job must be on air")
        setup = scenario.Scenario(config=plan_entry.config, frame_id=plan_entry.frame_id, tap_window=TAP_WINDOW,
                                  codes={CODE_ENTRY: CODE}, users=self.users, jobs=[], taps=None, snr_db=SNR_DB,
                                  seed=0)
        entry = scenario.UserJob(job.descriptor, job.job)
        symbols, bias, noise = plan_entry.detected
        job.codewords = scenario.decode_job(setup, entry, symbols, bias, noise, self.rng, 3.0)
        sent = next(item for item in plan_entry.signal.transmissions if item.job is job.job)
        for result, codeword in zip(job.codewords, sent.codewords):
            result.sent = codeword
        completion = scenario.expected_completion(entry, job.codewords, host.REASON_NONE)
        failed = [index for index in range(job.descriptor.num_cw) if self.request_error(job, index)]
        completion.write_error_count = min(len(failed), 255)
        if failed:
            completion.data_valid = 0
        completion.status = host.completion_status(completion)
        job.completion = completion

    def request_error(self, job, index):
        stride = coding.decoded_stride(CODE)
        first = job.descriptor.out_addr + index * stride
        return any(low <= first + stride - 1 and first <= high for low, high in self.errors)

    def in_error_range(self, address):
        return any(low <= address + coding.BEAT_BYTES - 1 and address <= high for low, high in self.errors)

    def fragile(self):
        return [f"{job.note}: codeword {index} does not decode with margin"
                for job in self.jobs for index, codeword in enumerate(job.codewords)
                if codeword is not None and not codeword.robust]

    # register scripts

    def base_setup(self):
        script = self.setup
        script.comment("identity and global registers")
        script.read(host.ID, host.ID_VALUE)
        script.write(host.CRC_POLY, coding.CRC_POLY_RESET)
        script.write(host.NOISE_FLOOR, host.NOISE_FLOOR_RESET)
        for user, entry in sorted(self.users.items()):
            script.comment(f"user {user}")
            script.writes(entry.writes(user))
        script.comment(f"code table entry {CODE_ENTRY}, {CODE.name}")
        script.writes(table_writes(CODE, CODE_ENTRY))
        script.write(host.CODE_CTRL, CODE_ENTRY | host.CODE_VALIDATE << 8)
        script.poll(host.CODE_STATUS, 1 << CODE_ENTRY | 0xF << 16, 1 << CODE_ENTRY, 1000)

    def commit(self, script, plan_entry):
        script.comment(f"frame {plan_entry.frame_id} configuration")
        for index, word in enumerate(host.frame_words(plan_entry.config, plan_entry.frame_id, TAP_WINDOW)):
            script.write(host.FRAME_CFG0 + 4 * index, word)
        script.write(host.FRAME_COMMIT, 1)
        script.read(host.FRAME_ARMED, host.FRAME_VALID | plan_entry.frame_id, host.FRAME_VALID | 0xFF)

    @staticmethod
    def push(script, job):
        descriptor = job.descriptor
        script.comment(f"{job.note}: user {descriptor.user}, frame {descriptor.frame_id}, tag {descriptor.tag:04x}")
        words = descriptor.pack()
        for index, word in job.stale.items():
            words[index] = word
        for index in range(13):
            script.write(host.JOB_DESC + 4 * index, words[index])
        script.write(host.JOB_PUSH, 1)

    @staticmethod
    def wait_queue(script):
        script.poll(host.JOB_LEVEL, 0x1F, 0, SETUP_TIMEOUT)
        script.poll(host.STATUS, 0x18, 0, SETUP_TIMEOUT)

    @staticmethod
    def check(script, completion, timeout=SETUP_TIMEOUT):
        script.comment(f"completion of tag {completion.tag:04x}")
        script.collect_tag(completion.tag, timeout)

    def check_immediate(self, script, jobs):
        script.comment("rejected and late jobs complete at once, in push order")
        script.read(host.COMPL_LEVEL, len(jobs), 0x3F)
        for job in jobs:
            self.check(script, job.completion)
        script.read(host.COMPL_LEVEL, 0, 0x3F)

    @staticmethod
    def check_any_order(script, jobs, timeout):
        script.comment("order among these completions is free, so they are matched by tag")
        script.collect(len(jobs), timeout)

    def check_counters(self, script, jobs=None):
        script.comment("per-user error counters")
        jobs = self.jobs if jobs is None else jobs
        for user in sorted(self.users):
            mine = [job for job in jobs if job.descriptor.user == user]
            completions = [job.completion for job in mine]
            decode_fail = sum(item.decode_fail for item in completions)
            drops = sum(item.drop_count for item in completions)
            windows = sum(item.window_count for item in completions)
            axi = sum(item.read_error_count + item.write_error_count for item in completions)
            mask0 = 0xFFFFFFFF
            if any("decode_fail" in job.unchecked for job in mine):
                mask0 &= ~0xFFFF
            script.read(host.user_register(user, host.USER_ERRORS0), decode_fail | drops << 16, mask0)
            script.read(host.user_register(user, host.USER_ERRORS1), windows | axi << 16)

    def finish(self, err_status=0):
        script = self.run
        script.comment("nothing left over")
        script.read(host.COMPL_LEVEL, 0, 0x3F)
        script.read(host.JOB_LEVEL, 0, 0x1F)
        script.read(host.STATUS, 0, 0x38)
        script.read(host.ERR_STATUS, err_status)
        self.check_counters(script)

    def check_pushes(self):
        """Replay the descriptor writes of both scripts and compare every push with the job the model saw."""
        registers = [0] * 16
        pushed = []
        for line in self.setup.lines + self.run.lines:
            fields = line.split()
            if fields[0] != "W":
                continue
            address = int(fields[1], 16)
            if host.JOB_DESC <= address < host.JOB_DESC + 13 * 4:
                registers[(address - host.JOB_DESC) // 4] = int(fields[2], 16)
            elif address == host.JOB_PUSH:
                pushed.append(host.Descriptor.unpack(registers))
        expected = [job.descriptor for job in self.jobs]
        if sorted(pushed, key=lambda item: item.tag) != sorted(expected, key=lambda item: item.tag):
            raise ValueError("the pushed descriptors differ from the modelled ones")

    # files

    def memory(self):
        preload = {}
        expected = {}

        def place(address, data, mask, label):
            for offset in range(0, len(data), coding.BEAT_BYTES):
                key = address + offset
                entry = (data[offset:offset + coding.BEAT_BYTES], mask[offset:offset + coding.BEAT_BYTES], label)
                if key in expected and expected[key][:2] != entry[:2]:
                    raise ValueError(f"{label}: word {key:010x} also belongs to {expected[key][2]}")
                expected.setdefault(key, entry)

        for address, data in self.preload_extra.items():
            for offset in range(0, len(data), coding.BEAT_BYTES):
                preload[address + offset] = data[offset:offset + coding.BEAT_BYTES]

        for job in self.jobs:
            descriptor = job.descriptor
            buffers = [(descriptor.out_addr, job.output_size, "output"),
                       (descriptor.harq_out, job.harq_size, "HARQ output")]
            harq = self.harq_expect.get(descriptor.tag) if job.admitted else None
            for address, size, name in buffers:
                first = address & ~0xF
                size = (address + size + 15 & ~0xF) - first
                pattern = scenario.fill_pattern(first, size)
                for offset in range(0, size, coding.BEAT_BYTES):
                    preload[first + offset] = pattern[offset:offset + coding.BEAT_BYTES]
                if job.admitted and name == "output":
                    continue
                if harq is not None and name == "HARQ output":
                    continue
                place(first, pattern, b"\xff" * size, f"tag {descriptor.tag:04x} {name} untouched")
            if not job.admitted:
                continue
            harq_stride = coding.harq_stride(CODE)
            for index, image in enumerate(harq or []):
                address = descriptor.harq_out + index * harq_stride
                if image is None:
                    place(address, bytes(harq_stride), bytes(harq_stride),
                          f"tag {descriptor.tag:04x} codeword {index} HARQ output not predicted")
                elif image == "untouched":
                    place(address, scenario.fill_pattern(address, harq_stride), b"\xff" * harq_stride,
                          f"tag {descriptor.tag:04x} codeword {index} HARQ output untouched")
                else:
                    place(address, image, b"\xff" * harq_stride,
                          f"tag {descriptor.tag:04x} codeword {index} HARQ output")
            stride = coding.decoded_stride(CODE)
            for index, codeword in enumerate(job.codewords):
                address = descriptor.out_addr + index * stride
                if index in self.untouched_outputs.get(descriptor.tag, ()):
                    place(address, scenario.fill_pattern(address, stride), b"\xff" * stride,
                          f"tag {descriptor.tag:04x} codeword {index} output untouched")
                    continue
                if codeword is None:
                    place(address, bytes(stride), bytes(stride), f"tag {descriptor.tag:04x} codeword {index} not predicted")
                    continue
                info = codeword.received.info if codeword.received is not None else codeword.sent.info
                image = bytearray(coding.decoded_image(info))
                for offset in range(0, stride, coding.BEAT_BYTES):
                    # beats in an error range are never stored
                    if self.in_error_range(address + offset):
                        image[offset:offset + coding.BEAT_BYTES] = preload[address + offset]
                place(address, bytes(image), b"\xff" * stride, f"tag {descriptor.tag:04x} codeword {index}")

        def line(address, data, mask=None):
            text = f"{address:010x} {int.from_bytes(data, 'little'):032x}"
            return text if mask is None else text + f" {int.from_bytes(mask, 'little'):032x}"

        preload_lines = ["# every buffer a job names"]
        preload_lines += [line(address, preload[address]) for address in sorted(preload)]
        expect_lines = ["# decoded data of admitted jobs, every other buffer untouched"]
        label = None
        for address in sorted(expected):
            data, mask, name = expected[address]
            if name != label:
                expect_lines.append(f"# {name}")
                label = name
            expect_lines.append(line(address, data, mask))
        return preload_lines, expect_lines

    def antenna_files(self, outdir):
        if self.stream is None:
            for antenna in range(channel.NUM_ANT):
                (outdir / f"ant{antenna}.hex").write_text("G 16\n")
            return
        starts = {plan_entry.signal.start: plan_entry.gap for plan_entry in self.frames}
        fast_first, fast_last = self.fast if self.fast else (None, None)
        for antenna in range(channel.NUM_ANT):
            lines = []
            for index, value in enumerate(self.stream.samples[antenna]):
                word = frame.pack_sample(value)
                if index == fast_first:
                    lines.append(f"P {self.fast_period}")
                if index == fast_last:
                    lines.append("P 4")
                if index in starts:
                    if starts[index]:
                        lines.append(f"G {starts[index]}")
                    lines.append(f"F {word:08x}")
                else:
                    lines.append(f"{word:08x}")
            (outdir / f"ant{antenna}.hex").write_text("\n".join(lines) + "\n")

    def write(self, outdir, check=True):
        if check:
            self.check_pushes()
        outdir = Path(outdir)
        outdir.mkdir(parents=True, exist_ok=True)
        self.antenna_files(outdir)
        self.setup.save(outdir / "setup.regs")
        self.run.save(outdir / "run.regs")
        preload, expected = self.memory()
        (outdir / "mem_preload.hex").write_text("\n".join(preload) + "\n")
        (outdir / "mem_expect.hex").write_text("\n".join(expected) + "\n")
        errors = ["# ranges that answer SLVERR"]
        errors += [f"{low:010x} {high:010x} W" for low, high in self.errors]
        errors += [f"{low:010x} {high:010x} R" for low, high in self.read_errors]
        (outdir / "errors.txt").write_text("\n".join(errors) + "\n")
        lines = ["# tag word0 mask0 ... word7 mask7"]
        lines += [host.completion_line(job.completion, [name for name in (CHECKED if job.admitted else IMMEDIATE)
                                                        if name not in job.unchecked])
                  for job in self.jobs if job.completion is not None]
        (outdir / "completions.txt").write_text("\n".join(lines) + "\n")
        buffers = ["# tag first last, the buffers each job writes"]
        for job in self.jobs:
            buffers += host.buffer_lines(job.descriptor, CODE)
        (outdir / "buffers.txt").write_text("\n".join(buffers) + "\n")
        decoded = ["# decoded data as the model decodes it, for reference only"]
        for job in self.jobs:
            stride = coding.decoded_stride(CODE)
            for index, codeword in enumerate(job.codewords):
                if codeword is None or codeword.received is None:
                    continue
                decoded.append(f"# tag {job.descriptor.tag:04x} codeword {index}")
                decoded += scenario.memory_lines(job.descriptor.out_addr + index * stride,
                                                 coding.decoded_image(codeword.received.info))
        (outdir / "model_decoded.hex").write_text("\n".join(decoded) + "\n")

    def summary(self):
        for job in self.jobs:
            completion = job.completion
            if completion is None:
                print(f"tag {job.descriptor.tag:04x} ({job.note}): no completion expected")
                continue
            outcome = "late" if job.late else f"reason {job.reason}" if job.reason else \
                f"{completion.crc_pass} of {job.descriptor.num_cw} codewords pass"
            print(f"tag {job.descriptor.tag:04x} user {job.descriptor.user} frame {job.descriptor.frame_id} "
                  f"({job.note}): status {completion.status}, {outcome}")


def expect_reason(case, job, config, reason):
    got = case.validate(job, config)
    if got != reason:
        raise ValueError(f"{job.note}: the model gives reason {got}, the case needs {reason}")


def single_frame(case, config, pushes, reasons):
    """One frame, every push in setup, the admitted job checked alone after the frame."""
    frame_plan = FramePlan(1, config, pushes)
    case.transmit([frame_plan])
    for job, reason in zip(pushes, reasons):
        expect_reason(case, job, config, reason)
    case.base_setup()
    case.commit(case.setup, frame_plan)
    for job in pushes:
        case.push(case.setup, job)
    case.wait_queue(case.setup)
    case.check_immediate(case.setup, [job for job in pushes if not job.admitted])
    case.setup.read(host.ERR_STATUS, 0)
    case.setup.write(host.CTRL, 1)
    for job in pushes:
        if job.admitted:
            case.check(case.run, job.completion, POLL_TIMEOUT)
    case.finish()


def case_ranges(seed):
    case = Case({5: host.BUDGET_OFF, 6: host.BUDGET_OFF, 7: host.BUDGET_OFF, 8: host.BUDGET_OFF,
                 9: host.BUDGET_OFF}, seed)
    valid = plan("valid, stale words past LAST_RANGE", 5, 1, 0x0500, [(0, 191)], 0b1, 2, 1, 768)
    valid.stale = {4: range_word(150, 20), 5: range_word(0, 383), 6: range_word(100, 50)}
    pushes = [
        valid,
        plan("ranges in descending order", 6, 1, 0x0601, [(288, 383), (192, 287)], 0b1, 2, 1, 768, False),
        plan("range with FIRST above LAST", 7, 1, 0x0702, [(383, 192)], 0b1, 2, 1, 768, False),
        plan("self-overlapping ranges", 8, 1, 0x0803, [(192, 300), (290, 383)], 0b1, 2, 1, 812, False),
        plan("touching ranges", 9, 1, 0x0904, [(192, 287), (287, 383)], 0b1, 2, 1, 772, False),
    ]
    single_frame(case, small_config(1), pushes, [0] + [host.REASON_RANGES] * 4)
    return case


def case_budget(seed):
    cost = 1 * CODE.circulants * CODE.max_iterations
    symbols = small_config(1).symbols
    exact = -(-cost // symbols)
    case = Case({3: exact - 1, 4: exact}, seed)
    pushes = [
        plan("one below its budget", 3, 1, 0x0310, [(0, 191)], 0b1, 2, 1, 768),
        plan("exactly at its budget", 4, 1, 0x0411, [(192, 383)], 0b1, 2, 1, 768),
    ]
    single_frame(case, small_config(1), pushes, [host.REASON_BUDGET, host.REASON_NONE])
    return case


def case_overlap(seed):
    case = Case({2: host.BUDGET_OFF, 3: host.BUDGET_OFF, 4: host.BUDGET_OFF}, seed)
    pushes = [
        plan("valid on both layers", 2, 1, 0x0220, [(0, 191)], 0b11, 2, 2, 768),
        plan("same subcarriers, layer 0", 4, 1, 0x0421, [(0, 191)], 0b01, 2, 2, 384, False),
        plan("one shared subcarrier on layer 1", 3, 1, 0x0322, [(191, 290)], 0b10, 2, 1, 400, False),
        plan("second job of user 2", 2, 1, 0x0223, [(300, 383)], 0b01, 2, 1, 336, False,
             out_addr=window(2)[0] + 0x1000, harq_out=window(2)[0] + 0x5_0000),
    ]
    reasons = [0, host.REASON_OVERLAP, host.REASON_OVERLAP, host.REASON_DUPLICATE]
    single_frame(case, small_config(2), pushes, reasons)
    return case


def case_window(seed):
    case = Case({6: host.BUDGET_OFF, 7: host.BUDGET_OFF}, seed)
    base6, limit6 = window(6)
    base7, limit7 = window(7)
    output = coding.decoded_stride(CODE)
    harq = coding.harq_stride(CODE)
    pushes = [
        plan("output ends at the window limit", 6, 1, 0x0630, [(0, 191)], 0b1, 2, 1, 768,
             out_addr=limit6 - output, harq_out=base6),
        plan("output 16 bytes past the limit", 7, 1, 0x0731, [(192, 383)], 0b1, 2, 1, 768,
             out_addr=limit7 - output + 16),
        plan("output 16 bytes below the base", 7, 1, 0x0732, [(192, 383)], 0b1, 2, 1, 768, False,
             out_addr=base7 - 16),
        plan("output not aligned", 7, 1, 0x0733, [(192, 383)], 0b1, 2, 1, 768, False, out_addr=base7 + 8),
        plan("HARQ output 16 bytes past the limit", 7, 1, 0x0734, [(192, 383)], 0b1, 2, 1, 768, False,
             harq_out=limit7 - harq + 16),
        plan("second job of user 6, output outside", 6, 1, 0x0635, [(192, 383)], 0b1, 2, 1, 768, False,
             out_addr=limit6),
    ]
    reasons = [0] + [host.REASON_WINDOW] * 4 + [host.REASON_DUPLICATE]
    single_frame(case, small_config(1), pushes, reasons)
    return case


def case_binding(seed):
    case = Case({5: host.BUDGET_OFF, 6: host.BUDGET_OFF, 7: host.BUDGET_OFF, 8: host.BUDGET_OFF}, seed)
    config = small_config(1)
    base5, _ = window(5)
    first = plan("frame 1", 5, 1, 0x0540, [(0, 191)], 0b1, 2, 1, 768)
    late_on_air = plan("frame 1 after its start", 6, 1, 0x0641, [(192, 383)], 0b1, 2, 1, 768)
    waiting = plan("frame 2, pushed before frame 1", 5, 2, 0x0542, [(0, 383)], 0b1, 2, 2, 768,
                   out_addr=base5 + 0x1000, harq_out=base5 + 0x5_0000)
    older = plan("frame 0, never configured", 7, 0, 0x0743, [(0, 191)], 0b1, 2, 1, 768, False)
    wrapped = plan("frame 129, 128 ahead", 8, 129, 0x0844, [(0, 191)], 0b1, 2, 1, 768, False)
    started = plan("frame 2 after its start", 6, 2, 0x0645, [(0, 191)], 0b1, 2, 1, 768, False)
    frames = [FramePlan(1, config, [first, late_on_air]), FramePlan(2, config, [waiting], gap=FRAME_GAP)]
    # pushed after its frame has started, so the estimator never sees its range
    late_on_air.late = True
    case.transmit(frames)

    def bind(job, armed, last_started, outcome):
        got = host.bind(job.descriptor.frame_id, armed, last_started)
        if got != outcome:
            raise ValueError(f"{job.note}: the model binds it as {got}, the case needs {outcome}")

    # setup: frame 1 armed, its job admitted, the frame 2 job waits at the head
    setup = case.setup
    case.base_setup()
    case.commit(setup, frames[0])
    bind(first, 1, None, host.BIND_VALIDATE)
    expect_reason(case, first, config, host.REASON_NONE)
    case.push(setup, first)
    case.wait_queue(setup)
    bind(waiting, 1, None, host.BIND_WAIT)
    case.push(setup, waiting)
    setup.idle(200)
    setup.comment("waits for its frame while no frame has started")
    setup.read(host.JOB_LEVEL, 1, 0x1F)
    setup.read(host.STATUS, 0x11, 0x17)
    setup.read(host.COMPL_LEVEL, 0, 0x3F)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)

    # frame 1 runs: the waiting job is admitted to frame 2, late pushes complete at once
    run = case.run
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 1, SETUP_TIMEOUT)
    run.comment("still waits after frame 1 has started")
    bind(waiting, None, 1, host.BIND_WAIT)
    run.read(host.STATUS, 0x12, 0x17)
    run.read(host.JOB_LEVEL, 1, 0x1F)
    case.commit(run, frames[1])
    bind(waiting, 2, 1, host.BIND_VALIDATE)
    expect_reason(case, waiting, config, host.REASON_NONE)
    case.wait_queue(run)
    run.read(host.COMPL_LEVEL, 0, 0x3F)
    for job in (late_on_air, older, wrapped):
        bind(job, 2, 1, host.BIND_LATE)
        case.late(job)
        case.push(run, job)
    case.wait_queue(run)
    case.check_immediate(run, [late_on_air, older, wrapped])
    case.check(run, first.completion, POLL_TIMEOUT)

    # frame 2
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 2, POLL_TIMEOUT)
    run.read(host.FRAME_ARMED, 0, host.FRAME_VALID)
    bind(started, None, 2, host.BIND_LATE)
    case.late(started)
    case.push(run, started)
    case.wait_queue(run)
    case.check_immediate(run, [started])
    case.check(run, waiting.completion, POLL_TIMEOUT)
    case.finish()
    return case


def case_axi_write(seed):
    case = Case({6: host.BUDGET_OFF, 7: host.BUDGET_OFF}, seed)
    config = small_config(1)
    base6, _ = window(6)
    output = coding.decoded_stride(CODE)

    # frame 1: the request of user 6 crosses a 4 KB boundary and only its second burst errs
    page = base6 + 0x2000
    errored = plan("output write partly refused", 6, 1, 0x0650, [(0, 191)], 0b1, 2, 1, 768, out_addr=page - 32)
    clean = plan("other user, same frame", 7, 1, 0x0651, [(192, 383)], 0b1, 2, 1, 768)
    case.errors.append((page, page - 32 + output - 1))

    # frame 2: codeword 1 crosses a 4 KB boundary and both of its bursts err
    page = base6 + 0x4000
    alone = plan("second codeword refused", 6, 2, 0x0652, [(0, 383)], 0b1, 2, 2, 768,
                 out_addr=page - 32 - output, harq_out=base6 + 0x5_0000)
    case.errors.append((page - 32, page - 32 + output - 1))

    frames = [FramePlan(1, config, [errored, clean]), FramePlan(2, config, [alone], gap=FRAME_GAP)]
    case.transmit(frames)
    for job in (errored, clean):
        expect_reason(case, job, config, host.REASON_NONE)

    case.base_setup()
    case.commit(case.setup, frames[0])
    case.push(case.setup, errored)
    case.push(case.setup, clean)
    case.wait_queue(case.setup)
    case.setup.read(host.COMPL_LEVEL, 0, 0x3F)
    case.setup.read(host.ERR_STATUS, 0)
    case.setup.write(host.CTRL, 1)

    run = case.run
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 1, SETUP_TIMEOUT)
    case.commit(run, frames[1])
    expect_reason(case, alone, config, host.REASON_NONE)
    case.push(run, alone)
    case.wait_queue(run)
    case.check_any_order(run, [errored, clean], POLL_TIMEOUT)
    case.check_counters(run, [errored, clean])
    case.check(run, alone.completion, POLL_TIMEOUT)
    case.finish()
    return case


def unpredicted(job, fields, outputs=None):
    """Leave fields of the completion unchecked and, by default, every decoded-data word."""
    job.unchecked = tuple(fields)
    for index in range(job.descriptor.num_cw) if outputs is None else outputs:
        job.codewords[index] = None


def ended_early(job, status):
    """Completion of a job ended by abort or watchdog while it was decoding."""
    completion = job.completion
    completion.status = status
    completion.data_valid = 0
    completion.harq_valid = 0
    unpredicted(job, ["crc_pass", "decode_fail", "passes"])


def ended_before_decoding(case, job, status):
    completion = job.completion
    completion.status = status
    completion.crc_pass = 0
    completion.decode_fail = job.descriptor.num_cw
    completion.passes = 0
    completion.data_valid = 0
    completion.harq_valid = 0
    case.untouched_outputs[job.descriptor.tag] = tuple(range(job.descriptor.num_cw))


def start(case, script, frame_plan, jobs):
    case.commit(script, frame_plan)
    for job in jobs:
        expect_reason(case, job, frame_plan.config, host.REASON_NONE)
        case.push(script, job)
    case.wait_queue(script)


def error_bit(script, bit):
    error_bits(script, 1 << bit)


def error_bits(script, bits):
    """ERR_STATUS shows exactly these bits, the error interrupt is raised, and a W1C clears both."""
    script.read(host.ERR_STATUS, bits)
    script.read(host.IRQ_STATUS, 1 << 1, 1 << 1)
    script.wait_interrupts(1 << 1, 1 << 1, 2)
    script.write(host.ERR_STATUS, bits)
    script.read(host.ERR_STATUS, 0)
    script.write(host.IRQ_STATUS, 1 << 1)
    script.read(host.IRQ_STATUS, 0, 1 << 1)
    script.wait_interrupts(1 << 1, 0, 2)


def abort_case(seed):
    case = Case({2: host.BUDGET_OFF, 3: host.BUDGET_OFF}, seed)
    config = frame.FrameConfig(n=512, ncp=32, k=384, symbols=4, num_layers=2, nzc=389, root=5)
    aborted = plan("aborted user", 2, 1, 0x2C01, [(0, 191)], 0b11, 2, 4, 768)
    neighbour = plan("other user, same frame", 3, 1, 0x3C02, [(192, 383)], 0b11, 2, 4, 768)
    frames = [FramePlan(1, config, [aborted, neighbour])]
    case.transmit(frames)
    case.base_setup()
    setup = case.setup
    setup.write(host.IRQ_ENABLE, 0xF)
    start(case, setup, frames[0], [aborted, neighbour])
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)
    return case, aborted, neighbour


def abort_miss(case, neighbour):
    run = case.run
    run.comment("an abort of a job already completed is a miss")
    run.write(host.JOB_ABORT, neighbour.descriptor.tag)
    error_bit(run, 4)


def case_abort(seed):
    case, aborted, neighbour = abort_case(seed)
    ended_before_decoding(case, aborted, host.ABORT)
    run = case.run
    run.comment("abort while the data symbols arrive")
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 1, SETUP_TIMEOUT)
    run.idle(3000)
    run.write(host.JOB_ABORT, aborted.descriptor.tag)
    case.check_any_order(run, [aborted, neighbour], POLL_TIMEOUT)
    abort_miss(case, neighbour)
    case.finish()
    return case


# an aborted job has no decoding left to wait for, so its completion is due soon after the abort
ABORT_TIMEOUT = 40000


def case_abort_decode(seed):
    case, aborted, neighbour = abort_case(seed)
    ended_early(aborted, host.ABORT)
    run = case.run
    run.comment("abort as soon as the first decoded data of user 2 is written")
    run.wait_write(aborted.descriptor.out_addr, POLL_TIMEOUT)
    run.write(host.JOB_ABORT, aborted.descriptor.tag)
    case.check_any_order(run, [aborted, neighbour], ABORT_TIMEOUT)
    abort_miss(case, neighbour)
    case.finish()
    return case


# WATCHDOG from admission, chosen so that it expires while the data symbols are detected:
# the weights of a 512-point frame are ready about 13,000 cycles after its start, and the
# last of eight data symbols ends about 19,600 cycles after it
WATCHDOG_MID_SWEEP = 16500


def case_watchdog(seed):
    case = Case({4: host.BUDGET_OFF, 5: host.BUDGET_OFF}, seed)
    config = frame.FrameConfig(n=512, ncp=32, k=384, symbols=8, num_layers=1, nzc=389, root=5)
    base5, _ = window(5)
    stopped = plan("watchdog expires in the sweep", 4, 1, 0x4D01, [(0, 191)], 0b1, 2, 4, 768)
    config2 = small_config(1)
    after = plan("next frame with the watchdog off", 5, 2, 0x5D02, [(0, 191)], 0b1, 2, 1, 768)
    frames = [FramePlan(1, config, [stopped]), FramePlan(2, config2, [after], gap=FRAME_GAP)]
    case.transmit(frames)

    case.base_setup()
    setup = case.setup
    setup.write(host.WATCHDOG, WATCHDOG_MID_SWEEP)
    setup.read(host.WATCHDOG, WATCHDOG_MID_SWEEP)
    start(case, setup, frames[0], [stopped])
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)
    ended_early(stopped, host.WATCHDOG_STATUS)

    run = case.run
    case.check(run, stopped.completion, POLL_TIMEOUT)
    run.write(host.WATCHDOG, 0)
    start(case, run, frames[1], [after])
    case.check(run, after.completion, POLL_TIMEOUT)
    case.finish()
    return case


def case_quota(seed):
    # four codewords of two pages each against a quota of two pages: codeword 1 opens right
    # after codeword 0 closes, and codeword 3 right after codeword 2, while the pages of
    # codewords 0 and 2 are still held, so both are dropped
    case = Case({5: host.BUDGET_OFF, 6: host.BUDGET_OFF}, seed)
    case.users[5].quota = coding.llr_pages(768, 2)
    config = small_config(4)
    short = plan("quota of one codeword", 5, 1, 0x5E01, [(0, 383)], 0b0011, 2, 4, 768)
    other = plan("other user, enough quota", 6, 1, 0x6E02, [(0, 383)], 0b1100, 2, 4, 768)
    frames = [FramePlan(1, config, [short, other])]
    case.transmit(frames)

    case.base_setup()
    start(case, case.setup, frames[0], [short, other])
    case.setup.read(host.ERR_STATUS, 0)
    case.setup.write(host.CTRL, 1)
    # the two dropped codewords are counted and then retried as first passes once pages free up
    completion = short.completion
    completion.drop_count = 2
    completion.status = host.completion_status(completion)
    case.check_any_order(case.run, [short, other], POLL_TIMEOUT)
    case.finish()
    return case


def case_quota_final(seed):
    # User 5 has the pages of exactly one codeword (C = 1664, so 7 pages), and its codeword 1
    # opens in the column after codeword 0 closes, while codeword 0 still holds its pages, so it
    # is dropped. Codeword 2 opens four symbols later and is accepted. The retry of codeword 1
    # has no quota room while the frame is swept, and once the sweep ends, frame 2 follows back
    # to back, so a pass of C = 1664 needs ceil((4 C + 3328) / 2048) + 1 = 6 slots before the
    # frame's first slot is written again and at most three remain. Codeword 1 is therefore final
    # without a decode.
    case = Case({5: host.BUDGET_OFF, 6: host.BUDGET_OFF, 7: host.BUDGET_OFF}, seed)
    config = frame.FrameConfig(n=512, ncp=32, k=384, symbols=13, num_layers=2, nzc=389, root=5)
    length = 3328
    case.users[5].quota = coding.llr_pages(length, 2)
    short = plan("quota of one codeword", 5, 1, 0x5E11, [(0, 383)], 0b01, 2, 3, length)
    other = plan("other user, enough quota", 6, 1, 0x6E12, [(0, 383)], 0b10, 2, 13, 768)
    after = plan("user of the next frame", 7, 2, 0x7E13, [(0, 383)], 0b1, 2, 1, 768)
    next_config = frame.FrameConfig(n=512, ncp=32, k=384, symbols=1, num_layers=1, nzc=389, root=5)
    frames = [FramePlan(1, config, [short, other]), FramePlan(2, next_config, [after])]
    case.transmit(frames)

    case.base_setup()
    start(case, case.setup, frames[0], [short, other])
    case.setup.read(host.ERR_STATUS, 0)
    case.setup.write(host.CTRL, 1)
    run = case.run
    run.comment("frame 2 is armed while frame 1 arrives")
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 1, SETUP_TIMEOUT)
    start(case, run, frames[1], [after])

    completion = short.completion
    completion.drop_count = 1
    completion.crc_pass = 2
    completion.decode_fail = 1
    completion.passes = 2
    completion.data_valid = 0
    completion.harq_valid = 0
    completion.status = host.completion_status(completion)
    case.untouched_outputs[short.descriptor.tag] = (1,)
    short.codewords[1].robust = True
    case.check_any_order(run, [short, other, after], POLL_TIMEOUT)
    case.finish()
    return case


def case_quota_none(seed):
    # a quota one page short of a codeword: every codeword is dropped and final without a decode
    case = Case({5: host.BUDGET_OFF, 6: host.BUDGET_OFF}, seed)
    case.users[5].quota = coding.llr_pages(768, 2) - 1
    config = small_config(2)
    starved = plan("quota below one codeword", 5, 1, 0x5E21, [(0, 383)], 0b01, 2, 2, 768)
    other = plan("other user, enough quota", 6, 1, 0x6E22, [(0, 383)], 0b10, 2, 2, 768)
    frames = [FramePlan(1, config, [starved, other])]
    case.transmit(frames)

    case.base_setup()
    start(case, case.setup, frames[0], [starved, other])
    case.setup.read(host.ERR_STATUS, 0)
    case.setup.write(host.CTRL, 1)
    ended_before_decoding(case, starved, host.QUOTA)
    starved.completion.drop_count = starved.descriptor.num_cw
    case.check_any_order(case.run, [starved, other], POLL_TIMEOUT)
    case.finish()
    return case


def case_overflow(seed):
    # the data symbols of frame 1 arrive at one sample every two cycles on every antenna, twice
    # the rate that the time buffers drain, and frame 2 starts with nothing armed; at N = 1024 a
    # time buffer holds four symbols, so samples of queued symbols are dropped while the symbol
    # queue (eight symbols) never fills and the frame is not cut
    case = Case({5: host.BUDGET_OFF}, seed)
    config = frame.FrameConfig(n=1024, ncp=32, k=384, symbols=13, num_layers=1, nzc=389, root=5)
    flooded = plan("data symbols at four times the rate", 5, 1, 0x5F01, [(0, 191)], 0b1, 2, 6, 832)
    frames = [FramePlan(1, config, [flooded]), FramePlan(2, small_config(1), [], gap=FRAME_GAP)]
    case.transmit(frames)
    case.fast = (frames[0].signal.start + config.symbol_length, frames[0].signal.start + config.length)
    case.fast_period = 2

    case.base_setup()
    setup = case.setup
    setup.write(host.IRQ_ENABLE, 0xF)
    start(case, setup, frames[0], [flooded])
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)
    completion = flooded.completion
    completion.input_error = 1
    completion.status = host.INPUT_ERROR
    unpredicted(flooded, ["overflow_count", "crc_pass", "decode_fail", "passes", "data_valid", "harq_valid"])
    case.harq_expect[flooded.descriptor.tag] = [None] * flooded.descriptor.num_cw

    run = case.run
    case.check(run, flooded.completion, POLL_TIMEOUT)
    run.poll(host.FRAME_DROPS, 0xFFFFFFFF, 1, POLL_TIMEOUT)
    run.comment("OVERFLOW and FRAME_DROP, FRAME_CUT not checked")
    run.read(host.ERR_STATUS, 1 << 9 | 1 << 7, 0xFFFFFFFF & ~(1 << 8))
    run.read(host.IRQ_STATUS, 1 << 1, 1 << 1)
    run.write(host.ERR_STATUS, 1 << 9 | 1 << 8 | 1 << 7)
    run.read(host.FRAME_CURRENT, host.FRAME_VALID | 1, host.FRAME_VALID | 0xFF)
    case.finish()
    return case


E_RANGE = 14


def case_e_range(seed):
    # E above 66 Ncb, or 61 Ncb with a prior, is refused. The frame is armed and never sent.
    ncb = CODE.ncb
    case = Case({user: host.BUDGET_OFF for user in (1, 2, 3, 4)}, seed)
    config = frame.FrameConfig(n=2048, ncp=64, k=1600, symbols=12, num_layers=4, nzc=1601, root=7)
    over = plan("E just above 66 Ncb", 1, 1, 0x1A01, [(0, 1485)], 0b0001, 8, 3, 47552, False)
    over_prior = plan("E just above 61 Ncb with a prior", 2, 1, 0x1A02, [(0, 1372)], 0b0010, 8, 3, 43936, False)
    over_prior.descriptor.new_data = 0
    at_limit = plan("E exactly 66 Ncb", 3, 1, 0x1A03, [(0, 494)], 0b1111, 4, 2, 66 * ncb, False)
    at_prior = plan("E exactly 61 Ncb with a prior", 4, 1, 0x1A04, [(495, 799)], 0b1111, 6, 2, 61 * ncb, False)
    at_prior.descriptor.new_data = 0
    frame_plan = FramePlan(1, config, [])
    case.frames = [frame_plan]

    users = [case.users.get(user, host.User()) for user in range(16)]
    for job in (over, over_prior):
        if host.validate(job.descriptor, config, users, {CODE_ENTRY: CODE}, []) != E_RANGE:
            raise ValueError(f"{job.note}: fails another rule")
        job.reason = E_RANGE
        case.jobs.append(job)
        job.completion = host.Completion(tag=job.descriptor.tag, user=job.descriptor.user, frame_id=1,
                                         num_cw=job.descriptor.num_cw, invalid_reason=E_RANGE, status=host.INVALID)
    # An allocation that holds exactly 66 or 61 Ncb of this code is off the 32-subcarrier grid,
    # so the jobs at the limit end at GRID, which comes after E_RANGE in the reason order and so
    # shows that E_RANGE did not fire at the limit.
    for job in (at_limit, at_prior):
        if host.validate(job.descriptor, config, users, {CODE_ENTRY: CODE}, []) != host.REASON_GRID:
            raise ValueError(f"{job.note}: fails another rule")
        job.reason = host.REASON_GRID
        case.jobs.append(job)
        job.completion = host.Completion(tag=job.descriptor.tag, user=job.descriptor.user, frame_id=1,
                                         num_cw=job.descriptor.num_cw, invalid_reason=host.REASON_GRID,
                                         status=host.INVALID)

    case.base_setup()
    setup = case.setup
    setup.write(host.WATCHDOG, 3000)
    case.commit(setup, frame_plan)
    for job in (over, over_prior, at_limit, at_prior):
        case.push(setup, job)
    case.wait_queue(setup)
    case.check_immediate(setup, [over, over_prior, at_limit, at_prior])
    case.finish()
    return case


def case_window_dma(seed):
    # the window of user 6 shrinks after admission to end below the second codeword's output, so
    # that request is refused at the DMA, its data discarded, and the first one still written
    case = Case({6: host.BUDGET_OFF, 7: host.BUDGET_OFF}, seed)
    config = small_config(2)
    base6, _ = window(6)
    stride = coding.decoded_stride(CODE)
    refused = plan("window shrinks under its output", 6, 1, 0x6A01, [(0, 383)], 0b01, 2, 2, 768,
                   out_addr=base6 + 0x8_0000, harq_out=base6)
    other = plan("other user, same frame", 7, 1, 0x7A02, [(0, 383)], 0b10, 2, 2, 768)
    frames = [FramePlan(1, config, [refused, other])]
    case.transmit(frames)

    case.base_setup()
    setup = case.setup
    setup.write(host.IRQ_ENABLE, 0xF)
    start(case, setup, frames[0], [refused, other])
    setup.comment("new window limit, below the output of codeword 1")
    limit = refused.descriptor.out_addr + stride
    setup.write(host.user_register(6, host.WINDOW_LIMIT_LO), limit & 0xFFFFFFFF)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)
    completion = refused.completion
    completion.window_count = 1
    completion.data_valid = 0
    completion.status = host.completion_status(completion)
    case.untouched_outputs[refused.descriptor.tag] = (1,)
    case.check_any_order(case.run, [refused, other], POLL_TIMEOUT)
    case.finish()
    return case


# far below the threshold of the code, so that no pass can decode
LOW_SNR_DB = -3.0


def case_decode_fail(seed):
    case = Case({5: host.BUDGET_OFF}, seed)
    case.snr_db = LOW_SNR_DB
    config = small_config(1)
    failing = plan("channel far below the code's threshold", 5, 1, 0x5B01, [(0, 383)], 0b1, 2, 2, 768)
    frames = [FramePlan(1, config, [failing])]
    case.transmit(frames)
    case.base_setup()
    setup = case.setup
    setup.write(host.IRQ_ENABLE, 0xF)
    start(case, setup, frames[0], [failing])
    if any(codeword.received.crc_pass for codeword in failing.codewords):
        raise ValueError("a codeword decodes in the model")
    for codeword in failing.codewords:
        codeword.robust = True
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)
    case.harq_expect[failing.descriptor.tag] = [None] * failing.descriptor.num_cw
    unpredicted(failing, [])
    case.check(case.run, failing.completion, POLL_TIMEOUT)
    case.finish()
    return case


CASES = {
    "ranges": case_ranges,
    "binding": case_binding,
    "budget": case_budget,
    "axi_write": case_axi_write,
    "overlap": case_overlap,
    "window": case_window,
    "abort": case_abort,
    "abort_decode": case_abort_decode,
    "watchdog": case_watchdog,
    "quota": case_quota,
    "quota_final": case_quota_final,
    "quota_none": case_quota_none,
    "overflow": case_overflow,
    "e_range": case_e_range,
    "window_dma": case_window_dma,
    "decode_fail": case_decode_fail,
}


def main():
    parser = argparse.ArgumentParser(description="top-level validation and error cases")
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
