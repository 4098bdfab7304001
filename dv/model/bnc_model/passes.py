from dataclasses import dataclass, field

import numpy as np

from . import coding, detect

# soft-store formats
SOFT_W = 8
SOFT_FRAC = 6
VAR_W = 6
VAR_FRAC = 5
VAR_ONE = 1 << VAR_FRAC

# sigmoid-like tanh of the "Hardware implementation of MIMO transceiver" dissertation,
# section 4.3, equation (23), with epsilon = 4, gamma = 2 / epsilon and lambda = 1 / epsilon^2
EPSILON = 4.0
GAMMA = 2.0 / EPSILON
LAMBDA = 1.0 / EPSILON ** 2

# one LLR step of the demapper and the decoder is half a natural unit
LLR_UNIT = 0.5


def sigmoid_tanh(x):
    """G(x), which follows tanh(x / 2) within the dissertation's 5.35 %."""
    x = np.asarray(x, dtype=float)
    inner = np.clip(x, -EPSILON, EPSILON)
    return np.where(inner < 0, inner * (GAMMA + LAMBDA * inner), inner * (GAMMA - LAMBDA * inner))


def soft_bits(llrs, exact=False):
    """Mean of 1 - 2b for LLRs in decoder units, positive favouring 0."""
    natural = np.asarray(llrs, dtype=float) * LLR_UNIT
    return np.tanh(natural / 2) if exact else sigmoid_tanh(natural)


def axis_moments(means):
    """Mean and second moment of one Gray axis from independent bit means, last axis c0 .. c(q-1).

    The axis amplitude is s_(q-1) at the innermost level and s_j (2^(q-1-j) - inner) above it,
    so with independent bits each level multiplies out in expectation.
    """
    means = np.asarray(means, dtype=float)
    q = means.shape[-1]
    mean = means[..., q - 1]
    square = np.ones(means.shape[:-1])
    for level in range(q - 2, -1, -1):
        step = float(1 << (q - 1 - level))
        square = step * step - 2 * step * mean + square
        mean = means[..., level] * (step - mean)
    return mean, square


def soft_symbols(llrs, qm, exact=False):
    """Soft symbol and variance per resource element from its Qm bit LLRs, shape (..., qm)."""
    means = soft_bits(llrs, exact)
    scale = coding.MOD_SCALE[qm]
    mean_re, square_re = axis_moments(means[..., 0::2])
    mean_im, square_im = axis_moments(means[..., 1::2])
    mean = (mean_re + 1j * mean_im) * scale
    variance = (square_re - mean_re ** 2 + square_im - mean_im ** 2) * scale ** 2
    return mean, np.maximum(variance, 0.0)


def quantize_soft(mean, variance):
    """Soft-store values: (re, im) with SOFT_FRAC fraction bits and the variance with VAR_FRAC."""
    limit = 1 << (SOFT_W - 1)
    re = np.clip(np.round(np.real(mean) * (1 << SOFT_FRAC)), -limit, limit - 1).astype(np.int64)
    im = np.clip(np.round(np.imag(mean) * (1 << SOFT_FRAC)), -limit, limit - 1).astype(np.int64)
    var = np.clip(np.round(np.asarray(variance) * (1 << VAR_FRAC)), 0, (1 << VAR_W) - 1).astype(np.int64)
    return re, im, var


# remapper constants: 2^16 times the QAM scale, and 2^16 times its square
REMAP_SCALE = {2: 46341, 4: 20724, 6: 10112, 8: 5026}
REMAP_POWER = {2: 32768, 4: 6554, 6: 1560, 8: 386}


