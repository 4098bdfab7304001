#!/usr/bin/env python3
"""Stimulus and expected results for the LDPC engine testbench.

The decoder below is written from the datapath specification ("Soft values
and decoding") and keeps every check-to-variable message in full, so it shares
nothing with the compressed state of the RTL.
"""

import pathlib
import sys

import numpy as np

SEED = 7
ROOT = pathlib.Path(__file__).resolve().parents[3]
CODE_DIR = ROOT / "dv" / "tests" / "cases" / "codes"
sys.path.insert(0, str(ROOT / "dv" / "model"))

from bnc_model.coding import CRC_POLY_RESET, CRC_W, crc_attach, crc_check  # noqa: E402

CRC_POLY_OTHER = 0x5D6DCB
APP_MAX = 127
LLR_MAX = 31
LANES = 128
ENTRY_WORDS = 0x200
CIRCULANT_BASE = 0x100
ENGINE = 0

# abort modes, as the testbench triggers them
ABORT_NONE = 0
ABORT_LOAD_BEAT = 1
ABORT_AFTER_LOAD = 2
ABORT_AFTER_REQUEST = 3
ABORT_AFTER_WRITEBACK = 4
ABORT_AFTER_EXTRINSIC = 5
ABORT_HELD_REQUEST = 6
ABORT_HELD_WRITEBACK = 7
ABORT_HELD_EXTRINSIC = 8
ABORT_FIRST_BEAT = 9

# phases, in the order the testbench runs them
PHASE_BASIC = 0
PHASE_THROUGHPUT = 1
PHASE_RANDOM = 2
PHASE_CRC = 3
PHASE_ABORT = 4
PHASE_DROP = 5
PHASE_RESET = 6
PHASE_AFTER_RESET = 7


class Code:
    def __init__(self, name, shifts, z, k0, max_iterations):
        self.name = name
        self.shifts = np.asarray(shifts, dtype=np.int64)
        self.mb, self.nb = self.shifts.shape
        self.z = z
        self.k0 = list(k0)
        self.max_iterations = max_iterations
        self.kb = self.nb - self.mb
        self.k_info = self.kb * z
        self.ncb = self.nb * z
        self.rows = []
        for row in range(self.mb):
            columns = np.flatnonzero(self.shifts[row] >= 0)
            self.rows.append((columns, self.shifts[row, columns]))
        self.circulants = int(np.count_nonzero(self.shifts >= 0))
        self._inverse = None

    def with_iterations(self, max_iterations):
        return Code(self.name, self.shifts, self.z, self.k0, max_iterations)

    # encoding by elimination over the parity part, rows held as integers
    def _parity_rows(self):
        z = self.z
        rows = []
        for row in range(self.mb):
            for lane in range(z):
                info = 0
                parity = 0
                for column, shift in zip(*self.rows[row]):
                    bit = int(column) * z + (lane + int(shift)) % z
                    if column < self.kb:
                        info |= 1 << bit
                    else:
                        parity |= 1 << (bit - self.k_info)
                rows.append((info, parity))
        return rows

    def encode(self, info_bits):
        if self._inverse is None:
            rows = self._parity_rows()
            size = self.mb * self.z
            matrix = [parity for _, parity in rows]
            inverse = [1 << i for i in range(size)]
            for pivot in range(size):
                found = next(r for r in range(pivot, size) if (matrix[r] >> pivot) & 1)
                matrix[pivot], matrix[found] = matrix[found], matrix[pivot]
                inverse[pivot], inverse[found] = inverse[found], inverse[pivot]
                for r in range(size):
                    if r != pivot and (matrix[r] >> pivot) & 1:
                        matrix[r] ^= matrix[pivot]
                        inverse[r] ^= inverse[pivot]
            self._inverse = inverse
            self._info_rows = [info for info, _ in rows]
        value = int("".join(str(int(b)) for b in info_bits[::-1]), 2)
        syndrome = 0
        for index, info in enumerate(self._info_rows):
            syndrome |= (bin(info & value).count("1") & 1) << index
        parity = [bin(row & syndrome).count("1") & 1 for row in self._inverse]
        codeword = np.concatenate([np.asarray(info_bits, dtype=np.uint8), np.array(parity, dtype=np.uint8)])
        assert not self.syndrome(codeword).any()
        return codeword

    def syndrome(self, codeword):
        blocks = np.asarray(codeword, dtype=np.uint8).reshape(self.nb, self.z)
        result = np.zeros((self.mb, self.z), dtype=np.uint8)
        for row in range(self.mb):
            for column, shift in zip(*self.rows[row]):
                result[row] ^= np.roll(blocks[column], -shift)
        return result


