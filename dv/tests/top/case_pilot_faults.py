#!/usr/bin/env python3
import argparse
import json
import os
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import numpy as np  # noqa: E402

import gen_ic  # noqa: E402
import pass_tests  # noqa: E402
from pass_tests import FramePlan, Plan, channel, chest_interval, detect, frame, host, job_plan, receiver  # noqa: E402
from bnc_model.codes import project_code  # noqa: E402

CODE_ENTRY = 0
CODE = project_code("bg_4x24_z30")
SNR_DB = 40.0
TAP_WINDOW = 32
MAX_PASSES = 2
MARGIN_DB = 0.5
FAULTS = ("root", "delay")

# the faulty user holds every layer of its subcarriers, so no other user shares its interval
FAULTY = 5
FAULTY_RANGE = (0, 191)
WRONG_ROOT = 6

# two equal paths: the clean frame at the spread supported in every interval at N = 512 (8 samples), the
# faulty one beyond the 14 samples supported in intervals of 192 and still inside the cyclic prefix of 32
SUPPORTED_DELAY = 8
EXCESS_DELAY = 30

# user, ranges, layer mask, Qm, E; users 2 and 3 share subcarriers on different layers
USERS = [
    (1, [(192, 255)], 0b1111, 8, 1024),
    (2, [(256, 319)], 0b0011, 8, 1024),
    (3, [(256, 319)], 0b1100, 8, 1024),
    (4, [(320, 383)], 0b1111, 8, 1024),
    (FAULTY, [FAULTY_RANGE], 0b1111, 4, 1536),
]

# completion fields that depend on when things happen, not on what is decoded
TIMING_FIELDS = ("first_pass_time", "done_time", "cycle")


def build(seed):
    config = frame.FrameConfig(n=512, ncp=32, k=384, symbols=2, num_layers=4, nzc=389, root=5)
    config.check()
    table = {}
    for user, *_ in USERS:
        base, limit = pass_tests.window(user)
        table[user] = host.User(enable=1, quota=32, window_base=base, window_limit=limit)
    frame_id = 21
    jobs = [job_plan(user, frame_id, 0x3000 + user, ranges, mask, qm, CODE_ENTRY, CODE, length, config, weight=4,
                     max_passes=MAX_PASSES)
            for user, ranges, mask, qm, length in USERS]
    taps = channel.kronecker_taps(np.random.default_rng(seed * 100))
    return Plan(frames=[FramePlan(frame_id, config, jobs, taps=taps)], users=table, codes={CODE_ENTRY: CODE},
                snr_db=SNR_DB, seed=seed, tap_window=TAP_WINDOW, pop_lag=1)


def two_path_taps(taps, delay):
    """The channel's first tap and the same again delay samples later, at equal power."""
    matrices = np.stack([taps.matrices[0], taps.matrices[0]]) / np.sqrt(2)
    return channel.Taps(np.array([0, delay]), matrices)


def faulty_group(fault, taps, faulty):
    subcarriers = np.arange(FAULTY_RANGE[0], FAULTY_RANGE[1] + 1)
    if fault == "root":
        return frame.SignalGroup(subcarriers, taps, root=WRONG_ROOT if faulty else None)
    return frame.SignalGroup(subcarriers, two_path_taps(taps, EXCESS_DELAY if faulty else SUPPORTED_DELAY))


def transmit(plan, group, gain=None):
    """pass_tests.transmit with the faulty user's subcarriers on their own channel and root, at a fixed gain."""
    rng = np.random.default_rng(plan.seed)
    plan_frame = plan.frames[0]
    grid, transmissions = frame.data_grid(plan_frame.config, [job.job for job in plan_frame.jobs], rng)
    plan_frame.signal = frame.FrameSignal(plan_frame.config, plan_frame.taps, grid, transmissions, groups=[group])
    for job in plan_frame.jobs:
        job.sent = next(item for item in transmissions if item.job is job.job)
    plan.stream = frame.build_stream([plan_frame.signal], 10 ** (-plan.snr_db / 10), rng, lead=plan.lead, gain=gain)
    if plan.stream.clipped:
        raise RuntimeError(f"{plan.stream.clipped} samples clip")


def estimate(plan):
    plan_frame = plan.frames[0]
    config = plan_frame.config
    ranges = [r for job in plan_frame.jobs for r in job.descriptor.ranges]
    return chest_interval.estimate(plan_frame.spectra[0], config.n, config.k, config.num_layers, config.nzc,
                                   config.root, plan.tap_window, ranges)


