import numpy as np

from bnc_model import channel


def test_kronecker_sample_correlation(rng):
    receive = channel.exponential_correlation(4, 0.5)
    transmit = channel.exponential_correlation(4, 0.3)
    draws = [channel.kronecker_taps(rng, receive, transmit).matrices for _ in range(4000)]
    matrices = np.concatenate(draws)
    estimated_receive, estimated_transmit = channel.sample_correlation(matrices)
    assert np.max(np.abs(estimated_receive - receive)) < 0.05
    assert np.max(np.abs(estimated_transmit - transmit)) < 0.05


def test_kronecker_high_correlation_and_profile(rng):
    receive = channel.exponential_correlation(4, channel.HIGH["receive"])
    transmit = channel.exponential_correlation(4, channel.HIGH["transmit"])
    draws = np.stack([channel.kronecker_taps(rng, receive, transmit).matrices for _ in range(4000)])
    estimated_receive, estimated_transmit = channel.sample_correlation(draws.reshape(-1, 4, 4))
    assert np.max(np.abs(estimated_receive - receive)) < 0.05
    assert np.max(np.abs(estimated_transmit - transmit)) < 0.05

    # tap powers follow the profile and sum to one per element
    powers = np.mean(np.abs(draws) ** 2, axis=(0, 2, 3))
    expected = 10 ** (np.array(channel.PROFILE_POWERS_DB) / 10)
    assert np.allclose(powers, expected / expected.sum(), rtol=0.1)


def test_principal_kronecker_terms(rng):
    first = (channel.exponential_correlation(4, 0.8), channel.exponential_correlation(4, 0.2), 0.5)
    second = (channel.exponential_correlation(4, 0.1), channel.exponential_correlation(4, 0.7), 0.5)
    draws = [channel.kronecker_taps(rng, terms=[first, second], delays=(0,), powers_db=(0,)).matrices
             for _ in range(4000)]
    vectors = np.concatenate(draws).transpose(0, 2, 1).reshape(-1, 16)
    sample = vectors.T @ vectors.conj() / len(vectors)
    # one white matrix drives every term, so the correlation is B B^H with B the summed roots
    root = sum(np.sqrt(weight) * np.kron(channel.matrix_sqrt(t), channel.matrix_sqrt(r))
               for r, t, weight in [first, second])
    assert np.max(np.abs(sample - root @ root.conj().T)) < 0.15


def test_conditioned_matrix(rng):
    for condition in (1.0, 10.0, 1000.0):
        for noise in (1e-4, 1e-3):
            matrix = channel.conditioned_matrix(rng, condition, noise)
            assert np.isclose(channel.condition_number(channel.gram(matrix, noise)), condition, rtol=1e-9)
            assert np.isclose(np.mean(np.abs(matrix) ** 2) * 4, 1.0)


def test_corner_channels(rng):
    taps = channel.kronecker_taps(rng)
    dead = channel.dead_antenna(taps, 2)
    assert not np.any(dead.matrices[:, 2, :]) and np.any(dead.matrices[:, 1, :])
    zero = channel.zero_element(taps, 3, 1)
    assert np.count_nonzero(zero.matrices == 0) == len(taps.delays)

    matrix = channel.orthogonal_columns(taps.matrices[0], 0, 1)
    a = channel.gram(matrix, 1e-3)
    assert abs(a[1, 0]) < 1e-14 and abs(a[0, 1]) < 1e-14


def test_kronecker_below_limit(rng):
    values = [channel.condition_number(channel.gram(channel.kronecker_below(rng, 1000.0, 1e-3), 1e-3))
              for _ in range(50)]
    assert max(values) <= 1000.0
    assert max(values) > 100.0
