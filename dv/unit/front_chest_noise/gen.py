#!/usr/bin/env python3
"""Noise-variance sweep for tb_front_chest_noise: full-load shapes at N = 2048, 1024, 512 and 10 to 40 dB SNR.

Every interval's noise variance is held to the tolerance in the whole-band frames. In the frames of
short intervals the pooled value is held to it and each interval's deviation is only reported,
because an interval of 32 rests on 16 noise taps.
"""

import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "front_chest"))
import gen as chest  # noqa: E402

SEED = 20260212
NOISE_TOLERANCE_DB = 1.0
SHAPES = [
    dict(points=2048, num_sc=1600, tap_window=256, zc_length=1597, zc_root=25),
    dict(points=1024, num_sc=800, tap_window=128, zc_length=797, zc_root=7),
    dict(points=512, num_sc=400, tap_window=64, zc_length=397, zc_root=100),
]
SNRS_DB = [10.0, 20.0, 30.0, 40.0]
SHORT_SHAPES = [
    dict(points=2048, num_sc=1600, tap_window=256, zc_length=1597, zc_root=25, sizes=[32] * 50),
    dict(points=1024, num_sc=896, tap_window=128, zc_length=887, zc_root=7, sizes=[32, 64] * 9 + [32, 32, 32, 32]),
    dict(points=512, num_sc=448, tap_window=64, zc_length=443, zc_root=100, sizes=[32, 64, 32, 32, 96, 32, 64, 96]),
]
SHORT_SNRS_DB = [10.0, 40.0]
# delays within the supported spread of intervals of 32 at every N (N/64 samples)
SHORT_DELAYS = (0, 2, 4, 6)


def frames():
    rng = np.random.default_rng(SEED + 1)
    result = []
    for shape in SHAPES:
        for snr_db in SNRS_DB:
            frame = dict(shape, frame_id=64 + len(result), num_layers=4, snr_db=snr_db)
            # the noise floor sets the estimate error at low SNR
            frame["interior_limit_db"] = max(chest.INTERIOR_LIMIT_DB, -(snr_db + 4))
            frame["edge_limit_db"] = max(chest.EDGE_LIMIT_DB, -(snr_db - 3))
            result.append(frame)
    for shape in SHORT_SHAPES:
        for snr_db in SHORT_SNRS_DB:
            sizes = shape["sizes"]
            frame = dict({key: value for key, value in shape.items() if key != "sizes"}, frame_id=64 + len(result),
                         num_layers=4, snr_db=snr_db, jobs=chest.pack_ranges([r for user in chest.grid_users(shape["num_sc"], sizes) for r in user]),
                         interval_tolerance_db=0.0,
                         channel=chest.stim.kronecker_taps(rng, SHORT_DELAYS, (0, -3, -6, -10)))
            frame["interior_limit_db"] = max(chest.INTERIOR_LIMIT_DB, -(snr_db + 4))
            frame["edge_limit_db"] = max(chest.EDGE_LIMIT_DB, -(snr_db - 3))
            result.append(frame)
    return [result[:6], result[6:]]


def main():
    chest.write_case(pathlib.Path(sys.argv[1]), frames(), SEED, NOISE_TOLERANCE_DB)


if __name__ == "__main__":
    main()