def read_code(path, max_iterations=None):
    lines = [line.split() for line in path.read_text().splitlines() if line and not line.startswith("#")]
    header = [int(v) for v in lines[0]]
    mb, nb, z = header[:3]
    shifts = np.array([[int(v) for v in line] for line in lines[1:1 + mb]])
    assert shifts.shape == (mb, nb)
    return Code(path.stem, shifts, z, header[3:7], max_iterations or header[7])


def small_codes():
    # a three-row code with an odd lift, and a single-row code
    tiny = np.array([
        [3, -1, 5, 1, 2, 1, 0, -1],
        [-1, 4, 2, 6, -1, 0, 0, 0],
        [1, 6, -1, 3, 5, 1, -1, 0],
    ])
    single = np.array([[5, 11, 2, 0]])
    return (Code("tiny_3x8_z7", tiny, 7, [0, 14, 28, 42], 6),
            Code("single_1x4_z12", single, 12, [0, 12, 24, 36], 4))


# arithmetic of the datapath specification

def saturate(values, limit=APP_MAX):
    return np.clip(values, -limit, limit)


def decode(code, l_in, change_rule="every"):
    # change_rule "every" is the specification; "none" and "not_last" (no
    # flag from the final circulant of an iteration) only find stimulus
    # that tells the rules apart
    z = code.z
    app = l_in.reshape(code.nb, z).astype(np.int64).copy()
    messages = [np.zeros((len(columns), z), dtype=np.int64) for columns, _ in code.rows]
    iterations = 0
    for iteration in range(code.max_iterations):
        unsatisfied = False
        changed = False
        for row, (columns, shifts) in enumerate(code.rows):
            read = np.stack([np.roll(app[c], -s) for c, s in zip(columns, shifts)])
            q = saturate(read - messages[row])
            if (np.bitwise_xor.reduce((read < 0).astype(np.uint8), axis=0)).any():
                unsatisfied = True
            magnitude = np.abs(q)
            first = np.argmin(magnitude, axis=0)
            min1 = magnitude[first, np.arange(z)]
            others = magnitude.copy()
            others[first, np.arange(z)] = APP_MAX + 1
            min2 = others.min(axis=0)
            negative = (q < 0).astype(np.int64)
            product = np.bitwise_xor.reduce(negative, axis=0)
            positions = np.arange(len(columns))[:, None]
            chosen = np.where(positions == first[None, :], min2[None, :], min1[None, :])
            scaled = (3 * chosen) // 4
            sign = np.bitwise_xor(product[None, :], negative)
            new = np.where(sign == 1, -scaled, scaled)
            updated = saturate(q + new)
            flips = ((updated < 0) != (read < 0)).any(axis=1)
            if change_rule == "not_last" and row == code.mb - 1:
                flips = flips[:-1]
            if change_rule != "none" and flips.any():
                changed = True
            messages[row] = new
            for j, (c, s) in enumerate(zip(columns, shifts)):
                app[c] = np.roll(updated[j], s)
        iterations = iteration + 1
        if not unsatisfied and not changed:
            break
    return app.reshape(-1), iterations


# beat layouts

