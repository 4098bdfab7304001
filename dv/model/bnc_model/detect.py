from dataclasses import dataclass

import numpy as np

RECIP_IN = 24
RECIP_OUT = 18
SEED_BITS = 8
SEED_WIDTH = SEED_BITS + 4
NEWTON_FRAC = RECIP_OUT + 4
ROUND_BITS = SEED_WIDTH + NEWTON_FRAC - RECIP_OUT

W_FRAC_TARGET = 16
GAIN_FRAC = 16
NGAIN_FRAC = 20
SYM_FRAC = 12
BIAS_FRAC = 16
NOISE_FRAC = 24
LLR_MAX = 31

# level spacing scale, 2^18 / sqrt(2), sqrt(10), sqrt(42) and sqrt(170)
LEVEL_SCALE = {2: 185364, 4: 82897, 6: 40450, 8: 20106}
MAGNITUDE_SETS = {
    (4, 1): ((1,), (3,)),
    (6, 1): ((1, 3), (5, 7)),
    (6, 2): ((3, 5), (1, 7)),
    (8, 1): ((1, 3, 5, 7), (9, 11, 13, 15)),
    (8, 2): ((5, 7, 9, 11), (1, 3, 13, 15)),
    (8, 3): ((3, 5, 11, 13), (1, 7, 9, 15)),
}


def reciprocal(values):
    """bnc_recip: 1/x as mantissa M and shift s, 1/x ~ M 2^-s, with a zero flag."""
    x = np.asarray(values, dtype=np.int64)
    zero = x == 0
    safe = np.where(zero, 1, x)
    leading = RECIP_IN - 1 - np.floor(np.log2(safe)).astype(np.int64)
    # floor(log2) of an int64 through float can miss by one near powers of two
    leading = np.where(safe << leading >= 1 << RECIP_IN, leading - 1, leading)
    leading = np.where(safe << leading < 1 << (RECIP_IN - 1), leading + 1, leading)
    normalized = safe << leading
    index = (normalized >> (RECIP_IN - 1 - SEED_BITS)) - (1 << SEED_BITS)
    divisor = (1 << (SEED_BITS + 1)) + 2 * index + 1
    seed = ((1 << (SEED_WIDTH + SEED_BITS + 2)) + divisor) // (2 * divisor)
    product = normalized * seed
    difference = ((1 << (RECIP_IN + SEED_WIDTH)) - 1 - product) >> (RECIP_IN + SEED_WIDTH - 1 - NEWTON_FRAC)
    refined = seed * difference
    mantissa = (refined + (1 << (ROUND_BITS - 1))) >> ROUND_BITS
    shift = RECIP_IN - 1 - leading + RECIP_OUT
    mantissa = np.where(zero, (1 << RECIP_OUT) - 1, mantissa)
    shift = np.where(zero, 0, shift)
    return mantissa, shift, zero


def round_half_up(values):
    return np.floor(np.asarray(values) + 0.5).astype(np.int64)


@dataclass
class WeightEntry:
    w: np.ndarray
    exponent: np.ndarray
    g: np.ndarray
    noise_gain: np.ndarray


def weight_entry(weights):
    """Quantize double-precision weights into the weight-entry format, per subcarrier."""
    w = weights.w
    largest = np.maximum(np.abs(w.real), np.abs(w.imag)).reshape(len(w), -1).max(axis=1)
    exponent = np.where(largest > 0, np.floor(np.log2(np.where(largest > 0, largest, 1))) - W_FRAC_TARGET, -64)
    exponent = exponent.astype(np.int64)
    scale = 2.0 ** -exponent[:, None, None]
    limit = (1 << 17) - 1
    w_re = np.clip(round_half_up(w.real * scale), -limit, limit)
    w_im = np.clip(round_half_up(w.imag * scale), -limit, limit)
    g_re = np.clip(round_half_up(weights.g.real * 2 ** GAIN_FRAC), -(1 << 17), limit)
    g_im = np.clip(round_half_up(weights.g.imag * 2 ** GAIN_FRAC), -(1 << 17), limit)
    noise_gain = np.clip(round_half_up(weights.noise_gain * 2 ** NGAIN_FRAC), 0, (1 << 18) - 1)
    return WeightEntry(w_re + 1j * w_im, exponent, g_re + 1j * g_im, noise_gain)


