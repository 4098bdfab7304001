"""Scenario, ring contents and expected results for the detector sweep testbench.

Weights come from numpy.linalg.solve on random Kronecker channels and are
quantized to the weight entry format. The expected lanes follow the resource
mapping of doc/datapath.rst (with division, unlike the hardware counters) and
the detector arithmetic of doc/detect.rst. The double-precision symbols s_ref
use the unquantized weights on the same received samples.
"""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
from bnc_model import channel as chan  # noqa: E402
from bnc_model import coding  # noqa: E402

SEED = 7331
RING_ENTRIES = 3200
NUM_SLOTS = 16
NUM_ANT = 4
NUM_LAYERS = 4
CONDITION_LIMIT = 1000.0
CHANNEL_SCALE = 1500.0

# frame_id, K, L, D, weight base, cycles per weight entry (0: never written)
FRAMES = [
    (17, 96, 4, 3, 3150, 7),
    (18, 64, 3, 2, 46, 1),
    (19, 32, 4, 1, 110, 0),
    (20, 32, 2, 1, 142, 0),
]

# data-slot guard: frame, symbol, and the owned subcarrier after whose ring read the ingress
# starts a new symbol in the slot, so that the rest of the symbol is swept without reads
REWRITE = (18, 2, 6)

# a layer whose estimated channel vanishes on some subcarriers (frame, layer, subcarriers): the
# channel inversion rounds its row of W and G and its noise gain to zero, so its lanes carry a
# bias and an effective noise of exactly 0
DEAD_LAYER = (18, 1, range(40, 48))

# job slot: frame, modulation bits, layer mask, ranges (first, last), cw_base, columns, stopped
# (2: stopped by the testbench while the sweep waits for weights that never come)
JOBS = {
    0: (17, 4, 0b0011, [(0, 23), (40, 47)], 0, 64, 0),
    1: (17, 2, 0b1100, [(0, 31)], 20, 48, 0),
    2: (17, 8, 0b1111, [(60, 95)], 40, 54, 0),
    5: (17, 6, 0b0001, [(50, 55), (57, 57)], 60, 7, 0),
    9: (17, 8, 0b0100, [(48, 49)], 70, 1, 0),
    3: (18, 2, 0b0111, [(0, 63)], 100, 96, 0),
    4: (18, 4, 0b0111, [(10, 20)], 200, 33, 1),
    7: (99, 4, 0b0111, [(0, 63)], 300, 8, 0),
    8: (20, 4, 0b0011, [(0, 31)], 400, 32, 2),
}
MODULATION = {2: 0, 4: 1, 6: 2, 8: 3}


def pack(fields):
    word = 0
    for value, width in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def saturate(value, low, high):
    return max(low, min(high, value))


def quantize_entry(w, g, noise_gain, layers):
    """weight_entry_t of doc/weights.rst from double-precision W, G and noise gains."""
    w = np.array(w)
    g = np.array(g)
    w[layers:, :] = 0
    g[layers:, :] = 0
    largest = max(np.abs(w.real).max(), np.abs(w.imag).max())
    exponent = int(np.floor(np.log2(largest))) - 16
    limit = (1 << 17) - 1
    wq = np.zeros((4, 4, 2), dtype=np.int64)
    gq = np.zeros((4, 4, 2), dtype=np.int64)
    for n in range(4):
        for a in range(4):
            value = w[n, a] / 2.0 ** exponent
            wq[n, a] = (saturate(int(np.floor(value.real + 0.5)), -limit, limit),
                        saturate(int(np.floor(value.imag + 0.5)), -limit, limit))
            value = g[n, a] * 2.0 ** 16
            gq[n, a] = (saturate(int(np.floor(value.real + 0.5)), -(1 << 17), limit),
                        saturate(int(np.floor(value.imag + 0.5)), -(1 << 17), limit))
    ngq = [saturate(int(np.floor(noise_gain[n] * 2.0 ** 20 + 0.5)), 0, (1 << 18) - 1)
           if n < layers else 0 for n in range(4)]
    fields = [(exponent, 8)]
    for n in range(3, -1, -1):
        fields.append((ngq[n], 18))
    for n in range(3, -1, -1):
        for l in range(3, -1, -1):
            fields += [(gq[n, l, 1], 18), (gq[n, l, 0], 18)]
    for n in range(3, -1, -1):
        for a in range(3, -1, -1):
            fields += [(wq[n, a, 1], 18), (wq[n, a, 0], 18)]
    return {"exponent": exponent, "w": wq, "g": gq, "noise_gain": ngq, "word": pack(fields)}


