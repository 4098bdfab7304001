#!/usr/bin/env python3
"""Back-to-back frames of 2048, 512 and 1024 points for tb_front_chest_sizes.

The 2048-point frames have the allocation shape with the longest schedule found by the sequencing
model, per half 480, 32, 32 and 256 subcarriers. The last frame follows its predecessor's pilot
as closely as the ingress allows after a frame cut after its pilot.
"""

import importlib.util
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
_spec = importlib.util.spec_from_file_location("chest_gen", HERE.parent / "front_chest" / "gen.py")
chest = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(chest)

SEED = 20261222
HALF = [480, 32, 32, 256]


def frames():
    worst = [[(first, last)] for half in (0, 800) for first, last in
             [(half + sum(HALF[:i]), half + sum(HALF[:i + 1]) - 1) for i in range(len(HALF))]]
    return [[
        dict(frame_id=101, points=2048, num_sc=1600, num_layers=4, tap_window=256, zc_length=1597, zc_root=25,
             jobs=worst),
        dict(frame_id=102, points=512, num_sc=448, num_layers=4, tap_window=64, zc_length=443, zc_root=100),
        dict(frame_id=103, points=1024, num_sc=896, num_layers=4, tap_window=128, zc_length=887, zc_root=7,
             jobs=chest.grid_users(896, [96, 128, 64, 160, 32, 192, 96, 128])),
        # a frame cut after its pilot: the next pilot starts N cycles after this one's last block
        dict(frame_id=104, points=2048, num_sc=1600, num_layers=4, tap_window=448, zc_length=1597, zc_root=25,
             jobs=worst, gap=2048),
        dict(frame_id=105, points=512, num_sc=448, num_layers=2, tap_window=112, zc_length=443, zc_root=9,
             jobs=chest.grid_users(448, [32, 64, 96, 32, 224])),
    ], []]


def main():
    chest.write_case(pathlib.Path(sys.argv[1]), frames(), SEED, 0.0)


if __name__ == "__main__":
    main()