def saturate(values, width):
    return np.clip(values, -(1 << width - 1), (1 << width - 1) - 1)


@dataclass
class Detected:
    s: np.ndarray
    bias: np.ndarray
    noise: np.ndarray


def detect(entry, received, layers):
    """Pass-1 detector for every subcarrier and layer; received is (K, antennas) integer samples."""
    w_re = entry.w.real.astype(np.int64)
    w_im = entry.w.imag.astype(np.int64)
    y_re = received.real.astype(np.int64)
    y_im = received.imag.astype(np.int64)
    acc_re = np.einsum("kla,ka->kl", w_re, y_re) - np.einsum("kla,ka->kl", w_im, y_im)
    acc_im = np.einsum("kla,ka->kl", w_re, y_im) + np.einsum("kla,ka->kl", w_im, y_re)

    shift = (entry.exponent + SYM_FRAC)[:, None]
    left = np.maximum(shift, 0)
    right = np.maximum(-shift, 0)
    half = np.where(right > 0, 1 << np.maximum(right - 1, 0), 0)
    s_re = saturate(np.where(shift >= 0, acc_re << left, (acc_re + half) >> right), 16)
    s_im = saturate(np.where(shift >= 0, acc_im << left, (acc_im + half) >> right), 16)

    g_re = entry.g.real.astype(np.int64)
    g_im = entry.g.imag.astype(np.int64)
    diagonal = np.arange(g_re.shape[-1])
    bias = np.maximum(g_re[:, diagonal, diagonal], 0)

    squares = g_re ** 2 + g_im ** 2
    used = np.arange(squares.shape[-1]) < layers
    squares = np.where(used[None, None, :], squares, 0)
    squares[:, diagonal, diagonal] = 0
    total = (entry.noise_gain.astype(np.int64) << 12) + squares.sum(axis=-1)
    noise = np.minimum((total + (1 << 8) - 1) >> 8, (1 << NOISE_FRAC) - 1)
    return Detected(s_re + 1j * s_im, bias, noise)


def demap(s, bias, noise, qm):
    """Bit-exact max-log LLRs, shape (..., qm), llr[i] for bit b_i."""
    s = np.asarray(s)
    bias = np.asarray(bias, dtype=np.int64)
    noise = np.asarray(noise, dtype=np.int64)
    scale = LEVEL_SCALE.get(qm, LEVEL_SCALE[8])
    spacing = (bias * scale + (1 << 17)) >> 18
    q = spacing * spacing
    half_bits = qm // 2
    magnitudes = np.arange(1, 1 << half_bits, 2)
    mantissa, shift, zero = reciprocal(noise)

    llrs = np.zeros(s.shape + (qm,), dtype=np.int64)
    for axis, component in enumerate((s.real, s.imag)):
        r = component.astype(np.int64)
        p = np.abs(r) * spacing
        distance = {m: q * m * m - 32 * p * m for m in magnitudes}
        nearest = np.min(np.stack([distance[m] for m in magnitudes]), axis=0)
        differences = [np.where(r < 0, -(q + 32 * p - nearest), q + 32 * p - nearest)]
        for level in range(1, half_bits):
            zeros, ones = MAGNITUDE_SETS[(qm, level)]
            best_one = np.min(np.stack([distance[m] for m in ones]), axis=0)
            best_zero = np.min(np.stack([distance[m] for m in zeros]), axis=0)
            differences.append(best_one - best_zero)
        for level, difference in enumerate(differences):
            magnitude = np.minimum(np.abs(difference) >> np.maximum(shift - 14, 0), 511)
            value = np.minimum((magnitude * mantissa + (1 << 20)) >> 21, LLR_MAX)
            value = np.where(zero, LLR_MAX, value)
            llrs[..., 2 * level + axis] = np.sign(difference) * value
    return llrs
