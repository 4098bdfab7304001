import numpy as np
import pytest

from bnc_model import coding
from codes_local import dual_diagonal, irregular


def bits_of(data):
    return np.unpackbits(np.frombuffer(data, dtype=np.uint8))


def polynomial_crc(bits, poly, initial):
    # (M(x) x^24 + initial(x) x^n) mod (x^24 + P(x)), by long division over GF(2)
    generator = 1 << coding.CRC_W | poly
    value = 0
    for bit in bits:
        value = value << 1 | int(bit)
    value = value << coding.CRC_W ^ initial << len(bits)
    for degree in range(value.bit_length() - 1, coding.CRC_W - 1, -1):
        if value >> degree & 1:
            value ^= generator << (degree - coding.CRC_W)
    return value


def test_polynomial_crc_check_values():
    # catalogue values over "123456789" for this generator, zero start and the OpenPGP start
    message = bits_of(b"123456789")
    assert polynomial_crc(message, 0x864CFB, 0) == 0xCDE703
    assert polynomial_crc(message, 0x864CFB, 0xB704CE) == 0x21CF02


@pytest.mark.parametrize("poly", [coding.CRC_POLY_RESET, 0x800063, 0x5D6DCB, 0x000001])
def test_crc_register_starts_at_ones(rng, poly):
    for length in (0, 1, 25, 576):
        bits = rng.integers(0, 2, length, dtype=np.uint8)
        assert coding.crc_register(bits, poly) == polynomial_crc(bits, poly, 0xFFFFFF)


@pytest.mark.parametrize("poly", [coding.CRC_POLY_RESET, 0x800063, 0x5D6DCB, 0x000001])
def test_crc_zero_block_fails(rng, poly):
    for k_info in (25, 600, 2560):
        assert not coding.crc_check(np.zeros(k_info, dtype=np.uint8), poly)
        payload = rng.integers(0, 2, k_info - coding.CRC_W, dtype=np.uint8)
        assert coding.crc_check(coding.crc_attach(payload, poly), poly)
        assert coding.crc_check(coding.crc_attach(np.zeros_like(payload), poly), poly)


def test_crc_detects_every_single_flip(rng):
    for poly in (coding.CRC_POLY_RESET, 0x800063):
        block = coding.crc_attach(rng.integers(0, 2, 616, dtype=np.uint8), poly)
        assert coding.crc_check(block, poly)
        for position in range(len(block)):
            flipped = block.copy()
            flipped[position] ^= 1
            assert not coding.crc_check(flipped, poly)


def test_crc_appended_msb_first(rng):
    payload = rng.integers(0, 2, 100, dtype=np.uint8)
    register = coding.crc_register(payload)
    tail = coding.crc_attach(payload)[100:]
    assert int("".join(map(str, tail)), 2) == register


@pytest.mark.parametrize("shape", [(4, 24, 128), (8, 24, 32), (12, 24, 27)])
def test_dual_diagonal_encoder_matches_solve(rng, shape):
    code = dual_diagonal(rng, *shape, "dual")
    assert coding.dual_diagonal_shape(code) is not None
    matrix = coding.parity_check_matrix(code)
    for _ in range(3):
        info = rng.integers(0, 2, code.k_info, dtype=np.uint8)
        fast = coding.encode(code, info, "dual")
        solved = coding.encode(code, info, "solve")
        assert np.array_equal(fast, solved)
        assert np.array_equal(fast[:code.k_info], info)
        assert not np.any(matrix.astype(np.int64) @ fast % 2)


def test_solve_encoder_on_irregular_code(rng):
    code = irregular(rng, 6, 16, 24, "irregular")
    assert coding.dual_diagonal_shape(code) is None
    matrix = coding.parity_check_matrix(code)
    info = rng.integers(0, 2, code.k_info, dtype=np.uint8)
    codeword = coding.encode(code, info)
    assert not np.any(matrix.astype(np.int64) @ codeword % 2)


