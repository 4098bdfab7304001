"""Per-interval channel estimator, bit-exact to the rules of doc/front.rst."""

from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from .channel import NUM_LAYERS
from .front import (ANGLES, DESPREAD_WIDTH, LAYER_WIDTH, STAGES, bitreverse, cos_sin, despread, saturate,
                    sdf_fft, twiddle)

GRID = 32
INTERVALS_MAX = 50
BLOCK_MIN = 64
PAD_MIN = 16
# taps added to every scaled window, for the bridge residual around each response
WINDOW_MARGIN = 16
BRIDGE_FRAC = 20
RECIPROCAL_56 = 299593
RECIPROCAL_56_SHIFT = 24
CURVE_TAPS = (5, -1, -4, -4, -1, 5)
NOISE_VAR_MAX = (1 << 32) - 1
WEIGHT_FRAC = 4

# job validation reason of the allocation grid
REASON_GRID = 15

# sequencing, in cycles
ARRIVAL_LATENCY = 26
PREP_CYCLES = 54
BRIDGE_LATENCY = 18
INVERSE_LATENCY = 1053
TAPS_LATENCY = 4
LAYER_LATENCY = 293
WINDOW_TAPS = 1024


def cuts(k, ranges):
    """Allocation boundaries: band edges, DC and the first and last + 1 of every range."""
    points = {0, k // 2, k}
    for first, last in ranges:
        points.add(first)
        points.add(last + 1)
    return sorted(points)


def intervals(k, ranges):
    """Runs of allocated subcarriers between consecutive boundaries, as (first, last)."""
    allocated = np.zeros(max([k] + [last + 1 for _, last in ranges]) + 1, dtype=np.int64)
    for first, last in ranges:
        allocated[first] += 1
        allocated[last + 1] -= 1
    covered = np.cumsum(allocated)[:k] > 0
    bounds = cuts(k, ranges)
    # boundaries past K, which only a refused range can give, end no interval
    found = [(a, b - 1) for a, b in zip(bounds[:-1], bounds[1:]) if a < k and covered[a:b].all()]
    # the interval table holds 50, the most that the grid allows
    return found[:INTERVALS_MAX]


def block_size(length):
    """Smallest power of two, at least 64, that holds the interval and its padding."""
    size = BLOCK_MIN
    while size < length + max(PAD_MIN, -(-length // 8)):
        size *= 2
    return size


def load(k, ranges):
    return sum(block_size(last - first + 1) for first, last in intervals(k, ranges))


def frame_valid(n, k, tap_window):
    """Estimator rules of a frame configuration: K on the 64 grid, every block with noise taps."""
    return k % (2 * GRID) == 0 and 1 <= tap_window <= 7 * n // 32


def check(ranges):
    """Job rule: every range starts and ends on the allocation grid. Returns the reason, 0 when it passes."""
    if any(first % GRID or (last + 1) % GRID for first, last in ranges):
        return REASON_GRID
    return 0


def window_taps(tap_window, n, size):
    """Window width in taps of a block: tap_window scaled by size / N, rounded up, plus the margin, at most 7P/32."""
    shift = (n // size).bit_length() - 1
    return min(((tap_window + (1 << shift) - 1) >> shift) + WINDOW_MARGIN, 7 * size // 32)


def _ends(values):
    """Value, twice the slope and 28 times the curvature at values[0], along the order given."""
    y = values
    slope2 = 3 * y[0] - 4 * y[1] + y[2]
    curve28 = sum(weight * y[i] for i, weight in enumerate(CURVE_TAPS))
    return y[0], slope2, curve28


def bridge(u, length, size):
    """Fill positions length to size - 1 of one component (Python ints) per residue class."""
    round_half = 1 << BRIDGE_FRAC - 1
    for c in range(4):
        last = c + 4 * ((length - 1 - c) // 4)
        steps = (c + size - last) // 4
        p0, g0, c0 = _ends([u[last - 4 * i] for i in range(6)])
        p1, g1, c1 = _ends([u[c + 4 * i] for i in range(6)])
        g1 = -g1
        v0, v1 = g0 * steps, g1 * steps
        a0, a1 = c0 * steps * steps, c1 * steps * steps
        delta = p1 - p0
        coefficients = [
            56 * p0,
            28 * v0,
            a0,
            560 * delta - 168 * v0 - 112 * v1 - (3 * a0 - a1),
            -840 * delta + 224 * v0 + 196 * v1 + 3 * a0 - 2 * a1,
            336 * delta - 84 * (v0 + v1) - (a0 - a1),
        ]
        ratio = (1 << BRIDGE_FRAC) // steps
        for j in range(1, steps):
            t = j * ratio
            acc = coefficients[5]
            for coefficient in reversed(coefficients[:5]):
                acc = coefficient + ((acc * t + round_half) >> BRIDGE_FRAC)
            value = (acc * RECIPROCAL_56 + (1 << RECIPROCAL_56_SHIFT - 1)) >> RECIPROCAL_56_SHIFT
            u[last + 4 * j] = int(saturate(value, DESPREAD_WIDTH))


def block_input(d_re, d_im, length, size):
    """Transform input of one antenna's block: the interval's despread values, then the bridge."""
    result = []
    for values in (d_re, d_im):
        u = [int(v) for v in values[:length]] + [0] * (size - length)
        bridge(u, length, size)
        result.append(np.array(u, dtype=np.int64))
    return result


def noise_mask(size, width):
    """Middle third of the gap between consecutive windows, in every quarter."""
    quarter = size // 4
    lead = width // 2
    offset = (np.arange(size) + lead) % quarter
    gap = quarter - width
    return (offset >= width + gap // 3) & (offset < width + (2 * gap) // 3)


def _bridge_rows(length, size):
    """The bridge as a linear map of the interval's values, in floating point with the quantized step fraction."""
    rows = np.zeros((size, length))
    rows[:length] = np.eye(length)
    curve = np.array(CURVE_TAPS) / 28
    for c in range(4):
        last = c + 4 * ((length - 1 - c) // 4)
        steps = (c + size - last) // 4
        back = last - 4 * np.arange(6)
        ahead = c + 4 * np.arange(6)
        slope = np.array([1.5, -2.0, 0.5])
        forms = np.zeros((6, length))
        forms[0, back[0]] = 1
        forms[1, back[:3]] = slope * steps
        forms[2, back] = curve * steps * steps
        forms[3, ahead[0]] = 1
        forms[4, ahead[:3]] = -slope * steps
        forms[5, ahead] = curve * steps * steps
        t = np.arange(1, steps) * ((1 << BRIDGE_FRAC) // steps) / (1 << BRIDGE_FRAC)
        basis = np.stack([1 - 10 * t ** 3 + 15 * t ** 4 - 6 * t ** 5, t - 6 * t ** 3 + 8 * t ** 4 - 3 * t ** 5,
                          0.5 * t ** 2 - 1.5 * t ** 3 + 1.5 * t ** 4 - 0.5 * t ** 5, 10 * t ** 3 - 15 * t ** 4 + 6 * t ** 5,
                          -4 * t ** 3 + 7 * t ** 4 - 3 * t ** 5, 0.5 * t ** 3 - t ** 4 + 0.5 * t ** 5], axis=1)
        rows[last + 4 * np.arange(1, steps)] = basis @ forms
    return rows


def noise_gain(length, size, width):
    """Noise energy of a block's noise taps per unit noise variance of its values, times P^2."""
    taps = np.fft.ifft(_bridge_rows(length, size), axis=0)
    return float(np.sum(np.abs(taps[noise_mask(size, width)]) ** 2)) * size * size


# shortest grid length of each block size
REFERENCE_LENGTH = {64: 32, 128: 64, 256: 128, 512: 256, 1024: 480}


@lru_cache(maxsize=None)
def noise_deficit(size, width):
    """Constant table: noise-tap gain lost to the bridge, in units of 2^-4, at the block size's reference length."""
    length = REFERENCE_LENGTH[size]
    count = int(noise_mask(size, width).sum())
    return int(round((count * length - noise_gain(length, size, width)) * (1 << WEIGHT_FRAC)))


def block_weight(length, size, width):
    count = int(noise_mask(size, width).sum())
    return max((count * length << WEIGHT_FRAC) - noise_deficit(size, width), 0)


def schedule(n, k, ranges, tap_window, spacing=None):
    """Cycles from the last pilot value to the last channel write, by the lane sequencing rules.

    Antenna a starts at a * spacing (N by default). Lane 0 takes antennas 0 and 2, lane 1 antennas 1 and 3.
    A block's coefficients are prepared once its interval has arrived, the preparation of the previous
    block is over and the block two back has left the bridge. It enters the inverse transform when they
    are ready, the previous block has entered and every window store has room for its taps, which are
    held from then until its layer transforms are over.
    """
    spacing = n if spacing is None else spacing
    found = intervals(k, ranges)
    finish = 0
    for lane in range(2):
        prep = start = end = layer_end = None
        previous_start = None
        held = []
        for antenna in (lane, lane + 2):
            base = antenna * spacing
            for first, last in found:
                size = block_size(last - first + 1)
                width = window_taps(tap_window, n, size)
                ready = base + last + ARRIVAL_LATENCY
                if prep is not None:
                    ready = max(ready, prep + PREP_CYCLES)
                if previous_start is not None:
                    ready = max(ready, previous_start + 1)
                prep = ready
                previous_start = start
                start = prep + PREP_CYCLES if end is None else max(prep + PREP_CYCLES, end)
                while sum(w for _, w in held) + width > WINDOW_TAPS:
                    freed, _ = held.pop(0)
                    start = max(start, freed)
                held = [(f, w) for f, w in held if f > start]
                end = start + size
                windows = end + BRIDGE_LATENCY + INVERSE_LATENCY + TAPS_LATENCY
                layer_start = windows if layer_end is None else max(windows, layer_end + 1)
                layer_end = layer_start + size
                held.append((layer_end, width))
                finish = max(finish, layer_end + LAYER_LATENCY)
    return finish - (3 * spacing + k - 1)


@dataclass
class Block:
    first: int
    length: int
    size: int
    width: int
    noise_taps: int
    energy: int = 0
    weight: int = 0

    @property
    def noise_var(self):
        return noise_ratio(self.energy, self.weight)


@dataclass
class IntervalEstimate:
    """Channel values, the pooled noise_var of the frame and the noise_var of each interval.

    subcarrier_noise_var holds, for every subcarrier, the noise_var of its interval, which the
    Gram unit uses, and zero where no interval lies.
    """
    channel: np.ndarray
    noise_var: int
    blocks: list
    energy: int
    weight: int
    subcarrier_noise_var: np.ndarray = None

    @property
    def interval_noise_var(self):
        return [block.noise_var for block in self.blocks]


def noise_ratio(energy, weight):
    """min(floor(16 energy / (4 weight)), 2^32 - 1), and 0 when weight is 0."""
    return int(min((energy << WEIGHT_FRAC) // (4 * weight), NOISE_VAR_MAX)) if weight else 0


def _inverse(u_re, u_im, size):
    widths = (DESPREAD_WIDTH,) * STAGES
    swapped_re, swapped_im = sdf_fft(u_im, u_re, size, "S" * STAGES, widths)
    order = bitreverse(np.arange(size), int(np.log2(size)))
    t_re = np.empty_like(swapped_im)
    t_im = np.empty_like(swapped_re)
    t_re[..., order] = swapped_im
    t_im[..., order] = swapped_re
    return t_re, t_im


def _layer(t_re, t_im, size, width, layer, first_bin):
    """Estimate of one layer in block positions 0 to size - 1, 16-bit, for every antenna."""
    quarter = size // 4
    lead = width // 2
    q = np.arange(quarter)
    source = (layer * quarter - lead + q) % size
    keep = q < width
    v_re = np.where(keep, t_re[:, source], 0)
    v_im = np.where(keep, t_im[:, source], 0)
    spectrum_re = np.zeros(t_re.shape, dtype=np.int64)
    spectrum_im = np.zeros(t_re.shape, dtype=np.int64)
    log_quarter = int(np.log2(quarter))
    for block in range(4):
        x_re, x_im = twiddle(v_re, v_im, q * block * (ANGLES // size), LAYER_WIDTH)
        y_re, y_im = sdf_fft(x_re, x_im, quarter, "T" * STAGES, (LAYER_WIDTH,) * STAGES)
        bins = block + 4 * bitreverse(q, log_quarter)
        spectrum_re[:, bins] = y_re
        spectrum_im[:, bins] = y_im

    # undo the window lead and the layer's phase at the block's first bin, round once
    m = np.arange(size)
    cosine, sine = cos_sin(((-m * lead) % size) * (ANGLES // size))
    product_re = spectrum_re * cosine + spectrum_im * sine
    product_im = spectrum_im * cosine - spectrum_re * sine
    for _ in range((-layer * first_bin) % 4):
        product_re, product_im = product_im, -product_re
    half = 1 << 17
    return saturate((product_re + half) >> 18, 16), saturate((product_im + half) >> 18, 16)


def estimate(pilot, n, k, layers, nzc, root, tap_window, ranges):
    """Bit-exact estimate from integer pilot spectra (antennas, K) for the frame's ranges.

    Returns channel values (K, antennas, 4 layers), zero on unallocated subcarriers and
    unused layers, and noise_var with 8 fraction bits, pooled over the frame and per interval.
    """
    pilot = np.asarray(pilot)
    antennas = pilot.shape[0]
    d_re, d_im = despread(pilot.real.astype(np.int64), pilot.imag.astype(np.int64), nzc, root)
    channel = np.zeros((k, antennas, NUM_LAYERS), dtype=complex)
    blocks = []
    energy = 0
    weight = 0
    subcarrier_noise_var = np.zeros(k, dtype=np.int64)
    for first, last in intervals(k, ranges):
        length = last - first + 1
        size = block_size(length)
        width = window_taps(tap_window, n, size)
        first_bin = n - k // 2 + first if first < k // 2 else first - k // 2 + 1
        u_re = np.zeros((antennas, size), dtype=np.int64)
        u_im = np.zeros((antennas, size), dtype=np.int64)
        for antenna in range(antennas):
            u_re[antenna], u_im[antenna] = block_input(d_re[antenna, first:last + 1], d_im[antenna, first:last + 1],
                                                       length, size)
        t_re, t_im = _inverse(u_re, u_im, size)

        # the same sums feed the interval's own noise_var and the frame's pool
        noise = noise_mask(size, width)
        count = int(noise.sum())
        block = Block(first, length, size, width, count)
        if count:
            block_energy = int(np.sum(t_re[:, noise] ** 2 + t_im[:, noise] ** 2))
            block.energy = block_energy << (2 * (size.bit_length() - 1))
            block.weight = block_weight(length, size, width)
            energy += block.energy
            weight += block.weight
        blocks.append(block)
        subcarrier_noise_var[first:last + 1] = block.noise_var

        for layer in range(layers):
            h_re, h_im = _layer(t_re, t_im, size, width, layer, first_bin)
            channel[first:last + 1, :, layer] = (h_re + 1j * h_im)[:, :length].T
    return IntervalEstimate(channel, noise_ratio(energy, weight), blocks, energy, weight, subcarrier_noise_var)
