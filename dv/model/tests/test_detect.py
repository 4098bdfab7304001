import importlib.util
from pathlib import Path

import numpy as np
import pytest

from bnc_model import channel, coding, detect, receiver


def test_reciprocal_bound_and_range():
    values = np.concatenate([np.arange(1, 1 << 12), np.arange(1 << 12, 1 << 24, 7), [(1 << 24) - 1]])
    mantissa, shift, zero = detect.reciprocal(values)
    assert not np.any(zero)
    assert np.all((mantissa >= 1 << 17) & (mantissa < 1 << 18))
    assert np.all((shift >= 18) & (shift <= 41))
    error = np.abs(mantissa * 2.0 ** -shift.astype(float) * values - 1)
    assert error.max() < 2.0 ** -17


def test_reciprocal_edges():
    mantissa, shift, zero = detect.reciprocal(np.array([0, 1 << 23, (1 << 24) - 1]))
    assert zero.tolist() == [True, False, False]
    assert (mantissa[0], shift[0]) == ((1 << 18) - 1, 0)
    assert shift[1] == 41 and shift[2] == 41
    assert mantissa[1] == (1 << 18) - 1
    assert detect.reciprocal(np.array([1]))[1][0] == 18


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_demapper_against_float_maxlog(rng, qm):
    count = 3000
    bits = rng.integers(0, 2, qm * count)
    gains = rng.uniform(0.3, 0.99, count)
    noise = rng.uniform(0.005, 0.3, count)
    values = gains * coding.modulate(bits, qm) + np.sqrt(noise / 2) * (
        rng.standard_normal(count) + 1j * rng.standard_normal(count))
    s = np.clip(np.round(values.real * 4096), -32768, 32767) + 1j * np.clip(np.round(values.imag * 4096), -32768, 32767)
    bias = np.round(gains * 65536).astype(np.int64)
    variance = np.ceil(noise * 2 ** 24).astype(np.int64)
    fixed = detect.demap(s, bias, variance, qm)
    exact = coding.demap_maxlog(s / 4096, bias / 65536, variance / 2 ** 24, qm)
    # the 6-bit value is twice the natural max-log LLR, saturated
    assert np.max(np.abs(fixed - np.clip(np.round(2 * exact), -31, 31))) <= 1
    assert np.array_equal(np.sign(fixed)[np.abs(exact) > 0.5], np.sign(exact)[np.abs(exact) > 0.5])


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_demapper_matches_unit_reference(rng, qm):
    # the demapper testbench's generator restates the integer steps on Python integers
    path = Path(__file__).resolve().parents[2] / "unit" / "detect_demap" / "gen.py"
    spec = importlib.util.spec_from_file_location("demap_reference", path)
    reference = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(reference)
    count = 2000
    bits = rng.integers(0, 2, qm * count)
    gains = rng.uniform(0.3, 1.99, count)
    noise = rng.uniform(0.0005, 0.5, count)
    values = gains * coding.modulate(bits, qm) + np.sqrt(noise / 2) * (
        rng.standard_normal(count) + 1j * rng.standard_normal(count))
    s = np.clip(np.round(values.real * 4096), -32768, 32767) + 1j * np.clip(np.round(values.imag * 4096), -32768, 32767)
    bias = np.round(gains * 65536).astype(np.int64)
    variance = np.ceil(noise * 2 ** 24).astype(np.int64)
    fixed = detect.demap(s, bias, variance, qm)
    for index in range(count):
        lane = dict(bits=qm, s_re=int(s[index].real), s_im=int(s[index].imag), bias=int(bias[index]),
                    noise=int(variance[index]))
        assert fixed[index].tolist() == reference.demap(lane)[:qm]


def test_demapper_hand_case():
    # QPSK, b = 1, s = 0.25 + 0j, v = 0.5: d1 - d0 on the real axis is 4 x 0.25 / sqrt(2)
    llrs = detect.demap(np.array([1024 + 0j]), np.array([65536]), np.array([1 << 23]), 2)
    assert llrs.tolist() == [[3, 0]]
    assert detect.demap(np.array([-1024 + 0j]), np.array([65536]), np.array([0]), 2).tolist() == [[-31, 0]]


def test_detector_against_double_precision(rng):
    noise = 4.0
    matrices = np.stack([channel.kronecker_below(rng, 1000.0, 1e-3) * 3000 for _ in range(32)])
    weights = receiver.mmse_weights(matrices, noise)
    entry = detect.weight_entry(weights)
    assert np.all(np.maximum(np.abs(entry.w.real), np.abs(entry.w.imag)).max(axis=(1, 2)) >= 1 << 16)
    received = np.round(rng.normal(0, 3000, (32, 4))) + 1j * np.round(rng.normal(0, 3000, (32, 4)))
    result = detect.detect(entry, received, 4)
    exact = np.einsum("kla,ka->kl", weights.w, received) * 4096
    inside = np.all(np.abs(np.stack([exact.real, exact.imag])) < 32000, axis=0)
    assert np.max(np.abs(result.s - exact)[inside]) < 4
    assert np.allclose(result.bias, np.maximum(np.round(receiver.bias(weights) * 65536), 0), atol=1)
    effective = receiver.effective_noise(weights) * 2 ** 24
    assert np.all(result.noise >= 1)
    assert np.max(np.abs(result.noise - effective)) <= 2 ** 24 * 2 ** -16


def test_weight_entry_rounding_meets_accuracy_target(rng):
    noise = 1e-3
    matrices = np.stack([channel.kronecker_below(rng, 1000.0, noise) for _ in range(64)])
    weights = receiver.mmse_weights(matrices, noise)
    entry = detect.weight_entry(weights)
    rounded = entry.w * 2.0 ** entry.exponent[:, None, None]
    error = receiver.detector_error_db(rounded, weights.w, matrices, noise, rng)
    assert -120 < error < -38
    assert np.allclose(entry.g / 2 ** 16, weights.g, atol=2 ** -16)
