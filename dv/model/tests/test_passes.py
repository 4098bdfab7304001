import itertools

import numpy as np
import pytest

from bnc_model import channel, coding, passes, receiver
from bnc_model.codes import project_code


def test_sigmoid_follows_tanh():
    x = np.linspace(-12, 12, 2401)
    approx = passes.sigmoid_tanh(x)
    assert passes.sigmoid_tanh(0.0) == 0.0
    assert passes.sigmoid_tanh(4.0) == 1.0 and passes.sigmoid_tanh(-4.0) == -1.0
    assert np.all(passes.sigmoid_tanh(np.array([5.0, 40.0])) == 1.0)
    assert np.allclose(approx, -passes.sigmoid_tanh(-x))
    assert np.all(np.diff(approx) >= 0)
    # the dissertation gives 5.35 % as the largest relative error
    away = np.abs(x) > 0.01
    assert np.max(np.abs(approx[away] / np.tanh(x[away] / 2) - 1)) < 0.0536


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_soft_symbol_is_the_expectation_over_the_constellation(qm, rng):
    llrs = rng.normal(0, 6, (50, qm))
    mean, variance = passes.soft_symbols(llrs, qm, exact=True)

    # brute force over every point with independent bit probabilities
    natural = llrs * passes.LLR_UNIT
    p_zero = 1 / (1 + np.exp(-natural))
    expected_mean = np.zeros(len(llrs), dtype=complex)
    expected_power = np.zeros(len(llrs))
    for bits in itertools.product((0, 1), repeat=qm):
        bits = np.array(bits, dtype=np.uint8)
        point = coding.modulate(bits, qm)[0]
        probability = np.prod(np.where(bits == 0, p_zero, 1 - p_zero), axis=1)
        expected_mean += probability * point
        expected_power += probability * abs(point) ** 2
    assert np.allclose(mean, expected_mean, atol=1e-12)
    assert np.allclose(variance, expected_power - np.abs(expected_mean) ** 2, atol=1e-12)


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_certain_bits_give_the_point_and_no_variance(qm, rng):
    bits = rng.integers(0, 2, (40, qm), dtype=np.uint8)
    llrs = np.where(bits == 0, 20, -20)
    mean, variance = passes.soft_symbols(llrs, qm)
    assert np.allclose(mean, coding.modulate(bits.reshape(-1), qm))
    assert np.allclose(variance, 0)


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_zero_llrs_are_the_zero_prior(qm):
    mean, variance = passes.soft_symbols(np.zeros((3, qm)), qm)
    re, im, var = passes.quantize_soft(mean, variance)
    assert np.all(re == 0) and np.all(im == 0)
    assert np.all(var == passes.VAR_ONE)


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_remapper_integers_follow_the_float_model(qm, rng):
    llrs = rng.integers(-127, 128, (3000, qm))
    llrs[:40] = 0
    re, im, var = passes.remap(llrs, qm)
    mean, variance = passes.soft_symbols(llrs, qm)
    # the remapper's specified accuracy against floating point with the same G
    assert np.max(np.abs(re / 64 - np.clip(mean.real, -2, 127 / 64))) <= 0.0079 + 1 / 128
    assert np.max(np.abs(im / 64 - np.clip(mean.imag, -2, 127 / 64))) <= 0.0079 + 1 / 128
    assert np.max(np.abs(var / 32 - np.minimum(variance, 63 / 32))) <= 0.0166 + 1 / 64
    assert np.all(re[:40] == 0) and np.all(im[:40] == 0) and np.all(var[:40] == passes.VAR_ONE)


def test_remapper_certain_bits(rng):
    for qm in (2, 4, 6, 8):
        bits = rng.integers(0, 2, (64, qm), dtype=np.uint8)
        re, im, var = passes.remap(np.where(bits == 0, 100, -100), qm)
        points = coding.modulate(bits.reshape(-1), qm)
        assert np.all(np.abs(re - points.real * 64) <= 0.5 + 1e-9)
        assert np.all(np.abs(im - points.imag * 64) <= 0.5 + 1e-9)
        assert np.all(var == 0)


def test_soft_store_formats_saturate():
    re, im, var = passes.quantize_soft(np.array([3 + 3j, -3 - 3j, 0.5 - 0.25j]), np.array([5.0, -1.0, 1.0]))
    assert list(re) == [127, -128, 32] and list(im) == [127, -128, -16]
    assert list(var) == [63, 0, 32]


