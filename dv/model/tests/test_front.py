import numpy as np
import pytest

from bnc_model import channel, frame, front, receiver


def test_sine_table_values():
    assert front.COS_TABLE[0] == 16384 and front.SIN_TABLE[0] == 0
    assert front.COS_TABLE[512] == 11585 and front.SIN_TABLE[512] == 11585
    alpha = np.arange(4096)
    cosine, sine = front.cos_sin(alpha)
    assert np.all(np.abs(cosine - 16384 * np.cos(2 * np.pi * alpha / 4096)) <= 0.5)
    assert np.all(np.abs(sine - 16384 * np.sin(2 * np.pi * alpha / 4096)) <= 0.5)
    assert (cosine[1024], sine[1024]) == (0, 16384)
    assert (cosine[3072], sine[3072]) == (0, -16384)


@pytest.mark.parametrize("size", [512, 1024, 2048])
def test_impulse_and_constant(size):
    shift = frame.FFT_SHIFT[size]
    impulse = np.zeros((1, size), dtype=complex)
    impulse[0, 0] = 100 * 2 ** shift - 7j * 2 ** shift
    assert np.all(front.ingress_fft(impulse, size) == 100 - 7j)

    constant = np.full((1, size), 3 + 5j)
    spectrum = front.ingress_fft(constant, size)
    assert spectrum[0, 0] == (3 + 5j) * size / 2 ** shift
    assert not np.any(spectrum[0, 1:])


@pytest.mark.parametrize("size", [512, 1024, 2048])
def test_ingress_fft_against_exact_dft(rng, size):
    samples = rng.integers(-12000, 12000, (4, size)) + 1j * rng.integers(-12000, 12000, (4, size))
    fixed = front.ingress_fft(samples, size)
    exact = np.fft.fft(samples, axis=1) * 2.0 ** -frame.FFT_SHIFT[size]
    unsaturated = (np.abs(exact.real) < 32767) & (np.abs(exact.imag) < 32767)
    assert np.all(np.abs(fixed.real - np.round(exact.real))[unsaturated] <= 2)
    assert np.all(np.abs(fixed.imag - np.round(exact.imag))[unsaturated] <= 2)
    assert np.sqrt(np.mean(np.abs(fixed - exact) ** 2) / 2) <= 0.5


def test_ingress_fft_saturates():
    samples = np.full((1, 2048), 32767 + 32767j)
    spectrum = front.ingress_fft(samples, 2048)
    assert spectrum[0, 0] == 32767 + 32767j


def test_zadoff_chu_angles():
    for nzc, root in ((89, 5), (1601, 7), (2039, 1000)):
        alpha = front.zc_angles(3000, nzc, root)
        exact = frame.zadoff_chu(nzc, root)[np.arange(3000) % nzc]
        cosine, sine = front.cos_sin(alpha)
        approx = (cosine - 1j * sine) / 16384
        assert np.max(np.abs(approx - exact)) < 2 * np.pi / 4096


def test_window_mask():
    inside, pre = front.window_mask(512, 3, 40)
    assert pre == 5 and inside.sum() == 120
    assert inside[507] and inside[0] and inside[34] and not inside[35]
    assert inside[128 - 5] and not inside[128 - 6]
    assert not inside[384 - 5]


@pytest.mark.parametrize("n, k, layers, tap_window", [(2048, 1600, 4, 64), (512, 192, 1, 32), (1024, 600, 3, 100)])
def test_fixed_estimate_tracks_float_estimate(rng, n, k, layers, tap_window):
    nzc = k + 1
    while not frame.is_prime(nzc):
        nzc += 1
    config = frame.FrameConfig(n=n, ncp=n // 16, k=k, symbols=1, num_layers=layers, nzc=nzc, root=5)
    taps = channel.kronecker_taps(rng)
    signal = frame.FrameSignal(config, taps, np.zeros((1, k, 4), dtype=complex), [])
    stream = frame.build_stream([signal], channel.noise_variance(30), rng, lead=10)
    body = stream.samples[:, 10 + config.ncp:10 + config.ncp + n]
    pilot = front.ingress_fft(body, n)[:, frame.used_bins(k, n)]
    fixed = front.estimate(pilot, n, k, layers, nzc, 5, tap_window)
    floating = receiver.estimate_channel(config, pilot.T.astype(complex), tap_window)
    assert np.all(np.abs(fixed.channel - floating.channel) < 10)
    assert not np.any(fixed.channel[..., layers:])
    assert np.isclose(fixed.noise_var / 256, floating.noise, rtol=1e-3)
    assert np.all(fixed.channel.real == np.round(fixed.channel.real))
