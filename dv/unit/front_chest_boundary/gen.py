#!/usr/bin/env python3
"""Allocation-boundary case for tb_front_chest_boundary.

N = 2048, K = 1600. On layer 0 user A holds k = 0 to 399 and user B k = 400 to 799,
with flat channels +1 and -1 to antenna 0, and user C holds the rest with 0.7 + 0.7j.
Every estimate is checked against its own user's true channel.
"""

import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "front_fft"))
sys.path.insert(0, str(HERE.parents[1] / "model"))
import front_stim as stim  # noqa: E402
from bnc_model import chest_interval  # noqa: E402

AMPLITUDE = 1000.0
# an estimate error above this spoils 256-QAM on that subcarrier
LIMIT_DB = -25.0
USERS = [(0, 399, 1.0), (400, 799, -1.0), (800, 1599, 0.7 + 0.7j)]


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    frame = dict(frame_id=41, points=2048, cp_len=64, num_symbols=1, num_sc=1600, num_layers=1,
                 tap_window=256, zc_length=1597, zc_root=25)
    k = frame["num_sc"]
    truth = np.zeros((stim.NUM_ANT, stim.NUM_LAYERS, k), complex)
    for first, last, value in USERS:
        truth[0, 0, first:last + 1] = value * AMPLITUDE
        truth[1:, 0, first:last + 1] = AMPLITUDE
    pilot = stim.pilot_values(frame)
    spectra = truth[:, 0, :] * pilot[0][None, :]
    spectra = np.round(spectra.real) + 1j * np.round(spectra.imag)
    with open(outdir / "pilots.txt", "w") as handle:
        for a in range(stim.NUM_ANT):
            for value in spectra[a]:
                handle.write(f"{int(value.real)} {int(value.imag)}\n")
    result = chest_interval.estimate(spectra, frame["points"], k, frame["num_layers"], frame["zc_length"],
                                     frame["zc_root"], frame["tap_window"],
                                     [(first, last) for first, last, _ in USERS])
    with open(outdir / "expected.txt", "w") as handle:
        for a in range(stim.NUM_ANT):
            for layer in range(stim.NUM_LAYERS):
                for index in range(k):
                    value = result.channel[index, a, layer]
                    exact = truth[a, layer, index]
                    handle.write(f"{int(value.real)} {int(value.imag)} {exact.real:.3f} {exact.imag:.3f}\n")
    noise_var = result.noise_var
    (outdir / "noise.txt").write_text("".join(f"{int(value)}\n" for value in result.subcarrier_noise_var))
    (outdir / "frame.txt").write_text(
        f"{frame['frame_id']} 2 {frame['cp_len']} 1 {k} 1 {frame['zc_length']} {frame['zc_root']} "
        f"{frame['tap_window']} {noise_var} {LIMIT_DB}\n")
    (outdir / "users.txt").write_text("\n".join(f"{first} {last}" for first, last, _ in USERS) + "\n")


if __name__ == "__main__":
    main()
