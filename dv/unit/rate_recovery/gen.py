#!/usr/bin/env python3
"""Stimulus and expected results for the rate recovery testbench.

The model follows the coding chain of the datapath specification directly: a
codeword is a list of rate-matched LLRs f(i), column t of the interleaver
carries f(j C + t) in row j, and the decoder input is the sum over every i
with (k0 + i) mod Ncb = v. Quota decisions follow the rate recovery section.
The testbench plays script.txt and compares what it sees with the other files.
"""

import pathlib
import sys

import numpy as np

SEED = 20261220
LLR_MAX = 31
APP_MAX = 127
ACC_MAX = 2047
LANES = 128
PAGES = 512
PAGE_WORDS = 32
USERS = 16
JOBS = 32
ENTRY_WORDS = 0x200

# code table entries used here: (mb, nb, Z, k0 for rv 0..3)
CODES = {
    0: (4, 24, 128, (0, 768, 1536, 2560)),
    1: (4, 24, 30, (0, 181, 361, 599)),
    2: (16, 40, 64, (0, 640, 1280, 2112)),
    3: (1, 14, 2, (0, 5, 13, 27)),
    4: (2, 7, 13, (0, 17, 46, 90)),
}


def ceil_div(a, b):
    return -(-a // b)


class Code:
    def __init__(self, entry):
        self.entry = entry
        self.mb, self.nb, self.lift, self.k0 = CODES[entry]
        self.ncb = self.nb * self.lift


class Codeword:
    def __init__(self, rng, index, job, user, bits, columns, code, extra=False):
        self.index = index
        self.extra = extra
        self.job = job
        self.user = user
        self.bits = bits
        self.columns = columns
        self.code = code
        self.e_len = bits * columns
        self.llr = rng.integers(-LLR_MAX, LLR_MAX + 1, self.e_len)
        # mostly strong values, as after a good channel
        strong = rng.random(self.e_len) < 0.3
        self.llr[strong] = np.sign(self.llr[strong] + 0.5).astype(int) * LLR_MAX
        self.dropped = False
        self.reported = False
        self.rewritten_from = None
        self.rewritten = False

    def context(self):
        return "extra" if self.extra else self.job

    def pages(self):
        words = ceil_div(self.columns, 16)
        return ceil_div(self.bits * words, PAGE_WORDS)

    def lane_rewritten(self, column):
        return self.rewritten_from is not None and column >= self.rewritten_from

    def lane(self, column):
        values = [0] * 8
        for row in range(self.bits):
            values[row] = int(self.llr[row * self.columns + column])
        return values


def decoder_input(cw, rv, prior):
    """L_in of the datapath specification, with the documented 12-bit sums."""
    code = cw.code
    acc = np.zeros(code.ncb, dtype=np.int64)
    exact = np.zeros(code.ncb, dtype=np.int64)
    if prior is not None:
        acc[:] = prior
        exact[:] = prior
    k0 = code.k0[rv]
    for i in range(cw.e_len):
        v = (k0 + i) % code.ncb
        acc[v] = min(ACC_MAX, max(-ACC_MAX, acc[v] + cw.llr[i]))
        exact[v] += cw.llr[i]
    assert np.array_equal(acc, exact), "test lengths must stay inside the exact range"
    return np.clip(acc, -APP_MAX, APP_MAX)


def beat_hex(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & 0xFF) << (8 * lane)
    return f"{word:0{2 * LANES // 1}x}"


def llr_hex(values):
    word = 0
    for row, value in enumerate(values):
        word |= (int(value) & 0x3F) << (6 * row)
    return f"{word:012x}"


class Builder:
    def __init__(self, rng):
        self.rng = rng
        self.script = []
        self.reports = []
        self.loads = []
        self.reads = []
        self.epoch = 0
        self.next_cw = 0
        self.report_count = 0
        self.load_count = 0
        self.codes = {entry: Code(entry) for entry in CODES}
        self.quota = [0] * USERS
        self.charged = [0] * USERS
        self.live = {}
        self.memory = {}
        self.target_loads = []
        self.job_user = {}
        self.report_order = {}

    # host side
    def write_codes(self):
        for entry, code in self.codes.items():
            base = entry * ENTRY_WORDS
            self.script.append(f"code {base + 0} {code.mb | code.nb << 8 | code.lift << 16}")
            self.script.append(f"code {base + 2} {code.k0[0] | code.k0[1] << 16}")
            self.script.append(f"code {base + 3} {code.k0[2] | code.k0[3] << 16}")

    def set_quota(self, user, pages):
        self.quota[user] = pages
        self.script.append(f"quota {user} {pages}")

    def set_job(self, job, valid, user, stopped=0):
        self.live[job] = bool(valid) and not stopped
        self.job_user[job] = user
        self.script.append(f"job {job} {valid} {user} {stopped}")

    def pass_of(self, cw):
        """The same codeword detected again as a per-codeword pass, with new LLRs."""
        return Codeword(self.rng, cw.index, cw.job, cw.user, cw.bits, cw.columns, cw.code,
                        extra=True)

    def new_codewords(self, job, user, bits, columns, code, count):
        if self.job_user.get(job) != user:
            self.set_job(job, 1, user)
        words = []
        for _ in range(count):
            words.append(Codeword(self.rng, self.next_cw % 512, job, user, bits, columns,
                                  self.codes[code]))
            self.next_cw += 1
        return words

    # lanes
    def sweep(self, jobs, pair_same=0.3, single=0.1, aborts=None, dead_lanes=None, reset_at=None):
        """Interleave the resource elements of several jobs two lanes per beat."""
        queues = {}
        for key, words in jobs.items():
            queues[key] = [(cw, t) for cw in words for t in range(cw.columns)]
        aborts = dict(aborts or {})
        dead_lanes = list(dead_lanes or [])
        beats = 0
        open_cw = {}
        while any(queues.values()):
            if beats == reset_at:
                return
            for job, at in list(aborts.items()):
                if beats == at:
                    self.script.append(f"abort {job}")
                    self.live[job] = False
                    for context in (job, "extra"):
                        if context in open_cw and open_cw[context].job == job:
                            cw = open_cw.pop(context)
                            if not cw.dropped:
                                self.charged[cw.user] -= cw.pages()
                    del aborts[job]
            active = [job for job in queues if queues[job]]
            first = active[self.rng.integers(len(active))]
            lanes = [queues[first].pop(0)]
            if self.rng.random() >= single:
                active = [job for job in queues if queues[job]]
                if active:
                    if first in active and self.rng.random() < pair_same:
                        second = first
                    else:
                        second = active[self.rng.integers(len(active))]
                    lanes.append(queues[second].pop(0))
            fields = []
            for cw, t in lanes:
                fields.append(self.lane_fields(cw, t))
                self.model_lane(cw, t, open_cw)
            if len(lanes) == 1:
                if dead_lanes and self.rng.random() < 0.5:
                    job, user = dead_lanes.pop(0)
                    ghost = Codeword(self.rng, 511, job, user, 2, 4, self.codes[1])
                    fields.append(self.lane_fields(ghost, 0))
                else:
                    fields.append("0 0 0 0 0 0 0 0 000000000000 0")
            self.script.append("beat " + " ".join(fields))
            beats += 1

    def lane_fields(self, cw, t):
        last = int(t == cw.columns - 1)
        return (f"1 {cw.index} {cw.job} {int(cw.extra)} {cw.bits} {t} {cw.columns} {last} "
                f"{llr_hex(cw.lane(t))} {int(cw.lane_rewritten(t))}")

    def model_lane(self, cw, t, open_cw):
        if not self.live.get(cw.job, False):
            return
        if cw.lane_rewritten(t):
            cw.rewritten = True
        if t == 0:
            open_cw[cw.context()] = cw
            need = cw.pages()
            pool = PAGES - sum(self.charged)
            # a codeword opened by a rewritten lane takes no page
            if (not cw.rewritten and self.charged[cw.user] + need <= self.quota[cw.user]
                    and need <= pool):
                self.charged[cw.user] += need
            else:
                cw.dropped = True
        if t == cw.columns - 1:
            open_cw.pop(cw.context(), None)
            cw.reported = True
            if cw.rewritten and not cw.dropped:
                # the discard walk gives the pages back after the report
                self.charged[cw.user] -= cw.pages()
            self.reports.append(f"{self.epoch} {cw.index} {cw.job} "
                                f"{int(cw.dropped or cw.rewritten)} 0 {int(cw.extra)} "
                                f"{int(cw.rewritten)}")
            self.report_count += 1
            self.report_order[cw.index] = self.report_count

    # decoding
    def decode(self, cw, engine, rv, after=None, harq=None, zero=False, target=False,
               insert_at=None):
        """Queue a decode command and its expected beats."""
        after = self.report_count if after is None else after
        code = cw.code
        prior = None
        harq_addr = 0
        if harq is not None:
            harq_addr, prior_values, error_beat = harq
            beats = ceil_div(code.ncb, 16)
            self.reads.append(f"{self.epoch} {harq_addr:x} {beats} {cw.user} {cw.job}")
            padded = np.zeros(beats * 16, dtype=np.int64)
            padded[:code.ncb] = prior_values
            for beat in range(beats):
                self.script.append(f"mem {harq_addr + 16 * beat:x} "
                                   f"{beat_hex_bytes(padded[16 * beat:16 * beat + 16])}")
                if beat == error_beat:
                    self.script.append(f"rderr {harq_addr + 16 * beat:x}")
            prior = None if error_beat is not None else prior_values
        line = (f"decode {after} {cw.index} {cw.job} {cw.user} {engine} {code.entry} {rv} "
                f"{cw.e_len} {cw.bits} {int(harq is not None)} {harq_addr:x} {int(target)}")
        if insert_at is None:
            self.script.append(line)
        else:
            self.script.insert(insert_at, line)
        if zero:
            values = np.zeros(code.ncb, dtype=np.int64)
        else:
            values = decoder_input(cw, rv, prior)
            self.charged[cw.user] -= cw.pages()
        for column in range(code.nb):
            lanes = [0] * LANES
            lanes[:code.lift] = values[column * code.lift:(column + 1) * code.lift]
            self.loads.append(f"{self.epoch} {engine} {column} {int(column == 0)} "
                              f"{int(column == code.nb - 1)} {int(zero)} {beat_hex(lanes)}")
        self.load_count += 1

    def race(self, cw, engine, rv, anchor, offset, hold):
        """A decode command and its job's abort close together.

        The testbench aborts the job offset cycles after the command is offered (anchor 0) or
        after its first load beat is presented (anchor 1), holds that beat hold cycles, and
        decides from the cycles it sees whether the load is zero and which drop it carries.
        Drop field 2 in the load file marks such a load.
        """
        code = cw.code
        self.script.append(f"race {anchor} {offset} {hold} {cw.index} {cw.job} {cw.user} "
                           f"{engine} {code.entry} {rv} {cw.e_len} {cw.bits}")
        self.live[cw.job] = False
        self.charged[cw.user] -= cw.pages()
        values = decoder_input(cw, rv, None)
        for column in range(code.nb):
            lanes = [0] * LANES
            lanes[:code.lift] = values[column * code.lift:(column + 1) * code.lift]
            self.loads.append(f"{self.epoch} {engine} {column} {int(column == 0)} "
                              f"{int(column == code.nb - 1)} 2 {beat_hex(lanes)}")
        self.load_count += 1

    def wait_idle(self):
        self.script.append(f"wait_reports {self.report_count}")
        self.script.append(f"wait_loads {self.load_count}")
        self.script.append("idle_check")

    def reset(self, cycles):
        self.script.append(f"reset {cycles}")
        self.epoch += 1
        self.report_count = 0
        self.load_count = 0
        self.charged = [0] * USERS
        self.quota = [0] * USERS
        self.live = {}


def beat_hex_bytes(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (int(value) & 0xFF) << (8 * lane)
    return f"{word:032x}"


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    b = Builder(rng)

    # code table and a beat in the first cycle after reset
    b.write_codes()
    for user in range(USERS):
        b.set_quota(user, 512)
    for job in range(JOBS):
        b.set_job(job, 1, job % USERS)

    # directed: one codeword per modulation, every rv, E below, at and above Ncb
    b.script.append("phase directed")
    directed = []
    shapes = [
        (2, 1536, 0), (4, 768, 0), (6, 512, 0), (8, 384, 0),   # E = Ncb on the target code
        (2, 100, 1), (4, 90, 1), (6, 200, 1), (8, 150, 1),      # below and above 720
        (2, 700, 3), (8, 7, 3), (6, 283, 3), (4, 1, 3),         # Ncb = 28, repetition
        (8, 33, 4), (6, 31, 4), (2, 2001, 2), (8, 330, 2),      # Ncb = 91 and 2560
    ]
    for number, (bits, columns, code) in enumerate(shapes):
        job = number % 4
        directed += b.new_codewords(job, job % USERS, bits, columns, code, 1)
    for cw in directed:
        b.sweep({cw.job: [cw]}, pair_same=1.0, single=0.0)
        b.decode(cw, engine=cw.index % 2, rv=cw.index % 4)
    b.wait_idle()

    # random jobs interleaved lane by lane, decodes as codewords complete, and lanes of a
    # job slot that is not valid or is stopped
    b.script.append("phase random")
    b.set_job(30, 0, 1)
    b.set_job(31, 1, 2, stopped=1)
    b.script.append("gaps 20")
    for round_index in range(3):
        jobs = {}
        for job in range(8):
            bits = int(rng.choice([2, 4, 6, 8]))
            code = int(rng.choice([0, 1, 2, 3, 4]))
            ncb = b.codes[code].ncb
            e_len = int(rng.choice([ncb // 2, ncb, 2 * ncb + 37]))
            if code == 3:
                e_len = int(rng.integers(10, 40 * ncb))
            columns = max(1, e_len // bits)
            count = int(rng.integers(1, 4))
            b.set_job(job + 8 * round_index, 1, job)
            jobs[job + 8 * round_index] = b.new_codewords(job + 8 * round_index, job, bits,
                                                          columns, code, count)
        order = [cw for words in jobs.values() for cw in words]
        b.sweep(jobs, dead_lanes=[(30, 1), (31, 2)] if round_index == 0 else None)
        for cw in order:
            b.decode(cw, engine=int(rng.integers(2)), rv=int(rng.integers(4)))
    b.wait_idle()
    b.script.append("gaps 0")

    # quota exhaustion in mid-frame: users 1 and 2 run out, the others do not
    b.script.append("phase quota")
    b.set_quota(1, 18)
    b.set_quota(2, 7)
    jobs = {
        0: b.new_codewords(0, 0, 8, 384, 0, 4),
        1: b.new_codewords(1, 1, 8, 384, 0, 5),
        2: b.new_codewords(2, 2, 6, 300, 1, 4),
        3: b.new_codewords(3, 3, 4, 700, 2, 3),
    }
    b.sweep(jobs)
    b.script.append(f"wait_reports {b.report_count}")
    held = next(cw for cw in jobs[2] if not cw.dropped)
    for words in jobs.values():
        for cw in words:
            if not cw.dropped and cw is not held:
                b.decode(cw, engine=int(rng.integers(2)), rv=int(rng.integers(4)))
    assert any(cw.dropped for cw in jobs[1]) and any(cw.dropped for cw in jobs[2])
    assert not any(cw.dropped for job in (0, 3) for cw in jobs[job])
    b.script.append(f"wait_loads {b.load_count}")

    # user 2 still holds a codeword, so the retry of its dropped first pass is dropped again
    retry = b.pass_of(next(cw for cw in jobs[2] if cw.dropped))
    b.sweep({("extra", 2): [retry]})
    assert retry.dropped
    b.script.append(f"wait_reports {b.report_count}")
    b.decode(held, engine=0, rv=1)
    b.script.append(f"wait_loads {b.load_count}")

    # with pages free again every dropped first pass is retried, one at a time, beside a sweep
    for cw in [cw for job in (1, 2) for cw in jobs[job] if cw.dropped]:
        retry = b.pass_of(cw)
        beside = b.new_codewords(3, 3, 4, 200, 1, 1)
        b.sweep({3: beside, ("extra", cw.job): [retry]})
        assert not retry.dropped
        b.script.append(f"wait_reports {b.report_count}")
        b.decode(retry, engine=int(rng.integers(2)), rv=int(rng.integers(4)))
        b.decode(beside[0], engine=int(rng.integers(2)), rv=int(rng.integers(4)))
        b.script.append(f"wait_loads {b.load_count}")
    b.wait_idle()
    b.set_quota(1, 512)
    b.set_quota(2, 512)

    # full-rate 256-QAM single-layer users, each codeword loaded as soon as it is reported
    b.script.append("phase full_rate")
    early = b.new_codewords(16, 5, 8, 384, 0, 1)
    b.sweep({16: early})
    b.decode(early[0], engine=1, rv=0)
    b.script.append(f"wait_loads {b.load_count}")
    again = b.pass_of(early[0])
    groups = []
    for group in range(4):
        users = range(4 * group, 4 * group + 4)
        groups.append({user: b.new_codewords(user, user, 8, 384, 0, 2) for user in users})
    groups[1][("extra", 16)] = [again]
    b.script.append("stall_begin")
    first_report = b.report_count
    mark = len(b.script)
    for group in groups:
        b.sweep(group, pair_same=0.0, single=0.0)
    b.script.append("stall_end")
    reported = [cw for group in groups for words in group.values() for cw in words]
    reported.sort(key=lambda cw: b.report_order[cw.index])
    for number, cw in enumerate(reported):
        b.decode(cw, engine=cw.index % 2, rv=int(rng.integers(4)), target=cw is not again,
                 after=first_report + number + 1, insert_at=mark + number)
    b.wait_idle()

    # abort in mid-codeword, other jobs unaffected, late commands load zero
    b.script.append("phase abort")
    early = b.new_codewords(5, 5, 2, 1500, 2, 1)
    b.sweep({5: early})
    b.decode(early[0], engine=0, rv=2)
    b.script.append(f"wait_loads {b.load_count}")
    cut = b.pass_of(early[0])
    jobs = {
        4: b.new_codewords(4, 4, 4, 600, 1, 3),
        5: b.new_codewords(5, 5, 8, 384, 0, 3),
        ("extra", 5): [cut],
        6: b.new_codewords(6, 6, 2, 1000, 2, 2),
    }
    b.sweep(jobs, aborts={5: 900})
    assert not cut.reported
    b.script.append(f"wait_reports {b.report_count}")
    for words in jobs.values():
        for cw in words:
            if cw.reported:
                b.decode(cw, engine=int(rng.integers(2)), rv=int(rng.integers(4)),
                         zero=cw.job == 5)
    b.wait_idle()
    # the pass context is free again for another job's pass
    again = b.pass_of(jobs[4][0])
    b.sweep({("extra", 4): [again]})
    b.script.append(f"wait_reports {b.report_count}")
    b.decode(again, engine=1, rv=3)
    b.wait_idle()
    # job 5 is freed and admitted again
    b.set_job(5, 0, 5)
    b.script.append("idle 2")
    b.set_job(5, 1, 9)
    again = b.new_codewords(5, 9, 6, 100, 1, 2)
    b.sweep({5: again})
    for cw in again:
        b.decode(cw, engine=0, rv=1)
    b.wait_idle()

    # abort in every cycle around a command's take and around its first beat
    b.script.append("phase abort_race")
    cases = [(0, offset, 0) for offset in range(7)] + [(1, offset, 3) for offset in range(6)]
    for number, (anchor, offset, hold) in enumerate(cases):
        b.set_job(12, 1, 12)
        cw = b.new_codewords(12, 12, 4, 100, 1, 1)[0]
        b.sweep({12: [cw]})
        b.script.append(f"wait_reports {b.report_count}")
        b.race(cw, engine=number % 2, rv=number % 4, anchor=anchor, offset=offset, hold=hold)
        b.script.append(f"wait_loads {b.load_count}")
        b.set_job(12, 0, 12)
        b.script.append("idle 2")
        b.script.append("idle_check")
    b.script.append("race_check")

    # HARQ combining, one prior read with an error, a write-back holding a read back
    b.script.append("phase harq")
    words = b.new_codewords(7, 7, 6, 512, 0, 3) + b.new_codewords(8, 8, 4, 180, 1, 2)
    b.sweep({7: words[:3], 8: words[3:]})
    b.script.append(f"wait_reports {b.report_count}")
    priors = []
    for number, cw in enumerate(words):
        ncb = cw.code.ncb
        prior = rng.integers(-127, 128, ncb)
        priors.append(prior)
        addr = 0x10000 + 0x2000 * number
        error_beat = 5 if number == 2 else None
        if number == 1:
            b.script.append(f"writeback_hold 0 {addr + 0x40:x} {cw.code.entry} {cw.user} {cw.job}")
        b.decode(cw, engine=number % 2, rv=int(rng.integers(4)), harq=(addr, prior, error_beat))
        if number == 1:
            b.script.append("writeback_release")
    b.script.append(f"wait_loads {b.load_count}")
    # the pass and two sweep codewords of its own job, often in one beat
    again = b.pass_of(words[0])
    beside = b.new_codewords(7, 7, 6, 200, 1, 2)
    b.sweep({7: beside, ("extra", 7): [again]}, pair_same=0.0, single=0.0)
    b.script.append(f"wait_reports {b.report_count}")
    b.decode(again, engine=1, rv=2, harq=(0x10000, priors[0], None))
    for cw in beside:
        b.decode(cw, engine=0, rv=0)
    b.wait_idle()
    b.script.append("expect_overlap_wait")

    # Rewritten lanes: a sweep codeword rewritten from its first lane takes no page, one
    # rewritten in mid-codeword and a per-codeword pass rewritten in mid-pass are stored, reported
    # dropped and rewritten and their pages freed, while the codewords beside them load as usual.
    b.script.append("phase rewritten")
    first = b.new_codewords(24, 8, 4, 200, 1, 1)[0]
    first.rewritten_from = 0
    middle = b.new_codewords(25, 9, 6, 300, 2, 1)[0]
    middle.rewritten_from = 150
    beside = b.new_codewords(26, 10, 8, 384, 0, 2)
    earlier = b.new_codewords(27, 11, 2, 500, 1, 1)[0]
    b.sweep({27: [earlier]})
    b.decode(earlier, engine=0, rv=0)
    b.script.append(f"wait_loads {b.load_count}")
    late = b.pass_of(earlier)
    late.rewritten_from = 37
    b.sweep({24: [first], 25: [middle], 26: beside, ("extra", 27): [late]}, single=0.0)
    for cw in (first, middle, late):
        assert cw.reported and cw.rewritten
    b.script.append(f"wait_reports {b.report_count}")
    for number, cw in enumerate(beside):
        b.decode(cw, engine=number % 2, rv=number + 1)
    b.wait_idle()

    # write-back streams from both engines with backpressure
    b.script.append("phase writeback")
    for number in range(6):
        code = b.codes[int(rng.choice([0, 1, 4]))]
        b.script.append(f"writeback {number % 2} {0x80000 + 0x1000 * number:x} {code.entry} "
                        f"{number % USERS} {number} {ceil_div(code.ncb, 16)} {number + 1}")
    b.script.append("wait_writes 7")

    # reset in the middle of a sweep with loads running, then a beat in the first cycle after it
    b.script.append("phase reset")
    jobs = {
        9: b.new_codewords(9, 9, 8, 384, 0, 3),
        10: b.new_codewords(10, 10, 4, 500, 2, 3),
    }
    first_report = b.report_count
    mark = len(b.script)
    b.sweep(jobs, single=0.0, reset_at=1300)
    reported = sorted((cw for words in jobs.values() for cw in words if cw.reported),
                      key=lambda cw: b.report_order[cw.index])
    assert len(reported) >= 2
    for number, cw in enumerate(reported):
        b.decode(cw, engine=1, rv=2, after=first_report + number + 1, insert_at=mark + number)
    b.reset(3)
    fresh = b.new_codewords(11, 11, 2, 300, 1, 1)
    b.set_job(11, 1, 11)
    b.set_quota(11, 512)
    b.script.append("first_cycle")
    b.sweep({11: fresh}, single=1.0)
    b.write_codes()
    for cw in fresh:
        b.decode(cw, engine=0, rv=3)
    b.wait_idle()
    b.script.append("end")

    (outdir / "script.txt").write_text("\n".join(b.script) + "\n")
    (outdir / "reports.txt").write_text("\n".join(b.reports) + "\n")
    (outdir / "loads.txt").write_text("\n".join(b.loads) + "\n")
    (outdir / "reads.txt").write_text("\n".join(b.reads) + "\n")
    print(f"{len(b.script)} script lines, {len(b.reports)} reports, {len(b.loads)} load beats")


if __name__ == "__main__":
    main()
