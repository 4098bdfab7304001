#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from bnc_model import coding, frame, host  # noqa: E402
from gen_errors import (CODE_ENTRY, POLL_TIMEOUT, SETUP_TIMEOUT, Case,  # noqa: E402
                        FramePlan, expect_reason, plan, small_config)

ALL = 0xFFFFFFFF
PATTERNS = (0xFFFFFFFF, 0xA5A55A5A, 0x00000000)

# RW registers: address, reset value, bits that hold a field
READ_WRITE = [
    (host.CTRL, 0, 0x1),
    (host.IRQ_ENABLE, 0, 0xF),
    (host.FRAME_CFG0, 0, 0x03FF03FF),
    (host.FRAME_CFG1, 0, 0x0707FF0F),
    (host.FRAME_CFG2, 0, 0x07FF07FF),
    (host.FRAME_CFG3, 0, 0x3FF),
    (host.WATCHDOG, 0x00040000, ALL),
    (host.LATENCY, host.LATENCY_RESET, ALL),
    (host.CRC_POLY, coding.CRC_POLY_RESET, 0xFFFFFF),
    (host.COMPL_THRESH, 1, 0x3F),
    (host.NOISE_FLOOR, host.NOISE_FLOOR_RESET, 0xFFFF),
]

# descriptor words 0 to 12 keep every bit as written
DESCRIPTOR_WORDS = 13

USER_READ_WRITE = [
    (host.USER_CTRL, 0, 0x03FF0001),
    (host.WINDOW_BASE_LO, 0, ALL),
    (host.WINDOW_BASE_HI, 0, 0xFF),
    (host.WINDOW_LIMIT_LO, 0, ALL),
    (host.WINDOW_LIMIT_HI, 0, 0xFF),
    (host.DECODE_BUDGET, host.BUDGET_OFF, 0xFFFFFF),
]

READ_ONLY = [
    (host.ID, host.ID_VALUE),
    (host.STATUS, 0),
    (host.FRAME_ARMED, 0),
    (host.FRAME_CURRENT, 0),
    (host.CODE_STATUS, 0),
    (host.FRAME_DROPS, 0),
    (host.OVERFLOWS, 0),
    (host.NOISE_FRAME, 0),
    (host.NOISE_VAR, 0),
    (host.FRAME_REFUSALS, 0),
    (host.JOB_LEVEL, 0),
    (host.COMPL_LEVEL, 0),
] + [(host.JOB_DESC + 4 * word, 0) for word in range(13, 16)] + \
    [(host.COMPL_ENTRY + 4 * word, 0) for word in range(8)]

WRITE_ONLY = [host.FRAME_COMMIT, host.JOB_ABORT, host.CODE_CTRL, host.JOB_PUSH, host.COMPL_POP]

UNMAPPED = [0x001C, 0x003C, 0x0070, 0x0100, 0x01FC, 0x0248, 0x02FC, 0x0328, 0x03FC, 0x0640, 0x1000,
            0x3FFC, 0x4020, 0x43FC, 0x4820, 0x8000, 0xFFFC]

CODE_HEADER = 0x4000
CODE_STRIDE = 0x800
CODE_CIRCULANTS = 0x400

# ERR_STATUS bits
COMMIT_INVALID = 0
COMMIT_REFUSED = 1
JOB_OVERFLOW = 2
COMPL_UNDERFLOW = 3
ABORT_MISS = 4
CODE_WRITE_DROPPED = 5
CODE_REFUSED = 6

IRQ_COMPLETION = 1 << 0
IRQ_ERROR = 1 << 1

# cycles within which an interrupt output follows IRQ_STATUS once a read has shown it
PIN_DELAY = 2

QUEUE_DEPTH = 16
RING_DEPTH = 32
FULL_FRAME = 5
LIMIT_FRAME = 7


def error_event(script, bit, note):
    """One ERR_STATUS bit set by the access just made: sticky, raises ERROR, cleared by W1C."""
    script.comment(note)
    script.read(host.ERR_STATUS, 1 << bit)
    script.read(host.IRQ_STATUS, IRQ_ERROR, IRQ_ERROR)
    script.wait_interrupts(IRQ_ERROR, IRQ_ERROR, PIN_DELAY)
    script.write(host.ERR_STATUS, ALL & ~(1 << bit))
    script.read(host.ERR_STATUS, 1 << bit)
    script.write(host.ERR_STATUS, 1 << bit)
    script.read(host.ERR_STATUS, 0)
    script.write(host.IRQ_STATUS, IRQ_ERROR)
    script.read(host.IRQ_STATUS, 0, IRQ_ERROR)
    script.wait_interrupts(IRQ_ERROR, 0, PIN_DELAY)


