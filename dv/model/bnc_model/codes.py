from pathlib import Path

import numpy as np

from .coding import Code

CODE_DIR = Path(__file__).resolve().parents[2] / "tests" / "cases" / "codes"
PROJECT_CODES = ("bg_4x24_z128", "bg_16x40_z64", "bg_4x24_z30")

CODE_BASE = 0x4000
CODE_STRIDE = 0x800
CODE_CIRCULANT = 0x400


def load_code(path):
    path = Path(path)
    rows = [line.split() for line in path.read_text().splitlines()
            if line.strip() and not line.lstrip().startswith("#")]
    header = [int(value) for value in rows[0]]
    if len(header) != 8:
        raise ValueError(f"{path.name}: header needs eight integers")
    mb, nb, z = header[:3]
    shifts = np.array([[int(value) for value in row] for row in rows[1:1 + mb]])
    if shifts.shape != (mb, nb) or len(rows) != 1 + mb:
        raise ValueError(f"{path.name}: base matrix is not {mb} x {nb}")
    return Code(shifts, z, tuple(header[3:7]), header[7], path.stem)


def project_code(name):
    return load_code(CODE_DIR / f"{name}.txt")


def project_codes():
    return [project_code(name) for name in PROJECT_CODES]


def circulant_words(code):
    words = []
    for row in range(code.mb):
        for column, shift in zip(*code.row_entries(row)):
            words.append(int(column) | row << 8 | int(shift) << 16)
    return words


def header_words(code):
    return [
        code.mb | code.nb << 8 | code.z << 16,
        code.circulants | code.max_iterations << 16,
        code.k0[0] | code.k0[1] << 16,
        code.k0[2] | code.k0[3] << 16,
    ]


def table_writes(code, entry):
    """Register writes that load one code table entry, header first."""
    base = CODE_BASE + entry * CODE_STRIDE
    writes = [(base + 4 * index, word) for index, word in enumerate(header_words(code))]
    writes += [(base + CODE_CIRCULANT + 4 * index, word) for index, word in enumerate(circulant_words(code))]
    return writes
