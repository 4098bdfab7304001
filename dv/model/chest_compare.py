#!/usr/bin/env python3
"""Edge corrections for the per-interval channel estimator, measured against the estimator's figures."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests" / "top"))

from bnc_model import channel, chest_interval, frame, front, receiver, scenario  # noqa: E402

LIMIT_DB = -25.0
# cubic: per-residue cubic bridge with one-difference end slopes, floating point
# quintic: the fixed-point model, per-residue quintic bridge
# fit: per-residue line subtracted, residual zero-padded, lines added back per layer, floating point
CANDIDATES = ("cubic", "quintic", "fit")
# schedule search, delay-spread limit, estimate cost against the true channel, edge-correction candidates,
# noise_var of each interval against the noise present
PARTS = ("schedule", "delay", "cost", "candidates", "intervals")

# interval lengths of each half of the band, on the allocation grid
MIXED_LENGTHS = {
    512: ((32, 64, 128), (32, 32, 160)),
    1024: ((32, 64, 96, 256), (32, 32, 128, 256)),
    2048: ((32, 64, 96, 128, 160, 320), (32, 32, 64, 192, 480)),
}


def pilot_values(config):
    bins = frame.used_bins(config.k, config.n)
    sequence = frame.zadoff_chu(config.nzc, config.root)[np.arange(config.k) % config.nzc]
    return np.stack([sequence * (-1j) ** ((layer * bins) % 4) for layer in range(4)])


def cubic_bridge(values, length, size):
    u = np.zeros(size, dtype=complex)
    u[:length] = values
    for c in range(4):
        last = c + 4 * ((length - 1 - c) // 4)
        steps = (c + size - last) // 4
        p0, p1 = u[last], u[c]
        m0 = (u[last] - u[last - 4]) * steps
        m1 = (u[c + 4] - u[c]) * steps
        t = np.arange(1, steps) / steps
        u[last + 4 * np.arange(1, steps)] = ((2 * t ** 3 - 3 * t ** 2 + 1) * p0 + (3 * t ** 2 - 2 * t ** 3) * p1
                                             + (t ** 3 - 2 * t ** 2 + t) * m0 + (t ** 3 - t ** 2) * m1)
    return u, None


def fit_residual(values, length, size):
    u = np.zeros(size, dtype=complex)
    lines = []
    for c in range(4):
        position = np.arange(c, length, 4)
        slope, offset = np.polyfit(position, values[position], 1)
        lines.append((offset, slope))
        u[position] = values[position] - offset - slope * position
    return u, lines


def float_estimate(config, pilot, ranges, tap_window, candidate):
    """Floating-point per-interval estimate with the cubic or fit edge correction."""
    n, k = config.n, config.k
    bins = frame.used_bins(k, n)
    despread = receiver.despread(config, pilot.T).T
    estimate = np.zeros((k, pilot.shape[0], 4), dtype=complex)
    energy = weight = 0.0
    for first, last in chest_interval.intervals(k, ranges):
        length = last - first + 1
        size = chest_interval.block_size(length)
        width = chest_interval.window_taps(tap_window, n, size)
        quarter, lead = size // 4, width // 2
        prepare = cubic_bridge if candidate == "cubic" else fit_residual
        rows = [prepare(despread[a, first:last + 1], length, size) for a in range(pilot.shape[0])]
        taps = np.fft.ifft(np.stack([row[0] for row in rows]), axis=1)
        noise = chest_interval.noise_mask(size, width)
        energy += np.sum(np.abs(taps[:, noise]) ** 2) * size * size / pilot.shape[0]
        weight += noise.sum() * length
        shifted = (np.arange(size) + lead) % size
        inside = shifted % quarter < width
        m = np.arange(length)
        for layer in config.layers:
            kept = np.where((inside & (shifted // quarter == layer))[None, :], taps, 0)
            turn = 1j ** ((layer * (bins[first] + m)) % 4)
            values = np.fft.fft(kept, axis=1)[:, :length] * turn[None, :]
            if candidate == "fit":
                for a, row in enumerate(rows):
                    for c, (offset, slope) in enumerate(row[1]):
                        values[a] += 0.25 * 1j ** ((layer * (c + bins[first])) % 4) * (offset + slope * m)
            estimate[first:last + 1, :, layer] = values.T
    return estimate, energy / weight if weight else 0.0


# kept apart from the module attribute, which decode_full replaces while the model runs
INTERVAL_ESTIMATE = chest_interval.estimate


def run(candidate, config, pilot, ranges, tap_window):
    """Channel (K, antennas, 4) and noise variance in FFT-output LSB^2."""
    if candidate == "quintic":
        result = INTERVAL_ESTIMATE(pilot, config.n, config.k, config.num_layers, config.nzc, config.root,
                                         tap_window, ranges)
        return result.channel, result.noise_var / 256
    return float_estimate(config, pilot, ranges, tap_window, candidate)


def frequency_case(users, layers, n=2048, k=1600, nzc=1597, root=25, noise=0.0, rng=None):
    """Pilot spectra from per-user channels on each layer, rounded like the unit tests, with optional white noise."""
    config = frame.FrameConfig(n=n, ncp=n // 16, k=k, symbols=1, num_layers=layers, nzc=nzc, root=root)
    truth = np.zeros((k, 4, 4), dtype=complex)
    for layer, first, last, response in users:
        truth[first:last + 1, :, layer] = response[first:last + 1]
    spectra = np.einsum("kal,lk->ak", truth, pilot_values(config))
    if noise:
        spectra = spectra + np.sqrt(noise) * channel.complex_gaussian(rng, spectra.shape)
    return config, truth, np.round(spectra.real) + 1j * np.round(spectra.imag)


def boundary_case():
    users = []
    for first, last, value in ((0, 399, 1.0), (400, 799, -1.0), (800, 1599, 0.7 + 0.7j)):
        response = np.full((1600, 4), 1000.0, dtype=complex)
        response[:, 0] = value * 1000
        users.append((0, first, last, response))
    return users, 1, 256


def layered_case(seed):
    """Different users on every layer, each with its own Kronecker channel."""
    rng = np.random.default_rng(seed)
    bins = frame.used_bins(1600, 2048)
    edges = {0: (0, 400, 800, 1600), 1: (0, 256, 800, 1200, 1600), 2: (0, 600, 1000, 1600),
             3: (0, 136, 800, 1448, 1600)}
    users = []
    for layer, points in edges.items():
        for first, end in zip(points[:-1], points[1:]):
            response = channel.kronecker_taps(rng).frequency_response(bins, 2048)[:, :, layer] * 1000
            users.append((layer, first, end - 1, response))
    return users, 4, 256


def limit_failures(candidate, users, layers, tap_window):
    config, truth, spectra = frequency_case(users, layers)
    ranges = [(first, last) for _, first, last, _ in users]
    estimate, _ = run(candidate, config, spectra, ranges, tap_window)
    failing, worst = 0, -np.inf
    for layer, first, last, _ in users:
        error = np.abs(estimate[first:last + 1, :, layer] - truth[first:last + 1, :, layer]) ** 2
        error_db = 10 * np.log10(error / np.abs(truth[first:last + 1, :, layer]) ** 2 + 1e-30)
        failing += int(np.sum(error_db > LIMIT_DB))
        worst = max(worst, float(error_db.max()))
    return failing, worst


def isolation(candidate, seed):
    """Largest change of other users' estimates when one user's channel changes.

    Returns the change for users on other subcarriers and for users that share
    subcarriers with the changed one on other layers.
    """
    users, layers, tap_window = layered_case(seed)
    ranges = [(first, last) for _, first, last, _ in users]
    config, _, spectra = frequency_case(users, layers)
    before, _ = run(candidate, config, spectra, ranges, tap_window)
    changed = list(users)
    layer, first, last, response = changed[4]
    changed[4] = (layer, first, last, response * np.exp(1j) * 0.5)
    _, _, spectra = frequency_case(changed, layers)
    after, _ = run(candidate, config, spectra, ranges, tap_window)
    apart = shared = 0.0
    for index, (other_layer, other_first, other_last, _) in enumerate(users):
        if index == 4:
            continue
        change = float(np.abs(after[other_first:other_last + 1, :, other_layer]
                              - before[other_first:other_last + 1, :, other_layer]).max())
        if other_last < first or other_first > last:
            apart = max(apart, change)
        else:
            shared = max(shared, change)
    return apart, shared


def zc_length(k):
    nzc = k + 1
    while not frame.is_prime(nzc):
        nzc += 1
    return nzc


def pilot_frame(rng, n, k, snr_db):
    """Pilot spectra through the bit-exact ingress FFT; draws that clip or saturate are skipped."""
    nzc = zc_length(k)
    config = frame.FrameConfig(n=n, ncp=n // 16, k=k, symbols=1, num_layers=4, nzc=nzc, root=5)
    while True:
        taps = channel.kronecker_taps(rng)
        signal = frame.FrameSignal(config, taps, np.zeros((1, k, 4), dtype=complex), [])
        noise = 0.0 if snr_db is None else channel.noise_variance(snr_db)
        stream = frame.build_stream([signal], noise, rng, lead=10)
        body = stream.samples[:, 10 + config.ncp:10 + config.ncp + n]
        pilot = front.ingress_fft(body, n)[:, frame.used_bins(k, n)]
        if stream.clipped == 0 and np.abs(pilot.real).max() < 32767 and np.abs(pilot.imag).max() < 32767:
            truth = receiver.true_channel(config, taps, receiver.fft_scale(config, stream.gain))
            return config, truth, pilot


def short_ranges(k):
    """Intervals of 32 and 64 subcarriers, alternating, over the whole band."""
    ranges, first, index = [], 0, 0
    while first < k:
        end = k // 2 if first < k // 2 else k
        length = min(32 if index % 3 else 64, end - first)
        ranges.append((first, first + length - 1))
        first += length
        index += 1
    return ranges


def noise_errors(candidate, n, k, snr_db, draws, short=False):
    """noise_var against the noise actually present in the pilot spectrum, in dB."""
    rng = np.random.default_rng(1000 * n + 10 * snr_db + k)
    ranges = short_ranges(k) if short else [(0, k - 1)]
    errors = []
    for _ in range(draws):
        config, truth, pilot = pilot_frame(rng, n, k, snr_db)
        present = np.mean(np.abs(pilot - np.einsum("kal,lk->ak", truth, pilot_values(config))) ** 2)
        _, noise = run(candidate, config, pilot, ranges, n // 8)
        errors.append(10 * np.log10(noise / present))
    return errors


def mixed_ranges(n):
    ranges, first = [], 0
    for half in MIXED_LENGTHS[n]:
        for length in half:
            ranges.append((first, first + length - 1))
            first += length
    return ranges, first


def interval_noise_errors(n, snr_db, draws):
    """Each interval's noise_var against the noise present on its own subcarriers, in dB, by interval length,
    and the mean over each frame's intervals."""
    ranges, k = mixed_ranges(n)
    rng = np.random.default_rng(7000 * n + snr_db)
    by_length = {}
    frame_means = []
    for _ in range(draws):
        config, truth, pilot = pilot_frame(rng, n, k, snr_db)
        present = np.abs(pilot - np.einsum("kal,lk->ak", truth, pilot_values(config))) ** 2
        result = chest_interval.estimate(pilot, n, k, 4, config.nzc, config.root, n // 8, ranges)
        errors = []
        for block in result.blocks:
            own = present[:, block.first:block.first + block.length].mean()
            errors.append(10 * np.log10(block.noise_var / 256 / own))
            by_length.setdefault(block.length, []).append(errors[-1])
        frame_means.append(np.mean(errors))
    return by_length, frame_means


def interval_report(draws):
    print(f"noise_var of each interval against the noise present on its subcarriers, W = N/8, {draws} draws, "
          "mean and standard deviation (dB):")
    for n in (512, 1024, 2048):
        for snr_db in (10, 20, 30, 40):
            by_length, frame_means = interval_noise_errors(n, snr_db, draws)
            row = [f"{length}: {np.mean(values):+.2f} {np.std(values):.2f}" for length, values in sorted(by_length.items())]
            beyond = sum(abs(value) >= 1.0 for value in frame_means)
            print(f"  N={n} {snr_db} dB, frame mean {np.mean(frame_means):+.2f} (worst {max(frame_means, key=abs):+.2f}, "
                  f"{beyond} frames at 1 dB or more); " + ", ".join(row))


def leakage_db(candidate, n, k, draws):
    """Noise-free noise_var against the pilot power: the signal's own leakage into the noise taps, in dB."""
    rng = np.random.default_rng(n + k)
    levels = []
    for _ in range(draws):
        config, _, pilot = pilot_frame(rng, n, k, None)
        _, noise = run(candidate, config, pilot, [(0, k - 1)], n // 8)
        levels.append(10 * np.log10(noise / np.mean(np.abs(pilot) ** 2)))
    return levels


def band_edge(candidate, seed):
    """Allocations touching both guard bands at N = 512, 40 dB: error of the 16 outermost subcarriers."""
    rng = np.random.default_rng(seed)
    config, truth, pilot = pilot_frame(rng, 512, 448, 40)
    ranges = [(0, 99), (348, 447)]
    estimate, _ = run(candidate, config, pilot, ranges, 64)
    outer = np.r_[0:16, 432:448]
    return receiver.error_db(estimate[outer], truth[outer])


# two-path user on layer 0, flat users on layers 1 to 3 of the same subcarriers
PATH_AMPLITUDE = 1000.0
SPREAD_LIMIT_DB = -40.0


def two_path_case(n, k, ranges, spread, tap_window, spread_ranges=None, noise_db=None, seed=1):
    """Estimate error of the two-path user and of the other layers on its subcarriers, noise_var excess.

    The user on layer 0 has two equal paths spread samples apart on spread_ranges (every range by default) and a
    flat channel elsewhere. With noise_db the spectra carry white noise that far below one layer's power, and
    the pooled noise_var is compared with the noise actually present.
    """
    spread_ranges = ranges if spread_ranges is None else spread_ranges
    rng = np.random.default_rng(seed)
    bins = frame.used_bins(k, n)
    phases = np.exp(2j * np.pi * rng.random((4, 4)))
    two_paths = (1 + np.exp(-2j * np.pi * spread * bins / n)) / np.sqrt(2)
    users = []
    for layer in range(4):
        for first, last in ranges:
            shape = two_paths if layer == 0 and (first, last) in spread_ranges else np.ones(k)
            users.append((layer, first, last, PATH_AMPLITUDE * shape[:, None] * phases[layer][None, :]))
    noise = 0.0 if noise_db is None else PATH_AMPLITUDE ** 2 * 10.0 ** (-noise_db / 10)
    config, truth, spectra = frequency_case(users, 4, n, k, zc_length(k), 25, noise, rng)
    estimate, noise_var = run("quintic", config, spectra, ranges, tap_window)
    spread_at = np.zeros(k, dtype=bool)
    for first, last in spread_ranges:
        spread_at[first:last + 1] = True
    errors = []
    for layer in range(4):
        error = np.sum(np.abs(estimate[spread_at, :, layer] - truth[spread_at, :, layer]) ** 2)
        errors.append(10 * np.log10(error / np.sum(np.abs(truth[spread_at, :, layer]) ** 2)))
    excess = None
    if noise_db is not None:
        present = np.mean(np.abs(spectra - np.einsum("kal,lk->ak", truth, pilot_values(config))) ** 2)
        excess = 10 * np.log10(noise_var / present)
    return errors[0], max(errors[1:]), excess


def supported_spread(n, k, length):
    """Largest multiple of N/256 up to which every spread keeps every layer at or below the limit, both windows."""
    step = n // 256
    spread = 0
    while spread + step <= n // 8:
        worst = max(max(two_path_case(n, k, [(0, length - 1)], spread + step, tap_window)[:2])
                    for tap_window in (n // 8, 7 * n // 32))
        if worst > SPREAD_LIMIT_DB:
            break
        spread += step
    return spread


def delay_report():
    print("two equal paths on layer 0, flat users on layers 1 to 3 of the same subcarriers, noise-free:")
    halves = [(0, 799), (800, 1599)]
    short_512 = [(32 * i, 32 * i + 31) for i in range(14)]
    cases = [(2048, 1600, 448, halves, 160), (2048, 1600, 448, halves, 200), (2048, 1600, 256, halves, 160),
             (512, 448, 64, [(0, 223), (224, 447)], 24), (512, 448, 112, short_512, 40)]
    for n, k, tap_window, ranges, spread in cases:
        own, other = two_path_case(n, k, ranges, spread, tap_window)[:2]
        print(f"  N={n} W={tap_window} intervals of {ranges[0][1] + 1} d={spread}: two-path user {own:.1f} dB, "
              f"other layers {other:.1f} dB")
    print("pooled noise_var with noise 40 dB below each layer, against the noise present:")
    cases = [(2048, 1600, 448, halves, halves[:1], 160), (2048, 1600, 448, halves, halves[:1], 200),
             (2048, 1600, 448, halves, halves, 200), (2048, 1600, 256, halves, halves, 64),
             (512, 448, 112, short_512, short_512, 40), (512, 448, 112, short_512, short_512[:1], 40),
             (512, 448, 112, short_512, short_512, 8)]
    for n, k, tap_window, ranges, spread_ranges, spread in cases:
        row = []
        for seed in (1, 2):
            row.append(two_path_case(n, k, ranges, spread, tap_window, spread_ranges, 40, seed)[2])
        print(f"  N={n} W={tap_window} intervals of {ranges[0][1] + 1}, two-path user on {len(spread_ranges)} of "
              f"{len(ranges)}, d={spread}: {min(row):+.1f}/{max(row):+.1f} dB")
    print(f"largest d on the N/256 grid with every layer at or below {SPREAD_LIMIT_DB:.0f} dB, W = N/8 and 7N/32:")
    for n, k in ((2048, 1600), (1024, 896), (512, 448)):
        row = [f"{length}:{supported_spread(n, k, length)}" for length in range(32, k // 2 + 1, 32)]
        print(f"  N={n} interval length:d " + " ".join(row))


def detector_loss_db(estimate, truth, noise):
    """Post-MMSE SINR loss per subcarrier and layer, the filter and the detector's bias taken from the estimate."""
    def sinr(values):
        weights = receiver.mmse_weights(values, noise)
        actual = weights.w @ truth
        assumed = np.einsum("kll->kl", weights.w @ values)
        gain = np.einsum("kll->kl", actual)
        error = (np.sum(np.abs(actual) ** 2, axis=2) - np.abs(gain) ** 2 + np.abs(gain - assumed) ** 2
                 + noise * np.sum(np.abs(weights.w) ** 2, axis=2))
        return np.abs(assumed) ** 2 / error
    return 10 * np.log10(sinr(truth) / sinr(estimate))


def estimate_cost(n, k, ranges, tap_window, draws, margin):
    """Estimate noise and total error against the pilot noise, and detector SINR loss, four layers at 40 dB."""
    rng = np.random.default_rng(7 * n + len(ranges))
    saved = chest_interval.WINDOW_MARGIN
    chest_interval.WINDOW_MARGIN = margin
    own, total, loss = [], [], []
    try:
        for _ in range(draws):
            config, truth, pilot = pilot_frame(rng, n, k, 40)
            clean = np.einsum("kal,lk->ak", truth, pilot_values(config))
            present = np.mean(np.abs(pilot - clean) ** 2)
            estimate, _ = run("quintic", config, pilot, ranges, tap_window)
            noise_free, _ = run("quintic", config, np.round(clean.real) + 1j * np.round(clean.imag), ranges,
                                tap_window)
            own.append(10 * np.log10(np.mean(np.abs(estimate - noise_free) ** 2) / present))
            total.append(10 * np.log10(np.mean(np.abs(estimate - truth) ** 2) / present))
            loss.append(float(np.mean(detector_loss_db(estimate, truth, present))))
    finally:
        chest_interval.WINDOW_MARGIN = saved
    return own, total, loss


def cost_report(draws):
    print("four layers, 40 dB, against the pilot noise: estimate noise, total error, detector SINR loss (dB):")
    for n, k in ((2048, 1600), (1024, 896), (512, 448)):
        shapes = (("whole band", [(0, k - 1)]), ("intervals of 32", [(32 * i, 32 * i + 31) for i in range(k // 32)]))
        for label, ranges in shapes:
            for tap_window in sorted({n // 8, 64}):
                for margin, rule in ((chest_interval.WINDOW_MARGIN, "current"), (0, "previous")):
                    own, total, loss = estimate_cost(n, k, ranges, tap_window, draws, margin)
                    print(f"  N={n} {label} W={tap_window} {rule} window: noise {min(own):.1f}/{max(own):.1f}, "
                          f"error {min(total):.1f}/{max(total):.1f}, loss {min(loss):.2f}/{max(loss):.2f}")


def decode_full(candidate, seed):
    """Codewords of the full-size single-user case at 40 dB that pass CRC, with the estimate and with the truth."""
    import gen_single_user

    setup = gen_single_user.build("full", seed)
    config = setup.config
    original = chest_interval.estimate
    build_stream = frame.build_stream
    streams = []

    def keep_stream(*args, **kwargs):
        streams.append(build_stream(*args, **kwargs))
        return streams[-1]

    def estimator(use_truth):
        def replaced(pilot, n, k, layers, nzc, root, tap_window, ranges):
            fixed = original(pilot, n, k, layers, nzc, root, tap_window, ranges)
            if use_truth:
                gain = streams[-1].gain
                values = receiver.true_channel(config, setup.taps, receiver.fft_scale(config, gain))
                noise_var = fixed.noise_var
            else:
                values, noise = run(candidate, config, pilot, [(0, k - 1)], tap_window)
                noise_var = int(noise * 256)
            values = np.round(values.real) + 1j * np.round(values.imag)
            return chest_interval.IntervalEstimate(values, noise_var, fixed.blocks, fixed.energy, fixed.weight)
        return replaced

    passed = []
    try:
        frame.build_stream = keep_stream
        for use_truth in (False, True):
            chest_interval.estimate = estimator(use_truth)
            result = scenario.run_model(setup)
            passed.append(result.jobs[0].completion.crc_pass)
    finally:
        chest_interval.estimate = original
        frame.build_stream = build_stream
    return passed


def load_errors(candidate):
    """Per-user estimate error of the two frames of top_load_short, over each interval and its 8 end subcarriers."""
    import gen_load
    import pass_tests

    plan = gen_load.build(2, 1, False, 1)
    pass_tests.transmit(plan)
    whole, ends = [], []
    for plan_frame in plan.frames:
        config = plan_frame.config
        pilot = scenario.fixed_spectra(config, plan.stream.samples, plan_frame.signal.start)[0]
        truth = receiver.true_channel(config, plan_frame.taps, receiver.fft_scale(config, plan.stream.gain))
        ranges = [r for job in plan_frame.jobs for r in job.descriptor.ranges]
        estimate, _ = run(candidate, config, pilot, ranges, plan.tap_window)
        for first, last in ranges:
            part = slice(first, last + 1)
            error = np.abs(estimate[part] - truth[part]) ** 2
            power = np.mean(np.abs(truth[part]) ** 2)
            edge = np.r_[0:8, last - first - 7:last - first + 1]
            whole.append(10 * np.log10(error.mean() / power))
            ends.append(10 * np.log10(error[edge].mean() / power))
    return whole, ends


def schedule_report(draws):
    """Cycles from the last pilot value to the last channel write, by the sequencing rules, worst case searched."""
    rng = np.random.default_rng(2)
    for n, k in ((2048, 1600), (1024, 896), (512, 448)):
        units = k // chest_interval.GRID
        shapes = [[(0, k - 1)], [(32 * i, 32 * i + 31) for i in range(units)]]
        if n == 2048:
            half = [(0, 479), (480, 511), (512, 543), (544, 799)]
            shapes.append(half + [(first + 800, last + 800) for first, last in half])
        for _ in range(draws):
            edges = np.flatnonzero(rng.random(units) < rng.choice([0.05, 0.1, 0.3, 0.6, 1.0])) * chest_interval.GRID
            edges = sorted(set(edges.tolist()) | {0, k})
            keep = rng.choice([0.5, 0.8, 1.0])
            ranges = [(a, b - 1) for a, b in zip(edges[:-1], edges[1:]) if rng.random() < keep]
            if ranges:
                shapes.append(ranges)
        for tap_window in (n // 8, 7 * n // 32):
            cycles = [chest_interval.schedule(n, k, ranges, tap_window) for ranges in shapes]
            worst = int(np.argmax(cycles))
            print(f"schedule N={n} K={k} W={tap_window}: whole band {cycles[0]}, {units} intervals of 32 {cycles[1]}, "
                  f"worst {cycles[worst]} with load {chest_interval.load(k, shapes[worst])}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--candidates", nargs="+", default=list(CANDIDATES), choices=CANDIDATES)
    parser.add_argument("--draws", type=int, default=4)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3, 4])
    parser.add_argument("--schedule-draws", type=int, default=6000)
    parser.add_argument("--scatter-draws", type=int, default=10)
    parser.add_argument("--interval-draws", type=int, default=20)
    parser.add_argument("--parts", nargs="+", default=list(PARTS), choices=PARTS)
    args = parser.parse_args()

    noise_shapes = [(2048, 1600), (1024, 896), (512, 448)]
    if "schedule" in args.parts:
        schedule_report(args.schedule_draws)
    if "delay" in args.parts:
        delay_report()
    if "cost" in args.parts:
        cost_report(args.draws)
    if "intervals" in args.parts:
        interval_report(args.interval_draws)
    if "candidates" not in args.parts:
        return 0
    for candidate in args.candidates:
        print(f"{candidate}:")
        failing, worst = limit_failures(candidate, *boundary_case())
        print(f"  boundary case: {failing} of 6400 estimates above {LIMIT_DB} dB, worst {worst:.1f} dB")
        failing, worst = limit_failures(candidate, *layered_case(5))
        print(f"  users on every layer: {failing} of 25600 estimates above {LIMIT_DB} dB, worst {worst:.1f} dB")
        whole, ends = load_errors(candidate)
        print(f"  eight users of top_load_short: {min(whole):.1f} to {max(whole):.1f} dB per user, "
              f"{min(ends):.1f} to {max(ends):.1f} dB on the 8 subcarriers at each interval end")
        apart, shared = isolation(candidate, 5)
        print(f"  one user's channel changed: other users' estimates change by at most {apart:.3g} on other "
              f"subcarriers and {shared:.3g} on shared subcarriers (LSB)")
        for n, k in noise_shapes:
            for short in (False, True):
                row = []
                for snr_db in (10, 20, 30, 40):
                    errors = noise_errors(candidate, n, k, snr_db, args.draws, short)
                    row.append(f"{snr_db} dB {min(errors):+.2f}/{max(errors):+.2f}")
                print(f"  noise_var N={n} K={k} {'short' if short else 'whole band'}: " + ", ".join(row))
        for snr_db in (10, 40):
            row = []
            for short in (False, True):
                errors = noise_errors(candidate, 512, 448, snr_db, args.scatter_draws, short)
                row.append(f"{'short' if short else 'whole band'} mean {np.mean(errors):+.2f} std {np.std(errors):.2f}")
            print(f"  noise_var N=512 K=448 {snr_db} dB over {args.scatter_draws} draws: " + ", ".join(row))
        row = []
        for n, k in noise_shapes:
            levels = leakage_db(candidate, n, k, args.draws)
            row.append(f"N={n} {min(levels):.1f}/{max(levels):.1f}")
        print("  noise-free noise_var against the pilot power, whole band (dB): " + ", ".join(row))
        print(f"  band-edge allocations N=512, 16 outermost subcarriers: {band_edge(candidate, 7):.1f} dB")
        for seed in args.seeds:
            estimated, true = decode_full(candidate, seed)
            print(f"  full-size case seed {seed}: {estimated} codewords pass with the estimate, {true} with the truth")
    return 0


if __name__ == "__main__":
    sys.exit(main())
