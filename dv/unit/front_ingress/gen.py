#!/usr/bin/env python3
"""Stimulus and expected values for tb_front_ingress."""

import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "front_fft"))
import front_ref as ref  # noqa: E402
import front_stim as stim  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from bnc_model import chest_interval  # noqa: E402

SEED = 20260112
NUM_SLOTS = 16
SIZE_CODE = {512: 0, 1024: 1, 2048: 2}

# frame starts of each phase; 'cut' keeps that many whole symbols, 'armed' False drops the frame,
# 'refused' True refuses it as if every frame record were in use
PHASES = [
    [
        dict(frame_id=11, points=1024, cp_len=64, num_symbols=2, num_sc=896, gap=40),
        # back-to-back size change at the minimum cyclic prefix (design-review DR-3)
        dict(frame_id=12, points=2048, cp_len=64, num_symbols=1, num_sc=1600, gap=20),
        dict(frame_id=13, points=512, cp_len=16, num_symbols=1, num_sc=448, gap=0),
        dict(frame_id=14, points=512, cp_len=16, num_symbols=1, num_sc=448, gap=0),
        dict(frame_id=15, points=512, cp_len=16, num_symbols=1, num_sc=448, gap=0),
        # nothing armed
        dict(frame_id=16, points=512, cp_len=32, num_symbols=2, num_sc=400, gap=30, armed=False),
        # frame start inside a D = 13 frame (design-review DR-4), refused
        dict(frame_id=17, points=2048, cp_len=128, num_symbols=13, num_sc=1200, gap=50, cut=5),
        dict(frame_id=23, points=512, cp_len=32, num_symbols=2, num_sc=400, gap=0, refused=True),
        dict(frame_id=18, points=1024, cp_len=32, num_symbols=3, num_sc=800, gap=0),
        # antennas faster than 96 Msps
        dict(frame_id=19, points=2048, cp_len=64, num_symbols=13, num_sc=1600, gap=60, period=3),
        dict(frame_id=20, points=2048, cp_len=64, num_symbols=4, num_sc=1600, gap=4000, reset_at=3),
    ],
    [
        dict(frame_id=21, points=512, cp_len=32, num_symbols=2, num_sc=400, gap=0),
        dict(frame_id=22, points=2048, cp_len=256, num_symbols=1, num_sc=1598, gap=25),
    ],
]


def cfg_line(frame):
    return (f"{frame['frame_id']} {SIZE_CODE[frame['points']]} {frame['cp_len']} {frame['num_symbols']} "
            f"{frame['num_sc']} {frame['num_layers']} {frame['zc_length']} {frame['zc_root']} "
            f"{frame['tap_window']}")


