from dataclasses import dataclass

import numpy as np

from . import coding
from .channel import NUM_LAYERS, gram
from .frame import FFT_SHIFT, used_bins, zadoff_chu

DEFAULT_TAP_WINDOW = 64


def demodulate(config, samples, start):
    """Used-bin spectra of every symbol of a frame, shape (symbols + 1, K, antennas), pilot first."""
    bins = used_bins(config.k, config.n)
    spectra = []
    for index in range(config.symbols + 1):
        first = start + index * config.symbol_length + config.ncp
        body = np.asarray(samples[:, first:first + config.n], dtype=complex)
        spectrum = np.fft.fft(body, axis=1) * 2.0 ** -FFT_SHIFT[config.n]
        spectra.append(spectrum[:, bins].T)
    return np.stack(spectra)


def despread(config, pilot_spectrum):
    sequence = zadoff_chu(config.nzc, config.root)[np.arange(config.k) % config.nzc]
    return pilot_spectrum * sequence.conj()[:, None]


@dataclass
class Estimate:
    channel: np.ndarray
    noise: float
    taps: np.ndarray


def filled_band(config, despread_values, fill=True):
    """Despread values in inverse-transform order, DC at K/2, with DC and guard filled per class mod 4."""
    n, k = config.n, config.k
    band = np.zeros((n,) + despread_values.shape[1:], dtype=complex)
    band[:k // 2] = despread_values[:k // 2]
    band[k // 2 + 1:k + 1] = despread_values[k // 2:]
    if not fill or k < 16:
        return band

    band[k // 2] = (band[k // 2 - 4] + band[k // 2 + 4]) / 2
    for c in range(4):
        steps = (n + c - (k - (k - c) % 4)) // 4
        last = k - (k - c) % 4
        t = (np.arange(1, steps) / steps)[:, None]
        slope_end = (band[last] - band[last - 4]) * steps
        slope_start = (band[c + 4] - band[c]) * steps
        curve = ((2 * t ** 3 - 3 * t ** 2 + 1) * band[last] + (-2 * t ** 3 + 3 * t ** 2) * band[c]
                 + (t ** 3 - 2 * t ** 2 + t) * slope_end + (t ** 3 - t ** 2) * slope_start)

        # a wide guard with steep end slopes overshoots, and the hardware saturates the fill
        # to its 21-bit despread range (2^16 LSB with 4 fraction bits)
        limit = 2.0 ** 16
        band[last + 4 * np.arange(1, steps)] = (np.clip(curve.real, -limit, limit)
                                                + 1j * np.clip(curve.imag, -limit, limit))
    return band


def estimate_channel(config, pilot_spectrum, tap_window=DEFAULT_TAP_WINDOW, window=True, fill=True):
    """Least-squares estimate per used subcarrier, shape (K, antennas, 4 layers).

    With window, each layer keeps tap_window taps starting tap_window // 8 before
    l N / 4, and the noise comes from the first half of every gap after a window
    position. Without it the despread spectrum is the estimate, which separates
    nothing and suits one layer only. fill=False leaves DC and the guard at zero.
    """
    bins = used_bins(config.k, config.n)
    despread_values = despread(config, pilot_spectrum)
    antennas = pilot_spectrum.shape[1]
    channel = np.zeros((config.k, antennas, NUM_LAYERS), dtype=complex)
    if not window:
        for layer in config.layers:
            channel[:, :, layer] = despread_values * (1j ** ((layer * bins) % 4))[:, None]
        return Estimate(channel, float("nan"), None)

    # back to natural bin order, where bin b sits at position b + K/2
    spectrum = np.roll(filled_band(config, despread_values, fill), -(config.k // 2), axis=0)
    taps = np.fft.ifft(spectrum, axis=0)
    pre = tap_window // 8
    quarter = config.n // 4
    shifted = (np.arange(config.n) + pre) % config.n
    inside = (shifted % quarter < tap_window) & (shifted // quarter < config.num_layers)
    for layer in config.layers:
        kept = np.where((inside & (shifted // quarter == layer))[:, None], taps, 0)
        rotated = np.roll(kept, -layer * quarter, axis=0)
        channel[:, :, layer] = np.fft.fft(rotated, axis=0)[bins]

    # noise taps of a unit-variance bin carry K / N^2 each
    offset = shifted % quarter
    gap = (offset >= tap_window) & (offset < (quarter + tap_window) // 2)
    noise = np.mean(np.abs(taps[gap]) ** 2) * config.n ** 2 / config.k if gap.any() else 0.0
    return Estimate(channel, float(noise), taps)


def true_channel(config, taps, scale):
    """Frequency response on the used subcarriers in the receiver's FFT units."""
    bins = used_bins(config.k, config.n)
    response = taps.frequency_response(bins, config.n) * scale
    full = np.zeros(response.shape[:2] + (NUM_LAYERS,), dtype=complex)
    for layer in config.layers[:response.shape[2]]:
        full[:, :, layer] = response[:, :, layer]
    return full


def fft_scale(config, gain):
    # unitary transmit transform, receive gain, then the FFT and its 2^-S scaling
    return gain * np.sqrt(config.n) * 2.0 ** -FFT_SHIFT[config.n]


@dataclass
class Weights:
    w: np.ndarray
    g: np.ndarray
    a: np.ndarray
    noise_gain: np.ndarray


NOISE_VAR_FRAC = 8
NORM_FRAC = 21


def floored_noise(channel, noise_var, floor):
    """Per-subcarrier sigma^2 after the Gram floor, for integer channel values in FFT LSBs.

    noise_var carries NOISE_VAR_FRAC fraction bits, one value for the frame or one per
    subcarrier (the noise_var of its interval), and floor counts Q3.21 LSBs of the
    subcarrier's normalized scale.
    """
    channel = np.asarray(channel)
    noise_var = np.asarray(noise_var, dtype=np.int64)
    power = np.sum(np.abs(channel) ** 2, axis=-2).max(axis=-1)
    level = np.round(power).astype(np.int64) * (1 << NOISE_VAR_FRAC) + noise_var
    position = np.array([max(int(value).bit_length() - 1, 0) for value in level.reshape(-1)])
    exponent = np.floor((position.reshape(level.shape) - 7) / 2)
    return np.maximum(noise_var * 2.0 ** -NOISE_VAR_FRAC, floor * 2.0 ** (2 * exponent - NORM_FRAC))


def mmse_weights(channel, noise):
    """W = A^-1 H^H by a linear solve; noise is a scalar or one value per subcarrier."""
    noise = np.asarray(noise, dtype=float)
    a = gram(channel, noise[..., None, None])
    w = np.linalg.solve(a, np.swapaxes(channel.conj(), -1, -2))
    g = w @ channel
    noise_gain = noise[..., None] * np.sum(np.abs(w) ** 2, axis=-1)
    return Weights(w, g, a, noise_gain)


def effective_noise(weights, prior_variance=None):
    """sigma^2 ||w_n||^2 + sum over m != n of |g_nm|^2 v_m, per subcarrier and layer."""
    g = weights.g
    layers = g.shape[-1]
    variance = np.ones(g.shape[:-2] + (layers,)) if prior_variance is None else prior_variance
    cross = np.abs(g) ** 2 * variance[..., None, :]
    cross = cross.sum(-1) - np.abs(np.diagonal(g, axis1=-2, axis2=-1)) ** 2 * variance
    return weights.noise_gain + cross


def bias(weights):
    return np.diagonal(weights.g, axis1=-2, axis2=-1).real


def detect(weights, received, prior_symbols=None):
    """s_n = w_n y - sum over m != n of g_nm s_m, with s = W y when there is no prior."""
    output = np.einsum("...lr,...r->...l", weights.w, received)
    if prior_symbols is not None:
        g = weights.g
        diagonal = np.diagonal(g, axis1=-2, axis2=-1)
        output -= np.einsum("...lm,...m->...l", g, prior_symbols) - diagonal * prior_symbols
    return output


def detector_error_db(w_test, w_reference, channel, noise, rng, symbols=64, qm=8):
    """Weight accuracy: random unit-power QAM through H plus noise, both filters applied,
    error power against symbol power."""
    layers = channel.shape[-1]
    bits = rng.integers(0, 2, (channel.shape[0], symbols, layers * qm), dtype=np.uint8)
    sent = coding.modulate(bits.reshape(-1), qm).reshape(channel.shape[0], symbols, layers)
    noise = np.broadcast_to(np.asarray(noise, dtype=float), channel.shape[:1])
    white = (rng.standard_normal(sent.shape[:2] + (channel.shape[1],))
             + 1j * rng.standard_normal(sent.shape[:2] + (channel.shape[1],))) / np.sqrt(2)
    received = np.einsum("kal,ksl->ksa", channel, sent) + np.sqrt(noise)[:, None, None] * white
    test = np.einsum("kla,ksa->ksl", w_test, received)
    reference = np.einsum("kla,ksa->ksl", w_reference, received)
    return 10.0 * np.log10(np.mean(np.abs(test - reference) ** 2) / np.mean(np.abs(sent) ** 2))


def error_db(test, reference):
    """Power of the difference relative to the reference power, in dB."""
    test = np.asarray(test)
    reference = np.asarray(reference)
    return 10.0 * np.log10(np.sum(np.abs(test - reference) ** 2) / np.sum(np.abs(reference) ** 2))


def demap(symbols, bias_values, noise_values, qm):
    return coding.demap_maxlog(symbols, bias_values, noise_values, qm)
