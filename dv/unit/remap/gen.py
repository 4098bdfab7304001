"""Stimulus and expected soft-store writes for the remapper testbench.

The expected values follow the remapper arithmetic and the resource-element
order of doc/detect.rst, computed here on Python integers.
"""
import os
import sys

import numpy as np

SEED = 20262
NUM_JOBS = 32
NUM_SLOTS = 16
K_MAX = 1600

MEAN_SCALE = {1: 46341, 2: 20724, 3: 10112, 4: 5026}
VAR_SCALE = {1: 32768, 2: 6554, 3: 1560, 4: 386}

EVENT_NONE = 0
EVENT_RELEASE = 1
EVENT_ABORT = 2


def tanh_half(llr):
    """G(x) of the sigmoid-like approximation at x = L / 2, in units of 1/64."""
    magnitude = min(abs(llr), 8)
    g = 16 * magnitude - magnitude * magnitude
    return -g if llr < 0 else g


def soft_value(llrs, qm):
    """Soft symbol (re, im) in 1/64 and variance in 1/32 from Qm extrinsic LLRs."""
    k = qm // 2
    one = 1 << 18
    means = []
    variance_sum = 0
    for axis in range(2):
        g = [tanh_half(llrs[2 * n + axis]) for n in range(k)]
        expect = one
        expect2 = one
        for n in range(k - 1, 0, -1):
            step = g[n] * expect
            assert step % 64 == 0
            step >>= 6
            shift = k - n
            expect, expect2 = ((1 << shift) * one - step,
                               (1 << (2 * shift)) * one - (step << (shift + 1)) + expect2)
        amplitude = g[0] * expect
        mean = (amplitude + 2048) >> 12
        symbol = (mean * MEAN_SCALE[k] + (1 << 21)) >> 22
        means.append(max(-128, min(127, symbol)))
        axis_variance = (expect2 << 6) - mean * mean
        variance_sum += max(axis_variance, 0)
    clipped = min(variance_sum >> 12, (1 << 21) - 1)
    variance = min(63, (clipped * VAR_SCALE[k] + (1 << 22)) >> 23)
    return means[0], means[1], variance


def exact_soft_value(llrs, qm):
    """Floating-point mean and variance with the same G, for a sanity bound."""
    k = qm // 2
    norm = {1: 2, 2: 10, 3: 42, 4: 170}[k]
    result = []
    variance = 0.0
    for axis in range(2):
        m = [tanh_half(llrs[2 * n + axis]) / 64 for n in range(k)]
        points = []
        for bits in range(1 << k):
            s = [1 - 2 * ((bits >> n) & 1) for n in range(k)]
            p = np.prod([(1 + s[n] * m[n]) / 2 for n in range(k)])
            t = 1
            for n in range(k - 1, 0, -1):
                t = (1 << (k - n)) - s[n] * t
            points.append((p, s[0] * t))
        mean = sum(p * a for p, a in points)
        second = sum(p * a * a for p, a in points)
        result.append(mean / np.sqrt(norm))
        variance += (second - mean * mean) / norm
    return result[0], result[1], variance


def pack_soft(re, im, variance):
    return ((variance & 63) << 16) | ((im & 255) << 8) | (re & 255)


