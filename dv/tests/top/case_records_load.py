#!/usr/bin/env python3
import argparse
import dataclasses
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_load  # noqa: E402
import pass_tests  # noqa: E402
from pass_tests import coding, host, scenario  # noqa: E402

SAMPLE_CYCLES = 4
# The memory answers no write until this long after the start of the frame that ends the hold,
# so that frame still finds every record in use.
RELEASE_AFTER = 2000
# every frame has buffers of its own, 0x20000 bytes apart
WINDOW_SIZE = 0x40_0000
BUFFER_SLOTS = 8
SYMBOL_SWEPT = "S"


def build(frames, symbols, seed):
    """The full load of gen_load.py in every frame, with the watchdog off and buffers per frame."""
    plan = gen_load.build(frames, symbols, False, seed)
    # WATCHDOG 0, so that only the held responses keep the jobs open
    plan.watchdog = 0
    plan.latency_limit = None
    for entry in plan.users.values():
        entry.window_limit = entry.window_base + WINDOW_SIZE
    # gen_load.py reuses the buffers of a frame eight frames later, and these frames must not
    for index, plan_frame in enumerate(plan.frames):
        shift = index // BUFFER_SLOTS * BUFFER_SLOTS * pass_tests.FRAME_STRIDE
        for job in plan_frame.jobs:
            descriptor = job.descriptor
            descriptor.out_addr += shift
            descriptor.harq_out += shift
            descriptor.harq_in += shift
    return plan


