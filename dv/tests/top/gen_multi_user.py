#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bnc_model import channel, frame, host, scenario  # noqa: E402
from bnc_model.codes import project_code  # noqa: E402

WINDOW_STRIDE = 0x10_0000

# user, ranges on the 32-subcarrier grid, layer mask, Qm, code entry, codewords, E
JOBS = [
    (2, [(0, 159)], 0b11, 2, 0, 1, 1280),
    (7, [(160, 319), (416, 479)], 0b11, 4, 1, 1, 3584),
    (9, [(320, 415), (480, 639)], 0b01, 2, 0, 1, 1024),
    (12, [(320, 415), (480, 639)], 0b10, 4, 0, 2, 1024),
]
CODES = {0: "bg_4x24_z30", 1: "bg_16x40_z64"}


def build(seed):
    config = frame.FrameConfig(n=1024, ncp=64, k=640, symbols=2, num_layers=2, nzc=631, root=11)
    config.check()
    codes = {entry: project_code(name) for entry, name in CODES.items()}
    rng = np.random.default_rng(seed)
    users = {}
    jobs = []
    for index, (user, ranges, mask, qm, entry, codewords, length) in enumerate(JOBS):
        base = 0x02_0000_0000 + user * WINDOW_STRIDE
        users[user] = host.User(enable=1, quota=32, window_base=base, window_limit=base + WINDOW_STRIDE)
        descriptor = host.Descriptor(
            tag=0x0200 + index, user=user, frame_id=3, qm=qm, code=entry, rv=index % 4, new_data=1,
            layer_mask=mask, ranges=ranges, pass_weight=1 + index, max_passes=1, num_cw=codewords,
            length=length, harq_in=base + 0x8_0000, harq_out=base + 0x4_0000, out_addr=base)
        job = frame.Job(user, ranges, mask, qm, codes[entry], codewords, length, rv=descriptor.rv)
        jobs.append(scenario.UserJob(descriptor, job))
    return scenario.Scenario(config=config, frame_id=3, tap_window=48, codes=codes, users=users, jobs=jobs,
                             taps=channel.kronecker_taps(rng), snr_db=30.0, seed=seed + 1)


def main():
    parser = argparse.ArgumentParser(description="multi-user top-level test files, first pass only")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    setup = build(args.seed)
    run = scenario.run_model(setup)
    frame_cycles = 4 * (setup.config.symbols + 1) * setup.config.symbol_length
    scenario.write_files(run, args.outdir, timeout=20 * frame_cycles + 100000)

    for result in run.jobs:
        robust = sum(codeword.robust for codeword in result.codewords)
        print(f"user {result.entry.descriptor.user}: {result.completion.crc_pass} of "
              f"{len(result.codewords)} codewords pass in the model, {robust} with margin")
    return 0


if __name__ == "__main__":
    sys.exit(main())
