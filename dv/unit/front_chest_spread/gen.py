#!/usr/bin/env python3
"""Two-path channels at the supported delay spread for tb_front_chest_spread.

In every interval the user on layer 0 has two equal paths d samples apart, where d is the
supported spread that the front-end specification gives for the interval's length and N, and
the users on layers 1 to 3 have flat channels. The pilot is noise-free, and every layer's error
over every interval must stay at or below -40 dB, at TAP_WINDOW = N/8 and 7N/32.
"""

import importlib.util
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
_spec = importlib.util.spec_from_file_location("chest_gen", HERE.parent / "front_chest" / "gen.py")
chest = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(chest)
stim = chest.stim

SEED = 20261223
LAYER_LIMIT_DB = -40.0
ZC = {2048: (1600, 1597), 1024: (896, 887), 512: (448, 443)}

# supported spread by interval length, (longest length, d) per N, from the specification's table
SPREAD = {
    2048: [(32, 40), (64, 40), (128, 48), (352, 56), (448, 64), (480, 56), (768, 64), (800, 72)],
    1024: [(32, 16), (64, 24), (128, 24), (352, 28), (448, 32)],
    512: [(32, 10), (64, 12), (128, 12), (352, 14)],
}

# interval lengths of each frame, lower half then upper half
SHAPES = {
    2048: [([32, 64, 128, 256, 320], [416, 384]), ([480, 320], [640, 160]), ([800], [96, 352, 352])],
    1024: [([32, 64, 96, 256], [448]), ([128, 160, 160], [416, 32])],
    512: [([32, 64, 128], [224]), ([96, 96, 32], [160, 64])],
}


def supported(points, length):
    return next(spread for longest, spread in SPREAD[points] if length <= longest)


def every_length(points, length):
    """The spread supported in every valid allocation, N/64."""
    return points // 64


def spread_frame(rng, frame_id, points, halves, tap_window, rule):
    k, zc_length = ZC[points]
    ranges = []
    for half, lengths in zip((0, k // 2), halves):
        first = half
        for length in lengths:
            ranges.append((first, first + length - 1, rule(points, length)))
            first += length
    cfg = dict(frame_id=frame_id, points=points, num_sc=k, num_layers=4, tap_window=tap_window,
               zc_length=zc_length, zc_root=25, cp_len=points // 32, num_symbols=1)
    bins = stim.ref.used_bins(k, points)
    phases = np.exp(2j * np.pi * rng.random((stim.NUM_LAYERS, stim.NUM_ANT)))
    h = np.zeros((k, stim.NUM_ANT, stim.NUM_LAYERS), complex)
    for first, last, spread in ranges:
        shape = (1 + np.exp(-2j * np.pi * spread * bins[first:last + 1] / points)) / np.sqrt(2)
        for layer in range(stim.NUM_LAYERS):
            response = shape if layer == 0 else np.ones(last - first + 1)
            h[first:last + 1, :, layer] = chest.AMPLITUDE * response[:, None] * phases[layer][None, :]
    clean = np.einsum("kal,lk->ak", h, stim.pilot_values(cfg))
    pilot = np.round(clean.real) + 1j * np.round(clean.imag)
    print(f"frame {frame_id}: N {points} W {tap_window}: " +
          " ".join(f"{last - first + 1}:d={spread}" for first, last, spread in ranges))
    return dict(cfg, jobs=chest.pack_ranges([(first, last) for first, last, _ in ranges]), pilot=pilot,
                truth=np.transpose(h, (1, 2, 0)), sigma=0.0, layer_limit_db=LAYER_LIMIT_DB)


def frames(rng, rule):
    result = []
    for points in (2048, 1024, 512):
        for halves in SHAPES[points]:
            for tap_window in (points // 8, 7 * points // 32):
                result.append(spread_frame(rng, 110 + len(result), points, halves, tap_window, rule))
    return [result[:6], result[6:]]


def write(outdir, rule):
    chest.write_case(pathlib.Path(outdir), frames(np.random.default_rng(SEED), rule), SEED, 0.0)


def main():
    write(sys.argv[1], supported)


if __name__ == "__main__":
    main()
