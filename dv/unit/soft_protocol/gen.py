"""Passes and expected soft values for the read-pipeline directed tests.

Every pass is one extrinsic stream of the target code (Z = 128, nb = 24, k0 = 0)
for a QPSK codeword on one subcarrier, so resource element t takes its two bits
from positions t and t + E/Qm. The soft values come from the remapper model.
"""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "remap"))
from gen import soft_value, pack_soft  # noqa: E402

SEED = 20263
LIFT = 128
NB = 24

# (name, columns, layers): codeword A owns three layers of its first
# subcarrier, codeword B four; the second pass of A is longer
PASSES = (("a1", 3, 3), ("b1", 4, 4), ("a2", 60, 3), ("a3", 3, 3))


def main():
    outdir = sys.argv[1]
    rng = np.random.default_rng(SEED)
    with open(os.path.join(outdir, "passes.txt"), "w") as f:
        for name, columns, layers in PASSES:
            values = np.zeros((NB, 128), dtype=int)
            values[:, :LIFT] = rng.integers(-12, 13, (NB, LIFT))
            for column in range(NB):
                word = 0
                for lane in range(127, -1, -1):
                    word = (word << 8) | (int(values[column, lane]) & 255)
                f.write(f"{word:0256x}\n")
            for t in range(4):
                if t < layers:
                    llrs = [int(values[(t + j * columns) // LIFT, (t + j * columns) % LIFT])
                            for j in range(2)] + [0] * 6
                    re, im, variance = soft_value(llrs, 2)
                    f.write(f"{pack_soft(re, im, variance):06x}\n")
                else:
                    f.write("000000\n")
    print(f"{len(PASSES)} passes")


if __name__ == "__main__":
    main()
