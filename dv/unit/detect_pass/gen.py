"""Stimulus and expected lanes for the detector pass testbench.

A codeword's resource elements come from listing its job's elements in resource-mapping
order (doc/datapath.rst), not from start records. The double-precision reference
s_ref = w_n y - sum g_nm s_m uses W and G from numpy.linalg.solve and the same soft
priors as the hardware.
"""
import importlib.util
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from bnc_model import channel as chan  # noqa: E402
from bnc_model import coding  # noqa: E402

SEED = 4142
RING_ENTRIES = 3200
NUM_SLOTS = 16
NUM_LAYERS = 4
CONDITION_LIMIT = 1000.0
CHANNEL_SCALE = 1500.0
DEAD_FLOOR = 2.0 ** -24
SOFT_NONE, SOFT_PUBLISHED, SOFT_ABORTED = 0, 1, 2
ZERO_PRIOR = (0, 0, 32)

# frame_id, K, L, D, weight base, first slot, dead antenna (-1: none), late (swept during a pass)
FRAMES = [
    (31, 48, 4, 2, 3180, 13, -1, 0),
    (32, 40, 3, 3, 28, 15, -1, 0),
    (33, 24, 3, 1, 68, 2, 3, 0),
    (34, 64, 2, 2, 92, 3, -1, 1),
]

# job slot: frame, modulation bits, layer mask, ranges (first, last), cw_base, columns
JOBS = {
    0: (31, 4, 0b0101, [(0, 9), (20, 27)], 0, 9),
    1: (31, 8, 0b1010, [(0, 27)], 10, 56),
    2: (31, 6, 0b0101, [(10, 19), (28, 47)], 20, 40),
    6: (31, 2, 0b1010, [(28, 47)], 30, 16),
    3: (32, 2, 0b0111, [(0, 19)], 40, 20),
    4: (32, 4, 0b0001, [(20, 29), (35, 39)], 50, 15),
    5: (32, 8, 0b0100, [(20, 29), (35, 39)], 60, 45),
    7: (33, 6, 0b0111, [(0, 23)], 70, 24),
    8: (34, 4, 0b0011, [(0, 63)], 80, 64),
}
MODULATION = {2: 0, 4: 1, 6: 2, 8: 3}

# codewords given a state other than published in every group's table
NOT_PUBLISHED = {11: SOFT_NONE, 21: SOFT_ABORTED, 32: SOFT_NONE, 45: SOFT_ABORTED}

# groups of passes (cw, job, pass). A flip (cw, state, version, soft read after which it
# lands) belongs to the group's last pass. A group with late_written waits until that many
# weight entries of the late frame are reported, so that its pass walks a slot the sweep writes.
GROUPS = [
    {"passes": [(3, 0, 1), (10, 1, 1), (22, 2, 1), (31, 6, 1), (40, 3, 1), (44, 3, 1),
                (51, 4, 1), (60, 5, 1), (70, 7, 1)],
     "late_after": (7, 3)},
    {"passes": [(80, 8, 1)], "late_written": 40},
    {"passes": [(5, 0, 0), (48, 3, 0), (71, 7, 0)]},
    {"passes": [(2, 0, 2), (20, 2, 2), (41, 3, 2), (52, 4, 2), (70, 7, 2), (71, 7, 2),
                (72, 7, 2), (34, 6, 2), (1, 0, 2)],
     "unpublished": [10], "flip": (10, SOFT_PUBLISHED, 1, 1), "confident": [70, 71, 72],
     "stop_after": (3, 1), "new_pass": True},
    {"passes": [(20, 2, 2)], "flip": (10, SOFT_PUBLISHED, 0, 1)},
    # data-slot guard: once the pass's first soft-store read is issued, the ingress starts the
    # next symbol in the pass's second slot, so its steps from there on issue no ring read
    {"passes": [(60, 5, 1)], "rewrite": (0, 0)},
]


