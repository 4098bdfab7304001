from dataclasses import dataclass

import numpy as np

from .channel import NUM_LAYERS

STAGES = 11
ANGLES = 4096
TWIDDLE_FRAC = 14

INGRESS_MODES = "SGSGSGSGSGS"
INGRESS_WIDTHS = (20, 21, 21, 22, 22, 23, 23, 24, 24, 25, 25)
DESPREAD_WIDTH = 21
LAYER_WIDTH = 24


def saturate(values, width):
    return np.clip(values, -(1 << width - 1), (1 << width - 1) - 1)


def sine_table():
    index = np.arange(513)
    cosine = np.floor(2 ** TWIDDLE_FRAC * np.cos(2 * np.pi * index / ANGLES) + 0.5).astype(np.int64)
    sine = np.floor(2 ** TWIDDLE_FRAC * np.sin(2 * np.pi * index / ANGLES) + 0.5).astype(np.int64)
    return cosine, sine


COS_TABLE, SIN_TABLE = sine_table()


def cos_sin(alpha):
    alpha = np.asarray(alpha, dtype=np.int64) % ANGLES
    quadrant = alpha >> 10
    beta = alpha % 1024
    low = beta <= 512
    mirrored = np.where(low, 0, 1024 - beta)
    c0 = np.where(low, COS_TABLE[np.where(low, beta, 0)], SIN_TABLE[mirrored])
    s0 = np.where(low, SIN_TABLE[np.where(low, beta, 0)], COS_TABLE[mirrored])
    cosine = np.choose(quadrant, [c0, -s0, -c0, s0])
    sine = np.choose(quadrant, [s0, c0, -s0, -c0])
    return cosine, sine


def twiddle(re, im, alpha, width):
    cosine, sine = cos_sin(alpha)
    half = 1 << TWIDDLE_FRAC - 1
    new_re = (re * cosine + im * sine + half) >> TWIDDLE_FRAC
    new_im = (im * cosine - re * sine + half) >> TWIDDLE_FRAC
    return saturate(new_re, width), saturate(new_im, width)


def bit(values, index):
    return (values >> index) & 1


def bitreverse(values, bits):
    values = np.asarray(values)
    result = np.zeros_like(values)
    for index in range(bits):
        result |= ((values >> index) & 1) << (bits - 1 - index)
    return result


def _butterfly(values, distance, mode, width):
    shape = values.shape
    blocks = values.reshape(shape[:-1] + (-1, 2, distance))
    first = blocks[..., 0, :]
    second = blocks[..., 1, :]
    out = np.stack([first + second, first - second], axis=-2)
    if mode == "S":
        out = saturate((out + bit(out, 1)) >> 1, width)
    elif mode == "T":
        out = saturate(out, width)
    return out.reshape(shape)