def test_parity_check_circulant_placement():
    code = coding.Code(np.array([[3, -1], [0, 1]]), 5)
    matrix = coding.parity_check_matrix(code)
    # row r Z + i has its one at column c Z + (i + s) mod Z
    assert matrix[0, 3] == 1 and matrix[4, 2] == 1
    assert matrix[5:, 5:].tolist() == np.roll(np.eye(5, dtype=np.uint8), 1, axis=1).tolist()
    assert matrix[:5, 5:].sum() == 0


def test_rate_matching_longer_than_buffer(rng):
    code = dual_diagonal(rng, 4, 12, 16, "short")
    codeword = rng.integers(0, 2, code.ncb, dtype=np.uint8)
    length = code.ncb + 100
    for rv in range(4):
        sent = coding.rate_match(code, codeword, rv, length)
        start = code.k0[rv]
        assert np.array_equal(sent[:code.ncb - start], codeword[start:])
        assert np.array_equal(sent[code.ncb:code.ncb + 100], sent[:100])

    llrs = np.full(length, 5)
    total = coding.decoder_input(code, llrs, 1, None)
    positions = (code.k0[1] + np.arange(100)) % code.ncb
    assert np.all(total[positions] == 10)
    assert np.count_nonzero(total == 5) == code.ncb - 100


def test_rate_matching_shorter_than_buffer(rng):
    code = dual_diagonal(rng, 4, 12, 16, "short")
    codeword = rng.integers(0, 2, code.ncb, dtype=np.uint8)
    length = code.ncb - 40
    sent = coding.rate_match(code, codeword, 3, length)
    expected = [codeword[(code.k0[3] + i) % code.ncb] for i in range(length)]
    assert sent.tolist() == expected

    total = coding.decoder_input(code, np.full(length, -7), 3, None)
    skipped = (code.k0[3] + length + np.arange(40)) % code.ncb
    assert np.all(total[skipped] == 0)
    assert np.count_nonzero(total == -7) == length


def test_decoder_input_prior_and_saturation():
    code = coding.Code(np.zeros((1, 2), dtype=int), 2)
    total = coding.decoder_input(code, np.array([31, 31, -31, 31, 31, 31]), 0,
                                 np.array([100, -100, 0, 0]))
    # positions 0 and 1 take two LLRs each, and the sum saturates once
    assert total.tolist() == [127, -38, -31, 31]


def test_interleaver_formula_and_inverse(rng):
    for qm in (2, 4, 6, 8):
        columns = 12
        bits = np.arange(qm * columns)
        mixed = coding.interleave(bits, qm)
        for row in range(qm):
            for column in range(columns):
                assert mixed[column * qm + row] == bits[row * columns + column]
        assert np.array_equal(coding.deinterleave(mixed, qm), bits)
        values = rng.integers(-31, 32, qm * 50)
        assert np.array_equal(coding.deinterleave(coding.interleave(values, qm), qm), values)


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_gray_mapping(qm):
    patterns = (np.arange(1 << qm)[:, None] >> np.arange(qm)[None, :]) & 1
    points = coding.modulate(patterns.reshape(-1), qm)
    assert len(np.unique(np.round(points, 9))) == 1 << qm
    assert np.isclose(np.mean(np.abs(points) ** 2), 1.0)

    # nearest neighbours on each axis differ in exactly one bit
    step = 2 * coding.MOD_SCALE[qm]
    for first in range(1 << qm):
        for second in range(1 << qm):
            gap = points[second] - points[first]
            if np.isclose(abs(gap), step):
                assert bin(first ^ second).count("1") == 1


