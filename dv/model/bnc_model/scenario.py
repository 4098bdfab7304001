from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import chest_interval, coding, detect, frame, front, host, receiver
from .codes import table_writes


@dataclass
class UserJob:
    descriptor: host.Descriptor
    job: frame.Job


@dataclass
class Scenario:
    config: frame.FrameConfig
    frame_id: int
    tap_window: int
    codes: dict
    users: dict
    jobs: list
    taps: object
    snr_db: float
    seed: int
    crc_poly: int = coding.CRC_POLY_RESET
    noise_floor: int = host.NOISE_FLOOR_RESET
    lead: int = 64
    # antennas whose samples are replaced by zeros after the channel and noise
    dead_antennas: tuple = ()
    # put failing codewords through the margin trials as well, so that a failure can be checked
    check_failures: bool = False


@dataclass
class CodewordResult:
    received: coding.Received
    sent: coding.Transmitted
    robust: bool
    truth_pass: bool = False
    # the codeword fails its CRC in the model and in every margin trial
    certain_fail: bool = False


@dataclass
class JobResult:
    entry: UserJob
    codewords: list
    completion: host.Completion
    reason: int


@dataclass
class ModelRun:
    scenario: Scenario
    stream: frame.Stream
    estimate: chest_interval.IntervalEstimate
    sigma2: np.ndarray
    weights: receiver.Weights
    detected: np.ndarray
    jobs: list = field(default_factory=list)


def fixed_spectra(config, samples, start):
    """Used-bin spectra from the bit-exact ingress FFT, shape (symbols + 1, antennas, K)."""
    bins = frame.used_bins(config.k, config.n)
    spectra = []
    for index in range(config.symbols + 1):
        first = start + index * config.symbol_length + config.ncp
        spectra.append(front.ingress_fft(samples[:, first:first + config.n], config.n)[:, bins])
    return np.stack(spectra)


def decode_job(scenario, entry, symbols, bias, noise, rng, margin_db):
    job = entry.job
    config = scenario.config
    symbol, subcarrier, layer = job.resource_elements(config)
    values = symbols[symbol, subcarrier, layer]
    bias_values = bias[subcarrier, layer]
    noise_values = noise[subcarrier, layer]
    per_codeword = job.length // job.qm
    factor = 10 ** (margin_db / 10)
    results = []
    for index in range(job.codewords):
        part = slice(index * per_codeword, (index + 1) * per_codeword)
        llrs = detect.demap(values[part], bias_values[part], noise_values[part], job.qm).reshape(-1)
        received = coding.receive_codeword(job.code, llrs, job.rv, job.qm, poly=scenario.crc_poly)

        # a codeword counts as robust when it still decodes with extra detector noise
        robust = received.crc_pass
        failed = scenario.check_failures and not received.crc_pass
        extra = (factor - 1) * noise_values[part] * 2.0 ** (2 * detect.SYM_FRAC - detect.NOISE_FRAC)
        louder = np.minimum(np.ceil(noise_values[part] * factor), (1 << detect.NOISE_FRAC) - 1).astype(np.int64)
        for _ in range(3 if robust or failed else 0):
            disturbed = values[part] + np.sqrt(extra / 2) * (
                rng.standard_normal(per_codeword) + 1j * rng.standard_normal(per_codeword))
            disturbed = (np.clip(np.round(disturbed.real), -32768, 32767)
                         + 1j * np.clip(np.round(disturbed.imag), -32768, 32767))
            again = coding.receive_codeword(
                job.code, detect.demap(disturbed, bias_values[part], louder, job.qm).reshape(-1),
                job.rv, job.qm, poly=scenario.crc_poly)
            robust &= again.crc_pass
            failed &= not again.crc_pass

        # The rounding trials move every detector output by up to two LSB and every noise value by
        # up to 3%, about as far as the RTL's own weights move them from the model's.
        for _ in range(3 if robust or failed else 0):
            moved = (values[part] + rng.integers(-2, 3, per_codeword)
                     + 1j * rng.integers(-2, 3, per_codeword))
            moved = (np.clip(moved.real, -32768, 32767) + 1j * np.clip(moved.imag, -32768, 32767))
            scaled = np.clip(np.ceil(noise_values[part] * rng.uniform(0.97, 1.03, per_codeword)), 0,
                             (1 << detect.NOISE_FRAC) - 1).astype(np.int64)
            again = coding.receive_codeword(
                job.code, detect.demap(moved, bias_values[part], scaled, job.qm).reshape(-1),
                job.rv, job.qm, poly=scenario.crc_poly)
            robust &= again.crc_pass
            failed &= not again.crc_pass

        # A decode that stops only in the last allowed iteration is left out, because a one-LSB
        # difference in a few detector outputs can push it past the limit.
        robust &= received.result.iterations < job.code.max_iterations
        results.append(CodewordResult(received, None, robust, certain_fail=bool(failed)))
    return results


