#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import pass_tests  # noqa: E402
from pass_tests import FramePlan, Plan, frame, host, job_plan  # noqa: E402
from bnc_model import schedule  # noqa: E402
from bnc_model.codes import project_code  # noqa: E402

CODE_ENTRY = 0
CODE = project_code("bg_4x24_z30")
WEIGHTS = {"unequal": {2: 15, 5: 10, 8: 5, 11: 1}, "equal": {2: 8, 5: 8, 8: 8, 11: 8}}
MAX_PASSES = 15
LENGTH = 192
SYMBOLS = 2
TRAILING = 8
TOLERANCE = 0.10
MIN_SHARE = 10
DATA_SLOTS = 16
WEIGHT_ENTRIES = 3200


def release_lag(config):
    """Frames after a frame's own start by which its saturated jobs have completed and can be
    popped: its release falls due within the frame that writes its last free data slot or
    overfills the weight ring, and the passes in flight drain within the frame after."""
    by_slots = -(-(DATA_SLOTS - 1 - config.symbols) // config.symbols)
    by_weights = WEIGHT_ENTRIES // config.k
    return min(by_slots, by_weights) + 2


def build(frames, weights, seed, symbols=SYMBOLS, trailing=TRAILING, n=512, warmup=0):
    """Saturated users: every codeword is sent with redundancy version 0 and decoded as version 2,
    so it never passes its CRC and stays eligible until MAX_PASSES or its frame's release.
    Two-symbol frames keep the codewords of several frames open at once, so each user always has
    one eligible once the warm-up frames have had their first passes. The trailing frames carry no
    job and only force the release of the last frames with jobs."""
    loaded = warmup + frames
    users = {}
    for user in weights:
        base, limit = pass_tests.window(user)
        users[user] = host.User(enable=1, quota=64, window_base=base,
                                window_limit=max(limit, base + loaded * pass_tests.FRAME_STRIDE))
    plan_frames = []
    for index in range(loaded + trailing):
        frame_id = 21 + index
        config = frame.FrameConfig(n=n, ncp=n // 16, k=384, symbols=symbols, num_layers=2, nzc=389, root=5)
        config.check()
        jobs = []
        if index < loaded:
            for position, (user, weight) in enumerate(sorted(weights.items())):
                first = position * 96
                # own buffers per frame, so the write check never takes one job's write for another's
                jobs.append(job_plan(user, frame_id, 0x3000 + frame_id * 16 + user, [(first, first + 95)], 0b11, 2,
                                     CODE_ENTRY, CODE, LENGTH, config, weight=weight, max_passes=MAX_PASSES, rv=0,
                                     decode_rv=2, slot=index))
        plan_frames.append(FramePlan(frame_id, config, jobs))
    # the host arms each frame during the one before, so it must never wait for completions that
    # only a later frame's release can bring
    return Plan(frames=plan_frames, users=users, codes={CODE_ENTRY: CODE}, snr_db=25.0, seed=seed, tap_window=32,
                pop_lag=release_lag(plan_frames[0].config))


def build_release(seed):
    """Short frames at K = 1600, so the weight ring holds two frames and a frame is due for release
    when the frame two behind it needs its region, while its saturated codewords still take passes.
    The last two frames carry no job."""
    weights = {3: 8, 6: 8}
    users = {}
    for user in weights:
        base, limit = pass_tests.window(user)
        users[user] = host.User(enable=1, quota=64, window_base=base, window_limit=limit)
    plan_frames = []
    for index in range(4):
        frame_id = 31 + index
        config = frame.FrameConfig(n=2048, ncp=64, k=1600, symbols=1, num_layers=2, nzc=1601, root=7)
        config.check()
        jobs = []
        if index < 2:
            for layer, user in enumerate(sorted(weights)):
                jobs.append(job_plan(user, frame_id, 0x3800 + frame_id * 16 + user, [(0, 1599)], 1 << layer, 2,
                                     CODE_ENTRY, CODE, 800, config, weight=weights[user], max_passes=MAX_PASSES,
                                     rv=0, decode_rv=2, slot=index))
        plan_frames.append(FramePlan(frame_id, config, jobs))
    return Plan(frames=plan_frames, users=users, codes={CODE_ENTRY: CODE}, snr_db=25.0, seed=seed, tap_window=64,
                pop_lag=2), weights


def expect(plan):
    for job in plan.jobs:
        descriptor = job.descriptor
        num_cw = descriptor.num_cw
        job.checks.update(
            user=(descriptor.user,) * 2, frame_id=(descriptor.frame_id,) * 2, num_cw=(num_cw,) * 2,
            crc_pass=(0, 0), decode_fail=(num_cw, num_cw), status=(host.DECODE_FAIL,) * 2,
            passes=(num_cw, num_cw * MAX_PASSES), extra_passes=(0, num_cw * (MAX_PASSES - 1)),
            overflow_count=(0, 0), drop_count=(0, 0), window_count=(0, 0), read_error_count=(0, 0),
            write_error_count=(0, 0), invalid_reason=(0, 0), input_error=(0, 0), data_valid=(1, 1),
            harq_valid=(1, 1))


def shares(outdir, report=print):
    """Extra passes per user against the users' weight shares. The whole run is counted from the
    completions. The measured window counts the replayed grants from the start of its first frame
    to the start of the frame after its last, and every user must have had an eligible codeword
    with quota room at every decision in it."""
    outdir = Path(outdir)
    expect_data = json.loads((outdir / "expect.json").read_text())
    fairness = expect_data["fairness"]
    weights = {int(user): weight for user, weight in fairness["weights"].items()}
    weight_sum = sum(weights.values())
    events, _ = pass_tests.read_logs(outdir)

    # whole run
    extra = {}
    for event in events:
        if event.kind != "C":
            continue
        record = dict(zip(pass_tests.COMPLETION_ORDER, event.fields))
        if str(record["tag"]) in expect_data["jobs"]:
            extra[record["user"]] = extra.get(record["user"], 0) + record["extra_passes"]
    total = sum(extra.values())
    report(f"whole run: {total} extra passes, per user {dict(sorted(extra.items()))}")
    if total == 0:
        return ["no extra pass was granted, so the round robin was never exercised"]
    if fairness.get("window") is None:
        return []

    # measured window
    first_frame, end_frame = fairness["window"]
    starts = {}
    for event in events:
        if event.kind == "F" and event.fields[0] == pass_tests.EVENT_FRAME_START:
            starts.setdefault(event.fields[1], event.cycle)
    if first_frame not in starts or end_frame not in starts:
        return [f"frame {first_frame} or {end_frame} has no start event, so the window cannot be measured"]
    begin, end = starts[first_frame], starts[end_frame]
    descriptors = {(job["user"], job["frame_id"]): (int(tag), job["weight"], job["max_passes"], job["pages"],
                                                    job["columns"])
                   for tag, job in expect_data["jobs"].items()}
    quotas = {int(user): quota for user, quota in expect_data["quotas"].items()}
    decisions = [entry for entry in schedule.replay(events, descriptors, quotas=quotas).decisions
                 if begin <= entry[0] < end]
    granted = {user: 0 for user in weights}
    starved = {user: 0 for user in weights}
    for _, user, eligible in decisions:
        granted[user] = granted.get(user, 0) + 1
        for other in weights:
            starved[other] += other not in eligible
    total = len(decisions)
    report(f"frames {first_frame} to {end_frame - 1}, cycles {begin} to {end}: {total} extra-pass grants")
    failures = []
    if total == 0:
        failures.append("no extra pass was granted in the window, so the round robin was never exercised")
    for user, weight in sorted(weights.items()):
        target = total * weight / weight_sum
        got = granted[user]
        error = got / target - 1 if target else float("inf")
        report(f"user {user} weight {weight}: {got} grants, share {100 * got / max(total, 1):.1f} %, weight share "
               f"{100 * weight / weight_sum:.1f} %, error {100 * error:+.1f} %, without an eligible codeword at "
               f"{starved[user]} of {total} decisions")
        if not fairness["measure"]:
            continue
        if target < fairness["min_share"]:
            failures.append(f"user {user}: weight share {target:.1f} passes, below the {fairness['min_share']} "
                            "passes the target needs")
        elif abs(error) > fairness["tolerance"]:
            failures.append(f"user {user}: share {got} against {target:.1f}, outside "
                            f"{100 * fairness['tolerance']:.0f} %")
        if starved[user]:
            failures.append(f"user {user}: no eligible codeword at {starved[user]} decisions in the window, so it "
                            "was not saturated")
    strangers = sorted(set(granted) - set(weights))
    if strangers:
        failures.append(f"grants in the window to users {strangers}, which have no job")
    return failures


def main():
    parser = argparse.ArgumentParser(description="extra-pass fairness files")
    parser.add_argument("outdir")
    parser.add_argument("--frames", type=int, default=8)
    parser.add_argument("--trailing", type=int, default=TRAILING, help="frames without jobs after the last")
    parser.add_argument("--warmup", type=int, default=0, help="frames with jobs ahead of the measured ones")
    parser.add_argument("--fft", type=int, choices=(512, 1024, 2048), default=512)
    parser.add_argument("--weights", choices=sorted(WEIGHTS), default="unequal")
    parser.add_argument("--measure", action="store_true", help="fail when a share misses the 10 % target")
    parser.add_argument("--release", action="store_true",
                        help="short frames whose release falls while their passes are in flight")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check", action="store_true", help="check the monitor logs of a finished run")
    args = parser.parse_args()
    if args.check:
        failures = pass_tests.check(args.outdir) + shares(args.outdir)
        for text in failures:
            print(f"CHECK FAILED: {text}")
        print("POST CHECK PASSED" if not failures else f"POST CHECK FAILED ({len(failures)})")
        return 0 if not failures else 1

    if args.release:
        plan, weights = build_release(args.seed)
    else:
        weights = WEIGHTS[args.weights]
        plan = build(args.frames, weights, args.seed, trailing=args.trailing, n=args.fft, warmup=args.warmup)
    pass_tests.transmit(plan)
    expect(plan)
    window = None
    if not args.release:
        first = plan.frames[args.warmup].frame_id
        window = [first, first + args.frames]
    fairness = dict(weights={str(user): weight for user, weight in weights.items()}, tolerance=TOLERANCE,
                    min_share=MIN_SHARE, measure=args.measure, window=window)
    extra = dict(fairness=fairness, release_in_flight=args.release)
    pass_tests.write_files(plan, args.outdir, pass_tests.expectations(plan, extra))
    print(f"{len(plan.frames)} frames, users and weights {weights}, every codeword decoded with the wrong "
          "redundancy version")
    return 0


if __name__ == "__main__":
    sys.exit(main())