def data_beats(bits):
    beats = []
    for start in range(0, len(bits), 128):
        value = 0
        for i, bit in enumerate(bits[start:start + 128]):
            value |= int(bit) << i
        beats.append(value)
    return beats


def byte_beats(values):
    beats = []
    for start in range(0, len(values), 16):
        value = 0
        for j, v in enumerate(values[start:start + 16]):
            value |= (int(v) & 0xFF) << (8 * j)
        beats.append(value)
    return beats


def column_word(values, garbage=None):
    value = 0
    for i, v in enumerate(values):
        value |= (int(v) & 0xFF) << (8 * i)
    if garbage is not None:
        for i in range(len(values), LANES):
            value |= int(garbage[i]) << (8 * i)
    return value


class Generator:
    def __init__(self, codes, entries):
        self.rng = np.random.default_rng(SEED)
        self.codes = codes
        self.entries = entries
        self.passes = []

    def channel(self, code, codeword, sigma, rv, e_len, prior_sigma):
        symbols = 1.0 - 2.0 * codeword
        llr = np.zeros(code.ncb, dtype=np.int64)
        positions = (code.k0[rv] + np.arange(e_len)) % code.ncb
        received = symbols[positions] + sigma * self.rng.standard_normal(e_len)
        quantized = np.clip(np.rint(4.0 * received / sigma ** 2), -LLR_MAX, LLR_MAX).astype(np.int64)
        np.add.at(llr, positions, quantized)
        if prior_sigma:
            prior = symbols + prior_sigma * self.rng.standard_normal(code.ncb)
            llr += np.clip(np.rint(4.0 * prior / prior_sigma ** 2), -APP_MAX, APP_MAX).astype(np.int64)
        return saturate(llr)

    def add(self, phase, entry, sigma, publish=0, poly=CRC_POLY_RESET, check_poly=None, job=None,
            rv=0, e_scale=1.0, prior_sigma=0.0, gap=0, abort_mode=ABORT_NONE, abort_parameter=0,
            dropped=False, drop=False, wait=False, garbage=False, l_in=None):
        code = self.codes[entry]
        index = len(self.passes)
        payload = self.rng.integers(0, 2, code.k_info - CRC_W)
        info = crc_attach(payload, poly)
        codeword = code.encode(info)
        e_len = max(1, int(round(e_scale * code.ncb)))
        if l_in is None:
            l_in = self.channel(code, codeword, sigma, rv, e_len, prior_sigma)
        app, iterations = decode(code, l_in)
        hard = (app < 0).astype(np.uint8)
        crc_ok = crc_check(hard[:code.k_info], check_poly or poly)
        extrinsic = saturate(app - l_in)
        garbage_lanes = self.rng.integers(0, 256, LANES) if garbage else None
        record = {
            "index": index,
            "phase": phase,
            "entry": entry,
            "cw": index + 1,
            "job": job if job is not None else index % 32,
            "user": index % 16,
            "publish": publish,
            "rv": rv,
            "e_len": e_len,
            "out_addr": 0x10_0000 + index * 0x1000,
            "harq_out_addr": 0x80_0000 + index * 0x1000,
            "nb": code.nb,
            "gap": gap,
            "wait": int(wait),
            "iterations": iterations,
            "crc_ok": int(crc_ok),
            "abort_mode": abort_mode,
            "abort_parameter": abort_parameter,
            "drop": int(drop),
            "columns": [column_word(l_in[c * code.z:(c + 1) * code.z], garbage_lanes) for c in range(code.nb)],
            "data": data_beats(hard[:code.k_info]),
            "writeback": byte_beats(l_in),
            "extrinsic": [column_word(extrinsic[c * code.z:(c + 1) * code.z]) for c in range(code.nb)],
            "errors": int((hard != codeword).sum()),
        }
        # what an abort leaves of the outputs, by the point where it arrives
        fails = int(not crc_ok)
        if abort_mode == ABORT_AFTER_REQUEST:
            outcome = (1, 1, 0, 0)
        elif abort_mode == ABORT_AFTER_WRITEBACK:
            assert fails
            outcome = (1, 1, 1, 0)
        elif abort_mode == ABORT_AFTER_EXTRINSIC:
            assert publish
            outcome = (1, 1, fails, 1)
        elif abort_mode == ABORT_HELD_WRITEBACK:
            assert fails
            outcome = (1, 1, 0, 0)
        elif abort_mode == ABORT_HELD_EXTRINSIC:
            assert publish
            outcome = (1, 1, fails, 0)
        elif abort_mode != ABORT_NONE or dropped or drop:
            outcome = (1, 0, 0, 0)
        else:
            outcome = (0, 1, fails, publish)
        record["dropped"], record["expect_data"], record["expect_writeback"], record["expect_extrinsic"] = outcome
        record["harq_written"] = record["expect_writeback"]
        if record["dropped"]:
            record["iterations"] = 0
            record["crc_ok"] = 0
        self.passes.append(record)
        return record