class Gen:
    def __init__(self, rng):
        self.rng = rng
        self.codes = []
        self.jobs = []
        self.starts = {}
        self.streams = []
        self.used_cw = set()
        self.versions = {}

    def add_code(self, lift, nb, k0):
        self.codes.append((lift, nb, k0))
        return len(self.codes) - 1

    def random_code(self):
        lift = int(self.rng.choice([2, 7, 16, 30, 64, 100, 128]))
        nb = int(self.rng.integers(2, 41))
        ncb = lift * nb
        k0 = [0] + sorted(int(x) for x in self.rng.integers(0, ncb, 3))
        return self.add_code(lift, nb, k0)

    def add_job(self, qm, code, rv, columns, ranges, layer_mask, release_at_start=0):
        self.jobs.append(dict(qm=qm, code=code, rv=rv, columns=columns, ranges=ranges,
                              layer_mask=layer_mask, release_at_start=release_at_start))
        return len(self.jobs) - 1

    def random_ranges(self):
        count = int(self.rng.integers(1, 5))
        edges = sorted(int(x) for x in self.rng.choice(K_MAX, 2 * count, replace=False))
        ranges = [(edges[2 * r], edges[2 * r] + int(self.rng.integers(0, min(40, edges[2 * r + 1] - edges[2 * r]) + 1)))
                  for r in range(count)]
        return ranges

    def walk(self, job, start):
        slot, sc, layer = start
        ranges = job["ranges"]
        layers = [l for l in range(4) if (job["layer_mask"] >> l) & 1]
        r = next(i for i, (first, last) in enumerate(ranges) if first <= sc <= last)
        elements = []
        for _ in range(job["columns"]):
            elements.append((slot, sc, layer))
            above = [l for l in layers if l > layer]
            if above:
                layer = above[0]
                continue
            layer = layers[0]
            if sc != ranges[r][1]:
                sc += 1
            elif r != len(ranges) - 1:
                r += 1
                sc = ranges[r][0]
            else:
                r = 0
                sc = ranges[0][0]
                slot = (slot + 1) % NUM_SLOTS
        return elements

    def random_start(self, job):
        r = int(self.rng.integers(0, len(job["ranges"])))
        first, last = job["ranges"][r]
        layers = [l for l in range(4) if (job["layer_mask"] >> l) & 1]
        return (int(self.rng.integers(0, NUM_SLOTS)), int(self.rng.integers(first, last + 1)),
                int(self.rng.choice(layers)))

    def new_cw(self):
        while True:
            cw = int(self.rng.integers(0, 512))
            if cw not in self.used_cw:
                self.used_cw.add(cw)
                self.versions[cw] = int(self.rng.integers(0, 2))
                return cw

    def extrinsic(self, lift, nb, style):
        values = np.zeros((nb, 128), dtype=int)
        if style == "small":
            values[:, :lift] = self.rng.integers(-10, 11, (nb, lift))
        elif style == "large":
            values[:, :lift] = self.rng.choice([-127, -100, -9, -8, 8, 9, 100, 127], (nb, lift))
        else:
            small = self.rng.integers(-12, 13, (nb, lift))
            large = self.rng.integers(-127, 128, (nb, lift))
            values[:, :lift] = np.where(self.rng.random((nb, lift)) < 0.6, small, large)
        return values

    def add_stream(self, phase, engine, job_index, event=EVENT_NONE, event_count=0, style="mixed",
                   start=None):
        job = self.jobs[job_index]
        lift, nb, k0 = self.codes[job["code"]]
        cw = self.new_cw()
        if start is None:
            start = self.random_start(job)
        symbol = int(self.rng.integers(0, 13))
        self.starts[cw] = (start[0], symbol, start[1], start[2])
        values = self.extrinsic(lift, nb, style)
        ncb = lift * nb
        qm = job["qm"]
        columns = job["columns"]
        writes = []
        for t, (slot, sc, layer) in enumerate(self.walk(job, start)):
            llrs = []
            for j in range(qm):
                position = (k0[job["rv"]] + j * columns + t) % ncb
                llrs.append(int(values[position // lift, position % lift]))
            llrs += [0] * (8 - qm)
            re, im, variance = soft_value(llrs, qm)
            writes.append((slot, sc, layer, pack_soft(re, im, variance)))
        version = 1 - self.versions[cw]
        if job["release_at_start"]:
            writes, flipped = [], 0
        elif event != EVENT_NONE:
            writes, flipped = writes[:event_count], 0
        else:
            flipped = 1
        self.streams.append(dict(phase=phase, engine=engine, cw=cw, job=job_index, nb=nb,
                                 values=values, event=event, event_count=event_count,
                                 writes=writes, flipped=flipped, version=version))

    def write(self, outdir):
        with open(os.path.join(outdir, "codes.txt"), "w") as f:
            f.write(f"{len(self.codes)}\n")
            for lift, nb, k0 in self.codes:
                f.write(f"{lift} {nb} {k0[0]} {k0[1]} {k0[2]} {k0[3]}\n")
        with open(os.path.join(outdir, "jobs.txt"), "w") as f:
            f.write(f"{len(self.jobs)}\n")
            for job in self.jobs:
                ranges = job["ranges"] + [(0, 0)] * (4 - len(job["ranges"]))
                f.write(f"{job['qm']} {job['code']} {job['rv']} {job['columns']} {job['layer_mask']} "
                        f"{len(job['ranges']) - 1} {job['release_at_start']} "
                        + " ".join(f"{a} {b}" for a, b in ranges) + "\n")
        with open(os.path.join(outdir, "starts.txt"), "w") as f:
            f.write(f"{len(self.starts)}\n")
            for cw, (slot, symbol, sc, layer) in self.starts.items():
                f.write(f"{cw} {slot} {symbol} {sc} {layer} {self.versions[cw]}\n")
        with open(os.path.join(outdir, "streams.txt"), "w") as f:
            f.write(f"{len(self.streams)}\n")
            for s in self.streams:
                f.write(f"{s['phase']} {s['engine']} {s['cw']} {s['job']} {s['nb']} {s['event']} "
                        f"{s['event_count']} {s['flipped']} {s['version']} {len(s['writes'])}\n")
                for column in range(s["nb"]):
                    word = 0
                    for lane in range(127, -1, -1):
                        word = (word << 8) | (int(s["values"][column, lane]) & 255)
                    f.write(f"{word:0256x}\n")
                for slot, sc, layer, data in s["writes"]:
                    f.write(f"{slot} {sc} {layer} {data:06x}\n")


def check_arithmetic(rng):
    """The fixed-point values stay close to the floating-point ones."""
    worst_mean = 0.0
    worst_var = 0.0
    for _ in range(3000):
        qm = int(rng.choice([2, 4, 6, 8]))
        llrs = [int(x) for x in rng.integers(-12, 13, qm)] + [0] * (8 - qm)
        re, im, variance = soft_value(llrs, qm)
        ref_re, ref_im, ref_var = exact_soft_value(llrs, qm)
        worst_mean = max(worst_mean, abs(re / 64 - ref_re), abs(im / 64 - ref_im))
        worst_var = max(worst_var, abs(variance / 32 - min(ref_var, 63 / 32)))
    assert worst_mean <= 0.5 / 64 + 1e-3, worst_mean
    assert worst_var <= 0.5 / 32 + 2e-3, worst_var
    for qm in (2, 4, 6, 8):
        assert soft_value([0] * 8, qm) == (0, 0, 32), qm
    return worst_mean, worst_var


def main():
    outdir = sys.argv[1]
    rng = np.random.default_rng(SEED)
    worst_mean, worst_var = check_arithmetic(rng)
    print(f"largest error against floating point: mean {worst_mean:.5f}, variance {worst_var:.5f}")
    gen = Gen(rng)

    # target code and a few others
    target = gen.add_code(128, 24, [0, 17 * 128 * 24 // 66 // 128 * 128, 33 * 24 * 128 // 66 // 128 * 128,
                                    56 * 24 * 128 // 66 // 128 * 128])
    for _ in range(5):
        gen.random_code()

    # jobs: every modulation, E below, equal to and above Ncb, every rv
    rv = 0
    for qm in (2, 4, 6, 8):
        for repeat in range(2):
            for relation in ("below", "equal", "above"):
                rv = (rv + 1) % 4
                code = int(rng.integers(0, len(gen.codes)))
                lift, nb, _ = gen.codes[code]
                ncb = lift * nb
                if relation == "below":
                    columns = max(1, int(rng.integers(1, max(2, ncb // qm))))
                elif relation == "equal":
                    if ncb % qm:
                        continue
                    columns = ncb // qm
                else:
                    columns = int(rng.integers(ncb // qm + 1, 3 * ncb // qm + 2))
                gen.add_job(qm, code, rv, columns, gen.random_ranges(),
                            int(rng.integers(1, 16)))
    random_jobs = len(gen.jobs)
    target_job = gen.add_job(8, target, 0, 384, [(100, 195)], 15)
    released_job = gen.add_job(4, 1, 2, 50, gen.random_ranges(), 3, release_at_start=1)
    event_jobs = [gen.add_job(int(rng.choice([2, 4, 6, 8])), int(rng.integers(0, len(gen.codes))),
                              int(rng.integers(0, 4)), 80, gen.random_ranges(), 15) for _ in range(6)]
    assert len(gen.jobs) <= NUM_JOBS

    # phase 0: random streams on both engines
    for index in range(random_jobs):
        gen.add_stream(0, int(rng.integers(0, 2)), index)
    for index in range(6):
        gen.add_stream(0, index % 2, target_job, style=("small", "large", "mixed")[index % 3])
    gen.add_stream(0, 0, released_job)
    gen.add_stream(0, 1, released_job)
    gen.add_stream(0, 0, event_jobs[0], EVENT_RELEASE, 17)
    gen.add_stream(0, 1, event_jobs[1], EVENT_ABORT, 1)
    gen.add_stream(0, 0, event_jobs[2], EVENT_ABORT, 79)

    # phase 1: traffic cut by a reset, phase 2: after the reset
    for index in range(4):
        gen.add_stream(1, index % 2, target_job)
    for index in range(8):
        gen.add_stream(2, index % 2, int(rng.integers(0, random_jobs)))
    gen.add_stream(2, 0, target_job)
    gen.add_stream(2, 1, event_jobs[3], EVENT_RELEASE, 40)

    # abort and release between the last write and the flip
    gen.add_stream(2, 0, event_jobs[4], EVENT_ABORT, 80)
    gen.add_stream(2, 1, event_jobs[5], EVENT_RELEASE, 80)

    # phase 3: back-to-back target streams for the rate figures
    for index in range(8):
        gen.add_stream(3, index % 2, target_job)

    # phase 4: 256-QAM on small liftings, for the walk rate
    for lift in (7, 16, 30):
        code = next(i for i, c in enumerate(gen.codes) if c[0] == lift) if any(c[0] == lift for c in gen.codes) \
            else gen.add_code(lift, 20, [0, lift, 3 * lift, 5 * lift + 1])
        job = gen.add_job(8, code, 3, 300, [(0, 99)], 15)
        gen.add_stream(4, 0, job)

    gen.write(outdir)
    print(f"{len(gen.codes)} codes, {len(gen.jobs)} jobs, {len(gen.streams)} streams, "
          f"{sum(len(s['writes']) for s in gen.streams)} writes")


if __name__ == "__main__":
    main()