def remap(llrs, qm):
    """Soft-store values (re, im, variance) of resource elements from their extrinsic LLRs, shape (..., qm),
    in the remapper's integer arithmetic."""
    llrs = np.asarray(llrs, dtype=np.int64)
    magnitude = np.minimum(np.abs(llrs), 8)
    g = np.sign(llrs) * (16 * magnitude - magnitude * magnitude)
    k = qm // 2
    scale = REMAP_SCALE.get(qm, REMAP_SCALE[8])
    power = REMAP_POWER.get(qm, REMAP_POWER[8])
    components = []
    variance_sum = 0
    for axis in range(2):
        bits = g[..., axis::2]
        t = np.full(llrs.shape[:-1], 1 << 18, dtype=np.int64)
        u = t.copy()
        for n in range(k - 1, 0, -1):
            step = k - n
            product = bits[..., n] * t
            assert np.all(product % 64 == 0)
            product //= 64
            t = (1 << (step + 18)) - product
            u = (1 << (2 * step + 18)) - (product << (step + 1)) + u
        amplitude = bits[..., 0] * t
        mean = (amplitude + (1 << 11)) >> 12
        components.append(np.clip((mean * scale + (1 << 21)) >> 22, -128, 127))
        variance_sum = variance_sum + np.maximum((u << 6) - mean * mean, 0)
    q = np.minimum(variance_sum >> 12, (1 << 21) - 1)
    variance = np.minimum((q * power + (1 << 22)) >> 23, (1 << VAR_W) - 1)
    return components[0], components[1], variance


def soft_values(re, im, var):
    return (np.asarray(re) + 1j * np.asarray(im)) / (1 << SOFT_FRAC), np.asarray(var) / (1 << VAR_FRAC)


def codeword_soft(code, extrinsic, rv, length, qm, exact=False, quantize=True):
    """Soft symbols of one codeword's resource elements from its decoder extrinsic LLRs.

    Every rate-matched bit takes the extrinsic value of its circular-buffer position, and the
    bits are interleaved into symbols as on transmission.
    """
    positions = coding.circular_positions(code, rv, length)
    bits = coding.interleave(np.asarray(extrinsic)[positions], qm).reshape(-1, qm)
    if quantize:
        return soft_values(*remap(bits, qm))
    return soft_symbols(bits, qm, exact)


# interference-cancelling detection

@dataclass
class IcOutput:
    s: np.ndarray
    bias: np.ndarray
    noise: np.ndarray


def ic_detect(w, g, noise_gain, y, layer, prior_mean, prior_var):
    """s_n = w_n y - sum over m != n of g_nm s_m in double precision, per resource element.

    w (R, L, A), g (R, L, L), noise_gain (R, L), y (R, A), layer (R,), prior_mean and prior_var
    (R, L) with the element's own layer ignored. Bias is g_nn and the effective noise
    nu_n + sum over m != n of |g_nm|^2 v_m.
    """
    rows = np.arange(len(layer))
    own = np.zeros(prior_mean.shape, dtype=bool)
    own[rows, layer] = True
    mean = np.where(own, 0.0, prior_mean)
    var = np.where(own, 0.0, prior_var)
    g_row = g[rows, layer]
    s = np.einsum("ra,ra->r", w[rows, layer], y) - np.einsum("rm,rm->r", g_row, mean)
    bias = g_row[rows, layer].real
    noise = noise_gain[rows, layer] + np.sum(np.abs(g_row) ** 2 * var, axis=-1)
    return IcOutput(s, bias, noise)


def detector_format(output, layers):
    """Detector output rounded to the demapper's input formats (s, bias, noise).

    Only the first `layers` columns of G count, as in the sweep.
    """
    s = output.s * (1 << detect.SYM_FRAC)
    limit = 1 << 15
    s = np.clip(np.round(s.real), -limit, limit - 1) + 1j * np.clip(np.round(s.imag), -limit, limit - 1)
    bias = np.clip(np.round(output.bias * (1 << detect.BIAS_FRAC)), 0, (1 << 17) - 1).astype(np.int64)
    noise = np.clip(np.ceil(output.noise * (1 << detect.NOISE_FRAC)), 1, (1 << detect.NOISE_FRAC) - 1)
    return s, bias, noise.astype(np.int64)


# weights as the detector holds them