def load_sweep_model():
    path = os.path.join(os.path.dirname(__file__), "..", "detect_sweep", "gen.py")
    spec = importlib.util.spec_from_file_location("detect_sweep_gen", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


sweep = load_sweep_model()
pack = sweep.pack
saturate = sweep.saturate


def pass_exact(entry, samples, layer, layers, priors):
    """s, bias and noise of one resource element of a pass (doc/detect.rst)."""
    acc_re = 0
    acc_im = 0
    for a in range(4):
        wr, wi = entry["w"][layer, a]
        yr, yi = samples[a]
        acc_re += int(wr) * yr - int(wi) * yi
        acc_im += int(wr) * yi + int(wi) * yr
    amount = saturate(4 - entry["exponent"], 0, 54)

    def clamp(acc):
        if amount == 0:
            moved = acc << 17
        else:
            moved = (acc << 16) >> (amount - 1)
        return saturate(moved, -(1 << 18), (1 << 18) - 1)

    cancel_re = 0
    cancel_im = 0
    total = int(entry["noise_gain"][layer]) << 17
    for m in range(layers):
        if m == layer:
            continue
        gr, gi = (int(v) for v in entry["g"][layer, m])
        pr, pi, pv = priors[m]
        cancel_re += gr * pr - gi * pi
        cancel_im += gr * pi + gi * pr
        total += (gr * gr + gi * gi) * pv

    def finish(u, cancel):
        return saturate(((u << 9) - cancel + (1 << 9)) >> 10, -32768, 32767)

    bias = max(int(entry["g"][layer, layer, 0]), 0)
    noise = min((total + (1 << 13) - 1) >> 13, (1 << 24) - 1)
    return finish(clamp(acc_re), cancel_re), finish(clamp(acc_im), cancel_im), bias, noise


def lane_word(lane, extra, rewritten=0):
    if lane is None:
        return 0
    return pack([(rewritten, 1), (1, 1), (lane["cw"], 9), (lane["job"], 5), (extra, 1), (lane["bits"], 4),
                 (lane["column"], 14), (lane["columns"], 14), (lane["last"], 1),
                 (lane["s_re"], 16), (lane["s_im"], 16), (lane["bias"], 17), (lane["noise"], 24)])


def soft_word(value):
    re, im, variance = value
    return ((variance & 0x3F) << 16) | ((im & 0xFF) << 8) | (re & 0xFF)


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)

    frames = {}
    for frame_id, k_count, layers, d_count, base, slot, dead, late in FRAMES:
        frames[frame_id] = {"K": k_count, "L": layers, "D": d_count, "base": base, "slot": slot,
                            "dead": dead, "late": late}

    jobs = {}
    for index, (frame_id, bits, mask, ranges, cw_base, columns) in JOBS.items():
        frame = frames[frame_id]
        elements = []
        for symbol in range(frame["D"]):
            for first, last in ranges:
                for k in range(first, last + 1):
                    for layer in range(4):
                        if mask >> layer & 1 and layer < frame["L"]:
                            elements.append(((frame["slot"] + symbol) % NUM_SLOTS, symbol + 1, k,
                                             layer))
        assert len(elements) % columns == 0, (index, len(elements), columns)
        jobs[index] = {"frame": frame_id, "bits": bits, "mask": mask, "ranges": ranges,
                       "cw_base": cw_base, "columns": columns,
                       "num_cw": len(elements) // columns, "elements": elements}

    with open(os.path.join(outdir, "jobs.txt"), "w") as handle:
        for index, job in sorted(jobs.items()):
            ranges = list(job["ranges"]) + [(0, 0)] * (4 - len(job["ranges"]))
            handle.write("%d %d %d %d %d %s %d %d %d %d\n" % (
                index, job["frame"], MODULATION[job["bits"]], job["mask"], len(job["ranges"]) - 1,
                " ".join("%d %d" % r for r in ranges), job["cw_base"], job["num_cw"],
                job["columns"], 0))

    # channels, weights and received samples
    entries = {}
    weights = {}
    gains = {}
    samples = {}
    sent_power = {}
    conditions = []
    weights_file = open(os.path.join(outdir, "weights.txt"), "w")
    symbols_file = open(os.path.join(outdir, "symbols.txt"), "w")
    scenario_file = open(os.path.join(outdir, "scenario.txt"), "w")
    for frame_id, frame in frames.items():
        k_count, layers = frame["K"], frame["L"]
        scenario_file.write("%d %d %d %d %d %d %d\n" % (frame_id, k_count, layers, frame["D"],
                                                        frame["base"], frame["slot"],
                                                        frame["late"]))
        taps = chan.kronecker_taps(rng, chan.exponential_correlation(4, 0.9),
                                   chan.exponential_correlation(layers, 0.7), layers=layers)
        if frame["dead"] >= 0:
            taps = chan.dead_antenna(taps, frame["dead"])
        response = taps.frequency_response(np.arange(k_count) * 3, 512) * CHANNEL_SCALE
        h = np.zeros((k_count, 4, 4), dtype=complex)
        h[:, :, :layers] = response
        largest = np.linalg.eigvalsh(chan.gram(h[:, :, :layers], 0.0))[:, -1].max()
        if frame["dead"] >= 0:
            sigma2 = largest * DEAD_FLOOR
        else:
            sigma2 = largest / (CONDITION_LIMIT - 1.0)
        for k in range(k_count):
            hk = h[k, :, :layers]
            a = chan.gram(hk, sigma2)
            if frame["dead"] < 0:
                conditions.append(chan.condition_number(a))
            w = np.zeros((4, 4), dtype=complex)
            w[:layers] = np.linalg.solve(a, hk.conj().T)
            g = w @ h[k]
            g[:layers, layers:] = 0.25 * (rng.standard_normal((layers, 4 - layers))
                                          + 1j * rng.standard_normal((layers, 4 - layers)))
            noise_gain = sigma2 * np.sum(np.abs(w) ** 2, axis=1)
            entry = sweep.quantize_entry(w, g, noise_gain, layers)
            entries[frame_id, k] = entry
            weights[frame_id, k] = w
            gains[frame_id, k] = g
            weights_file.write("%d %0309x\n" % ((frame["base"] + k) % RING_ENTRIES, entry["word"]))
        for symbol in range(frame["D"]):
            slot = (frame["slot"] + symbol) % NUM_SLOTS
            for k in range(k_count):
                sent = np.zeros(4, dtype=complex)
                for layer in range(layers):
                    sent[layer] = coding.modulate(rng.integers(0, 2, 8), 8)[0]
                noise = np.sqrt(sigma2 / 2.0) * (rng.standard_normal(4)
                                                 + 1j * rng.standard_normal(4))
                received = h[k] @ sent + noise
                values = [(saturate(int(round(v.real)), -32768, 32767),
                           saturate(int(round(v.imag)), -32768, 32767)) for v in received]
                samples[slot, k] = values
                sent_power[slot, k] = np.abs(sent) ** 2
                word = 0
                for antenna in range(3, -1, -1):
                    word = (word << 32) | ((values[antenna][1] & 0xFFFF) << 16) | (
                        values[antenna][0] & 0xFFFF)
                symbols_file.write("%d %d %032x\n" % (slot, k, word))
    weights_file.close()
    symbols_file.close()
    scenario_file.close()

    # owners and codewords of every resource element
    owner = {}
    cw_elements = {}
    cw_job = {}
    for index, job in jobs.items():
        for position, element in enumerate(job["elements"]):
            cw = (job["cw_base"] + position // job["columns"]) % 512
            owner[element[0], element[2], element[3]] = cw
            cw_elements.setdefault(cw, []).append(element)
            cw_job[cw] = index

    # sweep beats, in frame order
    sweep_file = open(os.path.join(outdir, "sweep_beats.hex"), "w")
    sweep_reference = open(os.path.join(outdir, "sweep_reference.txt"), "w")
    sweep_beats = 0
    for frame_id, frame in frames.items():
        for symbol in range(frame["D"]):
            slot = (frame["slot"] + symbol) % NUM_SLOTS
            for k in range(frame["K"]):
                lanes = []
                for layer in range(frame["L"]):
                    cw = owner.get((slot, k, layer))
                    if cw is None:
                        continue
                    job = jobs[cw_job[cw]]
                    column = cw_elements[cw].index((slot, symbol + 1, k, layer))
                    s_re, s_im, bias, noise = sweep.detect_exact(entries[frame_id, k],
                                                                 samples[slot, k], layer,
                                                                 frame["L"])
                    # with zero priors the pass arithmetic is the sweep's
                    assert (s_re, s_im, bias, noise) == pass_exact(
                        entries[frame_id, k], samples[slot, k], layer, frame["L"],
                        [ZERO_PRIOR] * 4)
                    reference = weights[frame_id, k][layer] @ np.array(
                        [complex(re, im) for re, im in samples[slot, k]])
                    lanes.append({"cw": cw, "job": cw_job[cw], "bits": job["bits"],
                                  "column": column, "columns": job["columns"],
                                  "last": int(column == job["columns"] - 1), "s_re": s_re,
                                  "s_im": s_im, "bias": bias, "noise": noise,
                                  "reference": reference, "power": sent_power[slot, k][layer],
                                  "accuracy": int(frame["dead"] < 0)})
                for first in range(0, len(lanes), 2):
                    pair = lanes[first:first + 2] + [None]
                    sweep_file.write("%031x %031x\n" % (lane_word(pair[0], 0),
                                                        lane_word(pair[1], 0)))
                    for lane in pair[:2]:
                        if lane is None:
                            sweep_reference.write("0 0 0 0 0\n")
                        else:
                            sweep_reference.write("%d %.17g %.17g %.17g %d\n" % (
                                1, lane["reference"].real, lane["reference"].imag, lane["power"],
                                lane["accuracy"]))
                    sweep_beats += 1
    sweep_file.close()
    sweep_reference.close()

    # soft-store contents, both versions of every entry of every swept slot
    soft = {}
    for frame_id, frame in frames.items():
        for symbol in range(frame["D"]):
            slot = (frame["slot"] + symbol) % NUM_SLOTS
            for k in range(frame["K"]):
                for layer in range(4):
                    for version in range(2):
                        soft[slot, k, layer, version] = (int(rng.integers(-128, 128)),
                                                         int(rng.integers(-128, 128)),
                                                         int(rng.integers(0, 64)))

    # codeword states of the first group
    all_cws = sorted(cw_job)
    table = {}
    for cw in all_cws:
        table[cw] = (NOT_PUBLISHED.get(cw, SOFT_PUBLISHED), int(rng.integers(0, 2)))

    passes_file = open(os.path.join(outdir, "passes.txt"), "w")
    table_file = open(os.path.join(outdir, "cwsoft.txt"), "w")
    steps_file = open(os.path.join(outdir, "pass_steps.txt"), "w")
    beats_file = open(os.path.join(outdir, "pass_beats.hex"), "w")
    reference_file = open(os.path.join(outdir, "pass_reference.txt"), "w")
    rewrites_file = open(os.path.join(outdir, "rewrites.txt"), "w")
    pass_index = 0
    pass_beats = 0
    difference_negative = 0
    difference_lanes = 0
    with open(os.path.join(outdir, "group_waits.txt"), "w") as handle:
        for group_index, group in enumerate(GROUPS):
            handle.write("%d %d\n" % (group_index, group.get("late_written", 0)))
    for group_index, group in enumerate(GROUPS):
        for cw in group.get("unpublished", []):
            table[cw] = (SOFT_NONE, table[cw][1])
        if group.get("new_pass"):
            # a new pass of every published codeword: the other version now holds it
            for cw in all_cws:
                if table[cw][0] == SOFT_PUBLISHED:
                    table[cw] = (SOFT_PUBLISHED, 1 - table[cw][1])
        # confident priors on the dead-antenna frame, where the difference form fails
        for cw in group.get("confident", []):
            for element in cw_elements[cw]:
                slot, _, k, layer = element
                version = table[cw][1]
                re, im, _ = soft[slot, k, layer, version]
                soft[slot, k, layer, version] = (re, im, int(rng.integers(0, 3)))
        for cw in all_cws:
            table_file.write("%d %d %d %d\n" % (group_index, cw, table[cw][0], table[cw][1]))
        for order, (cw, job_index, pass_number) in enumerate(group["passes"]):
            job = jobs[job_index]
            frame = frames[job["frame"]]
            layers = frame["L"]
            flip = group.get("flip") if order == len(group["passes"]) - 1 else None
            late = group.get("late_after")
            late_step = late[1] if late is not None and late[0] == order else -1
            stop = group.get("stop_after")
            stop_step = stop[1] if stop is not None and stop[0] == order else -1
            rewrite = group.get("rewrite")
            rewrite_step = rewrite[1] if rewrite is not None and rewrite[0] == order else -1
            tables = [dict(table)]
            if flip is not None:
                after = dict(table)
                after[flip[0]] = (flip[1], flip[2])
                tables.append(after)
            else:
                tables.append(table)

            # subcarriers of the codeword in walk order
            steps = []
            for element in cw_elements[cw]:
                slot, symbol, k, layer = element
                if not steps or steps[-1][0] != (slot, k):
                    steps.append(((slot, k), []))
                steps[-1][1].append(layer)
            passes_file.write("%d %d %d %d %d %d %d %d %d %d %d\n" % (
                pass_index, group_index, cw, job_index, pass_number,
                flip[0] if flip else -1, flip[1] if flip else 0, flip[2] if flip else 0,
                flip[3] if flip else -1, late_step, stop_step))
            # the first step in the slot after the start slot, and every step after it
            rewritten_from = len(steps)
            if rewrite_step >= 0:
                rewrite_slot = (steps[0][0][0] + 1) % NUM_SLOTS
                rewritten_from = next(index for index, ((slot, _), _) in enumerate(steps)
                                      if slot == rewrite_slot)
                assert rewritten_from > rewrite_step + 1
                rewrites_file.write("%d %d %d %d\n" % (pass_index, rewrite_step, rewrite_slot,
                                                       rewritten_from))
            column = 0
            for step_index, ((slot, k), own_layers) in enumerate(steps):
                steps_file.write("%d %d %d %d\n" % (pass_index, step_index, slot, k))
                entry = entries[job["frame"], k]
                y = np.array([complex(re, im) for re, im in samples[slot, k]])
                alternatives = []
                for alternative in tables:
                    priors = []
                    for m in range(4):
                        owner_cw = owner.get((slot, k, m))
                        if (pass_number == 0 or m >= layers or owner_cw is None
                                or alternative[owner_cw][0] != SOFT_PUBLISHED):
                            priors.append(ZERO_PRIOR)
                        else:
                            priors.append(soft[slot, k, m, alternative[owner_cw][1]])
                    lanes = []
                    for rank, layer in enumerate(own_layers):
                        s_re, s_im, bias, noise = pass_exact(entry, samples[slot, k], layer,
                                                             layers, priors)
                        reference = weights[job["frame"], k][layer] @ y
                        for m in range(layers):
                            if m != layer:
                                reference -= gains[job["frame"], k][layer, m] * complex(
                                    priors[m][0], priors[m][1]) / 64.0
                        if pass_number == 2 and frame["dead"] >= 0:
                            difference = bias / 2.0 ** 16 * (1 - bias / 2.0 ** 16)
                            for m in range(layers):
                                if m != layer:
                                    gr, gi = entry["g"][layer, m] / 2.0 ** 16
                                    difference -= (gr * gr + gi * gi) * (1 - priors[m][2] / 32.0)
                            difference_lanes += 1
                            difference_negative += int(difference <= 0)
                        lanes.append({"cw": cw, "job": job_index, "bits": job["bits"],
                                      "column": column + rank, "columns": job["columns"],
                                      "last": int(column + rank == job["columns"] - 1),
                                      "s_re": s_re, "s_im": s_im, "bias": bias, "noise": noise,
                                      "reference": reference,
                                      "power": sent_power[slot, k][layer]})
                    alternatives.append(lanes)
                column += len(own_layers)
                for first in range(0, len(own_layers), 2):
                    words = []
                    for lanes in alternatives:
                        pair = lanes[first:first + 2] + [None]
                        rewritten = int(step_index >= rewritten_from)
                        words += [lane_word(pair[0], 1, rewritten),
                                  lane_word(pair[1], 1, rewritten)]
                    beats_file.write("%d %d %031x %031x %031x %031x\n" % (
                        pass_index, step_index, words[0], words[1], words[2], words[3]))
                    for lanes in alternatives:
                        pair = lanes[first:first + 2] + [None]
                        for lane in pair[:2]:
                            if lane is None:
                                reference_file.write("0 0 0 0 0 ")
                            else:
                                reference_file.write("1 %.17g %.17g %.17g %d " % (
                                    lane["reference"].real, lane["reference"].imag,
                                    lane["power"], int(frame["dead"] < 0)))
                    reference_file.write("\n")
                    pass_beats += 1
            assert column == job["columns"]
            pass_index += 1
        if group.get("flip"):
            flip = group["flip"]
            table[flip[0]] = (flip[1], flip[2])
    for handle in (passes_file, table_file, steps_file, beats_file, reference_file, rewrites_file):
        handle.close()
    with open(os.path.join(outdir, "soft.txt"), "w") as handle:
        for (slot, k, layer, version), value in sorted(soft.items()):
            handle.write("%d %d %d %d %06x\n" % (slot, k, layer, version, soft_word(value)))

    with open(os.path.join(outdir, "counts.txt"), "w") as handle:
        handle.write("%d %d %d\n" % (sweep_beats, pass_beats, pass_index))
    print("sweep beats %d, pass beats %d in %d passes, condition number of A: median %.0f, max %.0f"
          % (sweep_beats, pass_beats, pass_index, np.median(conditions), np.max(conditions)))
    print("dead-antenna third pass: the difference form of the effective noise is <= 0 on %d of %d"
          " lanes" % (difference_negative, difference_lanes))


if __name__ == "__main__":
    main()
