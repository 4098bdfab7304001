#!/usr/bin/env python3
"""Stimulus and expected values for tb_front_chest, from the per-interval estimator model."""

import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "front_fft"))
sys.path.insert(0, str(HERE.parents[1] / "model"))
import front_stim as stim  # noqa: E402
from bnc_model import chest_interval  # noqa: E402

SEED = 20260113
SIZE_CODE = {512: 0, 1024: 1, 2048: 2}
RING_ENTRIES = 3200
NOISE_FRAC = 8
AMPLITUDE = 1000.0
SNR_DB = 40.0
# error of the estimates against the true channel, away from and near the interval ends
INTERIOR_LIMIT_DB = -24.0
EDGE_MARGIN = 16
EDGE_LIMIT_DB = -25.0
MAX_RANGES = 4
INTERVALS_MAX = 50


def grid_users(k, sizes):
    """Consecutive allocations of the given sizes from k = 0, one range each."""
    users = []
    first = 0
    for size in sizes:
        if first + size > k:
            break
        users.append([(first, first + size - 1)])
        first += size
    return users


def pack_ranges(ranges):
    """Ranges spread over jobs of up to four ascending ranges."""
    return [ranges[i:i + MAX_RANGES] for i in range(0, len(ranges), MAX_RANGES)]


PHASES = [
    [
        dict(frame_id=31, points=2048, num_sc=1600, num_layers=4, tap_window=256, zc_length=1597, zc_root=25,
             hold=True, jobs=[[(0, 1599)]]),
        # 16 users of 96 and 128 and a gap at the upper band edge; the user at 768 holds DC
        dict(frame_id=32, points=2048, num_sc=1600, num_layers=3, tap_window=300, zc_length=1601, zc_root=1600,
             hold=True, jobs=grid_users(1600, [96] * 9 + [128] + [96] * 6)),
        dict(frame_id=33, points=1024, num_sc=64, num_layers=1, tap_window=16, zc_length=61, zc_root=3, lost=True,
             jobs=[[(0, 63)]]),
        # allocations at both band edges and one across DC
        dict(frame_id=34, points=1024, num_sc=896, num_layers=2, tap_window=128, zc_length=887, zc_root=7,
             jobs=[[(0, 95)], [(320, 575)], [(800, 895)]]),
        dict(frame_id=35, points=512, num_sc=448, num_layers=4, tap_window=64, zc_length=443, zc_root=100,
             jobs=grid_users(448, [128, 96, 96, 128])),
        dict(frame_id=36, points=512, num_sc=448, num_layers=4, tap_window=112, zc_length=443, zc_root=1,
             jobs=[[(64, 383)]]),
    ],
    [
        dict(frame_id=37, points=512, num_sc=384, num_layers=4, tap_window=100, zc_length=383, zc_root=382,
             jobs=[[(0, 383)]]),
        dict(frame_id=38, points=1024, num_sc=768, num_layers=4, tap_window=200, zc_length=761, zc_root=2,
             jobs=grid_users(768, [32, 64, 32, 96, 32, 160, 64, 32, 64, 96, 96])),
        # fifty intervals of 32
        dict(frame_id=39, points=2048, num_sc=1600, num_layers=2, tap_window=448, zc_length=1597, zc_root=4,
             jobs=pack_ranges([(32 * i, 32 * i + 31) for i in range(50)])),
    ],
]


def allocation_classes(k, ranges):
    """Per subcarrier: 0 unallocated, 1 interior of an interval, 2 within EDGE_MARGIN of an interval end."""
    classes = np.zeros(k, dtype=int)
    for first, last in chest_interval.intervals(k, ranges):
        classes[first:last + 1] = 1
        classes[first:min(first + EDGE_MARGIN, last + 1)] = 2
        classes[max(last + 1 - EDGE_MARGIN, first):last + 1] = 2
    return classes


def layer_users_channel(rng, layer_users):
    """Channel callable with its own Kronecker channel for every user, users given per layer as (first, last)."""
    draws = {(layer, first, last): stim.kronecker_taps(rng, (0, 3, 7, 12), (0, -3, -6, -10))
             for layer, users in enumerate(layer_users) for first, last in users}

    def channel(bins, points):
        h = np.zeros((len(bins), stim.NUM_ANT, stim.NUM_LAYERS), complex)
        for (layer, first, last), (delays, taps) in draws.items():
            response = stim.frequency_response(delays, taps, bins[first:last + 1], points)
            h[first:last + 1, :, layer] = response[:, :, layer]
        return h

    return channel


def noisy_pilot(rng, frame, channel, snr_db=SNR_DB):
    """Integer pilot spectra [antenna, k], the true channel [antenna, layer, k] and the noise sigma."""
    spectra, h = stim.frame_spectra(rng, frame, channel)
    sigma = AMPLITUDE * 10 ** (-snr_db / 20)
    pilot = spectra[0] * AMPLITUDE
    pilot += sigma * (rng.standard_normal(pilot.shape) + 1j * rng.standard_normal(pilot.shape)) / np.sqrt(2)
    pilot = np.clip(np.round(pilot.real), -32768, 32767) + 1j * np.clip(np.round(pilot.imag), -32768, 32767)
    return pilot, np.transpose(h, (1, 2, 0)) * AMPLITUDE, sigma


