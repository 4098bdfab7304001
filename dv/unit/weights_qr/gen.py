"""Cases for tb_weights_qr: normalized A and H^H with X = A^-1 H^H from numpy.linalg.solve."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "weights_chain"))
import weights_ref as ref  # noqa: E402

SEED = 20261
FLOOR = 16


def case_from_channel(h, rms, snr_db, layers=4, floor=FLOOR):
    h_re, h_im = ref.to_channel_ints(h, rms)
    noise_var = int(round(rms * rms * 10 ** (-snr_db / 10) * (1 << ref.NOISE_VAR_FRAC)))
    norm = ref.normalize(h_re, h_im, noise_var, layers, floor)
    return ref.normalized_matrices(norm)


def case_from_matrix(a, hn):
    """Direct A_n and H_n, rounded to Q3.21."""
    scale = 1 << ref.MANT_FRAC
    a_int = np.round(np.asarray(a) * scale) / scale
    hn_int = np.round(np.asarray(hn) * scale) / scale
    return a_int, hn_int


def write_case(out, a, hn, kind):
    scale = 1 << ref.MANT_FRAC
    b = hn.conj().T
    condition = np.linalg.cond(a)
    x = np.linalg.solve(a, b)
    check = 1 if condition <= 1000.0 else 0
    fields = [kind, check, int(round(min(condition, 1e12)))]
    fields += [int(round(a[l, l].real * scale)) for l in range(4)]
    for i, j in ref.OFFDIAG:
        fields += [int(round(a[i, j].real * scale)), int(round(a[i, j].imag * scale))]
    for l in range(4):
        for ant in range(4):
            fields += [int(round(b[l, ant].real * scale)), int(round(b[l, ant].imag * scale))]
    for l in range(4):
        for ant in range(4):
            fields += [int(round(x[l, ant].real * ref.X_SCALE)), int(round(x[l, ant].imag * ref.X_SCALE))]
    out.append(" ".join(str(v) for v in fields))
    return condition


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    lines = []
    conditions = []

    # the design-review example, a33 complex between pivots
    a = 0.5 * np.array([[2, 1, 1, 0], [1, 2, 1j, 0], [1, -1j, 2, 0], [0, 0, 0, 2]])
    conditions.append(write_case(lines, *case_from_matrix(a, 0.25 * np.eye(4)), 1))

    # zero elements to be eliminated
    for first, second in [(0, 1), (0, 2), (1, 3), (2, 3)]:
        h = ref.kronecker_channel(rng, 0.5, 0.3)
        h = ref.chan.orthogonal_columns(h, first, second)
        conditions.append(write_case(lines, *case_from_channel(h, 2000, 30), 2))

    # fewer layers
    for layers in (1, 2, 3):
        for _ in range(4):
            h = ref.kronecker_channel(rng, 0.9, 0.7)
            conditions.append(write_case(lines, *case_from_channel(h, 3000, 25, layers), 3))

    # dead antenna with tiny noise, and a zero channel at the floor
    for antenna in range(4):
        h = ref.kronecker_channel(rng, 0.5, 0.3)
        h[antenna, :] = 0
        conditions.append(write_case(lines, *case_from_channel(h, 2500, 90), 4))
    conditions.append(write_case(lines, *case_from_channel(np.zeros((4, 4)), 1, 90), 4))

    # equal columns, the largest values of R
    column = ref.chan.complex_gaussian(rng, (4, 1))
    h = np.repeat(column, 4, axis=1)
    conditions.append(write_case(lines, *case_from_channel(h, 8000, 60), 5))

    # random Kronecker channels
    for index in range(160):
        receive = (0.5, 0.9)[index % 2]
        transmit = (0.3, 0.7)[(index // 2) % 2]
        h = ref.kronecker_channel(rng, receive, transmit)
        rms = 2.0 ** rng.uniform(6, 13)
        snr = rng.uniform(5, 40)
        conditions.append(write_case(lines, *case_from_channel(h, rms, snr), 6))

    # condition number of A up to 1000
    for index in range(120):
        condition = 10 ** rng.uniform(1, 3)
        noise = 1e-3
        h = ref.conditioned_channel(rng, condition, noise)
        rms = 2.0 ** rng.uniform(8, 12)
        conditions.append(write_case(lines, *case_from_channel(h, rms, 30), 7))

    with open(os.path.join(outdir, "qr_cases.txt"), "w") as f:
        f.write(f"{len(lines)}\n")
        f.write("\n".join(lines) + "\n")
    print(f"{len(lines)} cases, condition up to {max(c for c in conditions if c <= 1e12):.1f}")


if __name__ == "__main__":
    main()