def outcome(plan, hold_frames):
    """Which jobs the model admits, which frames it refuses, and each unadmitted job's status.

    The jobs of a frame are pushed once the frame before it has started, in user order, so a job
    that waits keeps every later job of its frame waiting behind it. The responses come during
    the frame after the hold, and every held record is released before the next frame's jobs
    are admitted. After that a frame's record leaves once its jobs have written their first
    passes, within the latency target of four symbol periods after its last data symbol, so
    before the start of the frame whose jobs then wait for its codeword indices or job slots."""
    records = host.FrameRecords()
    admitted = []
    late = {}
    refused = []
    symbols = plan.frames[0].config.symbols
    done_after = -(-(symbols + 1 + gen_load.LATENCY_TARGET) // (symbols + 1))
    for plan_frame in plan.frames:
        frame_id = plan_frame.frame_id
        if frame_id == hold_frames + 2 and records.records:
            records.release(records.records[-1][0])
        finished = [identifier for identifier, _ in records.records if identifier <= frame_id - done_after]
        if frame_id > hold_frames + 2 and finished:
            records.release(finished[-1])
        waiting = []
        for job in plan_frame.jobs:
            if waiting or not records.admit(frame_id, job.descriptor.num_cw):
                waiting.append(job)
            else:
                admitted.append(job)
        if records.start(frame_id) == host.START_REFUSED:
            refused.append(frame_id)
        for job in waiting:
            late[job.tag] = records.late_status(frame_id)
    return admitted, late, refused


def expect_unadmitted(job, status):
    """A LATE job and one of a refused frame report nothing but their identity and status."""
    zero = {name: (0, 0) for name in host.COMPLETION_FIELDS if name not in ("tag", "done_time")}
    zero.update(user=(job.descriptor.user,) * 2, frame_id=(job.descriptor.frame_id,) * 2,
                num_cw=(job.descriptor.num_cw,) * 2, status=(status,) * 2,
                input_error=(int(status == host.INPUT_ERROR),) * 2)
    job.checks = zero
    job.checks["codewords"] = [dict(passes=[0, 0], failed=[0, 0])] * job.descriptor.num_cw


def expect_held(job):
    """A job admitted during the hold: each codeword is decoded once or dropped for quota and made
    final without a decode, which the model cannot place, so the counts get ranges and the
    post-run check ties them together."""
    num_cw = job.descriptor.num_cw
    robust = [key for key in job.checks if isinstance(key, tuple)]
    for name in ("status", "crc_pass", "decode_fail", "passes", "drop_count", "data_valid", "harq_valid"):
        job.checks.pop(name, None)
    job.checks.update(passes=(0, num_cw), crc_pass=(0, num_cw), decode_fail=(0, num_cw), drop_count=(0, num_cw),
                      data_valid=(0, 1), harq_valid=(0, 1), status=(host.OK, host.QUOTA))
    job.checks["codewords"] = [dict(passes=[0, 1], failed=[0, 1])] * num_cw
    job.robust = sorted(index for _, index in robust)


def over_quota(admitted, hold_frames):
    """True when some user's held codewords take more pages than its quota, so that some must be dropped."""
    pages = {}
    for job in admitted:
        if job.descriptor.frame_id <= hold_frames + 1:
            user = job.descriptor.user
            pages[user] = pages.get(user, 0) + job.descriptor.num_cw * pass_tests.pages_per_codeword(job.descriptor)
    return any(count > gen_load.QUOTA for count in pages.values())


def run_script(plan, admitted, late, refused, hold_frames):
    """Each frame start arms the next frame and pushes its jobs. The completions of jobs that were
    not admitted are read at their frame start, those of the held jobs one frame after the hold
    ends, and the others one frame after their own, or three after it for frames of D below 4."""
    script = host.Script()
    timeout = 40 * pass_tests.frame_cycles(plan.frames[0].config) + 400000
    # short frames end before their first passes are written, as in gen_load.py
    lag = 1 if plan.frames[0].config.symbols >= 4 else 3
    held = [job for job in admitted if job.descriptor.frame_id <= hold_frames + 1]
    normal = [job for job in admitted if job not in held]
    for index, plan_frame in enumerate(plan.frames):
        frame_id = plan_frame.frame_id
        script.comment(f"frame {frame_id} starts or is refused")
        script.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | frame_id, timeout)
        if frame_id in refused:
            script.comment(f"frame {frame_id} refused, counted and its configuration used up")
            script.poll(host.FRAME_REFUSALS, 0xFFFFFFFF, refused.index(frame_id) + 1, pass_tests.SETUP_TIMEOUT)
            script.read(host.STATUS, host.STATUS_RECORDS_FULL, host.STATUS_RECORDS_FULL)
            script.read(host.FRAME_ARMED, 0, host.FRAME_VALID)
        if index + 1 < len(plan.frames):
            pass_tests.commit(script, plan, plan.frames[index + 1])
            for job in plan.frames[index + 1].jobs:
                pass_tests.push(script, job)
        count = sum(job.descriptor.frame_id == frame_id for job in plan_frame.jobs if job.tag in late)
        count += sum(job.descriptor.frame_id == frame_id - lag for job in normal)
        if frame_id == hold_frames + 2:
            script.comment("the held jobs have completed and their records have left")
            count += len(held)
            script.read(host.STATUS, 0, host.STATUS_RECORDS_FULL)
        if count:
            script.comment(f"{count} completions")
            script.collect(count, timeout)
    last = plan.frames[-1].frame_id
    script.comment("the remaining completions")
    script.collect(sum(job.descriptor.frame_id > last - lag for job in normal), timeout)
    script.comment("nothing left over, no overflow, no dropped frame, the refusals counted")
    script.read(host.COMPL_LEVEL, 0, 0x3F)
    script.read(host.JOB_LEVEL, 0, 0x1F)
    script.read(host.OVERFLOWS, 0)
    script.read(host.FRAME_DROPS, 0)
    script.read(host.FRAME_REFUSALS, len(refused))
    script.read(host.ERR_STATUS, host.ERR_FRAME_REFUSED if refused else 0)
    return script


def memory_files(plan, admitted):
    """Buffers of admitted jobs only, so that with strict comparison any write to a buffer of a job
    that was never admitted is a mismatch. A held job's robust codeword is preloaded with its
    transmitted bits, because it is either decoded to them or left untouched, and the post-run
    check counts its writes."""
    preload, expected = pass_tests.memory_files(dataclasses.replace(plan, frames=[
        dataclasses.replace(plan_frame, jobs=[job for job in plan_frame.jobs if job in admitted])
        for plan_frame in plan.frames]))
    for job in admitted:
        stride = coding.decoded_stride(job.job.code)
        for index in getattr(job, "robust", []):
            data, _ = job.checks[("memory", index)]
            preload += scenario.memory_lines(job.descriptor.out_addr + index * stride, coding.decoded_image(data))
    return preload, expected


