"""Stimulus and double-precision references for the channel inversion testbenches.

The normalization follows the Gram rules of doc/weights.rst bit for bit. The
filters are solved in double precision with numpy.linalg.solve.
"""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from bnc_model import channel as chan  # noqa: E402

NUM_ANT = 4
NUM_LAYERS = 4
MANT_FRAC = 21
MANT_MAX = (1 << 23) - 1
NOISE_VAR_FRAC = 8
CHAN_MAX = (1 << 15) - 1
X_SCALE = 1 << 24

OFFDIAG = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]


def round_shift(value, shift):
    """value * 2^shift, rounded half up when shift is negative."""
    if shift >= 0:
        return value << shift
    return (value + (1 << (-shift - 1))) >> -shift


def saturate(value, low, high):
    return max(low, min(high, value))


def to_channel_ints(matrix, rms):
    """Scale a complex 4 x 4 matrix so its entries have the given rms, round to 16 bits."""
    scaled = np.asarray(matrix) * rms
    re = np.clip(np.round(scaled.real), -CHAN_MAX - 1, CHAN_MAX).astype(np.int64)
    im = np.clip(np.round(scaled.imag), -CHAN_MAX - 1, CHAN_MAX).astype(np.int64)
    return re, im


def normalize(h_re, h_im, noise_var, layers, noise_floor):
    """Gram normalization of doc/weights.rst on integer channel values."""
    h_re = np.array(h_re, dtype=object)
    h_im = np.array(h_im, dtype=object)
    for layer in range(layers, NUM_LAYERS):
        h_re[:, layer] = 0
        h_im[:, layer] = 0
    power = [sum(int(h_re[a, l]) ** 2 + int(h_im[a, l]) ** 2 for a in range(NUM_ANT))
             for l in range(NUM_LAYERS)]
    total = (max(power) << NOISE_VAR_FRAC) + int(noise_var)
    position = total.bit_length() - 1 if total > 1 else 0
    m = (position - 7) // 2
    shift_a = MANT_FRAC - 2 * m
    sigma = round_shift(int(noise_var), shift_a - NOISE_VAR_FRAC)
    sigma = min(max(sigma, int(noise_floor)), MANT_MAX)
    diag = [min(round_shift(p, shift_a) + sigma, MANT_MAX) for p in power]
    offdiag = []
    for i, j in OFFDIAG:
        re = sum(int(h_re[a, i]) * int(h_re[a, j]) + int(h_im[a, i]) * int(h_im[a, j])
                 for a in range(NUM_ANT))
        im = sum(int(h_re[a, i]) * int(h_im[a, j]) - int(h_im[a, i]) * int(h_re[a, j])
                 for a in range(NUM_ANT))
        offdiag.append((saturate(round_shift(re, shift_a), -MANT_MAX - 1, MANT_MAX),
                        saturate(round_shift(im, shift_a), -MANT_MAX - 1, MANT_MAX)))
    hn_re = [[int(h_re[a, l]) << (MANT_FRAC - m) for l in range(NUM_LAYERS)] for a in range(NUM_ANT)]
    hn_im = [[int(h_im[a, l]) << (MANT_FRAC - m) for l in range(NUM_LAYERS)] for a in range(NUM_ANT)]
    return {
        "m": m,
        "sigma": sigma,
        "diag": diag,
        "offdiag": offdiag,
        "hn_re": hn_re,
        "hn_im": hn_im,
        "h": (np.array(h_re, dtype=float) + 1j * np.array(h_im, dtype=float)),
    }


def normalized_matrices(norm):
    """A_n and H_n as floats, exactly the integers the QR receives divided by 2^21."""
    scale = 2.0 ** -MANT_FRAC
    a = np.zeros((NUM_LAYERS, NUM_LAYERS), dtype=complex)
    for l in range(NUM_LAYERS):
        a[l, l] = norm["diag"][l] * scale
    for (i, j), (re, im) in zip(OFFDIAG, norm["offdiag"]):
        a[i, j] = (re + 1j * im) * scale
        a[j, i] = np.conj(a[i, j])
    hn = (np.array(norm["hn_re"], dtype=float) + 1j * np.array(norm["hn_im"], dtype=float)) * scale
    return a, hn


def reference_filter(norm):
    """W, G and the noise gains in original units, from the floored variance."""
    h = norm["h"]
    sigma2 = norm["sigma"] * 2.0 ** (2 * norm["m"] - MANT_FRAC)
    a = h.conj().T @ h + sigma2 * np.eye(NUM_LAYERS)
    w = np.linalg.solve(a, h.conj().T)
    g = w @ h
    noise_gain = sigma2 * np.sum(np.abs(w) ** 2, axis=1)
    return w, g, noise_gain, sigma2


def kronecker_channel(rng, receive_rho, transmit_rho):
    taps = chan.kronecker_taps(rng,
                               receive=chan.exponential_correlation(NUM_ANT, receive_rho),
                               transmit=chan.exponential_correlation(NUM_LAYERS, transmit_rho),
                               delays=(0,), powers_db=(0.0,))
    return taps.matrices[0]


def conditioned_channel(rng, condition, noise):
    return chan.conditioned_matrix(rng, condition, noise)


def qam16(rng, count):
    levels = np.array([-3, -1, 1, 3]) / np.sqrt(10)
    return rng.choice(levels, count) + 1j * rng.choice(levels, count)
