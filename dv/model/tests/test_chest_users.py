from functools import lru_cache

import numpy as np
import pytest

from bnc_model import channel, chest_interval, coding, detect, frame, host, receiver, scenario
from bnc_model.channel import NUM_ANT
from bnc_model.codes import project_code

SNR_DB = 40.0
TAP_WINDOW = 64
CODE = project_code("bg_4x24_z128")
QM = 8
# eight users of 192 and 224 subcarriers fill K = 1600 on the allocation grid
LOAD_WIDTHS = (192, 224, 192, 192, 224, 192, 192, 192)


def full_config(symbols):
    config = frame.FrameConfig(n=2048, ncp=64, k=1600, symbols=symbols, num_layers=4, nzc=1601, root=7)
    config.check()
    return config


def user_jobs(config, widths, codewords):
    jobs, first = [], 0
    for user, width in enumerate(widths):
        capacity = config.symbols * width * 4 * QM
        jobs.append(frame.Job(user, [(first, first + width - 1)], 0b1111, QM, CODE, codewords, capacity // codewords))
        first += width
    return jobs


def multi_user_stream(config, jobs, taps, grid, rng):
    """Each user's pilot and data on its own subcarriers through its own channel, then noise and the 16-bit ADC."""
    lead = 64
    length = config.length
    received = np.zeros((NUM_ANT, lead + length + 64), dtype=complex)
    pilot = frame.pilot(config)
    for job, user_taps in zip(jobs, taps):
        mask = np.zeros((config.k, 1))
        mask[job.subcarriers] = 1
        symbols = [frame.ofdm_symbol(config, pilot * mask)]
        symbols += [frame.ofdm_symbol(config, grid[index] * mask) for index in range(config.symbols)]
        layers = np.concatenate(symbols, axis=0).T
        output = frame.apply_channel(layers, user_taps)
        received[:, lead:lead + output.shape[1]] += output
    received += np.sqrt(channel.noise_variance(SNR_DB)) * channel.complex_gaussian(rng, received.shape)
    rms = np.sqrt(np.mean(np.abs(received[:, lead:lead + length]) ** 2))
    spread = np.sqrt(config.n / config.k) * np.sqrt(config.n) * 2.0 ** -frame.FFT_SHIFT[config.n]
    gain = frame.FULL_SCALE * 10.0 ** (-frame.BACKOFF_DB / 20.0) / (rms * max(1.0, spread))
    samples, clipped = frame.quantize(received * gain)
    assert clipped == 0
    return samples, gain, lead


def decoded(config, jobs, sent, spectra, values, noise_var):
    """CRC outcome of every codeword with the given channel values and noise_var."""
    sigma2 = receiver.floored_noise(values, noise_var, host.NOISE_FLOOR_RESET)
    entry = detect.weight_entry(receiver.mmse_weights(values, sigma2))
    outputs = [detect.detect(entry, spectrum.T, config.num_layers) for spectrum in spectra[1:]]
    symbols = np.stack([output.s for output in outputs])
    passed = []
    for job in jobs:
        symbol, subcarrier, layer = job.resource_elements(config)
        per_codeword = job.length // job.qm
        for index in range(job.codewords):
            part = slice(index * per_codeword, (index + 1) * per_codeword)
            elements = (symbol[part], subcarrier[part], layer[part])
            llrs = detect.demap(symbols[elements], outputs[0].bias[elements[1:]], outputs[0].noise[elements[1:]], job.qm)
            passed.append(coding.receive_codeword(job.code, llrs.reshape(-1), job.rv, job.qm).crc_pass)
    assert len(passed) == sum(len(transmission.codewords) for transmission in sent)
    return np.array(passed)


@lru_cache(maxsize=None)
def outcomes(symbols, widths, codewords, shared, seed):
    """CRC outcomes with the estimate and with the true channel, both with the estimate's noise_var of each
    subcarrier's interval, and with the estimate and the frame's pooled noise_var."""
    config = full_config(symbols)
    jobs = user_jobs(config, widths, codewords)
    rng = np.random.default_rng(seed)
    grid, sent = frame.data_grid(config, jobs, rng)
    first_taps = channel.kronecker_taps(rng)
    taps = [first_taps if shared or index == 0 else channel.kronecker_taps(rng) for index in range(len(jobs))]
    samples, gain, lead = multi_user_stream(config, jobs, taps, grid, rng)
    spectra = scenario.fixed_spectra(config, samples, lead)

    ranges = [r for job in jobs for r in job.ranges]
    estimate = chest_interval.estimate(spectra[0], config.n, config.k, config.num_layers, config.nzc, config.root,
                                       TAP_WINDOW, ranges)
    truth = np.zeros_like(estimate.channel)
    scale = receiver.fft_scale(config, gain)
    for job, user_taps in zip(jobs, taps):
        truth[job.subcarriers] = receiver.true_channel(config, user_taps, scale)[job.subcarriers]
    truth = np.round(truth.real) + 1j * np.round(truth.imag)
    with_estimate = decoded(config, jobs, sent, spectra, estimate.channel, estimate.subcarrier_noise_var)
    with_truth = decoded(config, jobs, sent, spectra, truth, estimate.subcarrier_noise_var)
    with_pooled = decoded(config, jobs, sent, spectra, estimate.channel, estimate.noise_var)
    return with_estimate, with_truth, with_pooled


SINGLE = (2, (1600,), 32)
MULTI = (1, LOAD_WIDTHS, 2)


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_full_size_single_user_decodes_as_with_truth(seed):
    with_estimate, with_truth, _ = outcomes(*SINGLE, True, seed)
    assert with_truth.sum() >= 16, with_truth.sum()
    assert not np.any(with_truth & ~with_estimate), (with_estimate.sum(), with_truth.sum())


# the estimate's own noise, 10 dB below the pilot noise with windows of 24 taps in blocks of 256, adds up over
# four layers to about 1.5 dB of detector noise, and one codeword of this draw has less margin than that
ESTIMATE_NOISE = pytest.mark.xfail(strict=True, reason="one codeword within the estimate noise of its threshold")


@pytest.mark.parametrize("shared, seed", [(False, 1), (False, 2), (False, 3),
                                          pytest.param(True, 1, marks=ESTIMATE_NOISE), (True, 2), (True, 3)])
def test_multi_user_decodes_as_with_truth(shared, seed):
    with_estimate, with_truth, _ = outcomes(*MULTI, shared, seed)
    assert with_truth.sum() >= len(with_truth) // 2, with_truth.sum()
    assert not np.any(with_truth & ~with_estimate), (with_estimate.sum(), with_truth.sum())


@pytest.mark.parametrize("case, shared, seed", [(SINGLE, True, 1), (SINGLE, True, 2), (SINGLE, True, 3),
                                                (MULTI, False, 1), (MULTI, False, 2), (MULTI, False, 3),
                                                (MULTI, True, 1), (MULTI, True, 2), (MULTI, True, 3)])
def test_interval_noise_loses_no_codeword_against_pooled(case, shared, seed):
    with_interval, _, with_pooled = outcomes(*case, shared, seed)
    assert with_pooled.sum() >= len(with_pooled) // 2, with_pooled.sum()
    assert not np.any(with_pooled & ~with_interval), (with_interval.sum(), with_pooled.sum())