def generate(outdir, frames, symbols, hold_frames, seed):
    plan = build(frames, symbols, seed)
    admitted, late, refused = outcome(plan, hold_frames)
    pass_tests.transmit(plan)

    # the model receives only the frames and jobs that are admitted
    model_frames = [dataclasses.replace(plan_frame, jobs=[job for job in plan_frame.jobs if job in admitted])
                    for plan_frame in plan.frames]
    model_frames = [plan_frame for plan_frame in model_frames if plan_frame.jobs]
    model = dataclasses.replace(plan, frames=model_frames)
    pass_tests.first_pass(model)
    decodable, robust = gen_load.expect(model, fail=False)
    for job in plan.jobs:
        if job.tag in late:
            expect_unadmitted(job, late[job.tag])
        elif job.descriptor.frame_id <= hold_frames + 1:
            expect_held(job)

    outdir = Path(outdir)
    expectations = pass_tests.expectations(plan, dict(
        hold_frames=hold_frames, refused=refused, require_drops=over_quota(admitted, hold_frames),
        held=[job.tag for job in admitted if job.descriptor.frame_id <= hold_frames + 1],
        robust={str(job.tag): getattr(job, "robust", []) for job in admitted}))
    pass_tests.write_files(plan, outdir, expectations)
    run_script(plan, admitted, late, refused, hold_frames).save(outdir / "run.regs")
    preload, expected = memory_files(plan, admitted)
    (outdir / "mem_preload.hex").write_text("\n".join(["# output and HARQ output buffers"] + preload) + "\n")
    (outdir / "mem_expect.hex").write_text("\n".join(["# expected after the run"] + expected) + "\n")

    hold = SAMPLE_CYCLES * plan.frames[hold_frames].signal.start + RELEASE_AFTER
    statuses = sorted(set(late.values()))
    print(f"{frames} frames of D = {symbols}, {len(admitted)} jobs admitted, "
          f"{sum(status == host.LATE for status in late.values())} late, "
          f"{sum(status == host.INPUT_ERROR for status in late.values())} of refused frames {refused}, "
          f"statuses {statuses}, {decodable} codewords decode in the model, {robust} with margin")
    print(f"write responses held for {hold} cycles from the first sample (+mem_b_hold={hold})")
    return plan


def sweep_check(outdir, expect, report):
    """Every data symbol of every started frame is swept once, and no refused frame is swept. The
    frames after the second that started during the hold must have been swept before the first
    write response, which needs their weight-ring room from the held frames."""
    events, writes = pass_tests.read_logs(outdir)
    convert = pass_tests.time_to_cycle(events)
    failures = []
    swept = {}
    for event in events:
        if event.kind == SYMBOL_SWEPT:
            frame_id, symbol = event.fields[0], event.fields[1]
            swept.setdefault(frame_id, []).append((symbol, event.cycle))
    starts = {}
    for event in events:
        if event.kind == "F" and event.fields[0] == pass_tests.EVENT_FRAME_START:
            starts.setdefault(event.fields[1], event.cycle)
    responses = [convert(time) for kind, time, _ in writes if kind == "B"] if convert else []
    if not responses:
        return ["no write response in the write log"]
    first_response = min(responses)
    refused = set(expect["refused"])
    hold_frames = expect["hold_frames"]
    early = []
    for frame_text, timing in expect["frames"].items():
        frame_id = int(frame_text)
        symbols = sorted(symbol for symbol, _ in swept.get(frame_id, []))
        if frame_id in refused:
            if frame_id in starts or symbols:
                failures.append(f"refused frame {frame_id} has a start event or a swept symbol")
            continue
        if symbols != list(range(1, timing["symbols"] + 1)):
            failures.append(f"frame {frame_id}: swept symbols {symbols}, expected each of 1 to "
                            f"{timing['symbols']} once")
            continue
        last = max(cycle for _, cycle in swept[frame_id])
        if last < first_response:
            early.append(frame_id)
    # a frame that starts three frame periods or more before the responses come has been swept by then
    required = [frame_id for frame_id in range(3, hold_frames - 1) if frame_id not in refused]
    report(f"first write response at cycle {first_response:.0f}, frames {early} swept before it")
    missing = [frame_id for frame_id in required if frame_id not in early]
    if missing:
        failures.append(f"frames {missing} were not swept while the responses were held, so the held frames did not "
                        "give up their weight-ring room")
    return failures