@dataclass
class EntryWeights:
    w: np.ndarray
    g: np.ndarray
    noise_gain: np.ndarray

    @classmethod
    def from_entry(cls, entry, layers):
        w = entry.w * 2.0 ** entry.exponent[:, None, None]
        g = entry.g / 2.0 ** detect.GAIN_FRAC
        g = np.where(np.arange(g.shape[-1])[None, None, :] < layers, g, 0)
        noise_gain = entry.noise_gain / 2.0 ** detect.NGAIN_FRAC
        return cls(w, g, noise_gain)


# receiver pass loop

NO_OWNER = -1


@dataclass
class CodewordState:
    job: int
    index: int
    elements: tuple
    passes: int = 0
    crc_pass: bool = False
    dropped: bool = False
    soft: tuple = None
    # what other passes read when publishing lags by a round
    visible: tuple = None
    lagging: tuple = None
    published: int = 0
    history: list = field(default_factory=list)
    decoded: list = field(default_factory=list)
    harq: list = field(default_factory=list)


@dataclass
class PassJob:
    code: coding.Code
    qm: int
    rv: int
    length: int
    num_cw: int
    max_passes: int
    weight: int = 0
    prior: list = None
    poly: int = coding.CRC_POLY_RESET
    elements: tuple = None
    # sent symbols in element order, for margins taken around them
    truth: np.ndarray = None


