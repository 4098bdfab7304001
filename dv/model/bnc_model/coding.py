from dataclasses import dataclass, field

import numpy as np

CRC_W = 24
CRC_POLY_RESET = 0x864CFB
LLR_MAX = 31
APP_MAX = 127
BEAT_BYTES = 16


@dataclass
class Code:
    shifts: np.ndarray
    z: int
    k0: tuple = (0, 0, 0, 0)
    max_iterations: int = 8
    name: str = ""
    cache: dict = field(default_factory=dict, repr=False, compare=False)

    def __post_init__(self):
        self.shifts = np.asarray(self.shifts, dtype=np.int64)
        if self.shifts.ndim != 2:
            raise ValueError("base matrix must be two-dimensional")
        if np.any(self.shifts >= self.z):
            raise ValueError("shift not below the lifting size")

    @property
    def mb(self):
        return self.shifts.shape[0]

    @property
    def nb(self):
        return self.shifts.shape[1]

    @property
    def k_info(self):
        return (self.nb - self.mb) * self.z

    @property
    def ncb(self):
        return self.nb * self.z

    @property
    def circulants(self):
        return int(np.count_nonzero(self.shifts >= 0))

    def row_entries(self, row):
        columns = np.flatnonzero(self.shifts[row] >= 0)
        return columns, self.shifts[row, columns]


def rotate(vector, shift):
    # row i of a circulant with shift s picks column (i + s) mod Z
    return np.roll(vector, -int(shift))


# crc

def crc_register(bits, poly=CRC_POLY_RESET):
    mask = (1 << CRC_W) - 1
    register = mask
    for bit in np.asarray(bits, dtype=np.uint8).tolist():
        feedback = ((register >> (CRC_W - 1)) & 1) ^ bit
        register = (register << 1) & mask
        if feedback:
            register ^= poly
    return register


def crc_bits(payload, poly=CRC_POLY_RESET):
    register = crc_register(payload, poly)
    return np.array([(register >> (CRC_W - 1 - i)) & 1 for i in range(CRC_W)], dtype=np.uint8)


def crc_attach(payload, poly=CRC_POLY_RESET):
    payload = np.asarray(payload, dtype=np.uint8)
    return np.concatenate([payload, crc_bits(payload, poly)])


def crc_check(block, poly=CRC_POLY_RESET):
    return crc_register(block, poly) == 0


# parity check and encoding

def parity_check_matrix(code):
    z = code.z
    matrix = np.zeros((code.mb * z, code.nb * z), dtype=np.uint8)
    lanes = np.arange(z)
    for row in range(code.mb):
        for column, shift in zip(*code.row_entries(row)):
            matrix[row * z + lanes, column * z + (lanes + shift) % z] = 1
    return matrix


def syndrome(code, codeword):
    z = code.z
    blocks = np.asarray(codeword, dtype=np.uint8).reshape(code.nb, z)
    result = np.zeros((code.mb, z), dtype=np.uint8)
    for row in range(code.mb):
        for column, shift in zip(*code.row_entries(row)):
            result[row] ^= rotate(blocks[column], shift)
    return result.reshape(-1)


def dual_diagonal_shape(code):
    mb, kb = code.mb, code.nb - code.mb
    if mb < 3:
        return None
    first = code.shifts[:, kb]
    rows = np.flatnonzero(first >= 0)
    if len(rows) != 3 or rows[0] != 0 or rows[2] != mb - 1 or first[0] != first[mb - 1]:
        return None
    for step in range(mb - 1):
        column = code.shifts[:, kb + 1 + step]
        expected = np.full(mb, -1)
        expected[step] = 0
        expected[step + 1] = 0
        if not np.array_equal(column, expected):
            return None
    return int(rows[1]), int(first[0]), int(first[rows[1]])