def held_check(outdir, expect):
    """The counts of every held job agree with each other and with its writes, and the status is
    the one the specification's order gives for them."""
    events, writes = pass_tests.read_logs(outdir)
    failures = []
    records = {}
    for event in events:
        if event.kind == "C":
            records[event.fields[0]] = dict(zip(pass_tests.COMPLETION_ORDER, event.fields))
    beats = {}
    for kind, _, values in writes:
        if kind == "AW":
            beats[values[1]] = beats.get(values[1], 0) + 1
    dropped = 0
    for tag in expect["held"]:
        job = expect["jobs"][str(tag)]
        record = records.get(tag)
        if record is None:
            continue
        num_cw = record["num_cw"]
        written = sum(beats.get(job["out_addr"] + index * job["out_stride"], 0) for index in range(num_cw))
        final_undecoded = num_cw - record["passes"]
        dropped += record["drop_count"]
        text = f"tag {tag:04x}"
        if written != record["passes"]:
            failures.append(f"{text}: {written} codewords wrote decoded data, PASSES is {record['passes']}")
        if record["decode_fail"] != num_cw - record["crc_pass"]:
            failures.append(f"{text}: DECODE_FAIL {record['decode_fail']} is not NUM_CW less CRC_PASS")
        if final_undecoded > record["drop_count"]:
            failures.append(f"{text}: {final_undecoded} codewords had no decode, DROP_COUNT is only "
                            f"{record['drop_count']}")
        if record["data_valid"] != int(final_undecoded == 0) or record["harq_valid"] != int(final_undecoded == 0):
            failures.append(f"{text}: DATA_VALID {record['data_valid']} and HARQ_VALID {record['harq_valid']} with "
                            f"{final_undecoded} codewords undecoded")
        robust = expect["robust"][str(tag)]
        if len(robust) == num_cw and record["crc_pass"] != record["passes"]:
            failures.append(f"{text}: every codeword is robust in the model, but CRC_PASS is {record['crc_pass']} "
                            f"of {record['passes']} decoded")
        status = host.QUOTA if record["drop_count"] else host.DECODE_FAIL if record["decode_fail"] else host.OK
        if record["status"] != status:
            failures.append(f"{text}: STATUS {record['status']}, the counts give {status}")
    if expect["require_drops"] and not dropped:
        failures.append("no held job had a codeword dropped for quota, so the decoders never fell behind the sweep")
    return failures


def main_check(outdir):
    expect = json.loads((Path(outdir) / "expect.json").read_text())
    # a job that was never admitted has no first pass, which the shared check expects only of LATE jobs
    unadmitted = [int(tag) for tag, job in expect["jobs"].items()
                  if job["fields"].get("status") == [host.INPUT_ERROR] * 2 and job["fields"]["passes"] == [0, 0]]
    failures = [text for text in pass_tests.check(outdir)
                if not any(text.startswith(f"tag {tag:04x}: PASSES 0 less EXTRA_PASSES 0 ") for tag in unadmitted)]
    failures += sweep_check(outdir, expect, print)
    failures += held_check(outdir, expect)
    for text in failures:
        print(f"CHECK FAILED: {text}")
    print("POST CHECK PASSED" if not failures else f"POST CHECK FAILED ({len(failures)})")
    return 0 if not failures else 1


def main():
    parser = argparse.ArgumentParser(description="full load with every write response held from frame 1")
    parser.add_argument("outdir")
    parser.add_argument("--frames", type=int, default=24)
    parser.add_argument("--symbols", type=int, default=13)
    parser.add_argument("--hold", type=int, default=20, help="frame periods with no write response")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check", action="store_true", help="check the monitor logs of a finished run")
    args = parser.parse_args()
    if args.check:
        return main_check(args.outdir)
    generate(args.outdir, args.frames, args.symbols, args.hold, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