def main():
    outdir = pathlib.Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    slot = 0
    for phase, frames in enumerate(PHASES):
        slot = 0
        streams = [[] for _ in range(stim.NUM_ANT)]
        annotations = []
        starts = []
        events_in = []
        events_out = []
        spectra = []
        pilots = []
        channel_frames = []
        channel_values = []
        ring_head = 0
        active = None
        for frame in frames:
            frame.setdefault("num_layers", 4)
            frame.setdefault("zc_length", 1597 if frame["num_sc"] > 1000 else 443)
            frame.setdefault("zc_root", 25)
            frame.setdefault("tap_window", frame["points"] // 8)
            armed = frame.get("armed", True)
            refused = frame.get("refused", False)
            period = frame.get("period", 4)
            gap = frame["gap"]
            for a in range(stim.NUM_ANT):
                streams[a].append(f"P {period}")
                if gap:
                    streams[a].append(f"G {gap}")
            channel = stim.kronecker_taps(rng, (0, 2, 5, 9), (0, -2, -5, -9))
            spectra_f, _ = stim.frame_spectra(rng, frame, channel)
            samples = stim.time_samples(frame, spectra_f, 8.0, rng, 1600.0)
            length = frame["points"] + frame["cp_len"]
            whole = frame["num_symbols"] + 1
            keep = frame.get("cut", frame.get("reset_at", whole))
            count = samples.shape[1]
            if "cut" in frame:
                # the cut arrives half way through the next symbol
                count = keep * length + length // 2
            if "reset_at" in frame:
                count = keep * length + length // 3
            # input-side events
            if active is not None:
                events_in.append(f"4 {active['frame_id']} {active['queued']}")
                active = None
            if refused:
                starts.append("refused " + cfg_line(frame))
                events_in.append(f"6 {frame['frame_id']} 0")
            elif armed:
                starts.append(cfg_line(frame))
                events_in.append(f"0 {frame['frame_id']} 0")
            else:
                starts.append("none")
                events_in.append("5 0 0")
            for n in range(count):
                for a in range(stim.NUM_ANT):
                    flag = "F " if n == 0 else ""
                    streams[a].append(f"{flag}{stim.pack(samples[a, n]):08x}")
                symbol = n // length
                body = int(n % length >= frame["cp_len"])
                annotations.append(f"{frame['frame_id']} {symbol} {body}" if armed and not refused
                                   else "0 0 0")
            if refused or not armed:
                continue
            queued = min(keep, count // length)
            optional = int("reset_at" in frame)
            if queued < whole:
                active = dict(frame, queued=queued)
            bodies = stim.symbol_bodies(frame, samples[:, :queued * length])
            bins = ref.used_bins(frame["num_sc"], frame["points"])
            for symbol in range(queued):
                values = [ref.ingress_fft(bodies[symbol, a], frame["points"])[bins]
                          for a in range(stim.NUM_ANT)]
                if symbol == 0:
                    events_out.append(f"1 {frame['frame_id']} 0 0 {optional}")
                    pilots.append(values)
                    # the estimator has no jobs here, so it writes zeros and pools no noise
                    result = chest_interval.estimate(np.array(values), frame["points"], frame["num_sc"],
                                                     frame["num_layers"], frame["zc_length"], frame["zc_root"],
                                                     frame["tap_window"], [])
                    for a in range(stim.NUM_ANT):
                        channel_values.append(result.channel[:, a, :].T)
                    noise_var = result.noise_var
                    channel_frames.append(f"{frame['frame_id']} {frame['num_sc']} {ring_head} {noise_var} {optional}")
                    ring_head = (ring_head + frame["num_sc"]) % ref.RING_ENTRIES
                else:
                    events_out.append(f"2 {frame['frame_id']} {symbol} {slot % NUM_SLOTS} {optional}")
                    spectra.append(values)
                    slot += 1
                if symbol == frame["num_symbols"]:
                    events_out.append(f"3 {frame['frame_id']} {symbol} 0 {optional}")
        # the stream ends with a tail of empty slots
        for a in range(stim.NUM_ANT):
            streams[a].append("G 64")
            (outdir / f"ant{a}_p{phase}.txt").write_text("\n".join(streams[a]) + "\n")
        (outdir / f"annot_p{phase}.txt").write_text("\n".join(annotations) + "\n")
        (outdir / f"starts_p{phase}.txt").write_text("\n".join(starts) + "\n")
        (outdir / f"events_in_p{phase}.txt").write_text("\n".join(events_in) + "\n")
        (outdir / f"events_out_p{phase}.txt").write_text("\n".join(events_out) + "\n")
        with open(outdir / f"spectra_p{phase}.txt", "w") as handle:
            for values in spectra + pilots:
                for a in range(stim.NUM_ANT):
                    for value in values[a]:
                        handle.write(f"{int(value.real)} {int(value.imag)}\n")
        (outdir / f"chan_frames_p{phase}.txt").write_text("\n".join(channel_frames) + "\n")
        with open(outdir / f"chan_values_p{phase}.txt", "w") as handle:
            for estimate in channel_values:
                for layer in range(stim.NUM_LAYERS):
                    for value in estimate[layer]:
                        handle.write(f"{int(value.real)} {int(value.imag)}\n")
        reset_sample = len(annotations) - 50 if phase == 0 else -1
        pilot_base = sum(stim.NUM_ANT * len(values[0]) for values in spectra)
        (outdir / f"counts_p{phase}.txt").write_text(
            f"{len(spectra)} {len(pilots)} {reset_sample} {pilot_base}\n")
        print(f"phase {phase}: {len(annotations)} samples per antenna, {len(spectra)} data symbols, "
              f"{len(pilots)} pilots, {len(events_in)} + {len(events_out)} events")


if __name__ == "__main__":
    main()
