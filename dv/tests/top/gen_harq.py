#!/usr/bin/env python3
import argparse
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from bnc_model import coding, detect, frame, host  # noqa: E402
from gen_errors import (CODE, CODE_ENTRY, POLL_TIMEOUT, SETUP_TIMEOUT, Case, FramePlan, expect_reason, plan,  # noqa: E402
                        small_config, window)

# Codewords are sent with the reset polynomial. The block checks them against another one
# where a pass must fail its CRC although the decoder converges, which keeps its input exact.
SENT_POLY = coding.CRC_POLY_RESET
OTHER_POLY = 0x5D6DCB

# extra detector noise under which every LLR must stay saturated
MARGIN_DB = 6.0

# empty slots ahead of a frame whose jobs are pushed only after the previous frame's completions
LONG_GAP = 6000


@dataclass
class Decoded:
    """Model outcome of one codeword, in the shape that Case.memory expects."""
    received: coding.Received
    sent: coding.Transmitted
    robust: bool = True


def channel_llrs(case, job):
    """Demapped LLRs per codeword, required to be saturated also with extra detector noise."""
    plan_entry = case.frame_of(job.descriptor.frame_id)
    symbols, bias, noise = plan_entry.detected
    symbol, subcarrier, layer = job.job.resource_elements(plan_entry.config)
    values = symbols[symbol, subcarrier, layer]
    bias_values = bias[subcarrier, layer]
    noise_values = noise[subcarrier, layer]
    qm = job.descriptor.qm
    per_codeword = job.descriptor.length // qm
    factor = 10 ** (MARGIN_DB / 10)
    result = []
    for index in range(job.descriptor.num_cw):
        part = slice(index * per_codeword, (index + 1) * per_codeword)
        llrs = detect.demap(values[part], bias_values[part], noise_values[part], qm).reshape(-1)
        louder = np.minimum(np.ceil(noise_values[part] * factor), (1 << detect.NOISE_FRAC) - 1).astype(np.int64)
        again = detect.demap(values[part], bias_values[part], louder, qm).reshape(-1)
        if np.any(np.abs(llrs) != coding.LLR_MAX) or np.any(np.sign(again) != np.sign(llrs)) \
                or np.any(np.abs(again) != coding.LLR_MAX):
            raise ValueError(f"{job.note}: codeword {index} has LLRs that are not saturated with margin")
        result.append(llrs)
    return result


def decode_with_prior(case, job, poly, priors=None):
    """Decode every codeword from its saturated LLRs and prior, and fill in the expected completion."""
    plan_entry = case.frame_of(job.descriptor.frame_id)
    sent = next(item for item in plan_entry.signal.transmissions if item.job is job.job)
    descriptor = job.descriptor
    job.codewords = []
    for index, llrs in enumerate(channel_llrs(case, job)):
        prior = None if priors is None or priors[index] is None else priors[index]
        received = coding.receive_codeword(CODE, llrs, descriptor.rv, descriptor.qm, prior=prior, poly=poly)
        if not np.array_equal(received.info, sent.codewords[index].info):
            raise ValueError(f"{job.note}: codeword {index} does not converge to what was sent")
        job.codewords.append(Decoded(received, sent.codewords[index]))
    passed = sum(item.received.crc_pass for item in job.codewords)
    completion = host.Completion(tag=descriptor.tag, user=descriptor.user, frame_id=descriptor.frame_id,
                                 num_cw=descriptor.num_cw, crc_pass=passed, decode_fail=descriptor.num_cw - passed,
                                 passes=descriptor.num_cw, harq_valid=1, data_valid=1)
    completion.status = host.completion_status(completion)
    job.completion = completion
    images = [coding.harq_image(item.received.l_in) if not item.received.crc_pass else "untouched"
              for item in job.codewords]
    case.harq_expect[descriptor.tag] = images
    return images


def retransmission(job, note, frame_id, tag, rv, harq_in, harq_out):
    descriptor = job.descriptor
    again = plan(note, descriptor.user, frame_id, tag, descriptor.ranges, descriptor.layer_mask, descriptor.qm,
                 descriptor.num_cw, descriptor.length, out_addr=descriptor.out_addr + 0x1000,
                 harq_in=harq_in, harq_out=harq_out)
    again.descriptor.rv = rv
    again.descriptor.new_data = 0
    again.job.rv = rv
    again.job.payloads = job.job.payloads
    return again


def admit(case, job, config):
    expect_reason(case, job, config, host.REASON_NONE)


def start_frame(case, script, frame_plan, jobs):
    case.commit(script, frame_plan)
    for job in jobs:
        case.push(script, job)
    case.wait_queue(script)


