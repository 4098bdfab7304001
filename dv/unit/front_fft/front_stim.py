"""Antenna streams for the front-end testbenches: OFDM frames through Kronecker channels."""

import numpy as np

import front_ref as ref

NUM_ANT = 4
NUM_LAYERS = 4
BACKOFF = 0.1


def exponential_correlation(size, rho):
    index = np.arange(size)
    return rho ** np.abs(index[:, None] - index[None, :])


def hermitian_root(matrix):
    values, vectors = np.linalg.eigh(matrix)
    return (vectors * np.sqrt(np.clip(values, 0, None))) @ vectors.conj().T


def kronecker_taps(rng, delays, powers_db, receive_rho=0.5, transmit_rho=0.3):
    """Taps [delay, antenna, layer] of Rr^(1/2) Hw Rt^(1/2), one Hw per delay."""
    receive = hermitian_root(exponential_correlation(NUM_ANT, receive_rho))
    transmit = hermitian_root(exponential_correlation(NUM_LAYERS, transmit_rho))
    powers = 10.0 ** (np.asarray(powers_db, dtype=float) / 10)
    powers /= powers.sum()
    white = (rng.standard_normal((len(delays), NUM_ANT, NUM_LAYERS)) +
             1j * rng.standard_normal((len(delays), NUM_ANT, NUM_LAYERS))) / np.sqrt(2)
    taps = receive[None] @ white @ transmit[None]
    return np.asarray(delays), taps * np.sqrt(powers)[:, None, None]


def frequency_response(delays, taps, bins, points):
    phase = np.exp(-2j * np.pi * np.outer(bins, delays) / points)
    return np.einsum("bt,tal->bal", phase, taps)


def pilot_values(cfg):
    """p_l(k) for the used bins, [layer, k]."""
    k = cfg["num_sc"]
    points = cfg["points"]
    bins = ref.used_bins(k, points)
    m = np.arange(k) % cfg["zc_length"]
    z = np.exp(-1j * np.pi * cfg["zc_root"] * m * (m + 1) / cfg["zc_length"])
    layers = np.arange(NUM_LAYERS)[:, None]
    return z[None, :] * (-1j) ** ((layers * bins[None, :]) % 4)


def frame_spectra(rng, cfg, channel):
    """Frequency-domain transmit per symbol and antenna: [symbol, antenna, k], and the channel [k, antenna, layer]."""
    k = cfg["num_sc"]
    layers = cfg["num_layers"]
    points = cfg["points"]
    bins = ref.used_bins(k, points)
    if callable(channel):
        h = channel(bins, points)
    else:
        h = frequency_response(channel[0], channel[1], bins, points)
    h[:, :, layers:] = 0
    pilot = pilot_values(cfg)
    symbols = [pilot]
    for _ in range(cfg["num_symbols"]):
        qpsk = (rng.choice([-1, 1], (NUM_LAYERS, k)) + 1j * rng.choice([-1, 1], (NUM_LAYERS, k))) / np.sqrt(2)
        symbols.append(qpsk)
    spectra = np.array([np.einsum("kal,lk->ak", h, s) for s in symbols])
    return spectra, h


def time_samples(cfg, spectra, noise_rms, rng, gain):
    """Time samples [antenna, sample] of the whole frame with cyclic prefixes, 16-bit integers."""
    points = cfg["points"]
    cp = cfg["cp_len"]
    bins = ref.used_bins(cfg["num_sc"], points)
    out = []
    for symbol in spectra:
        grid = np.zeros((NUM_ANT, points), complex)
        grid[:, bins] = symbol
        body = np.fft.ifft(grid, axis=1) * points / np.sqrt(cfg["num_sc"]) * gain
        out.append(np.concatenate([body[:, -cp:], body], axis=1))
    samples = np.concatenate(out, axis=1)
    samples += noise_rms * (rng.standard_normal(samples.shape) + 1j * rng.standard_normal(samples.shape)) / np.sqrt(2)
    re = np.clip(np.round(samples.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(samples.imag), -32768, 32767).astype(np.int64)
    return re + 1j * im


def symbol_bodies(cfg, samples):
    """The N stored samples of each symbol and antenna: [symbol, antenna, n]."""
    points = cfg["points"]
    cp = cfg["cp_len"]
    length = points + cp
    count = samples.shape[1] // length
    return np.array([samples[:, s * length + cp:(s + 1) * length] for s in range(count)])


def pack(value):
    return ((int(np.imag(value)) & 0xFFFF) << 16) | (int(np.real(value)) & 0xFFFF)
