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

# channel estimator
DESPREAD_FRAC = 4
TAP_W = 21
LAYER_DATA_W = 24
RING_ENTRIES = 3200
NOISE_FRAC = 8
NOISE_MAX = (1 << 32) - 1
SLOPE_FRAC = 20
EXTEND_MIN_SC = 16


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


def zc_alpha(nzc, root, k):
    """Angle index of z(k mod Nzc), rounded to 1/4096 of a turn."""
    m = np.arange(k, dtype=np.int64) % nzc
    phase = (root * (m * (m + 1) // 2)) % nzc
    return ((ANGLES * phase + nzc // 2) // nzc) % ANGLES


def noise_limit(points, tap_window):
    """Noise taps lie below this offset in each quarter, clear of the next window's leading edge."""
    return (points // 4 + tap_window) >> 1


def window_start(tap_window):
    return tap_window >> 3


def despread(spectrum, nzc, root):
    """Y(k) conj(z(k)) with DESPREAD_FRAC fraction bits, for one antenna's K values."""
    k = len(spectrum)
    cosine, sine = sincos(zc_alpha(nzc, root, k))
    y_re = np.real(spectrum).astype(np.int64)
    y_im = np.imag(spectrum).astype(np.int64)
    shift = TWIDDLE_FRAC - DESPREAD_FRAC
    d_re = saturate(round_shift(y_re * cosine - y_im * sine, shift), TAP_W)
    d_im = saturate(round_shift(y_im * cosine + y_re * sine, shift), TAP_W)
    return d_re, d_im


def slope_steps(points, k):
    """Guard steps S_c of the four residue classes c = m mod 4."""
    low = k - ((k - np.arange(4)) % 4)
    return (points + np.arange(4) - low) // 4, low


def extend(u, points, k):
    """Fill DC and the guard of one component of the ifft input in place, a Hermite curve per residue class."""
    half = k // 2
    u[half] = (u[half - 4] + u[half + 4] + 1) >> 1
    steps, low = slope_steps(points, k)
    one = 1 << SLOPE_FRAC
    rounding = 1 << (SLOPE_FRAC - 1)
    for c in range(4):
        reciprocal = one // int(steps[c])
        start = int(u[low[c]])
        end = int(u[c])
        start_slope = (start - int(u[low[c] - 4])) * int(steps[c])
        end_slope = (int(u[c + 4]) - end) * int(steps[c])
        for step in range(1, int(steps[c])):
            t = step * reciprocal
            t2 = (t * t + rounding) >> SLOPE_FRAC
            t3 = (t2 * t + rounding) >> SLOPE_FRAC
            h01 = 3 * t2 - 2 * t3
            h10 = t - 2 * t2 + t3
            h11 = t3 - t2
            total = h01 * (end - start) + h10 * start_slope + h11 * end_slope
            u[low[c] + 4 * step] = saturate(start + ((total + rounding) >> SLOPE_FRAC), TAP_W)


def chest_antenna(spectrum, points, k, nzc, root, layers, tap_window):
    """Estimate of one antenna: (h[layer, k] complex int, noise energy, noise taps)."""
    log2_points = int(points).bit_length() - 1
    d_re, d_im = despread(spectrum, nzc, root)
    # ifft input: negative half, dc, positive half, guard
    u_re = np.zeros(points, dtype=np.int64)
    u_im = np.zeros(points, dtype=np.int64)
    position = np.concatenate([np.arange(k // 2), np.arange(k // 2 + 1, k + 1)])
    u_re[position] = d_re
    u_im[position] = d_im
    if k >= EXTEND_MIN_SC:
        extend(u_re, points, k)
        extend(u_im, points, k)
    # inverse transform as a forward one on swapped parts
    t_im, t_re, _ = fft_sdf(u_im, u_re, log2_points, 11, TAP_W, "S" * 11)
    taps_re = np.zeros(points, dtype=np.int64)
    taps_im = np.zeros(points, dtype=np.int64)
    tap_index = bitreverse(np.arange(points), log2_points)
    taps_re[tap_index] = t_re
    taps_im[tap_index] = t_im
    # windows and noise
    quarter = points // 4
    pre = window_start(tap_window)
    relative = (np.arange(points) + pre) % points
    layer_of = relative // quarter
    offset = relative % quarter
    in_window = (layer_of < layers) & (offset < tap_window)
    is_noise = (offset >= tap_window) & (offset < noise_limit(points, tap_window))
    noise = int(np.sum(taps_re[is_noise] ** 2 + taps_im[is_noise] ** 2))
    noise_taps = int(np.count_nonzero(is_noise))
    estimate = np.zeros((4, k), dtype=complex)
    q = np.arange(quarter)
    block = np.repeat(np.arange(4), quarter)
    q4 = np.tile(q, 4)
    log2_quarter = log2_points - 2
    # m for the output position: block c, in-block position r
    out_m = np.repeat(np.arange(4), quarter) + 4 * np.tile(bitreverse(q, log2_quarter), 4)
    for layer in range(4):
        v_re = np.zeros(quarter, dtype=np.int64)
        v_im = np.zeros(quarter, dtype=np.int64)
        if layer < layers:
            start = (layer * quarter - pre) % points
            window_taps = (start + np.arange(tap_window)) % points
            v_re[:tap_window] = taps_re[window_taps]
            v_im[:tap_window] = taps_im[window_taps]
        r_re, r_im = twiddle(v_re[q4], v_im[q4], q4 * block, points, LAYER_DATA_W)
        o_re = np.zeros(points, dtype=np.int64)
        o_im = np.zeros(points, dtype=np.int64)
        for c in range(4):
            sl = slice(c * quarter, (c + 1) * quarter)
            b_re, b_im, _ = fft_sdf(r_re[sl], r_im[sl], log2_quarter, 9, LAYER_DATA_W, "T" * 9)
            o_re[sl] = b_re
            o_im[sl] = b_im
        # ramp e^{+j 2 pi m pre / N} is W_N^(-m pre), then (-j)^(l K/2)
        cosine, sine = sincos((-out_m * pre % points) * (ANGLES // points))
        p_re = o_re * cosine + o_im * sine
        p_im = o_im * cosine - o_re * sine
        turn = (layer * (k // 2)) % 4
        for _ in range(turn):
            p_re, p_im = p_im, -p_re
        shift = TWIDDLE_FRAC + DESPREAD_FRAC
        h_re = saturate(round_shift(p_re, shift), 16)
        h_im = saturate(round_shift(p_im, shift), 16)
        used = (out_m != k // 2) & (out_m <= k)
        logical = np.where(out_m < k // 2, out_m, out_m - 1)
        estimate[layer, logical[used]] = h_re[used] + 1j * h_im[used]
    return estimate, noise, noise_taps


def noise_var(noise_total, noise_taps, points, k):
    """Per-antenna noise variance in FFT-output LSB^2 with NOISE_FRAC fraction bits."""
    if noise_taps == 0:
        return 0
    log2_points = int(points).bit_length() - 1
    value = (noise_total << (2 * log2_points)) // (4 * noise_taps * k)
    return min(value, NOISE_MAX)
