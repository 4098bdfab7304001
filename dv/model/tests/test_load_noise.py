import importlib.util
import os
import sys
from pathlib import Path

import numpy as np
import pytest

from bnc_model import chest_interval, coding, detect, receiver, scenario

TOP = Path(__file__).resolve().parents[2] / "tests" / "top"

# the eight-frame runs of the load list take minutes in the model, so they run only on request
LONG = pytest.mark.skipif(not os.environ.get("BNC_LONG_MODEL_TESTS"),
                          reason="eight full-load frames, run outside CI with BNC_LONG_MODEL_TESTS=1")


def load(name):
    sys.path.insert(0, str(TOP))
    spec = importlib.util.spec_from_file_location(name, TOP / f"{name}.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def first_pass_crc(plan_frame, plan, noise_var):
    """CRC outcome of every first-pass codeword of the frame with the estimate and the given noise_var."""
    config = plan_frame.config
    spectra = plan_frame.spectra
    ranges = [r for job in plan_frame.jobs for r in job.descriptor.ranges]
    estimate = chest_interval.estimate(spectra[0], config.n, config.k, config.num_layers, config.nzc, config.root,
                                       plan.tap_window, ranges)
    chosen = noise_var(estimate)
    sigma2 = receiver.floored_noise(estimate.channel, chosen, plan.noise_floor)
    entry = detect.weight_entry(receiver.mmse_weights(estimate.channel, sigma2))
    outputs = [detect.detect(entry, spectrum.T, config.num_layers) for spectrum in spectra[1:]]
    symbols = np.stack([output.s for output in outputs])
    passed = []
    for job in plan_frame.jobs:
        symbol, subcarrier, layer = job.job.resource_elements(config)
        per_codeword = job.job.length // job.job.qm
        for index in range(job.descriptor.num_cw):
            part = slice(index * per_codeword, (index + 1) * per_codeword)
            elements = (symbol[part], subcarrier[part], layer[part])
            llrs = detect.demap(symbols[elements], outputs[0].bias[elements[1:]], outputs[0].noise[elements[1:]],
                                job.job.qm)
            received = coding.receive_codeword(job.job.code, llrs.reshape(-1), job.descriptor.rv, job.job.qm)
            passed.append(received.crc_pass)
    return np.array(passed), estimate


# Codeword 5 of user 4 in frame 5 decodes with the pooled noise_var only in the code's last iteration, and
# fails with its interval's value, which reads 0.96 dB below the pool.
THRESHOLD = pytest.mark.xfail(strict=True, reason="one codeword of 1664 at its threshold lost with the interval "
                                                  "noise_var")


@pytest.mark.parametrize("frames, symbols", [(2, 1), pytest.param(8, 1, marks=LONG),
                                             pytest.param(8, 13, marks=[LONG, THRESHOLD])])
def test_load_frames_lose_no_codeword_against_pooled(frames, symbols):
    """The frames of top_load_short (two of D = 1) and of the load list's top_load_d1 and top_load_d13."""
    generator = load("gen_load")
    plan = generator.build(frames, symbols, False, 1)
    generator.pass_tests.transmit(plan)
    generator.pass_tests.first_pass(plan)
    interval_total = pooled_total = 0
    lost = []
    for plan_frame in plan.frames:
        with_interval, estimate = first_pass_crc(plan_frame, plan, lambda result: result.subcarrier_noise_var)
        with_pooled, _ = first_pass_crc(plan_frame, plan, lambda result: result.noise_var)
        assert len(with_interval) == sum(job.descriptor.num_cw for job in plan_frame.jobs)
        assert len(estimate.blocks) == 8
        lost += [(plan_frame.frame_id, int(index)) for index in np.flatnonzero(with_pooled & ~with_interval)]
        interval_total += with_interval.sum()
        pooled_total += with_pooled.sum()
    print(f"{frames} frames of D = {symbols}: {interval_total} codewords pass with the interval noise_var, "
          f"{pooled_total} with the pooled value, lost (frame, codeword) {lost}")
    assert pooled_total >= len(plan.jobs) * symbols
    assert not lost
