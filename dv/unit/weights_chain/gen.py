"""Frames for tb_weights_chain, with Gram values bit-exact and filters from numpy.linalg.solve."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(__file__))
import weights_ref as ref  # noqa: E402

SEED = 20262
# a separate stream for the per-subcarrier noise, so the channel draws stay as they were
NOISE_SEED = 20263
NOISE_VAR_MAX = (1 << 32) - 1
FLOOR = 16
SYMBOLS = 4
W_SCALE = 1 << 24
G_SCALE = 1 << 24
NGAIN_SCALE = 1 << 30
Y_SCALE = 1 << 8
S_SCALE = 1 << 24

# kinds, kept in the expectation file for reporting
KIND_KRONECKER = 0
KIND_CONDITIONED = 1
KIND_DEAD = 2
KIND_ZERO_ELEMENT = 3
KIND_ZERO_CHANNEL = 4
KIND_FULL_SCALE = 5
KIND_FLOOR = 6
KIND_SINGULAR = 7


class Frame:
    def __init__(self, frame_id, base, layers, noise_var, floor=FLOOR):
        self.frame_id = frame_id
        self.base = base
        self.layers = layers
        self.noise_var = noise_var
        self.floor = floor
        self.entries = []

    def add(self, h_re, h_im, kind, noise_var=None):
        self.entries.append((h_re, h_im, kind, self.noise_var if noise_var is None else noise_var))

    def vary_noise(self, rng, spread_db=12.0, runs=(1, 8, 32)):
        """Noise variance per run of subcarriers, as the channel ring holds one per interval."""
        k = 0
        while k < len(self.entries):
            length = int(rng.choice(runs))
            value = min(int(round(self.noise_var * 10 ** (rng.uniform(-spread_db, spread_db) / 10))), NOISE_VAR_MAX)
            for index in range(k, min(k + length, len(self.entries))):
                h_re, h_im, kind, _ = self.entries[index]
                self.entries[index] = (h_re, h_im, kind, value)
            k += length


def kronecker(rng, rms):
    rho = [(0.5, 0.3), (0.9, 0.7), (0.5, 0.7), (0.9, 0.3)][rng.integers(4)]
    return ref.to_channel_ints(ref.kronecker_channel(rng, *rho), rms)


def conditioned(rng, rms, noise_relative):
    condition = 10 ** rng.uniform(1.0, 3.0)
    while True:
        try:
            h = ref.conditioned_channel(rng, condition, noise_relative)
            return ref.to_channel_ints(h, rms)
        except ValueError:
            condition *= 0.7


def random_frame(rng, frame_id, base, count, layers=4, rms=2048.0, snr_db=25.0, conditioned_share=0.5):
    noise_var = int(round(rms * rms * 10 ** (-snr_db / 10) * (1 << ref.NOISE_VAR_FRAC)))
    frame = Frame(frame_id, base, layers, noise_var)
    for _ in range(count):
        if rng.uniform() < conditioned_share:
            frame.add(*conditioned(rng, rms, 10 ** (-snr_db / 10)), KIND_CONDITIONED)
        else:
            frame.add(*kronecker(rng, rms * 2 ** rng.uniform(-1.5, 1.5)), KIND_KRONECKER)
    return frame


def corner_frame(rng, frame_id, base):
    rms = 2048.0
    noise_var = 0
    frame = Frame(frame_id, base, 4, noise_var)
    for antenna in range(4):
        h_re, h_im = kronecker(rng, rms)
        h_re[antenna, :] = 0
        h_im[antenna, :] = 0
        frame.add(h_re, h_im, KIND_DEAD)
    for first, second in [(0, 1), (1, 2), (2, 3), (0, 3)]:
        h = ref.chan.orthogonal_columns(ref.kronecker_channel(rng, 0.5, 0.3), first, second)
        frame.add(*ref.to_channel_ints(h, rms), KIND_ZERO_ELEMENT)
        h_re, h_im = kronecker(rng, rms)
        h_re[first, second] = 0
        h_im[first, second] = 0
        frame.add(h_re, h_im, KIND_ZERO_ELEMENT)
    zero = np.zeros((4, 4), dtype=np.int64)
    frame.add(zero, zero.copy(), KIND_ZERO_CHANNEL)
    full = np.full((4, 4), ref.CHAN_MAX, dtype=np.int64)
    frame.add(full, -full - 1, KIND_FULL_SCALE)
    frame.add(-full - 1, full.copy(), KIND_FULL_SCALE)
    signs = rng.choice([-1, 1], (4, 4))
    frame.add(np.where(signs > 0, ref.CHAN_MAX, -ref.CHAN_MAX - 1), zero.copy(), KIND_FULL_SCALE)
    for _ in range(8):
        frame.add(*kronecker(rng, rms), KIND_FLOOR)
    for _ in range(4):
        h_re, h_im = kronecker(rng, 4.0)
        frame.add(h_re, h_im, KIND_FLOOR)
    return frame


def expectations(rng, frame):
    lines = []
    for k, (h_re, h_im, kind, noise_var) in enumerate(frame.entries):
        norm = ref.normalize(h_re, h_im, noise_var, frame.layers, frame.floor)
        h = norm["h"]
        try:
            w, g, ngain, sigma2 = ref.reference_filter(norm)
            a = h.conj().T @ h + sigma2 * np.eye(4)
            condition = np.linalg.cond(a)
        except np.linalg.LinAlgError:
            w = np.zeros((4, 4), dtype=complex)
            g = np.zeros((4, 4), dtype=complex)
            ngain = np.zeros(4)
            condition = 1e15
        if not np.isfinite(condition):
            condition = 1e15
        fields = [kind, k, norm["m"], norm["sigma"], int(round(min(condition, 1e15)))]
        fields += norm["diag"]
        for re, im in norm["offdiag"]:
            fields += [re, im]
        for ant in range(4):
            for layer in range(4):
                fields += [norm["hn_re"][ant][layer], norm["hn_im"][ant][layer]]
        w_n = w * 2.0 ** norm["m"]
        for layer in range(4):
            for ant in range(4):
                fields += [int(round(w_n[layer, ant].real * W_SCALE)), int(round(w_n[layer, ant].imag * W_SCALE))]
        for n in range(4):
            for l in range(4):
                fields += [int(round(g[n, l].real * G_SCALE)), int(round(g[n, l].imag * G_SCALE))]
        fields += [int(round(v * NGAIN_SCALE)) for v in ngain]
        # received vectors for the detector output measure, noise from the subcarrier's own variance
        noise = noise_var / (1 << ref.NOISE_VAR_FRAC)
        for _ in range(SYMBOLS):
            s = ref.qam16(rng, 4)
            s[frame.layers:] = 0
            n = np.sqrt(noise / 2) * (rng.standard_normal(4) + 1j * rng.standard_normal(4))
            y = h @ s + n
            s_ref = w @ y
            fields += [int(round(v * Y_SCALE)) for pair in zip(y.real, y.imag) for v in pair]
            fields += [int(round(v * S_SCALE)) for pair in zip(s_ref.real, s_ref.imag) for v in pair]
            fields += [int(round(v * S_SCALE)) for pair in zip(s.real, s.imag) for v in pair]
        lines.append(" ".join(str(int(v)) for v in fields))
    return lines


def write_frames(outdir, name, frames, rng):
    with open(os.path.join(outdir, name + "_frames.txt"), "w") as f:
        f.write(f"{len(frames)}\n")
        for frame in frames:
            f.write(f"{frame.frame_id} {frame.base} {len(frame.entries)} {frame.layers} {frame.noise_var} "
                    f"{frame.floor}\n")
            for h_re, h_im, _, noise_var in frame.entries:
                f.write(" ".join(f"{int(h_re[a, l])} {int(h_im[a, l])}" for a in range(4) for l in range(4)) +
                        f" {noise_var}\n")
    with open(os.path.join(outdir, name + "_expect.txt"), "w") as f:
        for frame in frames:
            f.write("\n".join(expectations(rng, frame)) + "\n")


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    frames = []
    # full-size frame for rate and accuracy, then layer counts and corner cases
    frames.append(random_frame(rng, 10, 0, 1600))
    frames.append(random_frame(rng, 11, 1600, 96, layers=1))
    frames.append(random_frame(rng, 12, 1696, 96, layers=2, snr_db=35.0))
    frame = random_frame(rng, 13, 1792, 96, layers=3, snr_db=15.0)
    for antenna in range(4):
        h_re, h_im = kronecker(rng, 2048.0)
        h_re[antenna, :] = 0
        h_im[antenna, :] = 0
        frame.add(h_re, h_im, KIND_DEAD)
    frames.append(frame)
    frames.append(corner_frame(rng, 14, 1888))
    frames.append(random_frame(rng, 15, 100, 400, rms=300.0, snr_db=40.0))
    # ring filling: three large frames, the third must wait for a release
    frames.append(random_frame(rng, 16, 600, 1400, conditioned_share=0.2))
    frames.append(random_frame(rng, 17, 2000, 1400, conditioned_share=0.2))
    frames.append(random_frame(rng, 18, 200, 1200, conditioned_share=0.2))
    # traffic for backpressure and for reset in mid-frame
    frames.append(random_frame(rng, 19, 3100, 300, rms=8000.0, snr_db=30.0))
    frames.append(random_frame(rng, 20, 500, 200))
    frames.append(random_frame(rng, 21, 900, 120, layers=4, snr_db=20.0))
    # no floor and no noise: singular matrices, where the gains saturate
    singular = Frame(22, 1500, 4, 0, floor=0)
    for _ in range(24):
        column = ref.chan.complex_gaussian(rng, (4, 1))
        h = np.hstack([column, column * (0.5 + 0.5j), ref.chan.complex_gaussian(rng, (4, 2))])
        singular.add(*ref.to_channel_ints(h, 2048.0), KIND_SINGULAR)
    singular.add(*ref.to_channel_ints(np.ones((4, 4)), 2048.0), KIND_SINGULAR)
    frames.append(singular)
    # sigma^2 that changes from one subcarrier to the next, by runs of 1, 8 and 32 as intervals do
    noise_rng = np.random.default_rng(NOISE_SEED)
    for frame in frames:
        if frame.noise_var > 0:
            frame.vary_noise(noise_rng)
    # neighbours at zero and at the largest noise variance
    extremes = frames[11]
    for index in range(0, len(extremes.entries), 2):
        h_re, h_im, kind, _ = extremes.entries[index]
        extremes.entries[index] = (h_re, h_im, kind, 0 if index % 4 == 0 else NOISE_VAR_MAX)
    write_frames(outdir, "chain", frames, rng)
    print(f"{len(frames)} frames, {sum(len(f.entries) for f in frames)} subcarriers")


if __name__ == "__main__":
    main()