def pooled_outcomes(plan, pooled):
    """First-pass CRC of every codeword of the frame with the given frame-wide noise_var, as the previous
    revision's pooled rule gave it."""
    plan_frame = plan.frames[0]
    config = plan_frame.config
    result = estimate(plan)
    sigma2 = receiver.floored_noise(result.channel, pooled, plan.noise_floor)
    entry = detect.weight_entry(receiver.mmse_weights(result.channel, sigma2))
    outputs = [detect.detect(entry, spectrum.T, config.num_layers) for spectrum in plan_frame.spectra[1:]]
    symbols = np.stack([output.s for output in outputs])
    passed = {}
    for job in plan_frame.jobs:
        symbol, subcarrier, layer = job.job.resource_elements(config)
        per_codeword = job.job.length // job.job.qm
        for index in range(job.descriptor.num_cw):
            part = slice(index * per_codeword, (index + 1) * per_codeword)
            elements = (symbol[part], subcarrier[part], layer[part])
            llrs = detect.demap(symbols[elements], outputs[0].bias[elements[1:]], outputs[0].noise[elements[1:]],
                                job.job.qm)
            received = pass_tests.coding.receive_codeword(job.job.code, llrs.reshape(-1), job.descriptor.rv,
                                                          job.job.qm)
            passed[(job.descriptor.user, index)] = received.crc_pass
    return passed


def plans(fault, seed):
    clean = build(seed)
    transmit(clean, faulty_group(fault, clean.frames[0].taps, False))
    pass_tests.first_pass(clean)
    faulty = build(seed)
    transmit(faulty, faulty_group(fault, faulty.frames[0].taps, True), gain=clean.stream.gain)
    pass_tests.first_pass(faulty)
    return clean, faulty


def faulty_tag(plan):
    return next(job.tag for job in plan.frames[0].jobs if job.descriptor.user == FAULTY)


def classify(clean, faulty):
    """Checks of both runs from the model; the other users' outcomes must be certain and the same in both."""
    problems = []
    summary = []
    outcomes = []
    for plan in (clean, faulty):
        outcomes.append(pass_tests.predict(plan, plan.frames[0], gen_ic.variants(MARGIN_DB)))
    for position, (job_clean, job_faulty) in enumerate(zip(clean.frames[0].jobs, faulty.frames[0].jobs)):
        first, second = outcomes[0][position], outcomes[1][position]
        if job_clean.descriptor.user == FAULTY:
            summary += gen_ic.fill_checks(job_clean, first)
            continue
        merged = [pass_tests.Outcome(a.passes + b.passes, a.crc + b.crc, a.info + b.info, a.harq + b.harq)
                  for a, b in zip(first, second)]
        job_clean.checks.clear()
        gen_ic.fill_checks(job_clean, merged)
        job_faulty.checks.clear()
        summary += gen_ic.fill_checks(job_faulty, merged)
        for index, outcome in enumerate(merged):
            # the runs are compared word for word, so every buffer byte of the other users must be predicted
            if not (outcome.crc_certain and outcome.passes_certain and outcome.crc[0] and outcome.passes[0] == 1):
                problems.append(f"user {job_clean.descriptor.user} codeword {index} does not decode in its first "
                                f"pass with margin in both frames (passes {outcome.passes}, CRC {outcome.crc})")
    return summary, problems


def faulty_checks(job):
    """The faulty user's own outcome is not predicted beyond its identity and the bounds on its passes."""
    descriptor = job.descriptor
    num_cw = descriptor.num_cw
    job.checks.clear()
    job.checks.update(user=(descriptor.user,) * 2, frame_id=(descriptor.frame_id,) * 2, num_cw=(num_cw,) * 2,
                      overflow_count=(0, 0), drop_count=(0, 0), window_count=(0, 0), invalid_reason=(0, 0),
                      input_error=(0, 0))
    job.checks["codewords"] = [dict(passes=[1, descriptor.max_passes], failed=[0, descriptor.max_passes])] * num_cw


def report(clean, faulty, fault):
    """Model figures of the case: how far the fault moves the noise variances, and what pooling would do."""
    before, after = estimate(clean), estimate(faulty)
    lines = []
    inside = np.zeros(clean.frames[0].config.k, dtype=bool)
    inside[FAULTY_RANGE[0]:FAULTY_RANGE[1] + 1] = True
    difference = np.abs(clean.frames[0].spectra[0] - faulty.frames[0].spectra[0])[:, ~inside]
    lines.append(f"pilot spectrum outside the faulty user's subcarriers: up to {difference.max():.0f} LSB apart "
                 "(ADC and ingress FFT rounding of the changed signal)")
    for a, b in zip(before.blocks, after.blocks):
        change = 10 * np.log10(b.noise_var / a.noise_var)
        owner = "faulty user" if a.first == FAULTY_RANGE[0] else "other users"
        lines.append(f"interval {a.first} to {a.first + a.length - 1} ({owner}): noise_var {a.noise_var} -> "
                     f"{b.noise_var} ({change:+.2f} dB)")
    lines.append(f"pooled noise_var {before.noise_var} -> {after.noise_var} "
                 f"({10 * np.log10(after.noise_var / before.noise_var):+.2f} dB)")
    pooled = pooled_outcomes(faulty, after.noise_var)
    others = {key: value for key, value in pooled.items() if key[0] != FAULTY}
    lines.append(f"with the faulty frame's pooled noise_var for every subcarrier, {sum(others.values())} of "
                 f"{len(others)} codewords of the other users pass their first pass")
    rise = 10 * np.log10(after.blocks[0].noise_var / before.blocks[0].noise_var)
    if rise < 0:
        raise RuntimeError(f"the {fault} fault raises its interval's noise_var by {rise:.1f} dB only")
    return lines, before.noise_var, after.noise_var


