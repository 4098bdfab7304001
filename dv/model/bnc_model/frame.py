from dataclasses import dataclass, field

import numpy as np

from . import coding
from .channel import NUM_ANT, NUM_LAYERS, complex_gaussian

FFT_SHIFT = {512: 5, 1024: 5, 2048: 6}
FULL_SCALE = 32767

# mean complex sample power over the frame sits this far below a full-scale sine
BACKOFF_DB = 12.0


@dataclass
class FrameConfig:
    n: int
    ncp: int
    k: int
    symbols: int
    num_layers: int
    nzc: int
    root: int

    def check(self):
        if self.n not in FFT_SHIFT:
            raise ValueError("FFT size must be 512, 1024 or 2048")
        if not self.n // 32 <= self.ncp <= self.n // 4:
            raise ValueError("cyclic prefix out of range")
        if self.k % 64 or not 64 <= self.k <= min(1600, self.n - self.n // 8):
            raise ValueError("used subcarriers out of range")
        if not 1 <= self.symbols <= 13:
            raise ValueError("data symbols out of range")
        if not 1 <= self.num_layers <= NUM_LAYERS:
            raise ValueError("layer count out of range")
        if not is_prime(self.nzc) or not 1 <= self.root < self.nzc:
            raise ValueError("Zadoff-Chu length must be prime and the root below it")

    @property
    def layers(self):
        return list(range(self.num_layers))

    @property
    def symbol_length(self):
        return self.n + self.ncp

    @property
    def length(self):
        return (self.symbols + 1) * self.symbol_length


def is_prime(value):
    if value < 2:
        return False
    return all(value % factor for factor in range(2, int(value ** 0.5) + 1))


def used_bins(k, n):
    logical = np.arange(k)
    return np.where(logical < k // 2, n - k // 2 + logical, logical - k // 2 + 1)


def zadoff_chu(nzc, root):
    m = np.arange(nzc)
    # reduce the exponent first, so large lengths keep full phase accuracy
    phase = (root * m * (m + 1)) % (2 * nzc)
    return np.exp(-1j * np.pi * phase / nzc)


def pilot(config, root=None):
    bins = used_bins(config.k, config.n)
    root = config.root if root is None else root
    sequence = zadoff_chu(config.nzc, root)[np.arange(config.k) % config.nzc]
    values = np.zeros((config.k, NUM_LAYERS), dtype=complex)
    for layer in config.layers:
        values[:, layer] = sequence * (-1j) ** ((layer * bins) % 4)
    return values


@dataclass
class Job:
    user: int
    ranges: list
    layer_mask: int
    qm: int
    code: coding.Code
    codewords: int
    length: int
    rv: int = 0
    payloads: list = field(default=None, repr=False)

    @property
    def layers(self):
        return [layer for layer in range(NUM_LAYERS) if self.layer_mask >> layer & 1]

    @property
    def subcarriers(self):
        # ranges are (first, last), both inclusive
        return np.concatenate([np.arange(first, last + 1) for first, last in self.ranges])

    def capacity(self, config):
        return config.symbols * len(self.subcarriers) * len(self.layers) * self.qm

    def resource_elements(self, config):
        symbol, subcarrier, layer = np.meshgrid(
            np.arange(config.symbols), self.subcarriers, self.layers, indexing="ij")
        return symbol.reshape(-1), subcarrier.reshape(-1), layer.reshape(-1)


@dataclass
class Transmission:
    job: Job
    codewords: list


def fill_payloads(job, rng):
    if job.payloads is None:
        size = job.code.k_info - coding.CRC_W
        job.payloads = [rng.integers(0, 2, size, dtype=np.uint8) for _ in range(job.codewords)]
    return job.payloads


def data_grid(config, jobs, rng, poly=coding.CRC_POLY_RESET):
    grid = np.zeros((config.symbols, config.k, NUM_LAYERS), dtype=complex)
    occupied = np.zeros(grid.shape, dtype=bool)
    transmissions = []
    for job in jobs:
        if job.codewords * job.length != job.capacity(config):
            raise ValueError(f"user {job.user}: codewords do not fill the allocation")
        if job.length % job.qm:
            raise ValueError(f"user {job.user}: rate-matched length not a multiple of Qm")
        sent = [coding.transmit_codeword(job.code, payload, job.rv, job.length, job.qm, poly)
                for payload in fill_payloads(job, rng)]
        symbol, subcarrier, layer = job.resource_elements(config)
        if np.any(occupied[symbol, subcarrier, layer]):
            raise ValueError(f"user {job.user}: allocation overlaps another job")
        occupied[symbol, subcarrier, layer] = True
        grid[symbol, subcarrier, layer] = np.concatenate([item.symbols for item in sent])
        transmissions.append(Transmission(job, sent))
    return grid, transmissions


def ofdm_symbol(config, values):
    # unitary transform, so unit-power subcarriers give K / N power per sample
    spectrum = np.zeros((config.n,) + values.shape[1:], dtype=complex)
    spectrum[used_bins(config.k, config.n)] = values
    body = np.fft.ifft(spectrum, axis=0) * np.sqrt(config.n)
    return np.concatenate([body[-config.ncp:], body], axis=0)


def transmit_samples(config, grid, subcarriers=None, root=None):
    """Layer samples of the whole frame, shape (layers, length), from the given subcarriers only."""
    mask = np.ones((config.k, 1))
    if subcarriers is not None:
        mask = np.zeros((config.k, 1))
        mask[subcarriers] = 1
    symbols = [ofdm_symbol(config, pilot(config, root) * mask)]
    for index in range(config.symbols):
        symbols.append(ofdm_symbol(config, grid[index] * mask))
    return np.concatenate(symbols, axis=0).T


def apply_channel(samples, taps):
    layers = min(samples.shape[0], taps.matrices.shape[2])
    length = samples.shape[1]
    output = np.zeros((NUM_ANT, length + taps.length - 1), dtype=complex)
    for delay, matrix in zip(taps.delays, taps.matrices):
        output[:, delay:delay + length] += matrix[:, :layers] @ samples[:layers]
    return output


@dataclass
class SignalGroup:
    """Subcarriers that reach the antennas through their own channel, with their own pilot root."""
    subcarriers: np.ndarray
    taps: object
    root: int = None


@dataclass
class FrameSignal:
    config: FrameConfig
    taps: object
    grid: np.ndarray
    transmissions: list
    start: int = 0
    # subcarriers outside every group use taps and the frame's root
    groups: list = field(default_factory=list)

    def antenna_samples(self):
        config = self.config
        if not self.groups:
            return apply_channel(transmit_samples(config, self.grid), self.taps)
        rest = np.ones(config.k, dtype=bool)
        for group in self.groups:
            rest[group.subcarriers] = False
        parts = [SignalGroup(np.flatnonzero(rest), self.taps)] + list(self.groups)
        length = config.length + max(part.taps.length for part in parts) - 1
        output = np.zeros((NUM_ANT, length), dtype=complex)
        for part in parts:
            samples = apply_channel(transmit_samples(config, self.grid, part.subcarriers, part.root), part.taps)
            output[:, :samples.shape[1]] += samples
        return output


@dataclass
class Stream:
    samples: np.ndarray
    noise: float
    gain: float
    clipped: int
    frames: list
    float_samples: np.ndarray = field(repr=False, default=None)

    @property
    def frame_starts(self):
        return [frame.start for frame in self.frames]


def build_stream(frames, noise, rng, lead=0, tail=64, backoff_db=BACKOFF_DB, gain=None):
    """Frames back to back after lead idle samples, channel and noise applied, then quantized.

    noise is the complex noise variance per sample, relative to one unit-power layer
    through a unit-gain channel, so it is also the per-subcarrier noise of the
    unitary transform. One gain serves all four antennas.
    """
    position = lead
    for frame in frames:
        frame.start = position
        position += frame.config.length
    total = position + tail
    received = np.zeros((NUM_ANT, total + 64), dtype=complex)
    for frame in frames:
        output = frame.antenna_samples()
        received[:, frame.start:frame.start + output.shape[1]] += output
    received = received[:, :total]
    received += np.sqrt(noise) * complex_gaussian(rng, received.shape)
    if gain is None:
        # the same back-off also holds for the used bins after the FFT scaling
        active = received[:, lead:position]
        rms = np.sqrt(np.mean(np.abs(active) ** 2))
        spread = max(np.sqrt(frame.config.n / frame.config.k) * np.sqrt(frame.config.n)
                     * 2.0 ** -FFT_SHIFT[frame.config.n] for frame in frames)
        gain = FULL_SCALE * 10.0 ** (-backoff_db / 20.0) / (rms * max(1.0, spread))
    samples, clipped = quantize(received * gain)
    return Stream(samples, noise, gain, clipped, frames, received)


def quantize(values):
    real = np.round(values.real)
    imag = np.round(values.imag)
    outside = lambda part: np.count_nonzero((part > FULL_SCALE) | (part < -FULL_SCALE - 1))
    clipped = int(outside(real) + outside(imag))
    real = np.clip(real, -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    imag = np.clip(imag, -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    return real + 1j * imag, clipped


def pack_sample(value):
    in_phase = int(value.real) & 0xFFFF
    quadrature = int(value.imag) & 0xFFFF
    return quadrature << 16 | in_phase


def write_antenna_files(stream, prefix):
    """One file per antenna, in the testbench antenna-driver format."""
    names = []
    starts = set(stream.frame_starts)
    for antenna in range(NUM_ANT):
        name = f"{prefix}{antenna}.hex"
        with open(name, "w") as handle:
            for index, value in enumerate(stream.samples[antenna]):
                word = pack_sample(value)
                handle.write(f"F {word:08x}\n" if index in starts else f"{word:08x}\n")
        names.append(name)
    return names