class PassReceiver:
    """One frame's codewords through pass 0 and the interference-cancelling passes.

    symbols are the frame's received data symbols (D, K, A) in FFT units, weights an
    EntryWeights per subcarrier, jobs a list of PassJob whose elements hold the
    resource elements (symbol, subcarrier, layer) in codeword order.
    """

    def __init__(self, symbols, weights, layers, jobs, first=None):
        self.symbols = symbols
        self.weights = weights
        self.layers = layers
        self.jobs = jobs
        d, k, _ = symbols.shape
        self.owner = np.full((d, k, 4), NO_OWNER, dtype=np.int64)
        self.aborted = set()
        self.stale = False
        self.codewords = []
        for job_index, job in enumerate(jobs):
            symbol, subcarrier, layer = job.elements
            per = job.length // job.qm
            for index in range(job.num_cw):
                part = slice(index * per, (index + 1) * per)
                elements = (symbol[part], subcarrier[part], layer[part])
                self.owner[elements] = len(self.codewords)
                self.codewords.append(CodewordState(job_index, index, elements))
        # first-pass detector output (s, bias, noise) in detector formats, per frame element
        self.first = first

    def prior(self, state, noise_factor=1.0):
        """Soft mean and variance of every layer at the codeword's elements, (R, 4)."""
        symbol, subcarrier, _ = state.elements
        width = self.weights.g.shape[-1]
        mean = np.zeros((len(symbol), width), dtype=complex)
        var = np.ones((len(symbol), width))
        for layer in range(self.layers):
            owners = self.owner[symbol, subcarrier, layer]
            for owner in np.unique(owners):
                if owner == NO_OWNER:
                    continue
                other = self.codewords[owner]
                soft = other.visible if self.stale else other.soft
                if soft is None or other.job in self.aborted:
                    continue
                rows = np.flatnonzero(owners == owner)
                position = self.position_of(other, symbol[rows], subcarrier[rows], layer)
                mean[rows, layer] = soft[0][position]
                var[rows, layer] = soft[1][position]
        return mean, var

    @staticmethod
    def position_of(state, symbol, subcarrier, layer):
        key = (state.elements[0] * 4096 + state.elements[1]) * 4 + state.elements[2]
        order = np.argsort(key)
        wanted = (symbol * 4096 + subcarrier) * 4 + layer
        return order[np.searchsorted(key[order], wanted)]

    def detect(self, state, noise_factor=1.0, rng=None):
        job = self.jobs[state.job]
        symbol, subcarrier, layer = state.elements
        if state.passes == 0 and self.first is not None:
            s, bias, noise = (value[symbol, subcarrier, layer] for value in self.first)
        else:
            mean, var = self.prior(state)
            weights = self.weights
            output = ic_detect(weights.w[subcarrier], weights.g[subcarrier], weights.noise_gain[subcarrier],
                               self.symbols[symbol, subcarrier], layer, mean, var)
            s, bias, noise = detector_format(output, self.layers)
        if noise_factor != 1.0 and job.truth is not None:
            # scale the detector error around the sent symbols, so a margin can be taken both ways
            per = job.length // job.qm
            sent = job.truth[state.index * per:(state.index + 1) * per] * bias * 2.0 ** (detect.SYM_FRAC
                                                                                        - detect.BIAS_FRAC)
            s = sent + (s - sent) * np.sqrt(noise_factor)
            s = np.clip(np.round(s.real), -32768, 32767) + 1j * np.clip(np.round(s.imag), -32768, 32767)
            noise = np.clip(np.ceil(noise * noise_factor), 1, (1 << detect.NOISE_FRAC) - 1).astype(np.int64)
        elif noise_factor != 1.0:
            # extra detector noise, for the margin check
            extra = (noise_factor - 1) * noise * 2.0 ** (2 * detect.SYM_FRAC - detect.NOISE_FRAC)
            s = s + np.sqrt(extra / 2) * (rng.standard_normal(len(s)) + 1j * rng.standard_normal(len(s)))
            s = np.clip(np.round(s.real), -32768, 32767) + 1j * np.clip(np.round(s.imag), -32768, 32767)
            noise = np.minimum(np.ceil(noise * noise_factor), (1 << detect.NOISE_FRAC) - 1).astype(np.int64)
        return detect.demap(s, bias, noise, job.qm).reshape(-1)

    def run_pass(self, index, noise_factor=1.0, rng=None, publish=True):
        """Detect, decode and (unless told otherwise) publish one pass of codeword index."""
        state = self.codewords[index]
        job = self.jobs[state.job]
        llrs = self.detect(state, noise_factor, rng)
        prior = None if job.prior is None else job.prior[state.index]
        received = coding.receive_codeword(job.code, llrs, job.rv, job.qm, prior=prior, poly=job.poly)
        state.passes += 1
        state.history.append(received)
        state.crc_pass = bool(received.crc_pass)
        state.decoded.append(received.info)
        if not received.crc_pass:
            state.harq.append(received.l_in)
        if publish:
            self.publish(index, received)
        return received

    def publish(self, index, received):
        state = self.codewords[index]
        job = self.jobs[state.job]
        state.soft = codeword_soft(job.code, received.result.extrinsic, job.rv, job.length, job.qm)
        state.published = state.passes

    def eligible(self, index):
        state = self.codewords[index]
        job = self.jobs[state.job]
        return (state.published == state.passes and state.passes >= 1 and not state.crc_pass
                and state.passes < job.max_passes and job.weight > 0 and state.job not in self.aborted
                and not state.dropped)

    def abort(self, job_index):
        self.aborted.add(job_index)

    def run_rounds(self, noise_factor=1.0, rng=None, order="jacobi", rounds=None):
        """Every codeword's first pass, then rounds of extra passes until none is eligible.

        With order "jacobi" every pass of a round reads the soft values published before the
        round, and with "serial" (or "reverse", in descending codeword order) each pass sees the
        passes before it in the same round.
        """
        # with "stale" every pass reads the soft values published two rounds before it, so the
        # first extra passes see none of the first passes, as when they are granted ahead of them
        self.stale = order == "stale"
        serial = order in ("serial", "reverse")
        sequence = list(range(len(self.codewords)))
        if order == "reverse":
            sequence.reverse()
        for index in sequence:
            if not self.codewords[index].dropped:
                self.run_pass(index, noise_factor, rng, publish=serial)
        if not serial:
            for index, state in enumerate(self.codewords):
                if state.history:
                    self.publish(index, state.history[-1])
        count = 0
        while rounds is None or count < rounds:
            chosen = [index for index in sequence if self.eligible(index)]
            if not chosen:
                break
            if self.stale:
                for state in self.codewords:
                    state.visible, state.lagging = state.lagging, state.soft
            for index in chosen:
                self.run_pass(index, noise_factor, rng, publish=serial)
            if not serial:
                for index in chosen:
                    self.publish(index, self.codewords[index].history[-1])
            count += 1
        return self.codewords
