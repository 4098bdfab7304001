#!/usr/bin/env python3
"""Stimulus and expected values for tb_front_fft."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import front_ref as ref  # noqa: E402

SEED = 20260111
REF_FRAC = 4

# ingress, estimator inverse, estimator layer, then the inverse and layer transforms built from the
# 11-stage structure with its leading stages left out
CONFIGS = [
    {"log2_max": 11, "skip": 0, "role": 0, "in_w": ref.INGRESS_IN_W, "modes": ref.INGRESS_MODES,
     "final": ref.INGRESS_FRAC},
    {"log2_max": 11, "skip": 0, "role": 1, "in_w": ref.TAP_W, "modes": "S" * 11, "final": 0},
    {"log2_max": 9, "skip": 0, "role": 2, "in_w": ref.LAYER_DATA_W, "modes": "T" * 9, "final": 0},
    {"log2_max": 11, "skip": 1, "role": 1, "in_w": ref.TAP_W, "modes": "S" * 11, "final": 0},
    {"log2_max": 11, "skip": 3, "role": 2, "in_w": ref.LAYER_DATA_W, "modes": "T" * 11, "final": 0},
]

# error bound against the exact transform, in output LSB, and relative to the
# block rms for the unscaled layer transform
BOUNDS = [1.5, 5.0]
RELATIVE_BOUND = 2.0 ** -12


def block_input(rng, kind, points, amplitude):
    if kind == "gauss":
        values = rng.standard_normal(points) + 1j * rng.standard_normal(points)
        values *= amplitude / 4
    elif kind == "uniform":
        values = rng.uniform(-1, 1, points) + 1j * rng.uniform(-1, 1, points)
        values *= amplitude
    elif kind == "tone":
        bin_index = rng.integers(points)
        values = amplitude * 0.7 * np.exp(2j * np.pi * bin_index * np.arange(points) / points)
    elif kind == "impulse":
        values = np.zeros(points, complex)
        values[rng.integers(points)] = amplitude * (1 - 1j)
    elif kind == "extreme":
        values = np.where(rng.integers(2, size=points) == 1, amplitude, -amplitude - 1).astype(complex)
        values = values + 1j * np.where(rng.integers(2, size=points) == 1, amplitude, -amplitude - 1)
    elif kind == "sparse":
        values = np.zeros(points, complex)
        width = max(1, points // 8)
        values[:width] = (rng.standard_normal(width) + 1j * rng.standard_normal(width)) * amplitude / 8
    else:
        raise ValueError(kind)
    re = np.clip(np.round(values.real), -amplitude - 1, amplitude)
    im = np.clip(np.round(values.imag), -amplitude - 1, amplitude)
    return re.astype(np.int64), im.astype(np.int64)


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    for index, config in enumerate(CONFIGS):
        log2_max = config["log2_max"]
        role = config["role"]
        top = log2_max - config["skip"]
        sizes = [top, top - 2, top - 2, top - 1, top, top - 2, top - 1, top, top - 2, top - 1, top - 2, top]
        kinds = ["gauss", "gauss", "tone", "uniform", "impulse", "extreme", "gauss", "sparse",
                 "uniform", "tone", "gauss", "gauss"]
        full = (1 << (config["in_w"] - 1)) - 1
        if index == 0:
            full = (1 << 15) - 1
        in_lines = []
        out_lines = []
        worst = 0.0
        for block, (log2_points, kind) in enumerate(zip(sizes, kinds)):
            points = 1 << log2_points
            amplitude = full if kind in ("extreme", "impulse") else full // 8
            if index == 0 and kind == "tone":
                amplitude = (1 << 15) * (1 << ref.fft_scale(points)) // points
            if role == 1:
                # the estimator's despread values keep their modulus below 2^20
                amplitude = int(full * 0.7) if kind in ("extreme", "impulse") else amplitude
            if role == 2 and kind != "extreme":
                amplitude = int(full / np.sqrt(points) / 4)
            re, im = block_input(rng, kind, points, amplitude)
            gap = int(rng.integers(0, 40)) if block % 3 == 2 else 0
            in_lines += ["0 0 0 0"] * gap
            if index == 0:
                in_re, in_im = re << ref.INGRESS_FRAC, im << ref.INGRESS_FRAC
            else:
                in_re, in_im = re, im
            for position in range(points):
                in_lines.append(f"1 {int(position == 0)} {in_re[position]} {in_im[position]}")
            out_re, out_im, width = ref.fft_sdf(in_re, in_im, log2_points, log2_max,
                                                config["in_w"], config["modes"])
            # exact transform in the same units, for the bound check
            exact = np.fft.fft(re + 1j * im)
            scale = {0: 2.0 ** ref.fft_scale(points) if role == 0 else 1.0,
                     1: float(points), 2: 1.0}[role]
            exact = exact / scale
            exact = exact[ref.bitreverse(np.arange(points), log2_points)]
            exact_re = np.round(exact.real * (1 << REF_FRAC)).astype(np.int64)
            exact_im = np.round(exact.imag * (1 << REF_FRAC)).astype(np.int64)
            if index == 0:
                final_re = ref.saturate(ref.round_shift(out_re, config["final"]), 16)
                final_im = ref.saturate(ref.round_shift(out_im, config["final"]), 16)
            else:
                final_re, final_im = out_re, out_im
            # a block with a saturated output carries no bound, and the shortened transforms are checked
            # bit-exact only, because their accuracy is that of transforms 1 and 2
            limit = (1 << 15) - 2 if index == 0 else (1 << (width - 1)) - 2
            inside = np.all(np.abs(exact.real) < limit) and np.all(np.abs(exact.imag) < limit)
            inside = inside and config["skip"] == 0
            # allowed error in 1/16 LSB of the checked output
            rms = float(np.sqrt(np.mean(np.abs(exact) ** 2)))
            bound = BOUNDS[role] if role < 2 else RELATIVE_BOUND * rms + 1.0
            allowed = int(np.ceil(bound * (1 << REF_FRAC))) if inside else -1
            error = np.maximum(np.abs(final_re * (1 << REF_FRAC) - exact_re),
                               np.abs(final_im * (1 << REF_FRAC) - exact_im))
            if inside:
                worst = max(worst, float(np.max(error)) / allowed)
            for position in range(points):
                out_lines.append(f"{log2_points} {out_re[position]} {out_im[position]} "
                                 f"{exact_re[position]} {exact_im[position]} {allowed}")
        (outdir / f"fft{index}_in.txt").write_text("\n".join(in_lines) + "\n")
        (outdir / f"fft{index}_out.txt").write_text("\n".join(out_lines) + "\n")
        print(f"transform {index}: model error {worst:.3f} of its bound")
        if worst > 1.0:
            print("model exceeds its stated bound")
            sys.exit(1)


if __name__ == "__main__":
    main()