def _encode_dual_diagonal(code, info, shape):
    middle, _, middle_shift = shape
    z, mb, kb = code.z, code.mb, code.nb - code.mb
    blocks = info.reshape(kb, z)
    partial = np.zeros((mb, z), dtype=np.uint8)
    for row in range(mb):
        for column, shift in zip(*code.row_entries(row)):
            if column < kb:
                partial[row] ^= rotate(blocks[column], shift)

    # the three entries of the first parity column sum to one circulant
    parity = np.zeros((mb, z), dtype=np.uint8)
    parity[0] = np.roll(np.bitwise_xor.reduce(partial, axis=0), middle_shift)
    top_shift = code.shifts[0, kb]
    parity[1] = partial[0] ^ rotate(parity[0], top_shift)
    for row in range(1, mb - 1):
        parity[row + 1] = partial[row] ^ parity[row]
        if row == middle:
            parity[row + 1] ^= rotate(parity[0], middle_shift)
    return parity.reshape(-1)


def _gf2_inverse(matrix):
    size = matrix.shape[0]
    augmented = np.concatenate([matrix, np.eye(size, dtype=np.uint8)], axis=1)
    width = augmented.shape[1]
    padded = (width + 63) // 64 * 64
    augmented = np.pad(augmented, ((0, 0), (0, padded - width)))
    packed = np.packbits(augmented, axis=1, bitorder="little").view(np.uint64).copy()
    for pivot in range(size):
        word, bit = divmod(pivot, 64)
        column = (packed[:, word] >> np.uint64(bit)) & np.uint64(1)
        candidates = np.flatnonzero(column[pivot:]) + pivot
        if len(candidates) == 0:
            return None
        chosen = candidates[0]
        if chosen != pivot:
            packed[[pivot, chosen]] = packed[[chosen, pivot]]
            column[[pivot, chosen]] = column[[chosen, pivot]]
        targets = np.flatnonzero(column)
        targets = targets[targets != pivot]
        packed[targets] ^= packed[pivot]
    bits = np.unpackbits(packed.view(np.uint8), axis=1, bitorder="little")
    return bits[:, size:2 * size]


def _encode_solve(code, info):
    if "parity_inverse" not in code.cache:
        matrix = parity_check_matrix(code)
        inverse = _gf2_inverse(matrix[:, code.k_info:])
        if inverse is None:
            raise ValueError(f"code {code.name}: parity part of H is singular")
        code.cache["parity_inverse"] = inverse.astype(np.int32)
        code.cache["systematic"] = matrix[:, :code.k_info].astype(np.int32)
    partial = code.cache["systematic"] @ info.astype(np.int32) & 1
    return (code.cache["parity_inverse"] @ partial & 1).astype(np.uint8)


def encode(code, info, method="auto"):
    info = np.asarray(info, dtype=np.uint8)
    if info.shape != (code.k_info,):
        raise ValueError("information block has the wrong length")
    shape = dual_diagonal_shape(code) if method in ("auto", "dual") else None
    if method == "dual" and shape is None:
        raise ValueError(f"code {code.name} is not dual-diagonal")
    parity = _encode_dual_diagonal(code, info, shape) if shape else _encode_solve(code, info)
    codeword = np.concatenate([info, parity])
    if np.any(syndrome(code, codeword)):
        raise AssertionError(f"code {code.name}: encoder produced a non-codeword")
    return codeword


# rate matching, interleaving, modulation

def circular_positions(code, rv, length):
    return (code.k0[rv] + np.arange(length)) % code.ncb


def rate_match(code, codeword, rv, length):
    return np.asarray(codeword)[circular_positions(code, rv, length)]


def interleave(bits, qm):
    bits = np.asarray(bits)
    if len(bits) % qm:
        raise ValueError("length not a multiple of the bits per symbol")
    return bits.reshape(qm, -1).T.reshape(-1)


def deinterleave(values, qm):
    values = np.asarray(values)
    return values.reshape(-1, qm).T.reshape(-1)