def truth_decode(scenario, stream, spectra, noise_var):
    """CRC outcome of every codeword of every job when the detector works with the true channel and the
    estimate's noise_var (per subcarrier or pooled)."""
    config = scenario.config
    truth = receiver.true_channel(config, scenario.taps, receiver.fft_scale(config, stream.gain))
    truth = np.round(truth.real) + 1j * np.round(truth.imag)
    sigma2 = receiver.floored_noise(truth, noise_var, scenario.noise_floor)
    entry_format = detect.weight_entry(receiver.mmse_weights(truth, sigma2))
    outputs = [detect.detect(entry_format, spectrum.T, config.num_layers) for spectrum in spectra[1:]]
    symbols = np.stack([output.s for output in outputs])
    rng = np.random.default_rng(scenario.seed)
    return [[codeword.received.crc_pass for codeword in
             decode_job(scenario, entry, symbols, outputs[0].bias, outputs[0].noise, rng, 0.0)]
            for entry in scenario.jobs]


def run_model(scenario, margin_db=3.0, check_truth=False):
    """check_truth marks for checking every codeword that decodes with the true channel, robust or not."""
    rng = np.random.default_rng(scenario.seed)
    config = scenario.config
    grid, transmissions = frame.data_grid(config, [entry.job for entry in scenario.jobs], rng, scenario.crc_poly)
    signal = frame.FrameSignal(config, scenario.taps, grid, transmissions)
    stream = frame.build_stream([signal], 10 ** (-scenario.snr_db / 10), rng, lead=scenario.lead)
    stream.samples[list(scenario.dead_antennas)] = 0

    # the estimator works on the intervals of the admitted jobs of the frame
    admitted = []
    reasons = []
    for entry in scenario.jobs:
        users = [scenario.users.get(user, host.User()) for user in range(16)]
        reason = host.validate(entry.descriptor, config, users, scenario.codes, admitted)
        if reason == host.REASON_NONE:
            admitted.append(entry.descriptor)
        reasons.append(reason)
    ranges = [r for descriptor in admitted for r in descriptor.ranges]

    spectra = fixed_spectra(config, stream.samples, scenario.lead)
    estimate = chest_interval.estimate(spectra[0], config.n, config.k, config.num_layers,
                                       config.nzc, config.root, scenario.tap_window, ranges)
    sigma2 = receiver.floored_noise(estimate.channel, estimate.subcarrier_noise_var, scenario.noise_floor)
    weights = receiver.mmse_weights(estimate.channel, sigma2)
    entry_format = detect.weight_entry(weights)
    outputs = [detect.detect(entry_format, spectrum.T, config.num_layers) for spectrum in spectra[1:]]
    symbols = np.stack([output.s for output in outputs])
    bias = outputs[0].bias
    noise = outputs[0].noise

    run = ModelRun(scenario, stream, estimate, sigma2, weights, symbols / 2 ** detect.SYM_FRAC)
    truth = truth_decode(scenario, stream, spectra, estimate.subcarrier_noise_var) if check_truth else None
    for index, (entry, transmission, reason) in enumerate(zip(scenario.jobs, transmissions, reasons)):
        codewords = []
        if reason == host.REASON_NONE:
            codewords = decode_job(scenario, entry, symbols, bias, noise, rng, margin_db)
            for number, (result, sent) in enumerate(zip(codewords, transmission.codewords)):
                result.sent = sent
                result.truth_pass = bool(truth and truth[index][number])
        run.jobs.append(JobResult(entry, codewords, expected_completion(entry, codewords, reason), reason))
    return run


def expected_completion(entry, codewords, reason):
    descriptor = entry.descriptor
    completion = host.Completion(tag=descriptor.tag, user=descriptor.user, frame_id=descriptor.frame_id,
                                 num_cw=descriptor.num_cw, invalid_reason=reason)
    if reason:
        completion.num_cw = descriptor.num_cw
        completion.status = host.INVALID
        return completion
    passed = sum(result.received.crc_pass for result in codewords)
    completion.crc_pass = passed
    completion.decode_fail = descriptor.num_cw - passed
    completion.passes = descriptor.num_cw
    completion.harq_valid = 1
    completion.data_valid = 1
    completion.status = host.completion_status(completion)
    return completion