def reset_values(script):
    script.comment("reset values")
    for address, value in READ_ONLY:
        script.read(address, value)
    for address, value, _ in READ_WRITE:
        script.read(address, value)
    script.read(host.IRQ_STATUS, 0)
    script.read(host.ERR_STATUS, 0)
    for word in range(13):
        script.read(host.JOB_DESC + 4 * word, 0)
    for user in range(16):
        for offset, value, _ in USER_READ_WRITE:
            script.read(host.user_register(user, offset), value)
        script.read(host.user_register(user, host.USER_ERRORS0), 0)
        script.read(host.user_register(user, host.USER_ERRORS1), 0)
        script.read(host.slot_drops_register(user), 0)
    for entry in range(8):
        base = CODE_HEADER + entry * CODE_STRIDE
        for word in range(8):
            script.read(base + 4 * word, 0)
        script.read(base + CODE_CIRCULANTS, 0)
        script.read(base + CODE_STRIDE - 4, 0)
    for address in WRITE_ONLY:
        script.read(address, 0)


def read_write(script, address, reset, mask):
    for pattern in PATTERNS:
        script.write(address, pattern)
        script.read(address, pattern & mask, ALL)
    script.write(address, reset)
    script.read(address, reset)


def access_types(script):
    script.comment("RW registers hold their fields, reserved bits read zero")
    for address, reset, mask in READ_WRITE:
        read_write(script, address, reset, mask)
    script.comment("descriptor words")
    for word in range(DESCRIPTOR_WORDS):
        address = host.JOB_DESC + 4 * word
        for pattern in PATTERNS:
            script.write(address, pattern)
            script.read(address, pattern)
    script.comment("user table")
    for user in range(16):
        for offset, reset, mask in USER_READ_WRITE:
            read_write(script, host.user_register(user, offset), reset, mask)
        for address in (host.user_register(user, host.USER_ERRORS0), host.user_register(user, host.USER_ERRORS1),
                        host.slot_drops_register(user)):
            script.write(address, ALL)
            script.read(address, 0)

    script.comment("writes to read-only registers are ignored")
    for address, value in READ_ONLY:
        script.write(address, ALL)
        script.read(address, value)
    script.write(host.CYCLE, 0)
    script.write(host.IRQ_STATUS, IRQ_COMPLETION)
    script.read(host.IRQ_STATUS, 0)
    script.read(host.ERR_STATUS, 0)

    script.comment("unmapped addresses answer SLVERR, read zero and keep nothing")
    for address in UNMAPPED:
        script.write(address, ALL, "SLVERR")
        script.read(address, 0, ALL, "SLVERR")
    script.read(host.ERR_STATUS, 0)

    script.comment("code table headers 0 to 3 read back, the rest reads zero")
    entry = 3
    base = CODE_HEADER + entry * CODE_STRIDE
    for word in range(8):
        script.write(base + 4 * word, 0x11111111 * (word + 1))
    script.write(base + CODE_CIRCULANTS, 0x00010203)
    for word in range(8):
        script.read(base + 4 * word, 0x11111111 * (word + 1) if word < 4 else 0)
    script.read(base + CODE_CIRCULANTS, 0)


def error_bits(script):
    script.write(host.IRQ_ENABLE, IRQ_ERROR)

    script.write(host.COMPL_POP, 1)
    error_event(script, COMPL_UNDERFLOW, "pop of an empty ring")
    script.read(host.COMPL_LEVEL, 0)

    script.write(host.JOB_ABORT, 0x1234)
    error_event(script, ABORT_MISS, "abort of a tag that no admitted job has")

    script.comment("commit of the reset configuration, whose CP_LEN is 0")
    script.write(host.FRAME_COMMIT, 1)
    error_event(script, COMMIT_INVALID, "invalid configuration")
    script.read(host.FRAME_ARMED, 0)

    script.write(host.CODE_CTRL, 3 | 3 << 8)
    script.poll(host.CODE_STATUS, 0xF << 16, 6 << 16, 1000)
    error_event(script, CODE_REFUSED, "CODE_CTRL with COMMAND 3")
    script.write(host.CODE_CTRL, 3 | host.CODE_VALIDATE << 8)
    script.poll(host.CODE_STATUS, 0xF << 16, 1 << 16, 1000)
    error_event(script, CODE_REFUSED, "entry 3 marked valid with a header out of range")
    script.read(host.CODE_STATUS, 1 << 16)


