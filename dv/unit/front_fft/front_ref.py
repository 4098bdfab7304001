"""Bit-exact NumPy reference for the front end, written from doc/front.rst."""

import numpy as np

ANGLE_BITS = 12
ANGLES = 1 << ANGLE_BITS
TWIDDLE_FRAC = 14
OCTANT = ANGLES // 8

# ingress fft
SAMPLE_W = 16
INGRESS_FRAC = 3
INGRESS_IN_W = 17 + INGRESS_FRAC
INGRESS_MODES = "SGSGSGSGSGS"

# estimator transforms and the channel ring
TAP_W = 21
LAYER_DATA_W = 24
RING_ENTRIES = 3200


def octant_table():
    index = np.arange(OCTANT + 1)
    angle = 2.0 * np.pi * index / ANGLES
    cosine = np.floor(np.cos(angle) * (1 << TWIDDLE_FRAC) + 0.5).astype(np.int64)
    sine = np.floor(np.sin(angle) * (1 << TWIDDLE_FRAC) + 0.5).astype(np.int64)
    return cosine, sine


_COSINE, _SINE = octant_table()


def sincos(alpha):
    """C and S of angle 2 pi alpha / 4096, as integers scaled by 2^14."""
    alpha = np.asarray(alpha, dtype=np.int64) % ANGLES
    quadrant = alpha >> 10
    beta = alpha & 1023
    upper = beta > OCTANT
    index = np.where(upper, 1024 - beta, beta)
    c0 = np.where(upper, _SINE[index], _COSINE[index])
    s0 = np.where(upper, _COSINE[index], _SINE[index])
    cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c0, -s0, -c0], s0)
    sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s0, c0, -s0], -c0)
    return cosine, sine


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top - 1, top)


def round_shift(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def twiddle(re, im, exponent, points, width):
    """(re + j im) times W_points^exponent, rounded half up and saturated."""
    alpha = (np.asarray(exponent, dtype=np.int64) % points) * (ANGLES // points)
    cosine, sine = sincos(alpha)
    out_re = round_shift(re * cosine + im * sine, TWIDDLE_FRAC)
    out_im = round_shift(im * cosine - re * sine, TWIDDLE_FRAC)
    return saturate(out_re, width), saturate(out_im, width)


def halve_even(value):
    """value / 2 rounded to nearest, ties to even."""
    return (value + ((value >> 1) & 1)) >> 1


def butterfly(a, b, mode, width):
    total = a + b
    difference = a - b
    if mode == "S":
        return saturate(halve_even(total), width), saturate(halve_even(difference), width), width
    if mode == "G":
        return total, difference, width + 1
    return saturate(total, width), saturate(difference, width), width


def bitreverse(value, bits):
    value = np.asarray(value, dtype=np.int64)
    result = np.zeros_like(value)
    for bit in range(bits):
        result |= ((value >> bit) & 1) << (bits - 1 - bit)
    return result


def fft_sdf(re, im, log2_points, log2_max, in_width, modes):
    """Single-path delay feedback DIF FFT with stage delays 2^(log2_max-1) down to 1.

    Returns the output stream in position order (bin bitreverse(position)).
    Stages whose delay is not below the symbol length pass data unchanged.
    """
    re = np.asarray(re, dtype=np.int64).copy()
    im = np.asarray(im, dtype=np.int64).copy()
    points = 1 << log2_points
    position = np.arange(points)
    width = in_width
    for stage in range(log2_max):
        delay_bits = log2_max - 1 - stage
        delay = 1 << delay_bits
        pair_second = (log2_max - stage) % 2 == 1 and stage != 0
        # trivial -j ahead of a second butterfly of a pair
        if pair_second and delay_bits + 1 < log2_points:
            rotate = ((position >> (delay_bits + 1)) & 1) & ((position >> delay_bits) & 1)
            rotate = rotate.astype(bool)
            new_re = np.where(rotate, im, re)
            new_im = np.where(rotate, -re, im)
            re, im = new_re, new_im
        if delay_bits < log2_points:
            shape = (points // (2 * delay), 2, delay)
            a_re = re.reshape(shape)[:, 0, :]
            b_re = re.reshape(shape)[:, 1, :]
            a_im = im.reshape(shape)[:, 0, :]
            b_im = im.reshape(shape)[:, 1, :]
            s_re, d_re, out_width = butterfly(a_re, b_re, modes[stage], width)
            s_im, d_im, _ = butterfly(a_im, b_im, modes[stage], width)
            re = np.stack([s_re, d_re], axis=1).reshape(points)
            im = np.stack([s_im, d_im], axis=1).reshape(points)
        else:
            out_width = width + (1 if modes[stage] == "G" else 0)
        width = out_width
        # twiddle after a lone first stage and after the second of each pair but the last
        if delay_bits >= 1 and (stage == 0 or pair_second):
            if stage == 0:
                block = 2 * delay
                exponent = (position & (delay - 1)) * ((position >> delay_bits) & 1)
            else:
                block = 4 * delay
                n3 = position & (delay - 1)
                b1 = (position >> (delay_bits + 1)) & 1
                b2 = (position >> delay_bits) & 1
                exponent = n3 * (b1 + 2 * b2)
            re, im = twiddle(re, im, exponent, block, width)
    return re, im, width


def ingress_fft(samples, points):
    """FFT of one antenna's N samples (complex integers), output indexed by bin."""
    log2_points = int(points).bit_length() - 1
    re = np.real(samples).astype(np.int64) << INGRESS_FRAC
    im = np.imag(samples).astype(np.int64) << INGRESS_FRAC
    out_re, out_im, _ = fft_sdf(re, im, log2_points, 11, INGRESS_IN_W, INGRESS_MODES)
    out_re = saturate(round_shift(out_re, INGRESS_FRAC), SAMPLE_W)
    out_im = saturate(round_shift(out_im, INGRESS_FRAC), SAMPLE_W)
    spectrum = np.zeros(points, dtype=complex)
    spectrum[bitreverse(np.arange(points), log2_points)] = out_re + 1j * out_im
    return spectrum


def fft_scale(points):
    return {512: 5, 1024: 5, 2048: 6}[points]


def used_bins(k, points):
    logical = np.arange(k)
    return np.where(logical < k // 2, points - k // 2 + logical, logical - k // 2 + 1)