# testbench files

def memory_lines(address, data, mask=None):
    lines = []
    for offset in range(0, len(data), coding.BEAT_BYTES):
        beat = int.from_bytes(data[offset:offset + coding.BEAT_BYTES], "little")
        text = f"{address + offset:010x} {beat:032x}"
        if mask is not None:
            bits = int.from_bytes(mask[offset:offset + coding.BEAT_BYTES], "little")
            text += f" {bits:032x}"
        lines.append(text)
    return lines


def fill_pattern(address, size):
    # every byte differs from its neighbours, so a stray or missing write shows
    return bytes((address + offset) * 7 + 0x5A & 0xFF for offset in range(size))


def memory_files(run):
    """Preload and expected memory lines for every job.

    Every word a job may write is listed, with mask zero where the model cannot
    predict it, because the testbench counts unlisted writes as mismatches.
    """
    preload = []
    expected = []
    for result in run.jobs:
        descriptor = result.entry.descriptor
        if result.reason:
            continue
        code = result.entry.job.code
        data_stride = coding.decoded_stride(code)
        harq_stride = coding.harq_stride(code)
        preload += memory_lines(descriptor.out_addr, fill_pattern(descriptor.out_addr, data_stride * descriptor.num_cw))
        preload += memory_lines(descriptor.harq_out,
                                fill_pattern(descriptor.harq_out, harq_stride * descriptor.num_cw))
        for index, codeword in enumerate(result.codewords):
            label = f"# user {descriptor.user} codeword {index}"
            address = descriptor.out_addr + index * data_stride
            harq_address = descriptor.harq_out + index * harq_stride
            if codeword.robust or codeword.truth_pass:
                expected.append(f"{label}: transmitted bits")
                expected += memory_lines(address, coding.decoded_image(codeword.sent.info), b"\xff" * data_stride)
                expected.append(f"{label}: HARQ output untouched")
                expected += memory_lines(harq_address, fill_pattern(harq_address, harq_stride),
                                         b"\xff" * harq_stride)
            else:
                expected.append(f"{label}: decode outcome not predicted, data and HARQ output unchecked")
                expected += memory_lines(address, bytes(data_stride), bytes(data_stride))
                expected += memory_lines(harq_address, bytes(harq_stride), bytes(harq_stride))
    return preload, expected


def model_decoded_lines(run):
    lines = ["# decoded data as the model decodes it, for reference only"]
    for result in run.jobs:
        descriptor = result.entry.descriptor
        stride = coding.decoded_stride(result.entry.job.code)
        for index, codeword in enumerate(result.codewords):
            state = "pass" if codeword.received.crc_pass else "fail"
            lines.append(f"# user {descriptor.user} codeword {index}: CRC {state}, "
                         f"{codeword.received.result.iterations} iterations")
            lines += memory_lines(descriptor.out_addr + index * stride, coding.decoded_image(codeword.received.info))
    return lines


def setup_script(run, enable_users=True):
    scenario = run.scenario
    script = host.Script()
    script.comment("identity")
    script.read(host.ID, host.ID_VALUE)
    script.comment("global registers")
    script.write(host.CRC_POLY, scenario.crc_poly)
    script.write(host.NOISE_FLOOR, scenario.noise_floor)
    for user, setup in sorted(scenario.users.items()):
        script.comment(f"user {user}")
        script.writes(setup.writes(user))
    for entry, code in sorted(scenario.codes.items()):
        script.comment(f"code table entry {entry}, {code.name}")
        writes = table_writes(code, entry)
        script.writes(writes)
        for address, word in writes[:4]:
            script.read(address, word)
        # the time a command takes is not specified, so poll for its result
        script.write(host.CODE_CTRL, entry | host.CODE_VALIDATE << 8)
        script.poll(host.CODE_STATUS, 1 << entry | 0xF << 16, 1 << entry, 1000)
    script.comment("frame configuration")
    for index, word in enumerate(host.frame_words(scenario.config, scenario.frame_id, scenario.tap_window)):
        script.write(host.FRAME_CFG0 + 4 * index, word)
    script.write(host.FRAME_COMMIT, 1)
    script.read(host.FRAME_ARMED, host.FRAME_VALID | scenario.frame_id, host.FRAME_VALID | 0xFF)
    for entry in scenario.jobs:
        descriptor = entry.descriptor
        script.comment(f"job of user {descriptor.user}, tag {descriptor.tag:04x}")
        for index, word in enumerate(descriptor.pack()):
            script.write(host.JOB_DESC + 4 * index, word)
        script.write(host.JOB_PUSH, 1)
    script.comment("every job leaves the queue before the frame starts")
    script.poll(host.JOB_LEVEL, 0x1F, 0, 20000)
    script.poll(host.STATUS, 0x18, 0, 20000)
    script.read(host.ERR_STATUS, 0)
    script.write(host.CTRL, 1)
    return script