def invalid_descriptor(tag):
    # user 0 stays disabled, so validation reports USER
    return host.Descriptor(tag=tag, user=0, frame_id=FULL_FRAME, qm=2, code=CODE_ENTRY, rv=0, new_data=1,
                           layer_mask=1, ranges=[(0, 191)], pass_weight=1, max_passes=1, num_cw=1, length=768)


def push_descriptor(script, descriptor, first):
    words = descriptor.pack()
    for index in range(13) if first else (0,):
        script.write(host.JOB_DESC + 4 * index, words[index])
    script.write(host.JOB_PUSH, 1)


def case_map(seed):
    case = Case({}, seed)
    setup = case.setup
    reset_values(setup)
    access_types(setup)
    error_bits(setup)
    case.base_setup()
    config = small_config(1)

    setup.comment("the queue fills while its jobs wait for frame 5, and the next push is dropped")
    tags = [0x0E00 + index for index in range(RING_DEPTH + 2)]
    expected = []
    for index, tag in enumerate(tags[:QUEUE_DEPTH + 1]):
        push_descriptor(setup, invalid_descriptor(tag), index == 0)
    setup.read(host.JOB_LEVEL, QUEUE_DEPTH)
    setup.read(host.STATUS, 1 << 2 | 1 << 4, 0x34)
    error_event(setup, JOB_OVERFLOW, "push into a full queue")
    setup.write(host.COMPL_THRESH, RING_DEPTH)

    setup.comment("arming frame 5 lets the waiting jobs fail validation, in push order")
    for index, word in enumerate(host.frame_words(config, FULL_FRAME, 32)):
        setup.write(host.FRAME_CFG0 + 4 * index, word)
    setup.write(host.FRAME_COMMIT, 1)
    setup.read(host.FRAME_ARMED, host.FRAME_VALID | FULL_FRAME)
    setup.poll(host.COMPL_LEVEL, 0x3F, QUEUE_DEPTH, SETUP_TIMEOUT)
    expected += tags[:QUEUE_DEPTH]
    setup.read(host.IRQ_STATUS, 0, IRQ_COMPLETION)

    setup.comment("the ring fills, and a completion beyond it is held back")
    for tag in tags[QUEUE_DEPTH + 1:]:
        push_descriptor(setup, invalid_descriptor(tag), False)
        setup.idle(10)
    expected += tags[QUEUE_DEPTH + 1:]
    setup.poll(host.COMPL_LEVEL, 0x3F, RING_DEPTH, SETUP_TIMEOUT)
    setup.idle(200)
    setup.read(host.COMPL_LEVEL, RING_DEPTH)
    setup.read(host.STATUS, 1 << 5 | 1, 0x23)
    setup.read(host.IRQ_STATUS, IRQ_COMPLETION, IRQ_COMPLETION)
    setup.wait_interrupts(IRQ_COMPLETION, 0, PIN_DELAY)
    setup.write(host.IRQ_ENABLE, IRQ_COMPLETION | IRQ_ERROR)
    setup.wait_interrupts(IRQ_COMPLETION, IRQ_COMPLETION, PIN_DELAY)
    setup.write(host.COMPL_THRESH, 0)
    setup.read(host.IRQ_STATUS, IRQ_COMPLETION, IRQ_COMPLETION)
    for tag in expected:
        setup.collect_tag(tag, SETUP_TIMEOUT)
    setup.read(host.COMPL_LEVEL, 0)
    setup.read(host.IRQ_STATUS, 0, IRQ_COMPLETION)
    setup.wait_interrupts(IRQ_COMPLETION, 0, PIN_DELAY)
    setup.write(host.IRQ_ENABLE, IRQ_ERROR)
    setup.write(host.COMPL_THRESH, 1)
    setup.read(host.ERR_STATUS, 0)

    for tag in expected:
        descriptor = invalid_descriptor(tag)
        job = plan("disabled user", 0, FULL_FRAME, tag, [(0, 191)], 0b1, 2, 1, 768, False)
        job.descriptor = descriptor
        job.reason = host.REASON_USER
        job.completion = host.Completion(tag=tag, user=0, status=host.INVALID, frame_id=FULL_FRAME, num_cw=1,
                                         invalid_reason=host.REASON_USER)
        case.jobs.append(job)
    case.dropped_tag = tags[QUEUE_DEPTH]
    case.dropped = invalid_descriptor(case.dropped_tag)
    return case


