#!/usr/bin/env python3
"""Complex multiplier vectors with an exact integer reference."""

import itertools
import pathlib
import random
import sys

# a width, b width, output width, shift; the order matches tb_lib_cmul
CONFIGS = [(18, 18, 18, 17), (16, 24, 20, 14), (10, 8, 8, 0), (24, 24, 24, 23)]
RANDOM_COUNT = 20_000


def reference(a_re, a_im, b_re, b_im, conj, out_width, shift):
    if conj:
        b_im = -b_im
    results = []
    for value in (a_re * b_re - a_im * b_im, a_im * b_re + a_re * b_im):
        if shift > 0:
            value = (value + (1 << (shift - 1))) >> shift
        low = -(1 << (out_width - 1))
        high = (1 << (out_width - 1)) - 1
        results.append(min(max(value, low), high))
    return results


def operands(a_width, b_width, shift, generator):
    a_edges = [-(1 << (a_width - 1)), (1 << (a_width - 1)) - 1, 0, 1, -1]
    b_edges = [-(1 << (b_width - 1)), (1 << (b_width - 1)) - 1, 0, 1, -1]
    cases = []
    for a_re, a_im, b_re, b_im in itertools.product(a_edges, a_edges, b_edges, b_edges):
        cases += [(a_re, a_im, b_re, b_im, 0), (a_re, a_im, b_re, b_im, 1)]

    # exact halves, where round half up differs from other rounding rules
    if 0 < shift < a_width:
        half = 1 << (shift - 1)
        for sign, conj in itertools.product((1, -1), (0, 1)):
            cases.append((sign * half, 0, 1, 0, conj))
            cases.append((sign * 3 * half, 0, 1, 0, conj))
            cases.append((0, sign * half, 0, 1, conj))
            cases.append((sign * half, sign * half, 1, 1, conj))

    def draw(width):
        bits = generator.randint(1, width)
        return generator.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)

    for _ in range(RANDOM_COUNT):
        cases.append((draw(a_width), draw(a_width), draw(b_width), draw(b_width),
                      generator.randint(0, 1)))
    a_limit = 1 << (a_width - 1)
    b_limit = 1 << (b_width - 1)
    cases = [case for case in cases
             if all(-a_limit <= value < a_limit for value in case[:2])
             and all(-b_limit <= value < b_limit for value in case[2:4])]
    generator.shuffle(cases)
    return cases


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    generator = random.Random(7211)
    for index, (a_width, b_width, out_width, shift) in enumerate(CONFIGS):
        cases = operands(a_width, b_width, shift, generator)
        lines = [str(len(cases))]
        saturated = 0
        for a_re, a_im, b_re, b_im, conj in cases:
            out_re, out_im = reference(a_re, a_im, b_re, b_im, conj, out_width, shift)
            limit = (1 << (out_width - 1)) - 1
            saturated += out_re in (limit, -limit - 1)
            lines.append(f"{a_re} {a_im} {b_re} {b_im} {conj} {out_re} {out_im}")
        (outdir / f"cmul_{index}.txt").write_text("\n".join(lines) + "\n")
        print(f"cmul {index}: {len(cases)} vectors, {saturated} at a limit")


if __name__ == "__main__":
    main()
