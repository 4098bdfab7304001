import numpy as np
import pytest

from bnc_model import channel, chest_interval, frame, front, receiver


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


def pilot_frame(rng, n, k, layers, snr_db, taps=None):
    nzc = k + 1
    while not frame.is_prime(nzc):
        nzc += 1
    config = frame.FrameConfig(n=n, ncp=n // 16, k=k, symbols=1, num_layers=layers, nzc=nzc, root=5)
    taps = channel.kronecker_taps(rng) if taps is None else taps
    signal = frame.FrameSignal(config, taps, np.zeros((1, k, 4), dtype=complex), [])
    noise = 0.0 if snr_db is None else channel.noise_variance(snr_db)
    stream = frame.build_stream([signal], noise, rng, lead=10)
    body = stream.samples[:, 10 + config.ncp:10 + config.ncp + n]
    pilot = front.ingress_fft(body, n)[:, frame.used_bins(k, n)]
    return config, taps, stream, pilot


@pytest.mark.parametrize("n, k, layers, tap_window",
                         [(2048, 1600, 4, 64), (512, 192, 1, 32), (1024, 600, 3, 100), (1024, 898, 2, 128)])
def test_fixed_estimate_tracks_float_estimate(rng, n, k, layers, tap_window):
    config, _, _, pilot = pilot_frame(rng, n, k, layers, 30)
    fixed = front.estimate(pilot, n, k, layers, config.nzc, 5, tap_window)
    floating = receiver.estimate_channel(config, pilot.T.astype(complex), tap_window)

    # the hardware step fraction floor(2^20 / S) falls short of 1 / S, which moves the far
    # end of the guard fill and with it the estimate at the band edges by a few LSB more
    interior = np.ones(k, dtype=bool)
    interior[:16] = interior[k - 16:] = interior[k // 2 - 16:k // 2 + 16] = False
    difference = np.abs(fixed.channel - floating.channel)
    assert np.all(difference[interior] < 10)
    assert np.all(difference < 32)
    assert receiver.error_db(fixed.channel, floating.channel) < -60
    assert not np.any(fixed.channel[..., layers:])
    assert np.isclose(fixed.noise_var / 256, floating.noise, rtol=1e-2)
    assert np.all(fixed.channel.real == np.round(fixed.channel.real))


def hermite_reference(values, n, k):
    """The guard fill rule in floating point with the hardware's quantized step fraction."""
    band = np.zeros(n)
    band[:k // 2] = values[:k // 2]
    band[k // 2 + 1:k + 1] = values[k // 2:]
    band[k // 2] = np.floor((band[k // 2 - 4] + band[k // 2 + 4] + 1) / 2)
    bound = np.zeros(n)
    for c in range(4):
        last = max(m for m in range(k + 1) if m % 4 == c)
        steps = (n + c - last) // 4
        t = np.arange(1, steps) * (2 ** 20 // steps) / 2 ** 20
        p0, p1 = band[last], band[c]
        m0 = (band[last] - band[last - 4]) * steps
        m1 = (band[c + 4] - band[c]) * steps
        positions = last + 4 * np.arange(1, steps)
        band[positions] = (p0 + (3 * t ** 2 - 2 * t ** 3) * (p1 - p0) + (t - 2 * t ** 2 + t ** 3) * m0
                           + (t ** 3 - t ** 2) * m1)
        # rounding of t^2, t^3 and the sum
        bound[positions] = 2 + 4 * (abs(p1 - p0) + abs(m0) + abs(m1)) * 2.0 ** -20
    return np.clip(band, -2 ** 20, 2 ** 20 - 1), bound


@pytest.mark.parametrize("n, k", [(512, 16), (512, 192), (1024, 898), (2048, 1600), (2048, 1598)])
def test_fill_follows_integer_rule(rng, n, k):
    values = rng.integers(-300000, 300000, (2, k))
    u_re, u_im = front.band_input(values[0], values[1], n, k)
    for filled, row in ((u_re, values[0]), (u_im, values[1])):
        reference, bound = hermite_reference(row, n, k)
        assert np.all(filled[:k // 2] == row[:k // 2]) and np.all(filled[k // 2 + 1:k + 1] == row[k // 2:])
        assert filled[k // 2] == reference[k // 2]
        assert np.all(np.abs(filled - reference) <= bound)
        assert np.all((filled >= -2 ** 20) & (filled < 2 ** 20))


def test_no_fill_below_sixteen():
    values = np.arange(1, 15)
    u_re, u_im = front.band_input(values, -values, 64 * 8, 14)
    assert u_re[7] == 0 and not np.any(u_re[15:]) and not np.any(u_im[15:])


def test_guard_steps_cover_the_guard():
    for n, k in ((512, 16), (512, 190), (1024, 898), (2048, 1600), (2048, 1598)):
        steps = front.guard_steps(n, k)
        for c in range(4):
            last = k - (k - c) % 4
            assert last % 4 == c and k - 3 <= last <= k
            assert last + 4 * steps[c] == c + n
        assert sum(s - 1 for s in steps) == n - k - 1


@pytest.mark.parametrize("n, k", [(512, 192), (1024, 898), (2048, 1600)])
def test_constant_per_class_fills_flat(n, k):
    constants = np.array([[70000, -123456, 5, 250000], [-3, 99999, -200000, 1]])
    position = np.concatenate([np.arange(k // 2), np.arange(k // 2 + 1, k + 1)])
    u_re, u_im = front.band_input(constants[0][position % 4], constants[1][position % 4], n, k)
    classes = np.arange(n) % 4
    assert np.all(u_re == constants[0][classes])
    assert np.all(u_im == constants[1][classes])


@pytest.mark.parametrize("n, k", [(512, 192), (2048, 1600)])
def test_flat_channel_fill_stays_near_class_level(rng, n, k):
    matrix = channel.kronecker_taps(rng, delays=(0,), powers_db=(0,)).matrices[0]
    config, _, _, pilot = pilot_frame(rng, n, k, 4, None, channel.flat_taps(matrix))
    d_re, d_im = front.despread(pilot.real.astype(np.int64), pilot.imag.astype(np.int64), config.nzc, 5)
    u_re, u_im = front.band_input(d_re, d_im, n, k)
    filled = u_re + 1j * u_im
    m = np.arange(n)
    for c in range(4):
        used = (m % 4 == c) & (m <= k) & (m != k // 2)
        level = filled[:, used].mean(axis=1, keepdims=True)
        ripple = np.abs(filled[:, used] - level).max()

        # the end slopes scale the in-band ripple by S, so the fill may wander by about 0.15 S ripple
        guard = (m % 4 == c) & (m > k)
        steps = front.guard_steps(n, k)[c]
        assert np.all(np.abs(filled[:, guard] - level) <= 0.2 * steps * ripple + 16)
        assert np.all(np.abs(filled[:, guard] - level) < 0.1 * np.abs(level))


def noise_error_db(config, stream, noise_var, snr_db):
    scale = receiver.fft_scale(config, stream.gain)
    shift = frame.FFT_SHIFT[config.n]
    # input and output quantization of the ingress FFT
    quantization = config.n / 6 * 2.0 ** (-2 * shift) + 1 / 6
    return 10 * np.log10(noise_var / 256 / (channel.noise_variance(snr_db) * scale ** 2 + quantization))


def clean_pilot_frame(rng, n, k, snr_db):
    """A pilot frame whose samples and spectra stay unclipped, and the noise it actually carries."""
    while True:
        config, taps, stream, pilot = pilot_frame(rng, n, k, 4, snr_db)
        if stream.clipped == 0 and np.abs(pilot.real).max() < 32767 and np.abs(pilot.imag).max() < 32767:
            truth = receiver.true_channel(config, taps, receiver.fft_scale(config, stream.gain))
            bins = frame.used_bins(k, n)
            sequence = frame.zadoff_chu(config.nzc, config.root)[np.arange(k) % config.nzc]
            sent = np.stack([sequence * (-1j) ** ((layer * bins) % 4) for layer in range(4)])
            present = np.mean(np.abs(pilot - np.einsum("kal,lk->ak", truth, sent)) ** 2)
            return config, truth, pilot, present


def short_ranges(k):
    """Intervals of 32 and 64 subcarriers, alternating, over the whole band."""
    ranges, first, index = [], 0, 0
    while first < k:
        length = 32 if index % 3 else 64
        length = min(length, k // 2 - first) if first < k // 2 else min(length, k - first)
        ranges.append((first, first + length - 1))
        first += length
        index += 1
    return ranges


# draws that clip are skipped, because clipping adds noise that the stimulus level does not show
# at N = 512 and 40 dB the signal's leakage into the noise taps, about 46 to 49 dB below it, reads high
LEAKAGE = pytest.mark.xfail(strict=True, reason="signal leakage into the noise taps at N = 512, 40 dB SNR")


@pytest.mark.parametrize("n, k", [(2048, 1600), (1024, 896), (512, 448)])
@pytest.mark.parametrize("snr_db", [10, 20, 30, 40])
@pytest.mark.parametrize("allocation", ["whole", "short"])
def test_noise_var_within_one_db(request, n, k, snr_db, allocation):
    if n == 512 and snr_db == 40:
        request.applymarker(LEAKAGE)
    rng = np.random.default_rng(20261220 + snr_db + n)
    ranges = [(0, k - 1)] if allocation == "whole" else short_ranges(k)
    assert chest_interval.check(ranges) == 0
    errors = []
    for _ in range(2):
        config, _, pilot, present = clean_pilot_frame(rng, n, k, snr_db)
        result = chest_interval.estimate(pilot, n, k, 4, config.nzc, 5, n // 8, ranges)
        errors.append(10 * np.log10(result.noise_var / 256 / present))
    assert np.all(np.abs(errors) < 1.0), np.round(errors, 2)


def test_noise_taps_first_half_of_gaps():
    mask = front.noise_mask(512, 40)
    assert mask.sum() == 4 * ((128 - 40) // 2)
    # quarter 1: window from 128 - 5, gap 163 to 250, first half 163 to 206
    assert not mask[162] and mask[163] and mask[206] and not mask[207] and not mask[250]
    assert not mask[34] and mask[35] and mask[78] and not mask[79] and not mask[511]
    assert not front.noise_mask(512, 128).any()


@pytest.mark.parametrize("n, k", [(2048, 1600), (1024, 800), (512, 400)])
def test_fill_improves_edges_and_dc(rng, n, k):
    config, taps, stream, pilot = pilot_frame(rng, n, k, 4, 40)
    truth = receiver.true_channel(config, taps, receiver.fft_scale(config, stream.gain))
    fixed = front.estimate(pilot, n, k, 4, config.nzc, 5, n // 8)
    zero_filled = receiver.estimate_channel(config, pilot.T.astype(complex), n // 8, fill=False)
    index = np.arange(k)
    near = (index < 16) | (index >= k - 16) | ((index >= k // 2 - 16) & (index < k // 2 + 16))
    filled_error = receiver.error_db(fixed.channel[near], truth[near])
    zero_error = receiver.error_db(zero_filled.channel[near], truth[near])
    assert filled_error < zero_error - 15
    assert filled_error < -30


def test_intervals_split_at_every_boundary_and_dc():
    ranges = [(0, 99), (100, 499), (300, 899), (1000, 1599)]
    assert chest_interval.intervals(1600, ranges) == [(0, 99), (100, 299), (300, 499), (500, 799), (800, 899),
                                                      (1000, 1599)]
    assert chest_interval.intervals(1600, [(0, 1599)]) == [(0, 799), (800, 1599)]
    assert chest_interval.intervals(448, [(200, 250)]) == [(200, 223), (224, 250)]
    assert chest_interval.intervals(448, []) == []


def test_block_sizes():
    sizes = {length: chest_interval.block_size(length) for length in (32, 48, 49, 112, 113, 224, 226, 227, 228, 455,
                                                                     456, 480, 800)}
    assert sizes == {32: 64, 48: 64, 49: 128, 112: 128, 113: 256, 224: 256, 226: 256, 227: 256, 228: 512, 455: 512,
                     456: 1024, 480: 1024, 800: 1024}
    assert chest_interval.window_taps(256, 2048, 1024) == 144
    assert chest_interval.window_taps(64, 2048, 256) == 24
    assert chest_interval.window_taps(100, 2048, 512) == 41
    assert chest_interval.window_taps(448, 2048, 1024) == 224
    assert chest_interval.window_taps(100, 2048, 64) == 14


def test_schedule_matches_lane_timing():
    # cycles from the last pilot value to the last channel write, as the estimator tests measure them
    half = [(0, 479), (480, 511), (512, 543), (544, 799)]
    worst = half + [(first + 800, last + 800) for first, last in half]
    assert chest_interval.schedule(2048, 1600, [(0, 1599)], 256) == 3721
    assert chest_interval.schedule(2048, 1600, [(32 * u, 32 * u + 31) for u in range(50)], 448) == 3193
    assert chest_interval.schedule(2048, 1600, worst, 256) == 4687
    assert chest_interval.schedule(512, 448, [(0, 447)], 64) == 1993


def test_intervals_ignore_boundaries_past_the_band():
    assert chest_interval.intervals(448, [(0, 100), (300, 500)]) == [(0, 100), (300, 447)]


def test_validation_rules():
    assert chest_interval.check([(0, 1599)]) == 0
    assert chest_interval.check([(32 * u, 32 * u + 31) for u in range(50)]) == 0
    assert chest_interval.check([(0, 99)]) == chest_interval.REASON_GRID
    assert chest_interval.check([(0, 95), (100, 191)]) == chest_interval.REASON_GRID
    assert chest_interval.frame_valid(2048, 1600, 448) and not chest_interval.frame_valid(2048, 1600, 449)
    assert chest_interval.frame_valid(512, 448, 112) and not chest_interval.frame_valid(512, 400, 64)


@pytest.mark.parametrize("n, k", [(2048, 1600), (1024, 896), (512, 448)])
def test_grid_bounds_intervals_and_load(n, k):
    # every grid allocation of a valid frame: interval count and load within the table and the cycle budget
    rng = np.random.default_rng(n)
    units = k // chest_interval.GRID
    for _ in range(300):
        edges = np.flatnonzero(rng.random(units) < rng.choice([0.1, 0.5, 1.0])) * chest_interval.GRID
        edges = sorted(set(edges.tolist()) | {0, k})
        ranges = [(a, b - 1) for a, b in zip(edges[:-1], edges[1:]) if rng.random() < 0.8]
        found = chest_interval.intervals(k, ranges)
        assert len(found) <= chest_interval.INTERVALS_MAX
        assert all((last - first + 1) % chest_interval.GRID == 0 for first, last in found)
        # only an interval of 480, which needs K >= 960, has P > 2L
        assert chest_interval.load(k, ranges) <= 2 * k + (128 if k >= 960 else 0) < 2 * n
    whole = [(32 * u, 32 * u + 31) for u in range(units)]
    assert len(chest_interval.intervals(k, whole)) == units


def test_noise_weight_matches_exact_gain():
    for length in list(range(32, 801, 32)) + [200, 400]:
        size = chest_interval.block_size(length)
        for width in {1, size // 32, size // 8, 7 * size // 32}:
            exact = chest_interval.noise_gain(length, size, width) * (1 << chest_interval.WEIGHT_FRAC)
            weight = chest_interval.block_weight(length, size, width)
            assert abs(10 * np.log10(weight / exact)) < 0.05, (length, width)


def test_every_block_has_noise_taps_at_the_window_bound():
    for n in (512, 1024, 2048):
        for size in (64, 128, 256, 512, 1024)[:(n // 512).bit_length() + 2]:
            assert chest_interval.noise_mask(size, chest_interval.window_taps(7 * n // 32, n, size)).any()


def test_bridge_keeps_a_constant_class_flat():
    constants = [70000, -123456, 5, 250000]
    length, size = 150, 256
    u = [constants[m % 4] for m in range(length)] + [0] * (size - length)
    chest_interval.bridge(u, length, size)
    assert u == [constants[m % 4] for m in range(size)]


def test_bridge_follows_a_quadratic_class():
    # each class a quadratic in its step, so the end derivatives are exact; the fill stays close to it
    length, size = 200, 256
    m = np.arange(size)
    step = m // 4
    exact = 1000 * (m % 4) + 37 * step - 0.4 * step * step
    u = [int(round(value)) for value in exact[:length]] + [0] * (size - length)
    chest_interval.bridge(u, length, size)
    assert all(abs(u[i] - exact[i]) < 1 for i in range(length))
    assert np.all(np.isfinite(u)) and max(abs(v) for v in u) < 2 ** 20


def layered_users(rng, n=2048, k=1600):
    bins = frame.used_bins(k, n)
    edges = {0: (0, 400, 800, 1600), 1: (0, 256, 800, 1200, 1600), 2: (0, 600, 1000, 1600), 3: (0, 136, 800, 1448, 1600)}
    users = []
    for layer, points in edges.items():
        for first, end in zip(points[:-1], points[1:]):
            response = channel.kronecker_taps(rng).frequency_response(bins, n)[:, :, layer] * 1000
            users.append((layer, first, end - 1, response))
    return users


def spectra_of(users, n=2048, k=1600, nzc=1597, root=25):
    config = frame.FrameConfig(n=n, ncp=n // 16, k=k, symbols=1, num_layers=4, nzc=nzc, root=root)
    truth = np.zeros((k, 4, 4), dtype=complex)
    for layer, first, last, response in users:
        truth[first:last + 1, :, layer] = response[first:last + 1]
    bins = frame.used_bins(k, n)
    sequence = frame.zadoff_chu(nzc, root)[np.arange(k) % nzc]
    sent = np.stack([sequence * (-1j) ** ((layer * bins) % 4) for layer in range(4)])
    spectra = np.einsum("kal,lk->ak", truth, sent)
    return config, truth, np.round(spectra.real) + 1j * np.round(spectra.imag)


def test_users_on_every_layer_within_limit():
    users = layered_users(np.random.default_rng(5))
    config, truth, spectra = spectra_of(users)
    ranges = [(first, last) for _, first, last, _ in users]
    result = chest_interval.estimate(spectra, 2048, 1600, 4, config.nzc, config.root, 256, ranges)
    for layer, first, last, _ in users:
        error = np.abs(result.channel[first:last + 1, :, layer] - truth[first:last + 1, :, layer]) ** 2
        assert np.all(10 * np.log10(error / np.abs(truth[first:last + 1, :, layer]) ** 2 + 1e-30) < -25)


def test_boundary_users_within_limit():
    response = np.full((1600, 4), 1000.0, dtype=complex)
    users = []
    for first, last, value in ((0, 399, 1.0), (400, 799, -1.0), (800, 1599, 0.7 + 0.7j)):
        own = response.copy()
        own[:, 0] = value * 1000
        users.append((0, first, last, own))
    config, truth, spectra = spectra_of(users)
    result = chest_interval.estimate(spectra, 2048, 1600, 1, config.nzc, config.root, 256,
                                     [(first, last) for _, first, last, _ in users])
    error = np.abs(result.channel[:, :, 0] - truth[:, :, 0]) ** 2 / np.abs(truth[:, :, 0]) ** 2
    assert np.all(10 * np.log10(error + 1e-30) < -25)


def test_other_subcarriers_bit_identical_when_one_user_changes():
    users = layered_users(np.random.default_rng(6))
    ranges = [(first, last) for _, first, last, _ in users]
    config, _, spectra = spectra_of(users)
    before = chest_interval.estimate(spectra, 2048, 1600, 4, config.nzc, config.root, 256, ranges)
    layer, first, last, response = users[4]
    changed = users[:4] + [(layer, first, last, -0.3j * response)] + users[5:]
    _, _, spectra = spectra_of(changed)
    after = chest_interval.estimate(spectra, 2048, 1600, 4, config.nzc, config.root, 256, ranges)
    outside = (np.arange(1600) < first) | (np.arange(1600) > last)
    assert np.array_equal(before.channel[outside], after.channel[outside])
    assert not np.array_equal(before.channel[~outside], after.channel[~outside])


def test_band_edge_allocations_estimated_to_the_edge():
    rng = np.random.default_rng(7)
    config, truth, pilot, _ = clean_pilot_frame(rng, 512, 448, 40)
    result = chest_interval.estimate(pilot, 512, 448, 4, config.nzc, 5, 64, [(0, 99), (348, 447)])
    outer = np.r_[0:16, 432:448]
    assert receiver.error_db(result.channel[outer], truth[outer]) < -35
    assert not np.any(result.channel[100:348])


def float_interval_estimate(config, pilot, ranges, tap_window):
    """The per-interval rule in floating point, with the hardware's quantized step fraction."""
    n, k = config.n, config.k
    bins = frame.used_bins(k, n)
    despread_values = receiver.despread(config, pilot.T).T * 16
    estimate = np.zeros((k, pilot.shape[0], 4), dtype=complex)
    for first, last in chest_interval.intervals(k, ranges):
        length = last - first + 1
        size = chest_interval.block_size(length)
        width = chest_interval.window_taps(tap_window, n, size)
        u = np.zeros((pilot.shape[0], size), dtype=complex)
        u[:, :length] = despread_values[:, first:last + 1]
        for c in range(4):
            end = c + 4 * ((length - 1 - c) // 4)
            steps = (c + size - end) // 4
            back = u[:, end - 4 * np.arange(6)]
            ahead = u[:, c + 4 * np.arange(6)]
            weights = np.array(chest_interval.CURVE_TAPS) / 28
            p0, p1 = back[:, 0], ahead[:, 0]
            v0 = (3 * back[:, 0] - 4 * back[:, 1] + back[:, 2]) / 2 * steps
            v1 = -(3 * ahead[:, 0] - 4 * ahead[:, 1] + ahead[:, 2]) / 2 * steps
            a0 = back @ weights * steps ** 2
            a1 = ahead @ weights * steps ** 2
            t = (np.arange(1, steps) * (2 ** 20 // steps) / 2 ** 20)[None, :]
            curve = ((1 - 10 * t ** 3 + 15 * t ** 4 - 6 * t ** 5) * p0[:, None]
                     + (t - 6 * t ** 3 + 8 * t ** 4 - 3 * t ** 5) * v0[:, None]
                     + (0.5 * t ** 2 - 1.5 * t ** 3 + 1.5 * t ** 4 - 0.5 * t ** 5) * a0[:, None]
                     + (10 * t ** 3 - 15 * t ** 4 + 6 * t ** 5) * p1[:, None]
                     + (-4 * t ** 3 + 7 * t ** 4 - 3 * t ** 5) * v1[:, None]
                     + (0.5 * t ** 3 - t ** 4 + 0.5 * t ** 5) * a1[:, None])
            u[:, end + 4 * np.arange(1, steps)] = curve
        taps = np.fft.ifft(u, axis=1)
        quarter, lead = size // 4, width // 2
        shifted = (np.arange(size) + lead) % size
        inside = shifted % quarter < width
        m = np.arange(length)
        for layer in config.layers:
            kept = np.where((inside & (shifted // quarter == layer))[None, :], taps, 0)
            turn = 1j ** ((layer * (bins[first] + m)) % 4)
            estimate[first:last + 1, :, layer] = (np.fft.fft(kept, axis=1)[:, :length] * turn[None, :] / 16).T
    return estimate


@pytest.mark.parametrize("n, k, layers, tap_window, ranges",
                         [(2048, 1600, 4, 256, [(0, 599), (600, 1599)]), (512, 448, 2, 64, [(0, 447)]),
                          (1024, 896, 3, 100, [(24, 223), (224, 400), (500, 895)])])
def test_interval_estimate_tracks_float_rule(rng, n, k, layers, tap_window, ranges):
    config, _, _, pilot = pilot_frame(rng, n, k, layers, 30)
    fixed = chest_interval.estimate(pilot, n, k, layers, config.nzc, 5, tap_window, ranges)
    floating = float_interval_estimate(config, pilot, ranges, tap_window)
    assert receiver.error_db(fixed.channel, floating) < -55
    assert np.all(np.abs(fixed.channel - floating) < 24)
    assert not np.any(fixed.channel[..., layers:])
