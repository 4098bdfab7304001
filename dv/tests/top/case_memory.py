#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from bnc_model import coding, host  # noqa: E402
from bnc_model.codes import project_code  # noqa: E402
import gen_errors  # noqa: E402

# The cases of gen_errors.py read the code and its table entry from these module names, so
# they are set before any case is built. A HARQ buffer of the Z = 128 code takes 12 bursts.
gen_errors.CODE = project_code("bg_4x24_z128")
gen_errors.CODE_ENTRY = 2

from gen_errors import (LOW_SNR_DB, POLL_TIMEOUT, Case, FramePlan, expect_reason, plan, small_config,  # noqa: E402
                        unpredicted, window)


def case_limits(seed):
    # A retransmission of the Z = 128 code whose prior answers SLVERR on the first beat of each
    # codeword, so every burst of the prior is still read and then discarded, and whose
    # codewords fail again, so that their HARQ outputs are written. Run with +mem_b_delay, the
    # write responses lag far enough for eight HARQ bursts to be open.
    code = gen_errors.CODE
    case = Case({6: host.BUDGET_OFF}, seed)
    case.snr_db = LOW_SNR_DB
    config = small_config(1)
    base, _ = window(6)
    job = plan("prior of 12 bursts discarded, HARQ output of 12 bursts", 6, 1, 0x6F01, [(0, 383)], 0b1, 2, 2,
               768, harq_in=base + 0x8_0000, harq_out=base + 0x4_0000)
    job.descriptor.new_data = 0
    job.descriptor.rv = 2
    job.job.rv = 2
    frames = [FramePlan(1, config, [job])]
    case.transmit(frames)
    expect_reason(case, job, config, host.REASON_NONE)
    if any(codeword.received.crc_pass for codeword in job.codewords):
        raise ValueError("a codeword decodes in the model")
    for codeword in job.codewords:
        codeword.robust = True

    stride = coding.harq_stride(code)
    for index in range(job.descriptor.num_cw):
        first = job.descriptor.harq_in + index * stride
        case.read_errors.append((first, first + 15))
    completion = job.completion
    completion.read_error_count = job.descriptor.num_cw
    completion.harq_valid = 0
    completion.status = host.completion_status(completion)
    case.harq_expect[job.descriptor.tag] = [None] * job.descriptor.num_cw
    unpredicted(job, [])

    case.base_setup()
    setup = case.setup
    case.commit(setup, frames[0])
    case.push(setup, job)
    case.wait_queue(setup)
    setup.read(host.ERR_STATUS, 0)
    setup.write(host.CTRL, 1)
    case.check(case.run, job.completion, POLL_TIMEOUT)
    case.finish()
    return case


CASES = {
    "limits": case_limits,
}


def main():
    parser = argparse.ArgumentParser(description="top-level cases of the memory port's burst limits")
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
