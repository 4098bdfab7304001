import numpy as np
import pytest

from bnc_model import channel, frame, receiver


def single_frame(rng, n, k, layers, taps, noise, symbols=2, qm=2):
    config = frame.FrameConfig(n=n, ncp=n // 16, k=k, symbols=symbols, num_layers=layers, nzc=k + 1, root=5)
    while not frame.is_prime(config.nzc):
        config.nzc += 1
    config.check()
    bits = rng.integers(0, 2, (symbols, k, layers, qm), dtype=np.uint8)
    grid = np.zeros((symbols, k, 4), dtype=complex)
    grid[..., :layers] = frame.coding.modulate(bits.reshape(-1), qm).reshape(symbols, k, layers)
    signal = frame.FrameSignal(config, taps, grid, [])
    stream = frame.build_stream([signal], noise, rng, lead=37)
    return config, grid, stream


def test_bin_mapping():
    bins = frame.used_bins(8, 32)
    assert bins.tolist() == [28, 29, 30, 31, 1, 2, 3, 4]


def test_pilot_layers_are_cyclic_shifts():
    config = frame.FrameConfig(n=512, ncp=32, k=400, symbols=1, num_layers=4, nzc=401, root=3)
    values = frame.pilot(config)
    spectrum = np.zeros((512, 4), dtype=complex)
    spectrum[frame.used_bins(400, 512)] = values
    times = np.fft.ifft(spectrum, axis=0)
    for layer in range(4):
        assert np.allclose(np.roll(times[:, 0], layer * 128), times[:, layer])
    assert np.allclose(np.abs(values), 1.0)


def test_noiseless_demodulation_identity_channel(rng):
    taps = channel.flat_taps(np.eye(4))
    config, grid, stream = single_frame(rng, 1024, 640, 4, taps, 0.0, qm=8)
    spectra = receiver.demodulate(config, stream.float_samples, 37)
    scale = receiver.fft_scale(config, 1.0)
    assert np.allclose(spectra[0] / scale, frame.pilot(config), atol=1e-9)
    assert np.allclose(spectra[1:] / scale, grid, atol=1e-9)

    quantized = receiver.demodulate(config, stream.samples, 37) / receiver.fft_scale(config, stream.gain)
    assert receiver.error_db(quantized[1:], grid) < -60


@pytest.mark.parametrize("n, k", [(512, 128), (2048, 1600)])
def test_noiseless_demodulation_multipath(rng, n, k):
    taps = channel.kronecker_taps(rng)
    config, grid, stream = single_frame(rng, n, k, 4, taps, 0.0)
    spectra = receiver.demodulate(config, stream.float_samples, 37)
    response = receiver.true_channel(config, taps, receiver.fft_scale(config, 1.0))
    expected = np.einsum("kal,skl->ska", response, grid)
    assert np.allclose(spectra[1:], expected, atol=1e-9)


def test_single_layer_estimate_approaches_true_weights(rng):
    taps = channel.kronecker_taps(rng, layers=1)
    noise = channel.noise_variance(60.0)
    config, grid, stream = single_frame(rng, 512, 192, 1, taps, noise)
    spectra = receiver.demodulate(config, stream.float_samples, 37)
    scale = receiver.fft_scale(config, 1.0)
    truth = receiver.true_channel(config, taps, scale)
    estimate = receiver.estimate_channel(config, spectra[0], window=False)
    variance = noise * scale ** 2
    true_weights = receiver.mmse_weights(truth, variance)
    estimated_weights = receiver.mmse_weights(estimate.channel, variance)
    error = receiver.detector_error_db(estimated_weights.w[:, :1], true_weights.w[:, :1], truth[..., :1],
                                       variance, rng)
    assert error < -50


def test_windowed_estimate_separates_layers(rng):
    taps = channel.kronecker_taps(rng)
    noise = channel.noise_variance(50.0)
    config, grid, stream = single_frame(rng, 2048, 1600, 4, taps, noise)
    spectra = receiver.demodulate(config, stream.float_samples, 37)
    scale = receiver.fft_scale(config, 1.0)
    truth = receiver.true_channel(config, taps, scale)
    estimate = receiver.estimate_channel(config, spectra[0])
    assert receiver.error_db(estimate.channel, truth) < -20
    variance = noise * scale ** 2
    error = receiver.detector_error_db(receiver.mmse_weights(estimate.channel, variance).w,
                                       receiver.mmse_weights(truth, variance).w, truth, variance, rng)
    assert error < -15


def test_linear_solve_far_beyond_target(rng):
    noise = 1e-3
    worst = -np.inf
    for condition in (10.0, 100.0, 1000.0):
        matrices = np.stack([channel.conditioned_matrix(rng, condition, noise) for _ in range(64)])
        weights = receiver.mmse_weights(matrices, noise)
        assert np.allclose(channel.condition_number(weights.a), condition)

        # the same filter from the SVD, V diag(s / (s^2 + noise)) U^H
        left, singular, right = np.linalg.svd(matrices)
        gain = singular / (singular ** 2 + noise)
        independent = np.einsum("kji,kj,kaj->kia", right.conj(), gain, left.conj())
        worst = max(worst, receiver.detector_error_db(weights.w, independent, matrices, noise, rng))
    assert worst < -200


def test_effective_noise_and_cancellation(rng):
    matrix = channel.kronecker_taps(rng, delays=(0,), powers_db=(0,)).matrices[0]
    noise = 0.01
    weights = receiver.mmse_weights(matrix[None], noise)
    gains = receiver.bias(weights)
    assert np.allclose(receiver.effective_noise(weights), gains * (1 - gains))

    # with the true symbols as prior and zero variance only the noise term is left
    sent = np.array([0.7 + 0.7j, -0.7 + 0.7j, 0.7 - 0.7j, -0.7 - 0.7j])[None]
    white = np.sqrt(noise / 2) * (rng.standard_normal(4) + 1j * rng.standard_normal(4))
    received = matrix @ sent[0] + white
    output = receiver.detect(weights, received[None], sent)
    assert np.allclose(output[0], gains[0] * sent[0] + weights.w[0] @ white)
    assert np.allclose(receiver.effective_noise(weights, np.zeros((1, 4))), weights.noise_gain)


def test_floored_noise():
    # one antenna-layer value of 2^10 LSB: P = 2^20, D = 2^28 + noise_var, m = 10
    values = np.zeros((1, 4, 4))
    values[0, 0, 0] = 1024
    sigma = receiver.floored_noise(values, 256, 16)
    assert np.isclose(sigma[0], max(1.0, 16 * 2.0 ** (20 - 21)))
    sigma = receiver.floored_noise(values, 0, 16)
    assert np.isclose(sigma[0], 8.0)


def test_dead_antenna_weights_stay_finite(rng):
    taps = channel.dead_antenna(channel.kronecker_taps(rng, delays=(0,), powers_db=(0,)), 1)
    weights = receiver.mmse_weights(taps.matrices, 1e-9)
    assert np.all(np.isfinite(weights.w))
    assert np.allclose(weights.w[0][:, 1], 0)


def test_back_to_back_size_change(rng):
    first = frame.FrameConfig(n=2048, ncp=64, k=1600, symbols=1, num_layers=2, nzc=1601, root=3)
    second = frame.FrameConfig(n=512, ncp=16, k=400, symbols=2, num_layers=2, nzc=401, root=3)
    taps = channel.kronecker_taps(rng)
    frames = []
    for config in (first, second):
        grid = np.zeros((config.symbols, config.k, 4), dtype=complex)
        grid[..., :2] = np.exp(2j * np.pi * rng.random((config.symbols, config.k, 2)))
        frames.append(frame.FrameSignal(config, taps, grid, []))
    stream = frame.build_stream(frames, 0.0, rng, lead=5)
    assert stream.frame_starts == [5, 5 + first.length]
    for signal in frames:
        config = signal.config
        spectra = receiver.demodulate(config, stream.float_samples, signal.start)
        response = receiver.true_channel(config, taps, receiver.fft_scale(config, 1.0))
        expected = np.einsum("kal,skl->ska", response, signal.grid)
        # the channel tail of the first frame lands in the cyclic prefix of the second
        assert np.allclose(spectra[1:], expected, atol=1e-9)