def case_retx(seed):
    """First transmission fails, two retransmissions combine with the previous HARQ output."""
    case = Case({5: host.BUDGET_OFF}, seed)
    config = small_config(1)
    base, limit = window(5)
    first = plan("first transmission, CRC fails", 5, 1, 0x5A01, [(0, 383)], 0b1, 2, 2, 768,
                 harq_out=base + 0x4_0000, harq_in=limit + 0x10_0000)
    frame.fill_payloads(first.job, case.rng)
    second = retransmission(first, "retransmission RV 2, CRC fails", 2, 0x5A02, 2, base + 0x4_0000,
                            base + 0x5_0000)
    third = retransmission(second, "retransmission RV 3, CRC passes", 3, 0x5A03, 3, base + 0x5_0000,
                           base + 0x6_0000)
    third.descriptor.out_addr = base + 0x2000

    # the first job names a HARQ input outside its window that also answers SLVERR, so a read
    # of it with NEW_DATA set would show in its completion
    case.read_errors.append((first.descriptor.harq_in, first.descriptor.harq_in + first.harq_size - 1))

    frames = [FramePlan(1, config, [first]), FramePlan(2, config, [second], gap=LONG_GAP),
              FramePlan(3, config, [third], gap=LONG_GAP)]
    case.transmit(frames)
    for job in (first, second, third):
        case.jobs.append(job)
        if host.validate(job.descriptor, config, [case.users.get(user, host.User()) for user in range(16)],
                         {CODE_ENTRY: CODE}, []) != host.REASON_NONE:
            raise ValueError(f"{job.note}: not valid")

    images = decode_with_prior(case, first, OTHER_POLY)
    priors = [coding.harq_prior(image, CODE.ncb) for image in images]
    images = decode_with_prior(case, second, OTHER_POLY, priors)
    priors = [coding.harq_prior(image, CODE.ncb) for image in images]
    decode_with_prior(case, third, SENT_POLY, priors)
    if any(item.received.crc_pass for item in first.codewords + second.codewords):
        raise ValueError("a pass meant to fail its CRC passes")
    if not all(item.received.crc_pass for item in third.codewords):
        raise ValueError("the last retransmission does not pass its CRC")

    case.base_setup()
    setup = case.setup
    setup.write(host.CRC_POLY, OTHER_POLY)
    start_frame(case, setup, frames[0], [first])
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)

    run = case.run
    run.poll(host.FRAME_CURRENT, host.FRAME_VALID | 0xFF, host.FRAME_VALID | 1, SETUP_TIMEOUT)
    case.check(run, first.completion, POLL_TIMEOUT)
    start_frame(case, run, frames[1], [second])
    case.check(run, second.completion, POLL_TIMEOUT)
    run.comment("the last retransmission is checked with the polynomial it was sent with")
    run.write(host.CRC_POLY, SENT_POLY)
    start_frame(case, run, frames[2], [third])
    run.read(host.FRAME_CURRENT, host.FRAME_VALID | 2, host.FRAME_VALID | 0xFF)
    case.check(run, third.completion, POLL_TIMEOUT)
    case.finish()
    return case


def inverted_prior(sent):
    """Full-strength prior against the codeword that was sent, which no decode survives."""
    positions = np.asarray(sent.codeword[:CODE.ncb], dtype=np.int64)
    values = np.where(positions == 1, 127, -127)
    return coding.harq_image(values)


def prior_discarded(note, case, config, counter):
    """A retransmission whose prior must be discarded, preloaded with an inverted prior."""
    base, _ = window(6)
    job = plan(note, 6, 1, 0x6B01, [(0, 191)], 0b1, 2, 1, 768, harq_in=base + 0x8_0000, harq_out=base + 0x4_0000)
    job.descriptor.new_data = 0
    job.descriptor.rv = 1
    job.job.rv = 1
    frames = [FramePlan(1, config, [job])]
    case.transmit(frames)
    admit(case, job, config)
    decode_with_prior(case, job, SENT_POLY)
    sent = case.frame_of(1).signal.transmissions[0].codewords
    for index in range(job.descriptor.num_cw):
        address = job.descriptor.harq_in + index * coding.harq_stride(CODE)
        case.preload_extra[address] = inverted_prior(sent[index])
    completion = job.completion
    setattr(completion, counter, job.descriptor.num_cw)
    completion.harq_valid = 0
    completion.status = host.completion_status(completion)
    return job, frames


def case_read_error(seed):
    case = Case({6: host.BUDGET_OFF}, seed)
    config = small_config(1)
    job, frames = prior_discarded("HARQ read answered SLVERR on its first beat", case, config, "read_error_count")
    stride = coding.harq_stride(CODE)
    for index in range(job.descriptor.num_cw):
        first = job.descriptor.harq_in + index * stride
        case.read_errors.append((first, first + 15))
    case.base_setup()
    start_frame(case, case.setup, frames[0], [job])
    case.setup.read(host.ERR_STATUS, 0)
    case.setup.write(host.CTRL, 1)
    case.check(case.run, job.completion, POLL_TIMEOUT)
    case.finish()
    return case


def case_window(seed):
    case = Case({6: host.BUDGET_OFF, 8: host.BUDGET_OFF}, seed)
    config = small_config(1)
    job, frames = prior_discarded("HARQ input left outside the window after admission", case, config,
                                  "window_count")

    # validation of the HARQ input buffer
    base8, limit8 = window(8)
    outside = plan("HARQ input past the window limit", 8, 1, 0x8B10, [(192, 383)], 0b1, 2, 1, 768, False,
                   harq_in=limit8 - 16)
    outside.descriptor.new_data = 0
    overlap = plan("HARQ input overlaps the HARQ output", 8, 1, 0x8B11, [(192, 383)], 0b1, 2, 1, 768, False,
                   harq_in=base8 + 0x4_0000 + 0x2C0)
    overlap.descriptor.new_data = 0
    expect_reason(case, outside, config, host.REASON_WINDOW)
    expect_reason(case, overlap, config, host.REASON_HARQ)

    case.base_setup()
    setup = case.setup
    start_frame(case, setup, frames[0], [job, outside, overlap])
    case.check_immediate(setup, [outside, overlap])
    setup.comment("the window shrinks below the HARQ input of the admitted job")
    setup.write(host.user_register(6, host.WINDOW_LIMIT_LO), (job.descriptor.harq_in) & 0xFFFFFFFF)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)
    case.check(case.run, job.completion, POLL_TIMEOUT)
    case.finish()
    return case


CASES = {
    "retx": case_retx,
    "read_error": case_read_error,
    "window": case_window,
}


def main():
    parser = argparse.ArgumentParser(description="top-level HARQ cases")
    parser.add_argument("outdir")
    parser.add_argument("--case", choices=sorted(CASES), required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    case = CASES[args.case](args.seed)
    case.summary()
    case.write(args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