def sdf_fft(re, im, size, modes, widths):
    """Radix-2^2 single-path delay feedback FFT, positions in and out, bin bitreverse(p) out."""
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    position = np.arange(size)
    for stage in range(STAGES):
        log = STAGES - 1 - stage
        distance = 1 << log
        if distance >= size:
            continue
        width = widths[stage]
        if stage > 0 and stage % 2 == 0:
            rotate = (bit(position, log + 1) & bit(position, log)).astype(bool)
            re, im = np.where(rotate, im, re), np.where(rotate, -re, im)
        re = _butterfly(re, distance, modes[stage], width)
        im = _butterfly(im, distance, modes[stage], width)
        if stage == 0:
            selected = bit(position, 10).astype(bool)
            alpha = np.where(selected, (position % 1024) * (ANGLES // 2048), 0)
            new_re, new_im = twiddle(re, im, alpha, width)
            re, im = np.where(selected, new_re, re), np.where(selected, new_im, im)
        elif stage % 2 == 0 and distance >= 4:
            exponent = (position % distance) * (bit(position, log + 1) + 2 * bit(position, log))
            re, im = twiddle(re, im, exponent * (ANGLES // (4 * distance)), width)
    return re, im


def natural_order(values, size):
    # output position p holds bin bitreverse(p)
    order = bitreverse(np.arange(size), int(np.log2(size)))
    result = np.empty_like(values)
    result[..., order] = values
    return result


def ingress_fft(samples, size):
    """Bit-exact ingress FFT of complex integer samples (..., N), bins in natural order."""
    samples = np.asarray(samples)
    re = samples.real.astype(np.int64) << 3
    im = samples.imag.astype(np.int64) << 3
    re, im = sdf_fft(re, im, size, INGRESS_MODES, INGRESS_WIDTHS)
    re = saturate((re + 4) >> 3, 16)
    im = saturate((im + 4) >> 3, 16)
    return natural_order(re + 1j * im, size)


def fixed_inverse(re, im, size):
    """Estimator IFFT: re and im swapped around the forward FFT, mode S and 21 bits at every stage."""
    widths = (DESPREAD_WIDTH,) * STAGES
    swapped_re, swapped_im = sdf_fft(im, re, size, "S" * STAGES, widths)
    return natural_order(swapped_im, size), natural_order(swapped_re, size)


def zc_angles(k, nzc, root):
    m = np.arange(k, dtype=np.int64) % nzc
    phi = (root * (m * (m + 1) // 2)) % nzc
    return ((ANGLES * phi + nzc // 2) // nzc) % ANGLES


def despread(pilot_re, pilot_im, nzc, root):
    """D = Y conj(z) with 4 fraction bits, for pilot spectra (..., K) in k order."""
    cosine, sine = cos_sin(zc_angles(pilot_re.shape[-1], nzc, root))
    half = 1 << 9
    d_re = (pilot_re * cosine - pilot_im * sine + half) >> 10
    d_im = (pilot_im * cosine + pilot_re * sine + half) >> 10
    return saturate(d_re, DESPREAD_WIDTH), saturate(d_im, DESPREAD_WIDTH)


def window_mask(size, layers, tap_window):
    pre = tap_window // 8
    shifted = (np.arange(size) + pre) % size
    owner = shifted // (size // 4)
    inside = (shifted % (size // 4) < tap_window) & (owner < layers)
    return inside, pre


def noise_mask(size, tap_window):
    # first half of the gap after every window position, in all four quarters
    quarter = size // 4
    offset = (np.arange(size) + tap_window // 8) % size % quarter
    return (offset >= tap_window) & (offset < (quarter + tap_window) // 2)


FILL_MIN_K = 16
FILL_FRAC = 20
FILL_STEP_BITS = 21


def guard_steps(size, k):
    """Steps S_c from the last used position of class c to its first one, a full period on."""
    return [size // 4 - k // 4 + (0 if c <= k % 4 else 1) for c in range(4)]


def band_input(d_re, d_im, size, k):
    """Inverse transform input u(m): the used band rotated down by N - K/2, DC and guard filled."""
    shape = d_re.shape[:-1] + (size,)
    u_re = np.zeros(shape, dtype=np.int64)
    u_im = np.zeros(shape, dtype=np.int64)
    half = k // 2
    u_re[..., :half] = d_re[..., :half]
    u_im[..., :half] = d_im[..., :half]
    u_re[..., half + 1:k + 1] = d_re[..., half:]
    u_im[..., half + 1:k + 1] = d_im[..., half:]
    if k < FILL_MIN_K:
        return u_re, u_im

    for u in (u_re, u_im):
        u[..., half] = (u[..., half - 4] + u[..., half + 4] + 1) >> 1

        for c, steps in enumerate(guard_steps(size, k)):
            last = k - (k - c) % 4
            ratio = (1 << FILL_FRAC) // steps
            p0 = u[..., last, None]
            p1 = u[..., c, None]
            m0 = (p0 - u[..., last - 4, None]) * steps
            m1 = (u[..., c + 4, None] - p1) * steps

            t = np.arange(1, steps, dtype=np.int64) * ratio
            round_half = 1 << FILL_FRAC - 1
            t2 = (t * t + round_half) >> FILL_FRAC
            t3 = (t2 * t + round_half) >> FILL_FRAC
            h01 = 3 * t2 - 2 * t3
            h10 = t - 2 * t2 + t3
            h11 = t3 - t2
            curve = (h01 * (p1 - p0) + h10 * m0 + h11 * m1 + round_half) >> FILL_FRAC
            u[..., last + 4 * np.arange(1, steps)] = saturate(p0 + curve, DESPREAD_WIDTH)
    return u_re, u_im


@dataclass
class FixedEstimate:
    channel: np.ndarray
    noise_var: int
    taps: np.ndarray


def estimate(pilot, n, k, layers, nzc, root, tap_window):
    """Bit-exact channel estimate from integer pilot spectra (antennas, K) in k order.

    Returns integer channel values (K, antennas, 4 layers), unused layers zero, and
    noise_var with 8 fraction bits.
    """
    pilot = np.asarray(pilot)
    antennas = pilot.shape[0]
    d_re, d_im = despread(pilot.real.astype(np.int64), pilot.imag.astype(np.int64), nzc, root)

    u_re, u_im = band_input(d_re, d_im, n, k)
    t_re, t_im = fixed_inverse(u_re, u_im, n)

    _, pre = window_mask(n, layers, tap_window)
    noise = noise_mask(n, tap_window)
    noise_taps = 4 * (max(n // 4 - tap_window, 0) // 2)
    noise_var = 0
    if noise_taps:
        energy = int(np.sum(t_re[:, noise] ** 2 + t_im[:, noise] ** 2))
        noise_var = min(n * n * energy // (4 * noise_taps * k), (1 << 32) - 1)

    quarter = n // 4
    channel = np.zeros((k, antennas, NUM_LAYERS), dtype=complex)
    q = np.arange(quarter)
    m = np.arange(n)
    position = np.concatenate([np.arange(k // 2), np.arange(k // 2 + 1, k + 1)])
    for layer in range(layers):
        source = (layer * quarter - pre + q) % n
        keep = q < tap_window
        v_re = np.where(keep, t_re[:, source], 0)
        v_im = np.where(keep, t_im[:, source], 0)
        spectrum_re = np.zeros((antennas, n), dtype=np.int64)
        spectrum_im = np.zeros((antennas, n), dtype=np.int64)
        for block in range(4):
            x_re, x_im = twiddle(v_re, v_im, q * block * (ANGLES // n), LAYER_WIDTH)
            widths = (LAYER_WIDTH,) * STAGES
            y_re, y_im = sdf_fft(x_re, x_im, quarter, "T" * STAGES, widths)
            bins = block + 4 * bitreverse(np.arange(quarter), int(np.log2(quarter)))
            spectrum_re[:, bins] = y_re
            spectrum_im[:, bins] = y_im

        # un-shift the window start and undo the band rotation, then round once
        cosine, sine = cos_sin((-m * pre) * (ANGLES // n))
        product_re = spectrum_re * cosine + spectrum_im * sine
        product_im = spectrum_im * cosine - spectrum_re * sine
        for _ in range((layer * k // 2) % 4):
            product_re, product_im = product_im, -product_re
        half = 1 << 17
        h_re = saturate((product_re + half) >> 18, 16)
        h_im = saturate((product_im + half) >> 18, 16)
        channel[:, :, layer] = (h_re + 1j * h_im)[:, position].T
    return FixedEstimate(channel, int(noise_var), t_re + 1j * t_im)
