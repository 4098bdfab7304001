import dataclasses
import importlib.util
from pathlib import Path

import numpy as np

from bnc_model import coding, host, scenario

TOP = Path(__file__).resolve().parents[2] / "tests" / "top"


def load(name):
    spec = importlib.util.spec_from_file_location(name, TOP / f"{name}.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def parse_antenna(path):
    samples = []
    starts = []
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if fields[0] == "F":
            starts.append(len(samples))
            fields = fields[1:]
        word = int(fields[0], 16)
        in_phase = (word & 0xFFFF) - ((word & 0x8000) << 1)
        quadrature = (word >> 16) - ((word >> 31 & 1) << 16)
        samples.append(in_phase + 1j * quadrature)
    return np.array(samples), starts


def test_small_single_user_files(tmp_path):
    generator = load("gen_single_user")
    setup = generator.build("small", 3)
    run = scenario.run_model(setup)
    assert [codeword.robust for codeword in run.jobs[0].codewords] == [True]
    assert run.jobs[0].completion.status == host.OK
    scenario.write_files(run, tmp_path, timeout=1000)

    for antenna in range(4):
        samples, starts = parse_antenna(tmp_path / f"ant{antenna}.hex")
        assert starts == [setup.lead]
        assert np.array_equal(samples, run.stream.samples[antenna])

    # the pushed descriptor is the packed one
    lines = (tmp_path / "setup.regs").read_text().splitlines()
    written = {}
    for line in lines:
        fields = line.split()
        if fields[0] == "W" and 0x200 <= int(fields[1], 16) < 0x240:
            written[(int(fields[1], 16) - 0x200) // 4] = int(fields[2], 16)
    assert [written[index] for index in range(16)] == setup.jobs[0].descriptor.pack()

    # expected decoded data is the transmitted information block
    sent = run.jobs[0].codewords[0].sent.info
    image = coding.decoded_image(sent)
    beats = [line.split() for line in (tmp_path / "mem_expect.hex").read_text().splitlines()
             if not line.startswith("#")]
    data = b"".join(int(fields[1], 16).to_bytes(16, "little") for fields in beats[:len(image) // 16])
    assert data == image
    assert int(beats[0][0], 16) == setup.jobs[0].descriptor.out_addr


def test_decode_in_last_iteration_is_not_robust():
    generator = load("gen_single_user")
    needed = scenario.run_model(generator.build("small", 3)).jobs[0].codewords[0].received.result.iterations
    setup = generator.build("small", 3)
    entry = setup.jobs[0]
    code = dataclasses.replace(entry.job.code, max_iterations=needed)
    entry.job.code = code
    setup.codes[entry.descriptor.code] = code
    codeword = scenario.run_model(setup).jobs[0].codewords[0]
    assert codeword.received.crc_pass
    assert codeword.received.result.iterations == needed
    assert not codeword.robust


def test_model_receiver_recovers_grid_at_high_snr():
    generator = load("gen_single_user")
    setup = generator.build("small", 4)
    setup.snr_db = 45.0
    run = scenario.run_model(setup)
    job = setup.jobs[0].job
    symbol, subcarrier, layer = job.resource_elements(setup.config)
    detected = run.detected[symbol, subcarrier, layer] / run.weights.g[subcarrier, layer, layer].real
    sent = run.jobs[0].codewords[0].sent.symbols
    # the windowed estimate is pulled towards zero near the band edges and DC
    middle = (np.abs(subcarrier - 48) < 24) | (np.abs(subcarrier - 144) < 24)
    assert 10 * np.log10(np.mean(np.abs(detected - sent)[middle] ** 2)) < -25
    assert 10 * np.log10(np.mean(np.abs(detected - sent) ** 2)) < -12


def test_multi_user_model():
    generator = load("gen_multi_user")
    run = scenario.run_model(generator.build(2))
    assert all(result.reason == host.REASON_NONE for result in run.jobs)
    assert all(codeword.robust for result in run.jobs for codeword in result.codewords)
    cells = set()
    for result in run.jobs:
        job = result.entry.job
        symbol, subcarrier, layer = job.resource_elements(run.scenario.config)
        mine = set(zip(symbol.tolist(), subcarrier.tolist(), layer.tolist()))
        assert not cells & mine
        cells |= mine
    config = run.scenario.config
    assert len(cells) == config.symbols * config.k * config.num_layers
