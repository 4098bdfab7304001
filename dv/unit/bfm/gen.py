#!/usr/bin/env python3
"""Stimulus and expected results for the BFM self-test."""

import os
import random
import sys

JITTER = 3
PERIOD = 4
REGISTER_COUNT = 64
TICK_ADDRESS = 0x0FC
SLVERR_BASE = 0x100
PRELOAD_BASE = 0x01_2345_0000
PRELOAD_WORDS = 64
RANDOM_BASE = 0xA5_0000_0000
READ_ERROR = (RANDOM_BASE + 0x2000, RANDOM_BASE + 0x20FF)
WRITE_ERROR = (RANDOM_BASE + 0x3000, RANDOM_BASE + 0x30FF)
MASK32 = 0xFFFF_FFFF


def preload_word(address):
    low = address & MASK32
    return ((low ^ 0x3C3C_3C3C) << 96 | (address >> 8) << 64
            | ((0x0123_4567 + low) & MASK32) << 32 | (~low & MASK32))


def preload_hole(index):
    return index % 7 == 3


# Holes are left out of the expected files except word 10, which checks that an absent
# word compares as zero.


def antenna_files(outdir, name, rng, jitter):
    """Sample file plus the slot start, jitter window, data and TUSER of every sample."""
    lines = ["# self-test stream"]
    expect = []
    period = PERIOD
    slot = 0

    def samples(count, frame_start=False):
        nonlocal slot
        for i in range(count):
            data = rng.getrandbits(32)
            user = frame_start and i == 0
            lines.append(("F %08x" if user else "%08x") % data)
            expect.append((slot, min(jitter, period - 1), data, int(user)))
            slot += period

    def gap(count):
        nonlocal slot
        lines.append("G %d" % count)
        slot += count * period

    def set_period(value):
        nonlocal period
        lines.append("P %d" % value)
        period = value

    samples(40, frame_start=True)
    gap(5)
    samples(20)
    lines.append("")
    set_period(1)
    samples(24, frame_start=True)
    set_period(2)
    samples(10)
    gap(0)
    set_period(PERIOD)
    samples(30, frame_start=True)
    gap(3)

    with open(os.path.join(outdir, name + ".hex"), "w") as out:
        out.write("\n".join(lines) + "\n")
    with open(os.path.join(outdir, name + ".expect"), "w") as out:
        for entry in expect:
            out.write("%d %d %08x %d\n" % entry)
        out.write("E %d 0 0\n" % slot)


def register_scripts(outdir, rng):
    registers = [0] * REGISTER_COUNT
    good = ["# register slave checks", ""]
    for _ in range(60):
        index = rng.randrange(REGISTER_COUNT - 1)
        value = rng.getrandbits(32)
        registers[index] = value
        good.append("W %04x %08x" % (index * 4, value))
        if rng.random() < 0.3:
            good.append("D %d" % rng.randrange(1, 6))
    for index in range(REGISTER_COUNT - 1):
        mask = MASK32 if index % 3 else 0xFFFF_0000
        good.append("R %04x %08x %08x" % (index * 4, registers[index], mask))
    good.append("W 00fc 12345678")
    good.append("R 00fc 00000000 00000000")
    good.append("W %04x 0000_0001 SLVERR  # outside the register file" % SLVERR_BASE)
    good.append("R %04x 00000000 00000000 SLVERR" % (SLVERR_BASE + 0x40))
    good.append("P 00fc 00000010 00000010 2000")
    good.append("R 0008 %08x ffffffff OKAY" % registers[2])

    bad = ["W 0010 cafef00d",
           "R 0010 cafef00e ffffffff",
           "R 0010 cafef00d ffffffff",
           "R %04x 00000000 00000000" % SLVERR_BASE,
           "P 0010 ffffffff 00000000 200",
           "W 0014 00000001 SLVERR",
           "R 0014 00000001 ffffffff"]
    with open(os.path.join(outdir, "host_good.regs"), "w") as out:
        out.write("\n".join(good) + "\n")
    with open(os.path.join(outdir, "host_bad.regs"), "w") as out:
        out.write("\n".join(bad) + "\n")
    return 4


def memory_files(outdir):
    preload = ["# formula words with holes"]
    good = []
    bad = []
    wrong = 0
    for index in range(PRELOAD_WORDS):
        address = PRELOAD_BASE + 16 * index
        word = 0 if preload_hole(index) else preload_word(address)
        if not preload_hole(index):
            preload.append("%010x %032x" % (address, word))
        if preload_hole(index) and index != 10:
            continue
        if index % 5 == 0:
            good.append("%010x %032x %032x" % (address, word ^ 0xFF, ~0xFF & (2**128 - 1)))
        else:
            good.append("%010x %032x" % (address, word))
        if index in (4, 17, 40):
            bad.append("%010x %032x" % (address, word ^ (1 << (index + 50))))
            wrong += 1
        elif index == 25:
            bad.append("%010x %032x %032x" % (address, word ^ 0xF0, 2**128 - 1 - 0xFF))
        else:
            bad.append("%010x %032x" % (address, word))
    with open(os.path.join(outdir, "preload.hex"), "w") as out:
        out.write("\n".join(preload) + "\n")
    with open(os.path.join(outdir, "expect_good.hex"), "w") as out:
        out.write("\n".join(good) + "\n")
    with open(os.path.join(outdir, "expect_bad.hex"), "w") as out:
        out.write("\n".join(bad) + "\n")
    with open(os.path.join(outdir, "errors.txt"), "w") as out:
        out.write("# read and write error ranges\n")
        out.write("%010x %010x R\n" % READ_ERROR)
        out.write("%010x %010x W\n" % WRITE_ERROR)
    return wrong


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = random.Random(20261220)
    antenna_files(outdir, "ant_jitter", rng, JITTER)
    antenna_files(outdir, "ant_plain", rng, 0)
    host_bad = register_scripts(outdir, rng)
    mem_bad = memory_files(outdir)
    with open(os.path.join(outdir, "config.txt"), "w") as out:
        out.write("jitter %x 0\n" % JITTER)
        out.write("host_bad %x 0\n" % host_bad)
        out.write("mem_bad %x 0\n" % mem_bad)
        out.write("preload %x %x\n" % (PRELOAD_BASE, PRELOAD_WORDS))
        out.write("read_error %x %x\n" % READ_ERROR)
        out.write("write_error %x %x\n" % WRITE_ERROR)


if __name__ == "__main__":
    main()
