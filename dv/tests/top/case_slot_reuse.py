#!/usr/bin/env python3
import argparse
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_load  # noqa: E402
import pass_tests  # noqa: E402
from pass_tests import FramePlan, Plan, frame, host, job_plan, schedule  # noqa: E402
from bnc_model.codes import project_code  # noqa: E402

SMALL_ENTRY = 0
SMALL_CODE = project_code("bg_4x24_z30")
# QPSK codewords of 96 columns need three slots (ceil((4 x 96 + 3328) / 2048) + 1), the fewest any codeword can
SMALL_LENGTH = 192
SMALL_USERS = (9, 10, 11, 12)
SMALL_WIDTH = 96
SMALL_WEIGHTS = (15, 10, 5, 8)
MAX_PASSES = 15
SMALLEST_DISTANCE = 3
# the short variant's second frame: four users of 96 subcarriers on every layer, 16-QAM codewords of
# C = 312 that fail like the first frame's
SHORT_USERS = (1, 2, 3, 4)
SHORT_LENGTH = 1248
SHORT_WEIGHT = 4
SHORT_MAX_PASSES = 4


def build(symbols, seed):
    """Two back-to-back 2048-point frames of D data symbols at K = 1600. The first carries four users of
    small codewords that never pass their CRC, so passes of them wait at every decision until the
    frame's slots run out. The second is the failing full load of eight users on every subcarrier and
    layer, so its sweep trails its weights and then catches up over the whole band while the first
    frame's last passes are detected, and its own passes are granted during the catch-up."""
    load = gen_load.build(2, symbols, True, seed)
    first, second = load.frames
    jobs = []
    for position, (user, weight) in enumerate(zip(SMALL_USERS, SMALL_WEIGHTS)):
        low = position * SMALL_WIDTH
        jobs.append(job_plan(user, first.frame_id, 0x4000 + first.frame_id * 16 + user, [(low, low + SMALL_WIDTH - 1)],
                             1 << position, 2, SMALL_ENTRY, SMALL_CODE, SMALL_LENGTH, first.config, weight=weight,
                             max_passes=MAX_PASSES, rv=0, decode_rv=2))
    users = {user: entry for user, entry in load.users.items()}
    for user in SMALL_USERS:
        base, limit = pass_tests.window(user)
        users[user] = host.User(enable=1, quota=64, window_base=base, window_limit=limit)
    plan = Plan(frames=[FramePlan(first.frame_id, first.config, jobs), second], users=users,
                codes={SMALL_ENTRY: SMALL_CODE, gen_load.CODE_ENTRY: gen_load.CODE}, snr_db=load.snr_db, seed=seed,
                tap_window=load.tap_window, pop_lag=1)
    return plan


def build_short(symbols, seed):
    """The same two frames at N = 512 and K = 384, a quarter of the cycles. The second frame's sweep
    has 384 subcarriers per symbol, so its backlog reaches the catch-up charge (more than 1600
    subcarriers waiting) only when five of its symbols wait."""
    frames = []
    for index in range(2):
        frame_id = 1 + index
        config = frame.FrameConfig(n=512, ncp=32, k=384, symbols=symbols, num_layers=4, nzc=389, root=5)
        config.check()
        jobs = []
        for position in range(4):
            low = position * SMALL_WIDTH
            if index == 0:
                user = SMALL_USERS[position]
                jobs.append(job_plan(user, frame_id, 0x4000 + frame_id * 16 + user, [(low, low + SMALL_WIDTH - 1)],
                                     1 << position, 2, SMALL_ENTRY, SMALL_CODE, SMALL_LENGTH, config,
                                     weight=SMALL_WEIGHTS[position], max_passes=MAX_PASSES, rv=0, decode_rv=2))
            else:
                user = SHORT_USERS[position]
                jobs.append(job_plan(user, frame_id, 0x4000 + frame_id * 16 + user, [(low, low + SMALL_WIDTH - 1)],
                                     0b1111, 4, SMALL_ENTRY, SMALL_CODE, SHORT_LENGTH, config, weight=SHORT_WEIGHT,
                                     max_passes=SHORT_MAX_PASSES, rv=0, decode_rv=2, slot=1))
        frames.append(FramePlan(frame_id, config, jobs))
    users = {}
    for user in SMALL_USERS + SHORT_USERS:
        base, limit = pass_tests.window(user)
        users[user] = host.User(enable=1, quota=64, window_base=base, window_limit=limit)
    return Plan(frames=frames, users=users, codes={SMALL_ENTRY: SMALL_CODE}, snr_db=25.0, seed=seed, tap_window=32,
                pop_lag=1)


def expect_failing(plan_frame, max_passes):
    for job in plan_frame.jobs:
        num_cw = job.descriptor.num_cw
        job.checks.update(
            user=(job.descriptor.user,) * 2, frame_id=(job.descriptor.frame_id,) * 2, num_cw=(num_cw,) * 2,
            crc_pass=(0, 0), decode_fail=(num_cw, num_cw), status=(host.DECODE_FAIL,) * 2,
            passes=(num_cw, num_cw * max_passes), extra_passes=(0, num_cw * (max_passes - 1)),
            overflow_count=(0, 0), drop_count=(0, 0), window_count=(0, 0), read_error_count=(0, 0),
            write_error_count=(0, 0), invalid_reason=(0, 0), input_error=(0, 0), data_valid=(1, 1),
            harq_valid=(1, 1))
        job.checks["codewords"] = [dict(passes=[1, max_passes], failed=[1, max_passes])] * num_cw


