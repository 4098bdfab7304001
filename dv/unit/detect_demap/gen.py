"""Stimulus and expected LLRs for the demapper testbench.

The expected values follow the demapper arithmetic of doc/detect.rst and the
reciprocal of doc/datapath_recip.rst. A float max-log demapper checks that the
fixed-point rules stay within one output step of the exact LLRs.
"""
import math
import os
import sys

import numpy as np

BEATS = 6000
LANES = 2
SEED = 20261

SCALE = {2: 185364, 4: 82897, 6: 40450, 8: 20106}
SETS = {
    4: {1: ((1,), (3,))},
    6: {1: ((1, 3), (5, 7)), 2: ((3, 5), (1, 7))},
    8: {1: ((1, 3, 5, 7), (9, 11, 13, 15)), 2: ((5, 7, 9, 11), (1, 3, 13, 15)),
        3: ((3, 5, 11, 13), (1, 7, 9, 15))},
}
LANE_FIELDS = (("valid", 1), ("cw", 9), ("job", 5), ("extra", 1), ("bits", 4), ("column", 14),
               ("columns", 14), ("last", 1), ("s_re", 16), ("s_im", 16), ("bias", 17),
               ("noise", 24))
LLR_FIELDS = (("valid", 1), ("cw", 9), ("job", 5), ("extra", 1), ("bits", 4), ("column", 14),
              ("columns", 14), ("last", 1), ("llr", 48))


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values[name]) & ((1 << width) - 1))
    return word


def reciprocal(x, n=24, w=18, s=8):
    """bnc_recip: 1/x ~ M 2^-shift, as in the reciprocal section."""
    t = s + 4
    f = w + 4
    k = t + f - w
    if x == 0:
        return (1 << w) - 1, 0, True
    z = n - x.bit_length()
    u = x << z
    index = (u >> (n - 1 - s)) - (1 << s)
    d = (1 << (s + 1)) + 2 * index + 1
    r = ((1 << (t + s + 2)) + d) // (2 * d)
    p = u * r
    e = ((1 << (n + t)) - 1 - p) >> (n + t - 1 - f)
    q = r * e
    return (q + (1 << (k - 1))) >> k, n - 1 - z + w, False


def demap(lane):
    """The demapper rules, step by step, on Python integers."""
    qm = lane["bits"] if lane["bits"] in (2, 4, 6) else 8
    axis_bits = qm // 2
    a = (lane["bias"] * SCALE[qm] + (1 << 17)) >> 18
    q = a * a
    mantissa, shift, zero = reciprocal(lane["noise"])
    llrs = [0] * 8
    for axis, r in enumerate((lane["s_re"], lane["s_im"])):
        p = abs(r) * a
        f = {m: q * m * m - 32 * p * m for m in range(1, 16, 2)}
        differences = []
        nearest = min(f[m] for m in range(1, 2 ** axis_bits, 2))
        sign_difference = q + 32 * p - nearest
        differences.append(-sign_difference if r < 0 else sign_difference)
        for j in range(1, axis_bits):
            zeros, ones = SETS[qm][j]
            differences.append(min(f[m] for m in ones) - min(f[m] for m in zeros))
        for j, difference in enumerate(differences):
            if zero:
                magnitude = 31 if difference != 0 else 0
            else:
                scaled = min(abs(difference) >> (shift - 14), 511)
                magnitude = min((scaled * mantissa + (1 << 20)) >> 21, 31)
            llrs[2 * j + axis] = -magnitude if difference < 0 else magnitude
    return llrs


def gray_levels(qm):
    k = qm // 2
    levels = []
    for value in range(1 << k):
        c = [(value >> i) & 1 for i in range(k)]
        s = [1 - 2 * b for b in c]
        if k == 1:
            amplitude = s[0]
        elif k == 2:
            amplitude = s[0] * (2 - s[1])
        elif k == 3:
            amplitude = s[0] * (4 - s[1] * (2 - s[2]))
        else:
            amplitude = s[0] * (8 - s[1] * (4 - s[2] * (2 - s[3])))
        levels.append((c, amplitude))
    return levels