def interval_noise(pilot, frame, ranges, result):
    """Noise variance of every estimated interval as (first, last, value), from the model's per-interval values.

    Each value must also equal the pooled value of the model run on that interval alone, which is
    the rule of the specification.
    """
    k = frame["num_sc"]
    found = []
    for block in result.blocks[:INTERVALS_MAX]:
        first, last = block.first, block.first + block.length - 1
        alone = chest_interval.estimate(pilot, frame["points"], k, frame["num_layers"], frame["zc_length"],
                                        frame["zc_root"], frame["tap_window"], [(first, last)])
        if alone.noise_var != block.noise_var:
            raise SystemExit(f"frame {frame['frame_id']} interval {first} to {last}: model noise_var "
                             f"{block.noise_var}, alone {alone.noise_var}")
        found.append((first, last, block.noise_var))
    return found


def tenths(value_db):
    return int(round(10 * value_db))


def channel_of(frame, rng):
    if "channel" in frame:
        return frame["channel"]
    return stim.kronecker_taps(rng, (0, 3, 7, 12), (0, -3, -6, -10))


def write_case(outdir, phases, seed, noise_tolerance_db):
    """Frames may carry their own pilot, truth and sigma, and pairs (kind, frame a, frame b, first, last)."""
    """Write the phases; noise_tolerance_db = 0 reports noise_var against the stimulus without a limit.

    A frame's interval_tolerance_db, by default the same, limits the noise variance of each interval,
    and its layer_limit_db, when given, the error of every layer over every interval.
    """
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    for phase, frames in enumerate(phases):
        pilots = []
        frame_lines = []
        job_lines = []
        expected = []
        noise_lines = []
        interval_lines = []
        head = 0
        for index, frame in enumerate(frames):
            frame.setdefault("cp_len", frame["points"] // 16)
            frame.setdefault("num_symbols", 1)
            points, k = frame["points"], frame["num_sc"]
            frame.setdefault("jobs", [[(0, k - 1)]])
            if "pilot" in frame:
                pilot, h, sigma = frame["pilot"], frame["truth"], frame["sigma"]
            else:
                pilot, h, sigma = noisy_pilot(rng, frame, channel_of(frame, rng), frame.get("snr_db", SNR_DB))
            pilots.append(pilot)
            ranges = [r for job in frame["jobs"] for r in job]
            result = chest_interval.estimate(pilot, points, k, frame["num_layers"], frame["zc_length"],
                                             frame["zc_root"], frame["tap_window"], ranges)
            lost = frame.get("lost", False)
            base = head
            if not lost:
                head = (head + k) % RING_ENTRIES
            noise_true = int(round(sigma ** 2 * (1 << NOISE_FRAC)))
            frame_lines.append(
                f"{frame['frame_id']} {SIZE_CODE[points]} {frame['cp_len']} {frame['num_symbols']} {k} "
                f"{frame['num_layers']} {frame['zc_length']} {frame['zc_root']} {frame['tap_window']} "
                f"{base} {int(lost)} {result.noise_var} {int(frame.get('hold', False))} {len(frame['jobs'])} "
                f"{noise_true} {tenths(frame.get('interior_limit_db', INTERIOR_LIMIT_DB))} "
                f"{tenths(frame.get('edge_limit_db', EDGE_LIMIT_DB))} {tenths(noise_tolerance_db)} "
                f"{frame.get('gap', 3 * points)} "
                f"{tenths(frame.get('interval_tolerance_db', noise_tolerance_db))} "
                f"{tenths(frame.get('layer_limit_db', 0.0))}")
            for job in frame["jobs"]:
                fields = [index, len(job)]
                for first, last in list(job) + [(0, 0)] * (MAX_RANGES - len(job)):
                    fields += [first, last]
                job_lines.append(" ".join(str(v) for v in fields))
            classes = allocation_classes(k, ranges)
            for first, last, value in interval_noise(pilot, frame, ranges, result):
                interval_lines.append(f"{index} {first} {last} {value}")
            noise_lines += [str(int(value)) for value in result.subcarrier_noise_var]
            expected.append((result.channel, h, classes))
            blocks = result.blocks
            print(f"frame {frame['frame_id']}: N {points} K {k} L {frame['num_layers']} W {frame['tap_window']}: "
                  f"{len(blocks)} intervals, sum of P {sum(b.size for b in blocks)}, noise_var {result.noise_var} "
                  f"against {noise_true}, schedule "
                  f"{chest_interval.schedule(points, k, ranges, frame['tap_window'])} cycles")
        with open(outdir / f"pilots_p{phase}.txt", "w") as handle:
            for pilot in pilots:
                for a in range(stim.NUM_ANT):
                    for value in pilot[a]:
                        handle.write(f"{int(value.real)} {int(value.imag)}\n")
        with open(outdir / f"expected_p{phase}.txt", "w") as handle:
            for channel, truth, classes in expected:
                for a in range(stim.NUM_ANT):
                    for layer in range(stim.NUM_LAYERS):
                        for k_index in range(len(classes)):
                            value = channel[k_index, a, layer]
                            exact = truth[a, layer, k_index]
                            handle.write(f"{int(value.real)} {int(value.imag)} {exact.real:.3f} {exact.imag:.3f} "
                                         f"{classes[k_index]}\n")
        (outdir / f"frames_p{phase}.txt").write_text("\n".join(frame_lines) + "\n")
        (outdir / f"noise_p{phase}.txt").write_text("".join(line + "\n" for line in noise_lines))
        (outdir / f"intervals_p{phase}.txt").write_text("".join(line + "\n" for line in interval_lines))
        (outdir / f"jobs_p{phase}.txt").write_text("\n".join(job_lines) + "\n")
        pairs = [pair for frame in frames for pair in frame.get("pairs", [])]
        if pairs:
            (outdir / f"pairs_p{phase}.txt").write_text("\n".join(" ".join(str(v) for v in pair)
                                                                 for pair in pairs) + "\n")


def main():
    write_case(pathlib.Path(sys.argv[1]), PHASES, SEED, 0.0)


if __name__ == "__main__":
    main()
