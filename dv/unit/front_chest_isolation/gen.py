#!/usr/bin/env python3
"""Frame pairs that differ only in one user's channel or pilot, for tb_front_chest_isolation.

Estimates and noise variances on every subcarrier that shares no interval with that user must be
bit-identical between the two frames of a pair, and some of that user's own estimates must change.
A user that sends a wrong Zadoff-Chu root must also raise the noise variance of its own intervals.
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

SEED = 20261221
USERS = [
    [(0, 383), (384, 799), (800, 1215), (1216, 1599)],
    [(0, 319), (320, 959), (960, 1599)],
    [(0, 543), (544, 1375), (1376, 1599)],
    [(0, 191), (192, 1087), (1088, 1599)],
]
# the changed user: layer 1, k 320 to 959, and layer 0, k 0 to 383 at the band edge
CHANGED = [(1, 320, 959), (0, 0, 383)]
# the user on layer 1, k 320 to 959, sends root 26 instead of 25
WRONG_ROOT = (1, 320, 959, 26)


def frames(rng):
    shape = dict(points=2048, num_sc=1600, num_layers=4, tap_window=256, zc_length=1597, zc_root=25, cp_len=128,
                 num_symbols=1)
    jobs = [[user] for layer in USERS for user in layer]
    base = dict(shape, frame_id=90, jobs=jobs)
    channel = chest.layer_users_channel(rng, USERS)
    spectra, h = stim.frame_spectra(rng, base, channel)
    sigma = chest.AMPLITUDE * 10 ** (-chest.SNR_DB / 20)
    noise = sigma * (rng.standard_normal(spectra[0].shape) + 1j * rng.standard_normal(spectra[0].shape)) / np.sqrt(2)
    pilot_values = stim.pilot_values(base)

    def frame(frame_id, h_frame, sent=pilot_values):
        clean = np.einsum("kal,lk->ak", h_frame, sent) * chest.AMPLITUDE + noise
        pilot = np.clip(np.round(clean.real), -32768, 32767) + 1j * np.clip(np.round(clean.imag), -32768, 32767)
        return dict(base, frame_id=frame_id, pilot=pilot, truth=np.transpose(h_frame, (1, 2, 0)) * chest.AMPLITUDE,
                    sigma=sigma)

    result = [frame(90, h)]
    for index, (layer, first, last) in enumerate(CHANGED):
        changed = h.copy()
        delays, taps = stim.kronecker_taps(rng, (0, 2, 5, 9), (0, -2, -5, -9))
        bins = np.arange(first, last + 1)
        used = stim.ref.used_bins(shape["num_sc"], shape["points"])[bins]
        changed[first:last + 1, :, layer] = stim.frequency_response(delays, taps, used, shape["points"])[:, :, layer]
        other = frame(91 + index, changed)
        pairs = [(1, 0, index + 1, first, last)]
        if first > 0:
            pairs.append((0, 0, index + 1, 0, first - 1))
        if last < shape["num_sc"] - 1:
            pairs.append((0, 0, index + 1, last + 1, shape["num_sc"] - 1))
        other["pairs"] = pairs
        result.append(other)

    layer, first, last, root = WRONG_ROOT
    sent = pilot_values.copy()
    sent[layer, first:last + 1] = stim.pilot_values(dict(base, zc_root=root))[layer, first:last + 1]
    wrong = frame(91 + len(CHANGED), h, sent)
    # the faulty intervals are estimated wrongly by design, so only the pairs limit this frame
    wrong["interior_limit_db"] = 100.0
    wrong["edge_limit_db"] = 100.0
    index = len(CHANGED) + 1
    wrong["pairs"] = [(1, 0, index, first, last), (2, 0, index, first, last), (0, 0, index, 0, first - 1),
                      (0, 0, index, last + 1, shape["num_sc"] - 1)]
    result.append(wrong)
    return [result, []]


def main():
    chest.write_case(pathlib.Path(sys.argv[1]), frames(np.random.default_rng(SEED)), SEED, 0.0)


if __name__ == "__main__":
    main()