def float_llrs(lane):
    """Double-precision max-log LLRs in the output units of 1/2."""
    qm = lane["bits"] if lane["bits"] in (2, 4, 6) else 8
    k = qm // 2
    scale = 1.0 / math.sqrt({2: 2, 4: 10, 6: 42, 8: 170}[qm])
    bias = lane["bias"] / 2.0 ** 16
    noise = lane["noise"] / 2.0 ** 24
    llrs = [0.0] * 8
    for axis, r in enumerate((lane["s_re"] / 4096.0, lane["s_im"] / 4096.0)):
        for j in range(k):
            d = {0: [], 1: []}
            for c, amplitude in gray_levels(qm):
                d[c[j]].append((r - bias * scale * amplitude) ** 2)
            llrs[2 * j + axis] = 2.0 * (min(d[1]) - min(d[0])) / noise
    return llrs


def random_lane(rng, case):
    lane = {
        "valid": int(rng.random() < 0.9),
        "cw": int(rng.integers(0, 512)),
        "job": int(rng.integers(0, 32)),
        "extra": int(rng.integers(0, 2)),
        "bits": int(rng.choice([2, 4, 6, 8])),
        "column": int(rng.integers(0, 1 << 14)),
        "columns": int(rng.integers(1, 1 << 14)),
        "last": int(rng.integers(0, 2)),
    }
    if case == "edge":
        lane["s_re"] = int(rng.choice([-32768, -32767, -1, 0, 1, 32767, 4096, -4096]))
        lane["s_im"] = int(rng.choice([-32768, -32767, -1, 0, 1, 32767, 4096, -4096]))
        lane["bias"] = int(rng.choice([0, 1, 65536, (1 << 17) - 1, 32768]))
        lane["noise"] = int(rng.choice([0, 1, 2, 255, 1 << 20, (1 << 24) - 1, 1 << 23]))
        lane["bits"] = int(rng.choice([2, 4, 6, 8, 0, 3, 15]))
    else:
        qm = lane["bits"]
        bias = rng.uniform(0.2, 1.0)
        points = np.array([a for _, a in gray_levels(qm)], dtype=float)
        scale = 1.0 / math.sqrt({2: 2, 4: 10, 6: 42, 8: 170}[qm])
        noise = 10.0 ** rng.uniform(-4.5, -0.3) if case == "random" else 10.0 ** rng.uniform(-7, -5)
        sigma = math.sqrt(bias * noise / 2.0)
        re = bias * scale * rng.choice(points) + sigma * rng.standard_normal()
        im = bias * scale * rng.choice(points) + sigma * rng.standard_normal()
        lane["s_re"] = int(np.clip(round(re * 4096), -32768, 32767))
        lane["s_im"] = int(np.clip(round(im * 4096), -32768, 32767))
        lane["bias"] = int(round(bias * 65536))
        lane["noise"] = max(1, min(int(round(noise * 2 ** 24)), (1 << 24) - 1))
    return lane


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    inputs = []
    outputs = []
    worst = 0.0
    compared = 0
    for beat in range(BEATS):
        case = "edge" if beat % 7 == 3 else ("quiet" if beat % 11 == 5 else "random")
        lanes_in = []
        lanes_out = []
        for _ in range(LANES):
            lane = random_lane(rng, case)
            llrs = demap(lane)
            result = {name: lane[name] for name, _ in LLR_FIELDS if name != "llr"}
            qm = lane["bits"] if lane["bits"] in (2, 4, 6) else 8
            word = 0
            for index in range(7, -1, -1):
                word = (word << 6) | (llrs[index] & 63)
            result["llr"] = word
            if not lane["valid"]:
                result = {name: 0 for name, _ in LLR_FIELDS}
            if case != "edge" and lane["valid"] and lane["noise"] > 0:
                exact = float_llrs(lane)
                for index in range(qm):
                    if abs(exact[index]) < 30.0:
                        worst = max(worst, abs(exact[index] - llrs[index]))
                        compared += 1
            lanes_in.append(pack(LANE_FIELDS, lane))
            lanes_out.append(pack(LLR_FIELDS, result))
        inputs.append(lanes_in)
        outputs.append(lanes_out)

    with open(os.path.join(outdir, "demap_in.hex"), "w") as handle:
        for lanes in inputs:
            handle.write("%031x %031x\n" % (lanes[0], lanes[1]))
    with open(os.path.join(outdir, "demap_out.hex"), "w") as handle:
        for lanes in outputs:
            handle.write("%024x %024x\n" % (lanes[0], lanes[1]))
    print("beats %d, unsaturated LLRs compared with double precision %d, worst error %.3f steps"
          % (BEATS, compared, worst))
    if worst > 0.75:
        raise SystemExit("fixed-point LLRs stray from the max-log values")


if __name__ == "__main__":
    main()