def test_modulation_table_examples():
    # 16-QAM: b2 = 1 picks the outer level, b0 the sign
    assert np.isclose(coding.modulate([0, 0, 1, 0], 4)[0], (3 + 1j) / np.sqrt(10))
    assert np.isclose(coding.modulate([1, 1, 0, 1], 4)[0], (-1 - 3j) / np.sqrt(10))
    # 256-QAM: all zero bits give 5 + 5j, and b2 = b4 = b6 = 1 the corner
    assert np.isclose(coding.modulate([0] * 8, 8)[0], (5 + 5j) / np.sqrt(170))
    assert np.isclose(coding.modulate([0, 0, 1, 1, 1, 1, 1, 1], 8)[0], (15 + 15j) / np.sqrt(170))


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_maxlog_signs_follow_bits(rng, qm):
    bits = rng.integers(0, 2, qm * 200, dtype=np.uint8)
    symbols = coding.modulate(bits, qm)
    llrs = coding.demap_maxlog(symbols * 0.8, 0.8, 0.01, qm).reshape(-1)
    assert np.array_equal(llrs < 0, bits == 1)


def reference_decode(code, l_in, limit):
    # one check at a time, written from the decoding rules without vector tricks
    z = code.z
    app = [int(value) for value in l_in]
    messages = {}
    sat = lambda value: max(-127, min(127, value))
    for iteration in range(1, limit + 1):
        clean = True
        for row in range(code.mb):
            columns, shifts = code.row_entries(row)
            for check in range(z):
                positions = [int(c) * z + (check + int(s)) % z for c, s in zip(columns, shifts)]
                read = [app[v] for v in positions]
                q = [sat(read[p] - messages.get((row, p, check), 0)) for p in range(len(positions))]
                magnitudes = [abs(value) for value in q]
                min1 = min(magnitudes)
                index = magnitudes.index(min1)
                min2 = min(magnitudes[:index] + magnitudes[index + 1:])
                negatives = sum(value < 0 for value in q)
                if sum(value < 0 for value in read) % 2:
                    clean = False
                for p, v in enumerate(positions):
                    magnitude = min2 if p == index else min1
                    sign = -1 if (negatives - (q[p] < 0)) % 2 else 1
                    update = sign * (3 * magnitude // 4)
                    messages[(row, p, check)] = update
                    app[v] = sat(q[p] + update)
                    if (app[v] < 0) != (read[p] < 0):
                        clean = False
        if clean:
            return app, iteration, True
    return app, limit, False


def test_decoder_matches_scalar_reference(rng):
    code = dual_diagonal(rng, 4, 10, 8, "tiny")
    for trial in range(6):
        codeword = coding.encode(code, rng.integers(0, 2, code.k_info, dtype=np.uint8))
        noisy = (1 - 2.0 * codeword) * 6 + rng.normal(0, 9, code.ncb)
        l_in = np.clip(np.round(noisy), -127, 127).astype(np.int64)
        if trial == 0:
            l_in[::7] = 0
        expected, iterations, stopped = reference_decode(code, l_in, 6)
        result = coding.decode(code, l_in, 6)
        assert result.app.tolist() == expected
        assert (result.iterations, result.early_stop) == (iterations, stopped)
        assert np.array_equal(result.extrinsic, np.clip(result.app - l_in, -127, 127))


def test_decoder_ties_use_first_position():
    code = coding.Code(np.array([[0, 0, 0]]), 1)
    result = coding.decode(code, np.array([-8, 8, 20]), 1)
    # min1 = 8 first at position 0 and min2 = 8, each sign from the other two positions
    assert result.app.tolist() == [-8 + 6, 8 - 6, 20 - 6]


def test_early_stop_after_one_iteration(rng):
    code = dual_diagonal(rng, 4, 24, 64, "clean")
    codeword = coding.encode(code, rng.integers(0, 2, code.k_info, dtype=np.uint8))
    result = coding.decode(code, np.where(codeword == 1, -20, 20), 10)
    assert result.early_stop and result.iterations == 1
    assert np.array_equal(result.hard, codeword)

    # a wrong bit needs more than one iteration, however strong the others
    damaged = np.where(codeword == 1, -20, 20)
    damaged[5] = -damaged[5]
    result = coding.decode(code, damaged, 10)
    assert result.iterations > 1
    assert result.early_stop and np.array_equal(result.hard, codeword)


def test_no_early_stop_on_noise(rng):
    code = dual_diagonal(rng, 4, 24, 64, "noise")
    result = coding.decode(code, rng.integers(-3, 4, code.ncb), 5)
    assert not result.early_stop and result.iterations == 5


def test_memory_images():
    info = np.zeros(130, dtype=np.uint8)
    info[[0, 9, 129]] = 1
    image = coding.decoded_image(info)
    assert len(image) == 32
    assert image[0] == 0x01 and image[1] == 0x02 and image[16] == 0x02
    assert sum(image) == 5

    harq = coding.harq_image(np.array([-1, 127, -127] + [0] * 14))
    assert len(harq) == 32
    assert harq[:3] == bytes([0xFF, 0x7F, 0x81])
    assert np.array_equal(coding.harq_prior(harq, 3), [-1, 127, -127])


def test_llr_pages():
    # 256-QAM E = 3200: 400 symbols per row, 25 words per row, 200 words, 7 pages
    assert coding.llr_pages(3200, 8) == 7
    assert coding.llr_pages(768, 2) == 2
    assert coding.llr_pages(32, 2) == 1


def test_project_codes_present():
    from bnc_model.codes import project_codes
    found = {code.name: code for code in project_codes()}
    assert set(found) == {"bg_4x24_z128", "bg_16x40_z64", "bg_4x24_z30"}
    assert (found["bg_4x24_z128"].k_info, found["bg_4x24_z128"].ncb) == (2560, 3072)
    for code in found.values():
        assert coding.dual_diagonal_shape(code) is not None
        assert np.all(np.count_nonzero(code.shifts >= 0, axis=1) >= 2)


@pytest.mark.parametrize("name", ["bg_4x24_z128", "bg_16x40_z64", "bg_4x24_z30"])
def test_project_code_round_trip(rng, name):
    from bnc_model.codes import project_code
    code = project_code(name)
    # half a circulant punctured at 256-QAM, two circulants repeated at 16-QAM
    cases = ((2, 0, 0, 9), (4, 1, 2 * code.z, 15), (8, 2, -(code.z // 2), 27), (6, 3, 0, 21))
    for qm, rv, extra, snr_db in cases:
        noise = 10 ** (-snr_db / 10)
        length = (code.ncb + extra) // qm * qm
        for _ in range(3):
            payload = rng.integers(0, 2, code.k_info - coding.CRC_W, dtype=np.uint8)
            sent = coding.transmit_codeword(code, payload, rv, length, qm)
            assert not np.any(coding.syndrome(code, sent.codeword))
            received = sent.symbols + np.sqrt(noise / 2) * (
                rng.standard_normal(len(sent.symbols)) + 1j * rng.standard_normal(len(sent.symbols)))
            llrs = coding.quantize_llr(coding.demap_maxlog(received, 1.0, noise, qm).reshape(-1), 0.5)
            result = coding.receive_codeword(code, llrs, rv, qm)
            assert result.crc_pass
            assert np.array_equal(result.info, sent.info)
            assert np.array_equal(result.result.hard, sent.codeword)


def test_decoder_input_accumulator_saturates_in_order():
    code = coding.Code(np.zeros((1, 2), dtype=int), 1)
    # 70 repetitions of +31 on each position pass 2047, then 70 of -31 come back down
    llrs = np.concatenate([np.full(140, 31), np.full(140, -31)])
    total = coding.decoder_input(code, llrs, 0, None)
    assert total.tolist() == [2047 - 70 * 31, 2047 - 70 * 31]
    # below the limit the plain sum holds
    assert coding.decoder_input(code, np.full(120, 31), 0, np.array([-127, 5])).tolist() == [127, 127]