def change_matters(seed, code, rule):
    """An input where a hard decision flips in an iteration whose checks all held."""
    rng = np.random.default_rng(seed)
    while True:
        l_in = rng.integers(-3, 4, code.ncb) if rng.random() < 0.5 else rng.integers(-20, 21, code.ncb)
        if decode(code, l_in)[1] != decode(code, l_in, change_rule=rule)[1]:
            return l_in


def code_table_words(entries):
    words = []
    for number, code in enumerate(entries):
        base = number * ENTRY_WORDS
        words.append((base + 0, code.mb | (code.nb << 8) | (code.z << 16)))
        words.append((base + 1, code.circulants | (code.max_iterations << 16)))
        words.append((base + 2, code.k0[0] | (code.k0[1] << 16)))
        words.append((base + 3, code.k0[2] | (code.k0[3] << 16)))
        index = 0
        for row, (columns, shifts) in enumerate(code.rows):
            for column, shift in zip(columns, shifts):
                words.append((base + CIRCULANT_BASE + index, int(column) | (row << 8) | (int(shift) << 16)))
                index += 1
    return words


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)

    target = read_code(CODE_DIR / "bg_4x24_z128.txt")
    tall = read_code(CODE_DIR / "bg_16x40_z64.txt")
    small = read_code(CODE_DIR / "bg_4x24_z30.txt")
    tiny, single = small_codes()
    entries = [target, tall, small, tiny, single, target.with_iterations(15), target.with_iterations(1),
               small.with_iterations(2)]
    gen = Generator(entries, entries)

    sigma_clean = {0: 0.35, 1: 0.45, 2: 0.35, 3: 0.35, 4: 0.35, 5: 0.35, 6: 0.3, 7: 0.35}
    sigma_edge = {0: 0.52, 1: 0.72, 2: 0.52, 3: 0.6, 4: 0.6, 5: 0.55, 6: 0.45, 7: 0.5}
    sigma_fail = {0: 0.75, 1: 1.1, 2: 0.75, 3: 1.0, 4: 1.0, 5: 0.75, 6: 0.8, 7: 0.8}

    # every code table entry once, publish set
    for entry in range(len(entries)):
        gen.add(PHASE_BASIC, entry, sigma_edge[entry], publish=1, garbage=entry in (2, 3), wait=True)
    gen.add(PHASE_BASIC, 0, sigma_fail[0], publish=1, wait=True)
    gen.add(PHASE_BASIC, 0, 0.2, publish=1, rv=2, e_scale=0.9, wait=True)
    for seed, rule in ((1, "none"), (5, "not_last")):
        gen.add(PHASE_BASIC, 3, 0.0, publish=1, l_in=change_matters(seed, tiny, rule), wait=True)

    # no information at all decodes to a block of zeros, which must fail its crc
    for entry in (3, 4):
        silent = gen.add(PHASE_BASIC, entry, 0.0, publish=1, l_in=np.zeros(entries[entry].ncb, dtype=np.int64),
                         wait=True)
        assert not silent["crc_ok"]

    # sustained rate on the target code, every pass to the maximum iterations
    # with its write-back and extrinsic stream
    for number in range(16):
        gen.add(PHASE_THROUGHPUT, 0, sigma_fail[0], publish=1, wait=number == 0)

    # seeded random traffic
    for _ in range(48):
        entry = int(gen.rng.integers(0, len(entries)))
        kind = gen.rng.random()
        sigma = sigma_clean[entry] if kind < 0.35 else sigma_edge[entry] if kind < 0.75 else sigma_fail[entry]
        gen.add(PHASE_RANDOM, entry, sigma, publish=int(gen.rng.random() < 0.4),
                rv=int(gen.rng.integers(0, 4)), e_scale=float(gen.rng.choice([0.8, 1.0, 1.3, 2.1])),
                prior_sigma=float(gen.rng.choice([0.0, 0.0, 0.9])), gap=int(gen.rng.integers(0, 40)),
                garbage=bool(gen.rng.random() < 0.3))

    # non-default polynomial, and codewords whose crc was made with the default one
    for entry in (0, 1, 2, 3):
        gen.add(PHASE_CRC, entry, sigma_clean[entry], poly=CRC_POLY_OTHER, publish=1)
    gen.add(PHASE_CRC, 0, sigma_clean[0], poly=CRC_POLY_RESET, check_poly=CRC_POLY_OTHER)
    gen.add(PHASE_CRC, 2, sigma_clean[2], poly=CRC_POLY_RESET, check_poly=CRC_POLY_OTHER, publish=1)
    silent = gen.add(PHASE_CRC, 3, 0.0, poly=CRC_POLY_OTHER, l_in=np.zeros(tiny.ncb, dtype=np.int64))
    assert not silent["crc_ok"]

    # aborts in every phase; jobs 20 and up are aborted, 10 and up are bystanders
    gen.add(PHASE_ABORT, 0, sigma_fail[0], job=10, wait=True)
    gen.add(PHASE_ABORT, 0, sigma_edge[0], job=20, abort_mode=ABORT_LOAD_BEAT, abort_parameter=7)
    gen.add(PHASE_ABORT, 1, sigma_fail[1], job=11, wait=True)
    gen.add(PHASE_ABORT, 1, sigma_fail[1], job=12)
    gen.add(PHASE_ABORT, 2, sigma_edge[2], job=21, abort_mode=ABORT_AFTER_LOAD, abort_parameter=3)
    gen.add(PHASE_ABORT, 0, sigma_fail[0], job=22, abort_mode=ABORT_AFTER_LOAD, abort_parameter=300,
            wait=True)
    gen.add(PHASE_ABORT, 0, sigma_clean[0], job=23, publish=1, abort_mode=ABORT_AFTER_REQUEST, wait=True)
    gen.add(PHASE_ABORT, 2, sigma_fail[2], job=24, publish=1, abort_mode=ABORT_AFTER_WRITEBACK, wait=True)
    gen.add(PHASE_ABORT, 3, sigma_clean[3], job=25, publish=1, abort_mode=ABORT_AFTER_EXTRINSIC, wait=True)
    gen.add(PHASE_ABORT, 0, sigma_fail[0], job=26, abort_mode=ABORT_AFTER_LOAD, abort_parameter=40, wait=True)
    gen.add(PHASE_ABORT, 2, sigma_edge[2], job=26, dropped=True)
    gen.add(PHASE_ABORT, 4, sigma_edge[4], job=13, publish=1)
    gen.add(PHASE_ABORT, 3, sigma_clean[3], job=27, publish=1, abort_mode=ABORT_HELD_REQUEST, wait=True)
    gen.add(PHASE_ABORT, 2, sigma_fail[2], job=28, publish=1, abort_mode=ABORT_HELD_WRITEBACK, wait=True)
    gen.add(PHASE_ABORT, 2, sigma_clean[2], job=29, publish=1, abort_mode=ABORT_HELD_EXTRINSIC, wait=True)
    gen.add(PHASE_ABORT, 3, sigma_clean[3], job=30, publish=1, abort_mode=ABORT_FIRST_BEAT, wait=True)

    # drop loads back to back with normal passes, one in each context
    # an all-zero input, as rate recovery sends for a dead job
    zero = np.zeros(target.ncb, dtype=np.int64)
    gen.add(PHASE_DROP, 0, sigma_fail[0], job=15, publish=1, wait=True)
    gen.add(PHASE_DROP, 0, 0.0, job=31, publish=1, drop=True, l_in=zero)
    gen.add(PHASE_DROP, 0, 0.0, job=31, publish=1, drop=True, l_in=zero, wait=True)
    gen.add(PHASE_DROP, 0, sigma_edge[0], job=16, publish=1)
    gen.add(PHASE_DROP, 2, sigma_fail[2], job=17, publish=1, wait=True)
    gen.add(PHASE_DROP, 2, sigma_fail[2], job=31, publish=1, drop=True)
    gen.add(PHASE_DROP, 1, sigma_clean[1], job=31, drop=True)
    gen.add(PHASE_DROP, 2, sigma_clean[2], job=18, publish=1)

    # reset in mid-decode, then a load in the first cycle after reset
    for number, entry in enumerate((0, 1, 0)):
        gen.add(PHASE_RESET, entry, sigma_fail[entry], job=14, wait=number == 0)
    gen.add(PHASE_AFTER_RESET, 0, sigma_edge[0], publish=1)
    gen.add(PHASE_AFTER_RESET, 2, sigma_clean[2])

    write_outputs(outdir, gen, entries)