CHECKED_ALWAYS = ["tag", "user", "frame_id", "num_cw", "invalid_reason", "overflow_count", "drop_count",
                  "window_count", "read_error_count", "write_error_count", "input_error", "harq_valid",
                  "data_valid", "extra_passes", "slot_drop_count"]


def outcome_known(result):
    return all(codeword.robust or codeword.certain_fail for codeword in result.codewords)


def run_script(run, timeout):
    script = host.Script()
    results = run.jobs
    invalid = [result for result in results if result.reason]
    admitted = [result for result in results if not result.reason]

    # invalid jobs complete at once, in push order, ahead of every decoded job
    for result in invalid:
        script.collect_tag(result.completion.tag, timeout)
    if admitted:
        script.comment("decoded jobs complete in the order their outcome is decided, matched by tag")
        script.collect(len(admitted), timeout)
    script.comment("nothing left over")
    script.read(host.COMPL_LEVEL, 0, 0x3F)
    script.read(host.ERR_STATUS, 0)
    script.comment(f"pooled noise variance of frame {run.scenario.frame_id}, {run.estimate.noise_var} in the model")
    script.read(host.NOISE_FRAME, host.noise_frame_word(run.scenario.frame_id, 1))
    script.read(host.NOISE_VAR, run.estimate.noise_var)
    script.comment("per-user error counters, which do not depend on completion order")
    for user in sorted(run.scenario.users):
        mine = [result for result in admitted if result.entry.descriptor.user == user]
        decode_mask = 0xFFFF if all(outcome_known(result) for result in mine) else 0
        decode_fail = sum(result.completion.decode_fail for result in mine) & decode_mask
        script.read(host.user_register(user, host.USER_ERRORS0), decode_fail, 0xFFFF0000 | decode_mask)
        script.read(host.user_register(user, host.USER_ERRORS1), 0)
        script.read(host.slot_drops_register(user), 0)
    return script


def completion_lines(run):
    """One line per job, TAG then the eight words and masks, for matching in any order."""
    lines = ["# tag word0 mask0 ... word7 mask7"]
    for result in run.jobs:
        checked = list(CHECKED_ALWAYS)
        checked += ["passes"]
        if result.reason or outcome_known(result):
            checked += ["status", "crc_pass", "decode_fail"]
        words = result.completion.pack()
        masks = host.Completion.masks(checked)
        pairs = " ".join(f"{word & mask:08x} {mask:08x}" for word, mask in zip(words, masks))
        lines.append(f"{result.completion.tag:04x} {pairs}")
    return lines


def write_files(run, outdir, timeout):
    outdir = Path(outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    frame.write_antenna_files(run.stream, str(outdir / "ant"))
    setup_script(run).save(outdir / "setup.regs")
    run_script(run, timeout).save(outdir / "run.regs")
    preload, expected = memory_files(run)
    (outdir / "mem_preload.hex").write_text("\n".join(["# output and HARQ output buffers"] + preload) + "\n")
    (outdir / "mem_expect.hex").write_text("\n".join(["# expected after the run"] + expected) + "\n")
    (outdir / "errors.txt").write_text("# no error ranges\n")
    (outdir / "completions.txt").write_text("\n".join(completion_lines(run)) + "\n")
    buffers = ["# tag first last, the buffers each job writes"]
    for result in run.jobs:
        buffers += host.buffer_lines(result.entry.descriptor, result.entry.job.code)
    (outdir / "buffers.txt").write_text("\n".join(buffers) + "\n")
    (outdir / "model_decoded.hex").write_text("\n".join(model_decoded_lines(run)) + "\n")