MOD_SCALE = {2: 1 / np.sqrt(2), 4: 1 / np.sqrt(10), 6: 1 / np.sqrt(42), 8: 1 / np.sqrt(170)}


def axis_amplitude(axis_bits):
    # axis_bits: (..., q) with the axis bits in order (b0 b2 b4 b6 for I)
    signs = 1 - 2 * np.asarray(axis_bits, dtype=np.int64)
    q = signs.shape[-1]
    value = signs[..., q - 1]
    for level in range(q - 2, -1, -1):
        value = signs[..., level] * ((1 << (q - 1 - level)) - value)
    return value


def axis_levels(q):
    patterns = (np.arange(1 << q)[:, None] >> np.arange(q)[None, :]) & 1
    return patterns.astype(np.uint8), axis_amplitude(patterns)


def modulate(bits, qm):
    groups = np.asarray(bits, dtype=np.uint8).reshape(-1, qm)
    in_phase = axis_amplitude(groups[:, 0::2])
    quadrature = axis_amplitude(groups[:, 1::2])
    return (in_phase + 1j * quadrature) * MOD_SCALE[qm]


def demap_maxlog(symbols, bias, noise, qm):
    # float max-log LLRs, positive favours 0, last axis b0 .. b(qm-1)
    symbols = np.asarray(symbols, dtype=complex)
    bias = np.broadcast_to(np.asarray(bias, dtype=float), symbols.shape)
    noise = np.broadcast_to(np.asarray(noise, dtype=float), symbols.shape)
    patterns, amplitudes = axis_levels(qm // 2)
    levels = amplitudes * MOD_SCALE[qm]
    llrs = np.empty(symbols.shape + (qm,))
    for axis, component in enumerate((symbols.real, symbols.imag)):
        distance = (component[..., None] - bias[..., None] * levels) ** 2
        for level in range(qm // 2):
            ones = patterns[:, level] == 1
            llr = distance[..., ones].min(-1) - distance[..., ~ones].min(-1)
            llrs[..., 2 * level + axis] = llr / noise
    return llrs


def quantize_llr(llrs, scale=1.0):
    return np.clip(np.round(np.asarray(llrs) * scale), -LLR_MAX, LLR_MAX).astype(np.int64)


# decoder input and decoding

ACCUMULATOR_MAX = 2047


def decoder_input(code, llrs, rv, prior=None):
    """L_in per circular-buffer position from the LLRs in rate-matched order.

    The loader starts each accumulator from the prior and adds the LLRs in order,
    saturating every sum to 12 bits, so very long repetitions can differ from the
    plain sum. The exact sum is used whenever no partial sum can reach that limit.
    """
    llrs = np.asarray(llrs, dtype=np.int64)
    positions = circular_positions(code, rv, len(llrs))
    start = np.zeros(code.ncb, dtype=np.int64) if prior is None else np.asarray(prior, dtype=np.int64).copy()
    repeats = np.bincount(positions, minlength=code.ncb).max(initial=0)
    if repeats * LLR_MAX + APP_MAX <= ACCUMULATOR_MAX:
        total = start
        np.add.at(total, positions, llrs)
    else:
        total = start.tolist()
        for position, value in zip(positions.tolist(), llrs.tolist()):
            total[position] = max(-ACCUMULATOR_MAX, min(ACCUMULATOR_MAX, total[position] + value))
        total = np.array(total, dtype=np.int64)
    return np.clip(total, -APP_MAX, APP_MAX)


@dataclass
class DecodeResult:
    app: np.ndarray
    hard: np.ndarray
    iterations: int
    early_stop: bool
    extrinsic: np.ndarray


def _row_tables(code):
    if "rows" not in code.cache:
        z = code.z
        lanes = np.arange(z)
        tables = []
        for row in range(code.mb):
            columns, shifts = code.row_entries(row)
            tables.append(columns[:, None] * z + (lanes[None, :] + shifts[:, None]) % z)
        code.cache["rows"] = tables
    return code.cache["rows"]


def decode(code, l_in, max_iterations=None):
    limit = code.max_iterations if max_iterations is None else max_iterations
    l_in = np.asarray(l_in, dtype=np.int64)
    if np.any(np.abs(l_in) > APP_MAX):
        raise ValueError("decoder input outside 8 bits")
    app = l_in.copy()
    tables = _row_tables(code)
    messages = [np.zeros(table.shape, dtype=np.int64) for table in tables]
    iterations = 0
    stopped = False
    while iterations < limit:
        iterations += 1
        clean = True
        for row, table in enumerate(tables):
            read = app[table]
            q = np.clip(read - messages[row], -APP_MAX, APP_MAX)
            magnitude = np.abs(q)
            first = np.argmin(magnitude, axis=0)
            lanes = np.arange(table.shape[1])
            min1 = magnitude[first, lanes]
            others = magnitude.copy()
            others[first, lanes] = APP_MAX + 1
            min2 = others.min(axis=0)
            negative = q < 0
            parity = np.bitwise_xor.reduce(negative, axis=0)
            sign = np.where(negative ^ parity[None, :], -1, 1)
            chosen = np.where(np.arange(table.shape[0])[:, None] == first[None, :], min2, min1)
            update = sign * (3 * chosen // 4)
            written = np.clip(q + update, -APP_MAX, APP_MAX)
            messages[row] = update
            app[table] = written

            hard_read = read < 0
            if np.any(np.bitwise_xor.reduce(hard_read, axis=0)) or np.any(hard_read != (written < 0)):
                clean = False
        if clean:
            stopped = True
            break
    hard = (app < 0).astype(np.uint8)
    extrinsic = np.clip(app - l_in, -APP_MAX, APP_MAX)
    return DecodeResult(app, hard, iterations, stopped, extrinsic)


# memory images

def decoded_image(info_bits):
    bits = np.asarray(info_bits, dtype=np.uint8)
    size = -(-len(bits) // 128) * BEAT_BYTES
    padded = np.zeros(size * 8, dtype=np.uint8)
    padded[:len(bits)] = bits
    return np.packbits(padded, bitorder="little").tobytes()


def harq_image(l_in):
    values = np.asarray(l_in, dtype=np.int64)
    size = -(-len(values) // BEAT_BYTES) * BEAT_BYTES
    padded = np.zeros(size, dtype=np.int8)
    padded[:len(values)] = values
    return padded.tobytes()


def harq_prior(image, ncb):
    return np.frombuffer(image, dtype=np.int8)[:ncb].astype(np.int64)


def decoded_stride(code):
    return -(-code.k_info // 128) * BEAT_BYTES


def harq_stride(code):
    return -(-code.ncb // BEAT_BYTES) * BEAT_BYTES


def llr_pages(length, qm):
    words_per_row = -(-(length // qm) // 16)
    return -(-(qm * words_per_row) // 32)


# one codeword end to end

@dataclass
class Transmitted:
    info: np.ndarray
    codeword: np.ndarray
    symbols: np.ndarray


def transmit_codeword(code, payload, rv, length, qm, poly=CRC_POLY_RESET):
    info = crc_attach(payload, poly)
    codeword = encode(code, info)
    bits = interleave(rate_match(code, codeword, rv, length), qm)
    return Transmitted(info, codeword, modulate(bits, qm))


@dataclass
class Received:
    l_in: np.ndarray
    result: DecodeResult
    info: np.ndarray
    crc_pass: bool


def receive_codeword(code, llrs, rv, qm, prior=None, poly=CRC_POLY_RESET, max_iterations=None):
    l_in = decoder_input(code, deinterleave(llrs, qm), rv, prior)
    result = decode(code, l_in, max_iterations)
    info = result.hard[:code.k_info]
    return Received(l_in, result, info, crc_check(info, poly))