def expect(plan):
    expect_failing(plan.frames[0], MAX_PASSES)
    full = Plan(frames=plan.frames[1:], users=plan.users, codes=plan.codes, snr_db=plan.snr_db, seed=plan.seed,
                tap_window=plan.tap_window)
    return gen_load.expect(full, True)


def check(outdir, report=print):
    outdir = Path(outdir)
    failures = pass_tests.check(outdir, report)
    expect_data = json.loads((outdir / "expect.json").read_text())
    case = expect_data["slot_reuse"]
    events, _ = pass_tests.read_logs(outdir)

    # no codeword lost to the guard or to quota
    for event in events:
        if event.kind == "C":
            record = dict(zip(pass_tests.COMPLETION_ORDER, event.fields))
            if record.get("slot_drop_count"):
                failures.append(f"tag {record['tag']:04x}: SLOT_DROP_COUNT {record['slot_drop_count']}")
        if event.kind == "K" and len(event.fields) > 5 and event.fields[5]:
            failures.append(f"cycle {event.cycle}: codeword {event.fields[0]} reported rewritten")

    # passes of the first frame at the fixed minimum, still in detection while the second frame's
    # sweep has symbols waiting
    descriptors = {(job["user"], job["frame_id"]): (int(tag), job["weight"], job["max_passes"], job["pages"],
                                                    job["columns"])
                   for tag, job in expect_data["jobs"].items()}
    frames = {int(frame_id): (timing["k"], timing["symbols"]) for frame_id, timing in expect_data["frames"].items()}
    quotas = {int(user): quota for user, quota in expect_data["quotas"].items()}
    margins = schedule.replay(events, descriptors, quotas=quotas, frames=frames).slot_margins
    first_frame, second_frame = case["first_frame"], case["second_frame"]
    smallest = [entry for entry in margins if entry[1] == first_frame and entry[2] == case["distance"]]
    charged = [entry for entry in margins if entry[4] > 0]
    tight = [entry for entry in charged if entry[2] == entry[3] + entry[4]]
    received = [event.cycle for event in events if event.kind == "F"
                and event.fields[0] == schedule.EVENT_SYMBOL_DONE and event.fields[1] == second_frame]
    swept = [event.cycle for event in events if event.kind == "S" and event.fields[0] == second_frame]
    latest = {}
    overlapping = 0
    pending = sorted(margins)
    for event in events:
        while pending and pending[0][0] < event.cycle:
            entry = pending.pop(0)
            latest[entry[5]] = entry
        if event.kind != "O" or event.fields[0] not in latest:
            continue
        entry = latest.pop(event.fields[0])
        # symbols of the second frame received and not yet swept when the detection ends
        waiting = sum(cycle < event.cycle for cycle in received) - sum(cycle < event.cycle for cycle in swept)
        if entry[1] == first_frame and entry[2] == case["distance"] and waiting > 0:
            overlapping += 1
    report(f"{len(margins)} passes granted, {len(smallest)} of frame {first_frame} at slot distance {case['distance']}, "
           f"{overlapping} of those still in detection with symbols of frame {second_frame} waiting for its sweep, "
           f"{len(charged)} grants with a catch-up charge (largest {max((entry[4] for entry in charged), default=0)}), "
           f"{len(tight)} of them at the smallest distance the charge allows")
    # the first frame is at the smallest distance only until the second frame's first data symbol,
    # and the charge is nonzero only from its second waiting symbol, so the two cannot meet
    if not smallest:
        failures.append(f"no pass of frame {first_frame} was granted at slot distance {case['distance']}, so the case "
                        "under test did not arise")
    if not charged and case["charge"]:
        failures.append("no pass was granted while the catch-up charge was nonzero")

    reads = None
    log = outdir / "run.log"
    for line in log.read_text().splitlines() if log.exists() else []:
        if line.startswith("slot monitor:"):
            reads = int(line.split()[2])
            report(line)
    if not reads:
        failures.append("the slot monitor saw no pass read")
    return failures


def main():
    parser = argparse.ArgumentParser(description="passes at the smallest slot distance during the sweep's catch-up")
    parser.add_argument("outdir")
    parser.add_argument("--symbols", type=int, default=13)
    parser.add_argument("--short", action="store_true", help="N = 512 and K = 384, without the catch-up charge")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check", action="store_true", help="check the monitor logs of a finished run")
    args = parser.parse_args()
    if args.check:
        failures = check(args.outdir)
        for text in failures:
            print(f"CHECK FAILED: {text}")
        print("POST CHECK PASSED" if not failures else f"POST CHECK FAILED ({len(failures)})")
        return 0 if not failures else 1

    if args.short:
        plan = build_short(args.symbols, args.seed)
        pass_tests.transmit(plan)
        expect_failing(plan.frames[0], MAX_PASSES)
        expect_failing(plan.frames[1], SHORT_MAX_PASSES)
        decodable = robust = 0
    else:
        plan = build(args.symbols, args.seed)
        pass_tests.transmit(plan)
        pass_tests.first_pass(plan)
        decodable, robust = expect(plan)
    case = dict(first_frame=plan.frames[0].frame_id, second_frame=plan.frames[1].frame_id, distance=SMALLEST_DISTANCE,
                charge=not args.short)
    pass_tests.write_files(plan, args.outdir, pass_tests.expectations(plan, dict(slot_reuse=case, require_extra=True)))
    print(f"frame {plan.frames[0].frame_id}: {sum(job.descriptor.num_cw for job in plan.frames[0].jobs)} codewords that "
          f"never decode, frame {plan.frames[1].frame_id}: {decodable} of "
          f"{sum(job.descriptor.num_cw for job in plan.frames[1].jobs)} decode in the model, {robust} with margin")
    return 0


if __name__ == "__main__":
    sys.exit(main())