def test_codeword_soft_follows_rate_matching_and_interleaving(rng):
    code = project_code("bg_4x24_z30")
    payload = rng.integers(0, 2, code.k_info - coding.CRC_W, dtype=np.uint8)
    sent = coding.transmit_codeword(code, payload, 1, 1000, 4)
    extrinsic = np.where(sent.codeword == 0, 40, -40)
    mean, variance = passes.codeword_soft(code, extrinsic, 1, 1000, 4, quantize=False)
    assert np.allclose(mean, sent.symbols)
    assert np.allclose(variance, 0)


def flat_case(rng, layers=2, elements=200, noise=0.01):
    h = channel.kronecker_below(rng, 1000, noise)[:, :layers]
    weights = receiver.mmse_weights(np.broadcast_to(h, (elements, 4, layers)), noise)
    bits = rng.integers(0, 2, elements * layers * 2, dtype=np.uint8)
    x = coding.modulate(bits, 2).reshape(elements, layers)
    y = np.einsum("kal,kl->ka", np.broadcast_to(h, (elements, 4, layers)), x)
    return weights, x, y


def test_perfect_priors_cancel_every_other_layer(rng):
    weights, x, y = flat_case(rng)
    elements, layers = x.shape
    for layer in range(layers):
        own = np.full(elements, layer)
        output = passes.ic_detect(weights.w, weights.g, weights.noise_gain, y, own, x, np.zeros((elements, layers)))
        assert np.allclose(output.s, weights.g[:, layer, layer] * x[:, layer])
        assert np.allclose(output.bias, weights.g[:, layer, layer].real)
        assert np.allclose(output.noise, weights.noise_gain[:, layer])


def test_zero_prior_is_the_first_pass(rng):
    weights, x, y = flat_case(rng, layers=3)
    elements, layers = x.shape
    for layer in range(layers):
        own = np.full(elements, layer)
        output = passes.ic_detect(weights.w, weights.g, weights.noise_gain, y, own,
                                  np.zeros((elements, layers), dtype=complex), np.ones((elements, layers)))
        first = receiver.detect(weights, y)[:, layer]
        assert np.allclose(output.s, first)
        assert np.allclose(output.noise, receiver.effective_noise(weights)[:, layer])


def test_effective_noise_never_falls_below_the_noise_gain(rng):
    weights, x, y = flat_case(rng, layers=4, noise=1e-6)
    elements, layers = x.shape
    variance = rng.uniform(0, 2, (elements, layers))
    for layer in range(layers):
        output = passes.ic_detect(weights.w, weights.g, weights.noise_gain, y, np.full(elements, layer),
                                  np.zeros((elements, layers), dtype=complex), variance)
        assert np.all(output.noise >= weights.noise_gain[:, layer])
        assert np.all(output.noise > 0)


def test_pass_loop_cancels_a_decoded_neighbour(rng):
    """A low-rate QPSK codeword on layer 0 decodes at once, and the 16-QAM codeword beside it on the
    correlated layer 1 fails its first pass and decodes after cancellation."""
    code = project_code("bg_4x24_z30")
    elements = 768
    h = np.array([[1.0, 0.95], [0.9, 1.0], [0.3, 0.25], [0.2, 0.3]], dtype=complex)
    # layer 0 decodes at once in every draw at this noise, and from about 0.02 only in some
    noise = 0.0125
    weights = receiver.mmse_weights(np.broadcast_to(h, (elements, 4, 2)), noise)
    entry = passes.EntryWeights(weights.w, weights.g, weights.noise_gain)

    jobs = []
    grid = np.zeros((1, elements, 4), dtype=complex)
    sent = []
    for layer, qm, length in ((0, 2, 1536), (1, 4, 3072)):
        payload = rng.integers(0, 2, code.k_info - coding.CRC_W, dtype=np.uint8)
        codeword = coding.transmit_codeword(code, payload, 0, length, qm)
        grid[0, :, layer] = codeword.symbols
        sent.append(codeword.info)
        where = (np.zeros(elements, dtype=np.int64), np.arange(elements), np.full(elements, layer))
        jobs.append(passes.PassJob(code, qm, 0, length, 1, max_passes=3, weight=4, elements=where))
    y = np.einsum("al,skl->ska", h, grid[..., :2])
    y = y + np.sqrt(noise / 2) * (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape))
    receiver_loop = passes.PassReceiver(y, entry, 2, jobs)
    states = receiver_loop.run_rounds()
    first, second = states
    assert first.passes == 1 and first.crc_pass and np.array_equal(first.decoded[-1], sent[0])
    assert not second.history[0].crc_pass
    assert second.crc_pass and second.passes >= 2 and np.array_equal(second.decoded[-1], sent[1])
    assert len(second.harq) == second.passes - 1
