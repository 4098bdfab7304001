from dataclasses import dataclass

import numpy as np

NUM_ANT = 4
NUM_LAYERS = 4

# project correlation sets, exponential rho^|i-j|
MODERATE = {"receive": 0.5, "transmit": 0.3}
HIGH = {"receive": 0.9, "transmit": 0.7}

# power-delay profile of the default test channel, taps at 0, 3, 7 and 12 samples
PROFILE_DELAYS = (0, 3, 7, 12)
PROFILE_POWERS_DB = (0.0, -3.0, -6.0, -10.0)


def exponential_correlation(size, rho):
    index = np.arange(size)
    return np.asarray(rho) ** np.abs(index[:, None] - index[None, :])


def matrix_sqrt(matrix):
    # Hermitian square root, so that root root^H equals the matrix as the model needs
    values, vectors = np.linalg.eigh(matrix)
    values = np.clip(values, 0.0, None)
    return (vectors * np.sqrt(values)) @ vectors.conj().T


@dataclass
class Taps:
    delays: np.ndarray
    matrices: np.ndarray

    def frequency_response(self, bins, size):
        phase = np.exp(-2j * np.pi * np.outer(bins, self.delays) / size)
        return np.einsum("bt,trl->brl", phase, self.matrices)

    @property
    def length(self):
        return int(self.delays.max()) + 1


def complex_gaussian(rng, shape):
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)


def kronecker_taps(rng, receive=None, transmit=None, delays=PROFILE_DELAYS,
                   powers_db=PROFILE_POWERS_DB, layers=NUM_LAYERS, terms=None):
    """Taps h_l = sum_i Rr_i^(1/2) Hw Rt_i^(1/2) sqrt(p_l).

    Each term is (Rr, Rt, weight). One term with weight 1 is the rank-1 Kronecker
    model, several are the principal Kronecker model.
    """
    if terms is None:
        receive = exponential_correlation(NUM_ANT, MODERATE["receive"]) if receive is None else receive
        transmit = exponential_correlation(layers, MODERATE["transmit"]) if transmit is None else transmit
        terms = [(receive, transmit, 1.0)]
    powers = 10.0 ** (np.asarray(powers_db) / 10.0)
    powers = powers / powers.sum()
    matrices = np.zeros((len(delays), NUM_ANT, layers), dtype=complex)
    white = complex_gaussian(rng, (len(delays), NUM_ANT, layers))
    for receive_term, transmit_term, weight in terms:
        left = matrix_sqrt(receive_term)
        right = matrix_sqrt(transmit_term)
        matrices += np.sqrt(weight) * left[None] @ white @ right[None]
    matrices *= np.sqrt(powers)[:, None, None]
    return Taps(np.asarray(delays), matrices)


def flat_taps(matrix):
    matrix = np.asarray(matrix, dtype=complex)
    return Taps(np.array([0]), matrix[None])


def sample_correlation(channels):
    """Sample receive and transmit correlation, E[H H^H] and E[H^H H], trace-normalized."""
    channels = np.asarray(channels)
    receive = np.einsum("krl,ksl->rs", channels, channels.conj()) / len(channels)
    transmit = np.einsum("krl,krm->lm", channels.conj(), channels) / len(channels)
    receive *= len(receive) / np.trace(receive).real
    transmit *= len(transmit) / np.trace(transmit).real
    return receive, transmit


def gram(channel, noise):
    channel = np.asarray(channel)
    eye = np.eye(channel.shape[-1])
    return np.swapaxes(channel.conj(), -1, -2) @ channel + noise * eye


def random_unitary(rng, size):
    q, r = np.linalg.qr(complex_gaussian(rng, (size, size)))
    return q * (np.diag(r) / np.abs(np.diag(r)))


def conditioned_matrix(rng, condition, noise, layers=NUM_LAYERS, power=1.0):
    """4 x layers channel whose A = H^H H + noise I has the given condition number.

    The eigenvalues of A are spaced geometrically and the squared singular values
    of H average to power.
    """
    relative = condition ** -np.linspace(0.0, 1.0, layers)
    largest = (power + noise) / relative.mean()
    if largest / condition < noise:
        raise ValueError("noise too large for the requested condition number")
    singular = np.sqrt(largest * relative - noise)
    left = random_unitary(rng, NUM_ANT)[:, :layers]
    right = random_unitary(rng, layers)
    return (left * singular) @ right.conj().T


def kronecker_below(rng, limit, noise, correlation=HIGH, attempts=1000):
    """Flat Kronecker draw whose A has condition number at most limit."""
    receive = exponential_correlation(NUM_ANT, correlation["receive"])
    transmit = exponential_correlation(NUM_LAYERS, correlation["transmit"])
    for _ in range(attempts):
        matrix = kronecker_taps(rng, receive, transmit, delays=(0,), powers_db=(0.0,)).matrices[0]
        if condition_number(gram(matrix, noise)) <= limit:
            return matrix
    raise RuntimeError("no draw met the condition limit")


def condition_number(matrix):
    values = np.linalg.eigvalsh(matrix)
    return values[..., -1] / values[..., 0]


def dead_antenna(taps, antenna):
    matrices = taps.matrices.copy()
    matrices[:, antenna, :] = 0.0
    return Taps(taps.delays.copy(), matrices)


def zero_element(taps, antenna, layer):
    matrices = taps.matrices.copy()
    matrices[:, antenna, layer] = 0.0
    return Taps(taps.delays.copy(), matrices)


def orthogonal_columns(matrix, first, second):
    """Make columns first and second orthogonal, so A[first, second] is exactly zero."""
    matrix = np.array(matrix, dtype=complex)
    a = matrix[:, first]
    b = matrix[:, second]
    matrix[:, second] = b - a * (a.conj() @ b) / (a.conj() @ a)
    return matrix


def noise_variance(snr_db, signal_power=1.0):
    return signal_power * 10.0 ** (-snr_db / 10.0)
