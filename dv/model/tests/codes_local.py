import numpy as np

from bnc_model.coding import Code, encode


def dual_diagonal(rng, mb, nb, z, name):
    kb = nb - mb
    shifts = np.full((mb, nb), -1)
    shifts[:, :kb] = rng.integers(0, z, (mb, kb))
    outer, middle = rng.integers(1, z, 2)
    shifts[0, kb] = outer
    shifts[mb - 1, kb] = outer
    shifts[mb // 2, kb] = middle
    for step in range(mb - 1):
        shifts[step, kb + 1 + step] = 0
        shifts[step + 1, kb + 1 + step] = 0
    k0 = (0, 2 * z, 5 * z, 9 * z)
    return Code(shifts, z, k0, 12, name)


def irregular(rng, mb, nb, z, name):
    # parity part is a random full-weight block, so only the GF(2) solve can encode it
    while True:
        shifts = rng.integers(0, z, (mb, nb))
        shifts[rng.random((mb, nb)) < 0.25] = -1
        shifts[:, nb - mb:][np.eye(mb, dtype=bool)] = rng.integers(0, z, mb)
        code = Code(shifts, z, (0, z, 2 * z, 3 * z), 12, name)
        try:
            encode(code, np.zeros(code.k_info, dtype=np.uint8))
            return code
        except ValueError:
            continue
