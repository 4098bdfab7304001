#!/usr/bin/env python3
"""Stimulus and expected values for tb_front_chest."""

import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "front_fft"))
import front_ref as ref  # noqa: E402
import front_stim as stim  # noqa: E402

SEED = 20260113
SIZE_CODE = {512: 0, 1024: 1, 2048: 2}
AMPLITUDE = 1000.0
SNR_DB = 40.0
# away from the band edges and DC the estimate must be this close to the true channel
INTERIOR_MARGIN = 48
INTERIOR_LIMIT_DB = -24.0
# the subcarriers next to the band edges and DC, where the guard and DC fill matter
EDGE_MARGIN = 16
EDGE_LIMIT_DB = -25.0

# frames of each phase; 'hold' frames stay in the ring until a lost frame is reported
PHASES = [
    [
        dict(frame_id=31, points=2048, num_sc=1600, num_layers=4, tap_window=256, zc_length=1597, zc_root=25,
             hold=True, allocation=(0, 99)),
        dict(frame_id=32, points=2048, num_sc=1598, num_layers=3, tap_window=300, zc_length=1601, zc_root=1600,
             hold=True),
        dict(frame_id=33, points=1024, num_sc=8, num_layers=1, tap_window=1, zc_length=7, zc_root=3, lost=True),
        dict(frame_id=34, points=1024, num_sc=896, num_layers=2, tap_window=128, zc_length=887, zc_root=7,
             allocation=(796, 895)),
        dict(frame_id=35, points=512, num_sc=448, num_layers=4, tap_window=64, zc_length=443, zc_root=100),
        dict(frame_id=36, points=512, num_sc=446, num_layers=4, tap_window=128, zc_length=2, zc_root=1),
    ],
    [
        dict(frame_id=37, points=512, num_sc=400, num_layers=4, tap_window=100, zc_length=397, zc_root=396),
        dict(frame_id=38, points=1024, num_sc=800, num_layers=4, tap_window=200, zc_length=797, zc_root=2),
        # below 16 subcarriers DC and the guard stay empty, so the edges are only bounded loosely
        dict(frame_id=39, points=512, num_sc=12, num_layers=1, tap_window=16, zc_length=11, zc_root=4,
             edge_limit_db=3.0),
    ],
]


def edge_mask(k):
    index = np.arange(k)
    return (index < EDGE_MARGIN) | (index >= k - EDGE_MARGIN) | \
        ((index >= k // 2 - EDGE_MARGIN) & (index < k // 2 + EDGE_MARGIN))


def tenths(value_db):
    return int(round(10 * value_db))


def write_case(outdir, phases, seed, noise_tolerance_db):
    """Write the phases; noise_tolerance_db = 0 reports noise_var against the stimulus without a limit."""
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    for phase, frames in enumerate(phases):
        pilots = []
        frame_lines = []
        expected = []
        truth = []
        head = 0
        for frame in frames:
            frame.setdefault("cp_len", frame["points"] // 16)
            frame.setdefault("num_symbols", 1)
            points, k = frame["points"], frame["num_sc"]
            channel = stim.kronecker_taps(rng, (0, 3, 7, 12), (0, -3, -6, -10))
            spectra, h = stim.frame_spectra(rng, frame, channel)
            snr_db = frame.get("snr_db", SNR_DB)
            sigma = AMPLITUDE * 10 ** (-snr_db / 20)
            pilot = spectra[0] * AMPLITUDE
            pilot += sigma * (rng.standard_normal(pilot.shape) + 1j * rng.standard_normal(pilot.shape)) / np.sqrt(2)
            pilot = np.clip(np.round(pilot.real), -32768, 32767) + 1j * np.clip(np.round(pilot.imag), -32768, 32767)
            pilots.append(pilot)
            noise_total = 0
            noise_taps = 0
            estimates = []
            for a in range(stim.NUM_ANT):
                estimate, noise, taps = ref.chest_antenna(pilot[a], points, k, frame["zc_length"],
                                                          frame["zc_root"], frame["num_layers"],
                                                          frame["tap_window"])
                estimates.append(estimate)
                noise_total += noise
                noise_taps = taps
            noise_var = ref.noise_var(noise_total, noise_taps, points, k)
            lost = frame.get("lost", False)
            base = head
            if not lost:
                head = (head + k) % ref.RING_ENTRIES
            allocation = frame.get("allocation", (-1, -1))
            # stimulus noise variance in noise_var units
            noise_true = int(round(sigma ** 2 * (1 << ref.NOISE_FRAC)))
            interior_limit = frame.get("interior_limit_db", INTERIOR_LIMIT_DB)
            edge_limit = frame.get("edge_limit_db", EDGE_LIMIT_DB)
            frame_lines.append(
                f"{frame['frame_id']} {SIZE_CODE[points]} {frame['cp_len']} {frame['num_symbols']} {k} "
                f"{frame['num_layers']} {frame['zc_length']} {frame['zc_root']} {frame['tap_window']} "
                f"{base} {int(lost)} {noise_var} {int(frame.get('hold', False))} {allocation[0]} {allocation[1]} "
                f"{noise_true} {tenths(interior_limit)} {tenths(edge_limit)} {tenths(noise_tolerance_db)}")
            expected.append(estimates)
            truth.append(np.transpose(h, (1, 2, 0)) * AMPLITUDE)
            # model error against the true channel, in the interior and in the allocation
            error = np.array(estimates)[:, :frame["num_layers"]] - truth[-1][:, :frame["num_layers"]]
            power = np.abs(truth[-1][:, :frame["num_layers"]]) ** 2
            index = np.arange(k)
            interior = (index >= INTERIOR_MARGIN) & (index < k - INTERIOR_MARGIN) & \
                (np.abs(index - (k // 2 - 0.5)) > INTERIOR_MARGIN)
            if interior.any() and not lost:
                value = 10 * np.log10(np.mean(np.abs(error[..., interior]) ** 2) / np.mean(power[..., interior]))
                edge = edge_mask(k)
                edge_value = 10 * np.log10(np.mean(np.abs(error[..., edge]) ** 2) / np.mean(power[..., edge]))
                ratio = 10 * np.log10(noise_var / noise_true) if noise_var else float("nan")
                print(f"frame {frame['frame_id']}: N {points} K {k} L {frame['num_layers']} W {frame['tap_window']} "
                      f"SNR {snr_db:.0f} dB: model interior error {value:.1f} dB, edge error {edge_value:.1f} dB, "
                      f"noise_var {noise_var} against {noise_true} ({ratio:+.2f} dB)")
        with open(outdir / f"pilots_p{phase}.txt", "w") as handle:
            for pilot in pilots:
                for a in range(stim.NUM_ANT):
                    for value in pilot[a]:
                        handle.write(f"{int(value.real)} {int(value.imag)}\n")
        with open(outdir / f"expected_p{phase}.txt", "w") as handle:
            for estimates, true in zip(expected, truth):
                for a in range(stim.NUM_ANT):
                    for layer in range(stim.NUM_LAYERS):
                        for value, exact in zip(estimates[a][layer], true[a][layer]):
                            handle.write(f"{int(value.real)} {int(value.imag)} "
                                         f"{exact.real:.3f} {exact.imag:.3f}\n")
        (outdir / f"frames_p{phase}.txt").write_text("\n".join(frame_lines) + "\n")
    (outdir / "limits.txt").write_text(f"{INTERIOR_MARGIN} {EDGE_MARGIN}\n")


def main():
    write_case(pathlib.Path(sys.argv[1]), PHASES, SEED, 0.0)


if __name__ == "__main__":
    main()