def write_outputs(outdir, gen, entries):
    with open(outdir / "code_writes.txt", "w") as f:
        for word, data in code_table_words(entries):
            f.write(f"{word:x} {data:08x}\n")
    fields = ["phase", "entry", "cw", "job", "user", "publish", "rv", "e_len", "nb", "gap", "wait", "iterations",
              "crc_ok", "dropped", "expect_data", "expect_writeback", "expect_extrinsic", "harq_written",
              "abort_mode", "abort_parameter", "drop"]
    with open(outdir / "passes.txt", "w") as f:
        for record in gen.passes:
            values = [str(record[name]) for name in fields]
            values += [str(len(record["data"])), str(len(record["writeback"])),
                       f"{record['out_addr']:x}", f"{record['harq_out_addr']:x}"]
            f.write(" ".join(values) + "\n")
    with open(outdir / "columns.hex", "w") as f:
        for record in gen.passes:
            for word in record["columns"]:
                f.write(f"{word:0256x}\n")
    with open(outdir / "extrinsic.hex", "w") as f:
        for record in gen.passes:
            for word in record["extrinsic"]:
                f.write(f"{word:0256x}\n")
    with open(outdir / "data.hex", "w") as f:
        for record in gen.passes:
            for word in record["data"]:
                f.write(f"{word:032x}\n")
    with open(outdir / "writeback.hex", "w") as f:
        for record in gen.passes:
            for word in record["writeback"]:
                f.write(f"{word:032x}\n")
    with open(outdir / "summary.txt", "w") as f:
        for record in gen.passes:
            f.write(f"pass {record['index']} phase {record['phase']} code {entries[record['entry']].name} "
                    f"iterations {record['iterations']} crc_ok {record['crc_ok']} "
                    f"bit_errors {record['errors']}\n")
    counts = np.bincount([r["phase"] for r in gen.passes])
    print("passes per phase", counts.tolist())
    basic = [r for r in gen.passes if r["phase"] != PHASE_ABORT]
    print("early stops", sum(r["iterations"] < entries[r["entry"]].max_iterations for r in basic),
          "crc failures", sum(not r["crc_ok"] for r in basic))


if __name__ == "__main__":
    main()