def write_case(plan, outdir, pooled, compare=None):
    extra = dict(pooled_noise_var=pooled)
    if compare is not None:
        extra.update(compare)
    pass_tests.write_files(plan, outdir, pass_tests.expectations(plan, extra))


def generate(args):
    clean, faulty = plans(args.fault, args.seed)
    summary, problems = classify(clean, faulty)
    for user, index, kind, passes, crc in summary:
        print(f"user {user} codeword {index}: decodes {kind}")
    for text in problems:
        print(text)
    if problems:
        return 1
    faulty_checks(next(job for job in faulty.frames[0].jobs if job.descriptor.user == FAULTY))
    lines, pooled_clean, pooled_faulty = report(clean, faulty, args.fault)
    print("\n".join(lines))
    others = [job.tag for job in faulty.frames[0].jobs if job.descriptor.user != FAULTY]
    outdir = Path(args.outdir)
    write_case(clean, outdir / "clean", pooled_clean)
    write_case(faulty, outdir, pooled_faulty, dict(clean_run="clean", other_tags=others))
    (outdir / "model.txt").write_text("\n".join(lines) + "\n")
    print(f"{args.fault} fault on user {FAULTY}, tag {faulty_tag(faulty):04x}; the check runs the frame without "
          "the fault in clean/ and compares")
    return 0


# post-run check

def pooled_from_log(outdir):
    values = []
    log = Path(outdir) / "run.log"
    if log.exists():
        for line in log.read_text().splitlines():
            fields = line.split()
            # [cycle] channel frame ID base BASE noise VALUE lost LOST
            if len(fields) >= 8 and fields[1:3] == ["channel", "frame"] and fields[6] == "noise":
                values.append(int(fields[7]))
    return values


def completions(outdir):
    events, _ = pass_tests.read_logs(outdir)
    records = {}
    for event in events:
        if event.kind == "C":
            record = dict(zip(pass_tests.COMPLETION_ORDER, event.fields))
            records[record["tag"]] = record
    return records


def run_clean(outdir):
    """The frame without the fault, on the same testbench build as the run under check."""
    obj = "build/top/obj_cov" if os.environ.get("COVERAGE", "0") != "0" else "build/top/obj"
    binary = Path(obj) / "tb_top"
    clean = Path(outdir) / "clean"
    for name in ("run.log", "pass_log.txt", "write_log.txt"):
        (clean / name).unlink(missing_ok=True)
    if not binary.exists():
        return [f"testbench {binary} missing, so the frame without the fault did not run"]
    command = ["timeout", os.environ.get("TOP_TIMEOUT", "3000"), str(binary), f"+outdir={clean}", "+monitor"]
    with open(clean / "run.log", "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, check=False)
    if not any(line.startswith("TEST PASSED") for line in (clean / "run.log").read_text().splitlines()):
        return [f"the frame without the fault failed its own checks ({clean / 'run.log'})"]
    return [f"frame without the fault: {text}" for text in pass_tests.check(clean)]


def check(outdir):
    outdir = Path(outdir)
    expect = json.loads((outdir / "expect.json").read_text())
    failures = pass_tests.check(outdir)
    failures += run_clean(outdir)
    clean = outdir / expect["clean_run"]

    # the pooled value, which no unit uses, shows that the fault reached the estimator
    for name, folder in (("with the fault", outdir), ("without the fault", clean)):
        wanted = json.loads((folder / "expect.json").read_text())["pooled_noise_var"]
        seen = pooled_from_log(folder)
        print(f"pooled noise_var {name}: {seen}, model {wanted}")
        if seen != [wanted]:
            failures.append(f"pooled noise_var {name} reported as {seen}, the model gives {wanted}")

    try:
        with_fault = completions(outdir)
        without = completions(clean)
    except FileNotFoundError as error:
        with_fault = without = {}
        failures.append(f"monitor log missing: {error}")
    for tag in expect["other_tags"]:
        if tag not in with_fault or tag not in without:
            failures.append(f"tag {tag:04x} lacks a completion in one of the runs")
            continue
        for name in pass_tests.COMPLETION_ORDER:
            if name in TIMING_FIELDS:
                continue
            if with_fault[tag][name] != without[tag][name]:
                failures.append(f"tag {tag:04x}: {name} is {with_fault[tag][name]} with the fault and "
                                f"{without[tag][name]} without")
    print(f"{len(expect['other_tags'])} other jobs compared field by field, timing fields left out")
    for text in failures:
        print(f"CHECK FAILED: {text}")
    print("POST CHECK PASSED" if not failures else f"POST CHECK FAILED ({len(failures)})")
    return 0 if not failures else 1


def main():
    parser = argparse.ArgumentParser(description="pilot-fault isolation: a frame with and without one faulty user")
    parser.add_argument("outdir")
    parser.add_argument("--fault", choices=FAULTS, default="root")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check", action="store_true", help="run the frame without the fault and compare")
    args = parser.parse_args()
    if args.check:
        return check(args.outdir)
    return generate(args)


if __name__ == "__main__":
    sys.exit(main())
