import os

import numpy as np
import pytest

from bnc_model import channel, chest_interval, frame, front, host, receiver

# interval lengths of each half of the band, on the allocation grid
MIXED_LENGTHS = {
    512: ((32, 64, 128), (32, 32, 160)),
    1024: ((32, 64, 96, 256), (32, 32, 128, 256)),
    2048: ((32, 64, 96, 128, 160, 320), (32, 32, 64, 192, 480)),
}
USED = {512: 448, 1024: 896, 2048: 1600}
# frames per point in CI; make chest-compare runs 20 (its intervals part)
DRAWS = 1


def mixed_ranges(n):
    ranges, first = [], 0
    for half in MIXED_LENGTHS[n]:
        for length in half:
            ranges.append((first, first + length - 1))
            first += length
    assert first == USED[n]
    return ranges


def zc_length(k):
    nzc = k + 1
    while not frame.is_prime(nzc):
        nzc += 1
    return nzc


def pilot_spectra(rng, n, k, snr_db, groups=(), gain=None, taps=None):
    """Ingress spectra of one pilot through the test channel, the frame's taps and the stream."""
    config = frame.FrameConfig(n=n, ncp=n // 16, k=k, symbols=1, num_layers=4, nzc=zc_length(k), root=5)
    taps = channel.kronecker_taps(rng) if taps is None else taps
    signal = frame.FrameSignal(config, taps, np.zeros((1, k, 4), dtype=complex), [], groups=list(groups))
    noise = 0.0 if snr_db is None else channel.noise_variance(snr_db)
    stream = frame.build_stream([signal], noise, rng, lead=10, gain=gain)
    body = stream.samples[:, 10 + config.ncp:10 + config.ncp + n]
    return config, taps, stream, front.ingress_fft(body, n)[:, frame.used_bins(k, n)]


def noise_present(config, taps, stream, pilot):
    """Noise actually in the pilot spectrum, per antenna and subcarrier, in LSB^2."""
    truth = receiver.true_channel(config, taps, receiver.fft_scale(config, stream.gain))
    sent = frame.pilot(config).T
    return np.abs(pilot - np.einsum("kal,lk->ak", truth, sent)) ** 2


def interval_errors_db(rng, n, snr_db):
    """Each interval's noise_var against the noise present on its subcarriers, in dB, for one unclipped draw."""
    k = USED[n]
    ranges = mixed_ranges(n)
    while True:
        config, taps, stream, pilot = pilot_spectra(rng, n, k, snr_db)
        if stream.clipped == 0 and np.abs(pilot.real).max() < 32767 and np.abs(pilot.imag).max() < 32767:
            break
    present = noise_present(config, taps, stream, pilot)
    result = chest_interval.estimate(pilot, n, k, 4, config.nzc, config.root, n // 8, ranges)
    errors = {}
    for block in result.blocks:
        own = present[:, block.first:block.first + block.length].mean()
        errors.setdefault(block.length, []).append(10 * np.log10(block.noise_var / 256 / own))
    return errors


def test_pooled_and_interval_noise_var_from_the_same_sums(rng):
    config, _, _, pilot = pilot_spectra(rng, 1024, 896, 25)
    ranges = mixed_ranges(1024)
    result = chest_interval.estimate(pilot, 1024, 896, 4, config.nzc, config.root, 128, ranges[:5])
    assert len(result.blocks) == 5
    assert result.energy == sum(block.energy for block in result.blocks)
    assert result.weight == sum(block.weight for block in result.blocks)
    assert result.noise_var == min(16 * result.energy // (4 * result.weight), 2 ** 32 - 1)
    expected = np.zeros(896, dtype=np.int64)
    for block in result.blocks:
        assert block.weight > 0
        assert block.noise_var == min(16 * block.energy // (4 * block.weight), 2 ** 32 - 1)
        expected[block.first:block.first + block.length] = block.noise_var
    assert np.array_equal(result.subcarrier_noise_var, expected)
    assert result.interval_noise_var == [block.noise_var for block in result.blocks]
    # five intervals of 25 dB noise scatter, so they differ from each other and from the pool
    assert len(set(result.interval_noise_var)) == 5
    assert min(result.interval_noise_var) < result.noise_var < max(result.interval_noise_var)


def test_noise_var_saturates_and_is_zero_without_weight():
    assert chest_interval.noise_ratio(1 << 80, 1) == 2 ** 32 - 1
    assert chest_interval.noise_ratio(1 << 80, 0) == 0
    assert chest_interval.noise_ratio(1000, 3) == 16 * 1000 // 12


def test_floor_applies_per_subcarrier_as_for_a_frame_value(rng):
    config, _, _, pilot = pilot_spectra(rng, 512, 448, 30)
    result = chest_interval.estimate(pilot, 512, 448, 4, config.nzc, config.root, 64, mixed_ranges(512))
    per_subcarrier = receiver.floored_noise(result.channel, result.subcarrier_noise_var, host.NOISE_FLOOR_RESET)
    for block in result.blocks:
        span = slice(block.first, block.first + block.length)
        alone = receiver.floored_noise(result.channel[span], block.noise_var, host.NOISE_FLOOR_RESET)
        assert np.array_equal(per_subcarrier[span], alone)
    weights = receiver.mmse_weights(result.channel, per_subcarrier)
    eye = np.eye(4)
    expected = np.swapaxes(result.channel.conj(), -1, -2) @ result.channel + per_subcarrier[:, None, None] * eye
    assert np.allclose(weights.a, expected)


def faulty_interval_case(rng, fault, n=512, k=448):
    """Pilot spectra of a frame without and with a fault on one interval of 64 subcarriers."""
    ranges = mixed_ranges(n)
    first, last = ranges[1]
    subcarriers = np.arange(first, last + 1)
    taps = channel.kronecker_taps(rng)
    state = rng.bit_generator.state
    clean_group = frame.SignalGroup(subcarriers, taps)
    config, _, stream, clean = pilot_spectra(rng, n, k, 40, [clean_group], taps=taps)
    rng.bit_generator.state = state
    if fault == "root":
        group = frame.SignalGroup(subcarriers, taps, root=config.root + 1)
    else:
        group = frame.SignalGroup(subcarriers, two_path_taps(taps, 24))
    _, _, _, faulty = pilot_spectra(rng, n, k, 40, [group], gain=stream.gain, taps=taps)
    return config, ranges, (first, last), clean, faulty


def two_path_taps(taps, delay):
    """The channel's first tap repeated delay samples later, at equal power."""
    matrices = np.stack([taps.matrices[0], taps.matrices[0]]) / np.sqrt(2)
    return channel.Taps(np.array([0, delay]), matrices)


@pytest.mark.parametrize("fault", ["root", "delay"])
def test_pilot_fault_stays_in_its_interval(rng, fault):
    config, ranges, (first, last), clean, faulty = faulty_interval_case(rng, fault)

    # the spectra differ outside the interval only by the ingress FFT's rounding
    outside = np.ones(config.k, dtype=bool)
    outside[first:last + 1] = False
    assert np.abs(clean[:, outside] - faulty[:, outside]).max() <= 2

    # with the other subcarriers' pilot values held, every other interval is bit-identical
    held = clean.copy()
    held[:, first:last + 1] = faulty[:, first:last + 1]
    before = chest_interval.estimate(clean, config.n, config.k, 4, config.nzc, config.root, 64, ranges)
    after = chest_interval.estimate(held, config.n, config.k, 4, config.nzc, config.root, 64, ranges)
    index = [block.first for block in before.blocks].index(first)
    for number, (a, b) in enumerate(zip(before.blocks, after.blocks)):
        if number != index:
            assert (a.energy, a.weight, a.noise_var) == (b.energy, b.weight, b.noise_var)
    assert np.array_equal(before.channel[outside], after.channel[outside])
    assert np.array_equal(before.subcarrier_noise_var[outside], after.subcarrier_noise_var[outside])

    # the faulty interval reads far higher, and so does the pool
    rise = 10 * np.log10(after.blocks[index].noise_var / before.blocks[index].noise_var)
    pooled = 10 * np.log10(after.noise_var / before.noise_var)
    assert rise > 10, rise
    assert pooled > 3, pooled


@pytest.mark.parametrize("n", [512, 1024, 2048])
@pytest.mark.parametrize("snr_db", [10, 20, 30, 40])
def test_interval_noise_var_mean_within_one_db(n, snr_db):
    rng = np.random.default_rng(20261221 + n + snr_db)
    for _ in range(DRAWS):
        errors = interval_errors_db(rng, n, snr_db)
        flat = np.concatenate([values for values in errors.values()])
        assert len(flat) == sum(len(half) for half in MIXED_LENGTHS[n])
        assert abs(flat.mean()) < 1.0, {length: np.round(values, 2) for length, values in errors.items()}


LONG = pytest.mark.skipif(not os.environ.get("BNC_LONG_MODEL_TESTS"),
                          reason="20 frames per point, run outside CI with BNC_LONG_MODEL_TESTS=1")

# Intervals of 32 at N = 512 read 1.3 dB high on average at 40 dB SNR, because the 12-sample test channel is
# beyond the 10 samples they support and leaks into their noise taps (chest_compare.py --parts intervals).
LEAKAGE = pytest.mark.xfail(strict=True, reason="short-interval leakage at N = 512, 40 dB SNR")


@pytest.mark.parametrize("n, snr_db", [pytest.param(n, snr_db, marks=[LONG, LEAKAGE] if (n, snr_db) == (512, 40)
                                                    else LONG)
                                       for n in (512, 1024, 2048) for snr_db in (10, 20, 30, 40)])
def test_interval_noise_var_mean_within_one_db_every_frame(n, snr_db):
    rng = np.random.default_rng(7000 * n + snr_db)
    means = []
    for _ in range(20):
        errors = interval_errors_db(rng, n, snr_db)
        means.append(np.concatenate([values for values in errors.values()]).mean())
    assert np.all(np.abs(means) < 1.0), np.round(means, 2)
