#!/usr/bin/env python3
"""A different user on every layer, each with its own channel, for tb_front_chest_layers."""

import importlib.util
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
_spec = importlib.util.spec_from_file_location("chest_gen", HERE.parent / "front_chest" / "gen.py")
chest = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(chest)

SEED = 20261220

# users per layer as (first, last)
WIDE = [
    [(0, 383), (384, 799), (800, 1215), (1216, 1599)],
    [(0, 319), (320, 959), (960, 1599)],
    [(0, 543), (544, 1375), (1376, 1599)],
    [(0, 191), (192, 1087), (1088, 1599)],
]
MEDIUM = [
    [(0, 447), (448, 895)],
    [(0, 255), (256, 639), (640, 895)],
    [(0, 95), (96, 895)],
]


def frames(rng):
    result = []
    for frame_id, shape, users in (
            (81, dict(points=2048, num_sc=1600, num_layers=4, tap_window=256, zc_length=1597, zc_root=25), WIDE),
            (82, dict(points=1024, num_sc=896, num_layers=3, tap_window=128, zc_length=887, zc_root=7), MEDIUM)):
        frame = dict(shape, frame_id=frame_id, cp_len=shape["points"] // 16, num_symbols=1)
        frame["jobs"] = [[user] for layer in users for user in layer]
        frame["pilot"], frame["truth"], frame["sigma"] = chest.noisy_pilot(
            rng, frame, chest.layer_users_channel(rng, users))
        result.append(frame)
    return [result, []]


def main():
    chest.write_case(pathlib.Path(sys.argv[1]), frames(np.random.default_rng(SEED)), SEED, 0.0)


if __name__ == "__main__":
    main()