def detect_exact(entry, samples, layer, layers):
    """s, bias and noise of one resource element as doc/detect.rst fixes them."""
    acc_re = 0
    acc_im = 0
    for a in range(4):
        wr, wi = entry["w"][layer, a]
        yr, yi = samples[a]
        acc_re += wr * yr - wi * yi
        acc_im += wr * yi + wi * yr
    e = entry["exponent"] + 12

    def scale(acc):
        if e >= 0:
            value = acc << e
        else:
            value = (acc + (1 << (-e - 1))) >> (-e)
        return saturate(value, -32768, 32767)

    bias = max(int(entry["g"][layer, layer, 0]), 0)
    total = int(entry["noise_gain"][layer]) << 12
    for m in range(layers):
        if m != layer:
            gr, gi = entry["g"][layer, m]
            total += int(gr) * int(gr) + int(gi) * int(gi)
    noise = min((total + 255) >> 8, (1 << 24) - 1)
    return scale(acc_re), scale(acc_im), bias, noise


def lane_word(lane, rewritten=0):
    if lane is None:
        return 0
    return pack([(rewritten, 1), (1, 1), (lane["cw"], 9), (lane["job"], 5), (0, 1), (lane["bits"], 4),
                 (lane["column"], 14), (lane["columns"], 14), (lane["last"], 1),
                 (lane["s_re"], 16), (lane["s_im"], 16), (lane["bias"], 17), (lane["noise"], 24)])


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    rng = np.random.default_rng(SEED)

    # job sizes follow the allocation capacity
    frame_symbols = {frame[0]: frame[3] for frame in FRAMES}
    jobs = {}
    for index, (frame_id, bits, mask, ranges, cw_base, columns, stopped) in JOBS.items():
        subcarriers = sum(last - first + 1 for first, last in ranges)
        capacity = frame_symbols.get(frame_id, 1) * subcarriers * bin(mask).count("1")
        assert capacity % columns == 0, (index, capacity, columns)
        jobs[index] = {"frame": frame_id, "bits": bits, "mask": mask, "ranges": ranges,
                       "cw_base": cw_base, "columns": columns, "num_cw": capacity // columns,
                       "stopped": stopped}

    with open(os.path.join(outdir, "jobs.txt"), "w") as handle:
        for index, job in sorted(jobs.items()):
            ranges = list(job["ranges"]) + [(0, 0)] * (4 - len(job["ranges"]))
            handle.write("%d %d %d %d %d %s %d %d %d %d\n" % (
                index, job["frame"], MODULATION[job["bits"]], job["mask"], len(job["ranges"]) - 1,
                " ".join("%d %d" % r for r in ranges), job["cw_base"], job["num_cw"],
                job["columns"], job["stopped"]))

    symbols_file = open(os.path.join(outdir, "symbols.txt"), "w")
    weights_file = open(os.path.join(outdir, "weights.txt"), "w")
    beats_file = open(os.path.join(outdir, "beats.hex"), "w")
    reference_file = open(os.path.join(outdir, "reference.txt"), "w")
    done_file = open(os.path.join(outdir, "done.txt"), "w")
    owner_file = open(os.path.join(outdir, "owner.txt"), "w")
    start_file = open(os.path.join(outdir, "start.txt"), "w")
    scenario_file = open(os.path.join(outdir, "scenario.txt"), "w")

    beats = 0
    error_power = 0.0
    symbol_power = 0.0
    elements = 0
    conditions = []
    slot = 5
    rewrite_slot = None
    rewritten_lanes = 0
    zero_noise_lanes = 0
    for frame_id, k_count, layers, d_count, base, interval in FRAMES:
        scenario_file.write("%d %d %d %d %d %d %d\n" % (frame_id, k_count, layers, d_count, base,
                                                        interval, slot))

        # channel, noise and weights per subcarrier
        taps = chan.kronecker_taps(rng, chan.exponential_correlation(4, 0.9),
                                   chan.exponential_correlation(layers, 0.7), layers=layers)
        response = taps.frequency_response(np.arange(k_count) * 3, 512) * CHANNEL_SCALE
        h = np.zeros((k_count, 4, 4), dtype=complex)
        h[:, :, :layers] = response
        largest = np.linalg.eigvalsh(chan.gram(h[:, :, :layers], 0.0))[:, -1].max()
        sigma2 = largest / (CONDITION_LIMIT - 1.0)
        entries = []
        weights = []
        for k in range(k_count):
            hk = h[k, :, :layers]
            a = chan.gram(hk, sigma2)
            conditions.append(chan.condition_number(a))
            w = np.zeros((4, 4), dtype=complex)
            w[:layers] = np.linalg.solve(a, hk.conj().T)
            g = w @ h[k]
            # the detector must ignore gains towards unconfigured layers, so fill them
            g[:layers, layers:] = 0.25 * (rng.standard_normal((layers, 4 - layers))
                                          + 1j * rng.standard_normal((layers, 4 - layers)))
            noise_gain = sigma2 * np.sum(np.abs(w) ** 2, axis=1)
            if frame_id == DEAD_LAYER[0] and k in DEAD_LAYER[2]:
                w[DEAD_LAYER[1]] = 0
                g[DEAD_LAYER[1]] = 0
                noise_gain[DEAD_LAYER[1]] = 0
            entry = quantize_entry(w, g, noise_gain, layers)
            entries.append(entry)
            weights.append(w)
            if interval:
                weights_file.write("%d %0309x\n" % ((base + k) % RING_ENTRIES, entry["word"]))

        # data symbols and their sweep
        counters = {index: 0 for index in jobs}
        for symbol in range(1, d_count + 1):
            done_file.write("%d %d %d\n" % (frame_id, symbol, slot))
            target = (frame_id, symbol) == REWRITE[:2]
            owned_index = 0
            if target:
                rewrite_slot = slot
            for k in range(k_count):
                sent = np.zeros(4, dtype=complex)
                for layer in range(layers):
                    qm = 8
                    bits = rng.integers(0, 2, qm)
                    sent[layer] = coding.modulate(bits, qm)[0]
                noise = np.sqrt(sigma2 / 2.0) * (rng.standard_normal(4) + 1j * rng.standard_normal(4))
                received = h[k] @ sent + noise
                samples = [(saturate(int(round(v.real)), -32768, 32767),
                            saturate(int(round(v.imag)), -32768, 32767)) for v in received]
                word = 0
                for antenna in range(3, -1, -1):
                    word = (word << 32) | ((samples[antenna][1] & 0xFFFF) << 16) | (
                        samples[antenna][0] & 0xFFFF)
                symbols_file.write("%d %d %032x\n" % (slot, k, word))
                exact_y = np.array([complex(re, im) for re, im in samples])
                reference = weights[k] @ exact_y

                # owners in increasing layer order, lowest job slot first
                lanes = []
                owner_word = 0
                for layer in range(4):
                    owner = None
                    if layer < layers:
                        for index in sorted(jobs):
                            job = jobs[index]
                            if (job["frame"] == frame_id and not job["stopped"]
                                    and job["mask"] >> layer & 1
                                    and any(f <= k <= l for f, l in job["ranges"])):
                                owner = index
                                break
                    if owner is None:
                        continue
                    job = jobs[owner]
                    position = counters[owner]
                    counters[owner] += 1
                    codeword = position // job["columns"]
                    column = position % job["columns"]
                    cw = (job["cw_base"] + codeword) % 512
                    s_re, s_im, bias, noise_value = detect_exact(entries[k], samples, layer, layers)
                    dead = frame_id == DEAD_LAYER[0] and layer == DEAD_LAYER[1] and k in DEAD_LAYER[2]
                    lanes.append({"cw": cw, "job": owner, "bits": job["bits"], "column": column,
                                  "columns": job["columns"],
                                  "last": int(column == job["columns"] - 1), "s_re": s_re,
                                  "s_im": s_im, "bias": bias, "noise": noise_value,
                                  "reference": None if dead else reference[layer]})
                    owner_word |= (512 | cw) << (10 * layer)
                    if column == 0:
                        start_file.write("%d %d %d %d %d\n" % (cw, slot, symbol, k, layer))
                    if dead:
                        assert noise_value == 0 and bias == 0
                        continue
                    error_power += abs(complex(s_re, s_im) / 4096.0 - reference[layer]) ** 2
                    symbol_power += abs(sent[layer]) ** 2
                    elements += 1
                owner_file.write("%d %d %010x\n" % (slot, k, owner_word))
                rewritten = int(target and owned_index >= REWRITE[2])
                if not rewritten:
                    zero_noise_lanes += sum(lane["noise"] == 0 for lane in lanes)
                if lanes:
                    owned_index += 1
                    rewritten_lanes += rewritten * len(lanes)
                for first in range(0, len(lanes), 2):
                    pair = lanes[first:first + 2] + [None]
                    beats_file.write("%031x %031x\n" % (lane_word(pair[0], rewritten),
                                                         lane_word(pair[1], rewritten)))
                    for lane in pair[:2]:
                        if lane is None or lane["reference"] is None:
                            reference_file.write("0 0 0\n")
                        else:
                            reference_file.write("1 %.17g %.17g\n" % (lane["reference"].real,
                                                                       lane["reference"].imag))
                    beats += 1
            slot = (slot + 1) % NUM_SLOTS

        for index, job in jobs.items():
            if job["frame"] == frame_id and not job["stopped"]:
                assert counters[index] == job["num_cw"] * job["columns"]

    for handle in (symbols_file, weights_file, beats_file, reference_file, done_file, owner_file,
                   start_file, scenario_file):
        handle.close()
    with open(os.path.join(outdir, "counts.txt"), "w") as handle:
        handle.write("%d\n" % beats)
    with open(os.path.join(outdir, "rewrite.txt"), "w") as handle:
        handle.write("%d %d %d\n" % (rewrite_slot, REWRITE[2], rewritten_lanes))
    assert zero_noise_lanes > 0
    with open(os.path.join(outdir, "zero_noise.txt"), "w") as handle:
        handle.write("%d\n" % zero_noise_lanes)
    print("beats %d, resource elements %d, condition number of A: median %.0f, max %.0f"
          % (beats, elements, np.median(conditions), np.max(conditions)))
    print("model detector error %.1f dB (integer rules of the specification against double)"
          % (10.0 * np.log10(error_power / symbol_power)))


if __name__ == "__main__":
    main()
