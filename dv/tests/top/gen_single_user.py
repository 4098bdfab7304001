#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from bnc_model import channel, frame, host, scenario  # noqa: E402
from bnc_model.codes import project_code  # noqa: E402

WINDOW_BASE = 0x01_0000_0000
WINDOW_SIZE = 0x10_0000

SIZES = {
    "small": dict(n=512, ncp=32, k=192, symbols=2, layers=1, qm=2, code="bg_4x24_z30", entry=0,
                  codewords=1, length=768, nzc=193, root=5, tap_window=32, snr_db=25.0, quota=8),
    "full": dict(n=2048, ncp=64, k=1600, symbols=2, layers=4, qm=8, code="bg_4x24_z128", entry=2,
                 codewords=32, length=3200, nzc=1601, root=7, tap_window=64, snr_db=40.0, quota=256),
}


def build(size, seed):
    p = SIZES[size]
    config = frame.FrameConfig(n=p["n"], ncp=p["ncp"], k=p["k"], symbols=p["symbols"],
                               num_layers=p["layers"], nzc=p["nzc"], root=p["root"])
    config.check()
    code = project_code(p["code"])
    layer_mask = (1 << p["layers"]) - 1
    user = 5
    descriptor = host.Descriptor(
        tag=0x0100 + seed % 256, user=user, frame_id=1, qm=p["qm"], code=p["entry"], rv=0, new_data=1,
        layer_mask=layer_mask, ranges=[(0, p["k"] - 1)], pass_weight=4, max_passes=1,
        num_cw=p["codewords"], length=p["length"], harq_in=WINDOW_BASE + 0x8_0000,
        harq_out=WINDOW_BASE + 0x4_0000, out_addr=WINDOW_BASE)
    job = frame.Job(user, descriptor.ranges, layer_mask, p["qm"], code, p["codewords"], p["length"])
    rng = np.random.default_rng(seed)
    taps = channel.kronecker_taps(rng)
    users = {user: host.User(enable=1, quota=p["quota"], window_base=WINDOW_BASE,
                             window_limit=WINDOW_BASE + WINDOW_SIZE)}
    return scenario.Scenario(config=config, frame_id=1, tap_window=p["tap_window"], codes={p["entry"]: code},
                             users=users, jobs=[scenario.UserJob(descriptor, job)], taps=taps,
                             snr_db=p["snr_db"], seed=seed + 1)


def main():
    parser = argparse.ArgumentParser(description="single-user top-level test files")
    parser.add_argument("outdir")
    parser.add_argument("--size", choices=sorted(SIZES), default="small")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    setup = build(args.size, args.seed)
    run = scenario.run_model(setup, check_truth=args.size == "full")
    frame_cycles = 4 * (setup.config.symbols + 1) * setup.config.symbol_length
    scenario.write_files(run, args.outdir, timeout=20 * frame_cycles + 100000)

    for result in run.jobs:
        robust = sum(codeword.robust for codeword in result.codewords)
        passed = result.completion.crc_pass
        truth = sum(codeword.truth_pass for codeword in result.codewords)
        checked = sum(codeword.robust or codeword.truth_pass for codeword in result.codewords)
        print(f"user {result.entry.descriptor.user}: {passed} of {len(result.codewords)} codewords pass "
              f"in the model, {robust} with margin, {truth} with the true channel, {checked} checked")
    return 0


if __name__ == "__main__":
    sys.exit(main())