def write_map(case, outdir):
    # the push that the full queue drops has no completion, so the descriptor check leaves it out
    dropped = case.dropped
    case.jobs.append(plan("dropped push", 0, FULL_FRAME, dropped.tag, [(0, 191)], 0b1, 2, 1, 768, False))
    case.jobs[-1].descriptor = dropped
    case.jobs[-1].reason = host.REASON_USER
    case.check_pushes()
    case.jobs.pop()
    case.write(outdir, check=False)


def case_shadow(seed):
    """The pending configuration changes after the commit and before the frame, which still runs
    with the committed one. A second commit of the same FRAME_ID is refused while its job is held."""
    case = Case({5: host.BUDGET_OFF}, seed)
    config = small_config(1)
    job = plan("job of the committed frame", 5, 1, 0x5C01, [(0, 191)], 0b1, 2, 1, 768)
    frames = [FramePlan(1, config, [job])]
    case.transmit(frames)
    expect_reason(case, job, config, host.REASON_NONE)

    case.base_setup()
    setup = case.setup
    setup.write(host.IRQ_ENABLE, IRQ_ERROR)
    case.commit(setup, frames[0])
    case.push(setup, job)
    case.wait_queue(setup)

    other = frame.FrameConfig(n=1024, ncp=64, k=600, symbols=5, num_layers=3, nzc=601, root=11)
    pending = host.frame_words(other, 9, 48)
    setup.comment("a second commit of frame 1 is refused while its job is held")
    setup.write(host.FRAME_COMMIT, 1)
    error_event(setup, COMMIT_REFUSED, "commit of a FRAME_ID with a job in the job table")
    setup.read(host.FRAME_ARMED, host.FRAME_VALID | 1)

    setup.comment("code entry 0 is valid and in use while the job is held")
    setup.read(host.CODE_STATUS, 1 << CODE_ENTRY | 1 << 8 + CODE_ENTRY, 0xFFFF)
    setup.write(CODE_HEADER + CODE_ENTRY * CODE_STRIDE, 0)
    error_event(setup, CODE_WRITE_DROPPED, "write to a valid entry")
    setup.write(host.CODE_CTRL, CODE_ENTRY | host.CODE_INVALIDATE << 8)
    setup.poll(host.CODE_STATUS, 0xF << 16, 5 << 16, 1000)
    error_event(setup, CODE_REFUSED, "invalidate of an entry in use")
    setup.read(host.CODE_STATUS, 1 << CODE_ENTRY, 0xFF)
    setup.comment("pending registers change, the armed configuration does not")
    for index, word in enumerate(pending):
        setup.write(host.FRAME_CFG0 + 4 * index, word)
    setup.read(host.FRAME_ARMED, host.FRAME_VALID | 1)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)

    run = case.run
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 1, SETUP_TIMEOUT)
    run.read(host.FRAME_ARMED, 0, host.FRAME_VALID)
    case.check(run, job.completion, POLL_TIMEOUT)
    for index, word in enumerate(pending):
        run.read(host.FRAME_CFG0 + 4 * index, word)
    case.finish()
    run.comment(f"pooled noise variance of frame 1, {frames[0].noise_var} in the model")
    run.read(host.NOISE_FRAME, host.noise_frame_word(1, 1))
    run.read(host.NOISE_VAR, frames[0].noise_var)
    return case


CASES = {"map": case_map, "shadow": case_shadow}


def main():
    parser = argparse.ArgumentParser(description="top-level register tests")
    parser.add_argument("outdir")
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    case = CASES[args.case](args.seed)
    case.summary()
    if args.case == "map":
        write_map(case, args.outdir)
    else:
        case.write(args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
