#!/usr/bin/env python3
"""Reciprocal vectors and an exhaustive accuracy check of its arithmetic."""

import pathlib
import random
import sys

import numpy as np

N = 24
W = 18
S = 8
T = S + 4
F = W + 4
K = T + F - W
BOUND_LOG2 = 17
RANDOM_COUNT = 400_000
CHUNK = 1 << 22


def seed_table():
    index = np.arange(1 << S, dtype=np.int64)
    divisor = (1 << (S + 1)) + 2 * index + 1
    return ((1 << (T + S + 2)) + divisor) // (2 * divisor)


def leading_zeros(x):
    return N - x.bit_length()


def recip(x, table):
    """One input, plain integers, step by step as written in the document."""
    if x == 0:
        return (1 << W) - 1, 0, 1
    z = leading_zeros(x)
    u = x << z
    i = (u >> (N - 1 - S)) - (1 << S)
    r = int(table[i])
    p = u * r
    e = ((1 << (N + T)) - 1 - p) >> (N + T - 1 - F)
    q = r * e
    m = (q + (1 << (K - 1))) >> K
    return m, N - 1 - z + W, 0


def recip_array(x, table):
    """Vectorized form of the same steps for x > 0."""
    z = np.full(x.shape, N, dtype=np.int64)
    for bit in range(N):
        z = np.where(x >= (1 << bit), N - 1 - bit, z)
    u = x << z
    r = table[(u >> (N - 1 - S)) - (1 << S)]
    p = u * r
    e = ((1 << (N + T)) - 1 - p) >> (N + T - 1 - F)
    q = r * e
    m = (q + (1 << (K - 1))) >> K
    return m, N - 1 - z + W


def check_every_input(table):
    worst = 0.0
    for start in range(1, 1 << N, CHUNK):
        x = np.arange(start, min(start + CHUNK, 1 << N), dtype=np.int64)
        m, s = recip_array(x, table)
        if np.any(m < (1 << (W - 1))) or np.any(m >= (1 << W)):
            sys.exit("model: mantissa out of range")
        power = np.left_shift(np.int64(1), s)
        error = np.abs(m * x - power)
        if np.any((error << BOUND_LOG2) >= power):
            bad = int(x[np.argmax((error << BOUND_LOG2) >= power)])
            sys.exit(f"model: error bound broken at x = {bad}")
        worst = max(worst, float(np.max(error / power.astype(np.float64))))
    return worst


def stimulus():
    values = list(range(1 << 16))
    values += [(1 << N) - 1, (1 << N) - 2]
    for bit in range(N):
        for offset in (-2, -1, 0, 1, 2):
            value = (1 << bit) + offset
            if 0 <= value < (1 << N):
                values.append(value)
    generator = random.Random(20261)
    for _ in range(RANDOM_COUNT // 2):
        bits = generator.randint(1, N)
        values.append(generator.getrandbits(bits) | (1 << (bits - 1)))
    for _ in range(RANDOM_COUNT // 2):
        values.append(generator.getrandbits(N))
    generator.shuffle(values)
    return [0, 1, (1 << N) - 1] + values


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    table = seed_table()
    if table.min() < (1 << (T - 1)) or table.max() >= (1 << T):
        sys.exit("model: seed out of range")

    worst = check_every_input(table)
    print(f"model: every input within 2^-{BOUND_LOG2}, worst relative error "
          f"{worst * 2 ** W:.3f} x 2^-{W}")

    values = stimulus()
    sample = np.array([v for v in values if v > 0][:1000], dtype=np.int64)
    m_array, s_array = recip_array(sample, table)
    lines = [f"{len(values)}"]
    for value in values:
        m, s, zero = recip(value, table)
        lines.append(f"{value:06x} {m:05x} {s} {zero}")
    for index, value in enumerate(sample):
        m, s, _ = recip(int(value), table)
        if m != m_array[index] or s != s_array[index]:
            sys.exit("model: scalar and vector forms disagree")
    (outdir / "recip_vectors.txt").write_text("\n".join(lines) + "\n")
    print(f"model: {len(values)} vectors written")


if __name__ == "__main__":
    main()
