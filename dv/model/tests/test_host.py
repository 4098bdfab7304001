import numpy as np
import pytest

from bnc_model import host
from bnc_model.codes import project_code, table_writes
from bnc_model.frame import FrameConfig

CONFIG = FrameConfig(n=2048, ncp=64, k=1600, symbols=2, num_layers=4, nzc=1601, root=7)
CODE = project_code("bg_4x24_z128")
WINDOW = (0x10_0000_0000, 0x10_0010_0000)


def base_descriptor(**changes):
    # 96 subcarriers on the allocation grid, two layers at 256-QAM over two symbols: 3072 bits, one codeword
    values = dict(tag=0x1234, user=3, frame_id=9, qm=8, code=2, rv=0, new_data=1, layer_mask=0b0110,
                  ranges=[(0, 63), (96, 127)], pass_weight=4, max_passes=3, num_cw=1, length=3072,
                  harq_in=WINDOW[0] + 0x8000, harq_out=WINDOW[0] + 0x4000, out_addr=WINDOW[0])
    values.update(changes)
    return host.Descriptor(**values)


def users(**changes):
    table = [host.User() for _ in range(16)]
    table[3] = host.User(enable=1, quota=64, window_base=WINDOW[0], window_limit=WINDOW[1])
    for name, value in changes.items():
        setattr(table[3], name, value)
    return table


def check(descriptor, user_table=None, admitted=(), codes=None):
    return host.validate(descriptor, CONFIG, user_table or users(), {2: CODE} if codes is None else codes,
                         list(admitted))


def test_descriptor_round_trip():
    descriptor = base_descriptor(harq_in=0xAB_1234_5670, rv=3, new_data=0)
    words = descriptor.pack()
    assert len(words) == 16 and all(0 <= word < 1 << 32 for word in words)
    assert words[0] == 0x1234 | 3 << 16 | 9 << 20
    assert words[1] == 3 | 2 << 2 | 3 << 5 | 0b0110 << 8 | 1 << 12 | 4 << 16 | 3 << 20
    assert words[2] == 1 | 3072 << 16
    assert words[4] == 96 | 127 << 16 and words[5] == 0
    assert (words[7], words[8]) == (0x1234_5670, 0xAB)
    assert host.Descriptor.unpack(words) == descriptor


def test_completion_round_trip_and_masks():
    completion = host.Completion(tag=7, user=15, status=host.DECODE_FAIL, frame_id=200, num_cw=300,
                                 crc_pass=299, decode_fail=1, passes=300, overflow_count=65535,
                                 drop_count=2, window_count=255, read_error_count=1, write_error_count=3,
                                 invalid_reason=0, harq_valid=1, data_valid=1, input_error=0,
                                 first_pass_time=0xDEADBEEF, done_time=5, extra_passes=9)
    words = completion.pack()
    assert words[0] == 7 | 15 << 16 | 1 << 20 | 200 << 24
    assert words[4] == 255 | 1 << 8 | 3 << 16 | 1 << 28 | 1 << 29
    assert host.Completion.unpack(words) == completion
    masks = host.Completion.masks(["status", "harq_valid"])
    assert masks[0] == 0x00F00000 and masks[4] == 1 << 28 and masks[5] == 0


def test_valid_descriptor():
    assert check(base_descriptor()) == host.REASON_NONE


@pytest.mark.parametrize("reason, descriptor, user_changes", [
    (host.REASON_USER, base_descriptor(), {"enable": 0}),
    (host.REASON_CODE, base_descriptor(code=5), {}),
    (host.REASON_LAYERS, base_descriptor(layer_mask=0, num_cw=0), {}),
    (host.REASON_RANGES, base_descriptor(ranges=[(100, 149), (10, 59)]), {}),
    (host.REASON_RANGES, base_descriptor(ranges=[(10, 59), (59, 108)]), {}),
    (host.REASON_RANGES, base_descriptor(ranges=[(1550, 1600), (0, 49)]), {}),
    (host.REASON_CAPACITY, base_descriptor(ranges=[(10, 59), (100, 150)]), {}),
    (host.REASON_COUNT, base_descriptor(num_cw=0), {}),
    (host.REASON_WINDOW, base_descriptor(out_addr=WINDOW[0] + 8), {}),
    (host.REASON_WINDOW, base_descriptor(harq_out=WINDOW[1] - 0x100), {}),
    (host.REASON_WINDOW, base_descriptor(new_data=0, harq_in=WINDOW[0] - 0x400), {}),
    (host.REASON_HARQ, base_descriptor(new_data=0, harq_in=WINDOW[0] + 0x4100), {}),
    (host.REASON_PASSES, base_descriptor(max_passes=0), {}),
    (host.REASON_BUDGET, base_descriptor(), {"decode_budget": 88 * 8 // 2 - 1}),
])
def test_each_reason(reason, descriptor, user_changes):
    assert check(descriptor, users(**user_changes)) == reason


def test_length_reason_reached_when_capacity_matches():
    # 64-QAM over 25 subcarriers, one layer, two symbols: 300 bits as 4 codewords of 75
    descriptor = base_descriptor(qm=6, layer_mask=1, ranges=[(0, 24)], num_cw=4, length=75)
    assert check(descriptor) == host.REASON_LENGTH


def test_budget_boundary():
    descriptor = base_descriptor()
    # C x nnz x I = 88 x 8 = 704 against budget x D
    assert check(descriptor, users(decode_budget=352)) == host.REASON_NONE
    assert check(descriptor, users(decode_budget=351)) == host.REASON_BUDGET


def test_harq_input_unchecked_for_new_data():
    assert check(base_descriptor(new_data=1, harq_in=3)) == host.REASON_NONE


def test_overlap_and_duplicate():
    first = base_descriptor()
    other_user = base_descriptor(user=4, tag=2)
    table = users()
    table[4] = host.User(enable=1, quota=8, window_base=WINDOW[0], window_limit=WINDOW[1])
    assert check(other_user, table, [first]) == host.REASON_OVERLAP
    moved = base_descriptor(user=4, layer_mask=0b1001, tag=2)
    assert check(moved, table, [first]) == host.REASON_NONE
    assert check(base_descriptor(layer_mask=0b1001), table, [first]) == host.REASON_DUPLICATE


def test_lowest_reason_wins():
    descriptor = base_descriptor(code=5, max_passes=0, layer_mask=0)
    assert check(descriptor, users(enable=0)) == host.REASON_USER
    assert check(descriptor) == host.REASON_CODE


def test_reason_order_is_table_order():
    table = users()
    table[4] = host.User(enable=1, quota=8, window_base=WINDOW[0], window_limit=WINDOW[1])
    other_layers = base_descriptor(user=4, layer_mask=0b1001, tag=2)

    # DUPLICATE and COUNT are listed ahead of lower codes
    duplicate = base_descriptor(user=4, out_addr=WINDOW[1], max_passes=0)
    assert check(duplicate, table, [other_layers]) == host.REASON_DUPLICATE
    assert check(base_descriptor(num_cw=0, length=0, max_passes=0)) == host.REASON_COUNT

    # LENGTH ahead of CAPACITY, PASSES ahead of WINDOW, WINDOW ahead of HARQ and BUDGET
    assert check(base_descriptor(qm=6, length=3201, max_passes=0)) == host.REASON_LENGTH
    assert check(base_descriptor(out_addr=WINDOW[1], max_passes=0), users(decode_budget=1)) \
        == host.REASON_PASSES
    overlapping_harq = base_descriptor(new_data=0, harq_in=WINDOW[0] + 0x4100)
    assert check(overlapping_harq, users(decode_budget=1)) == host.REASON_HARQ
    overlapping_harq.out_addr += 8
    assert check(overlapping_harq, users(decode_budget=1)) == host.REASON_WINDOW


def test_completion_status_priority():
    completion = host.Completion(decode_fail=1, drop_count=1, window_count=1, input_error=1)
    assert host.completion_status(completion) == host.INPUT_ERROR
    assert host.completion_status(completion, watchdog=True) == host.WATCHDOG_STATUS
    assert host.completion_status(completion, aborted=True, watchdog=True) == host.ABORT
    completion.input_error = 0
    assert host.completion_status(completion) == host.WINDOW
    completion.window_count = 0
    assert host.completion_status(completion) == host.QUOTA
    completion.drop_count = 0
    assert host.completion_status(completion) == host.DECODE_FAIL
    assert host.completion_status(host.Completion()) == host.OK


def test_frame_words_and_code_table():
    words = host.frame_words(CONFIG, 9, 64)
    assert words == [9 | 2 << 8 | 64 << 16, 2 | 1600 << 8 | 4 << 24, 1601 | 7 << 16, 64]
    writes = table_writes(CODE, 1)
    assert writes[0] == (0x4800, 4 | 24 << 8 | 128 << 16)
    assert writes[1] == (0x4804, 88 | 8 << 16)
    assert writes[4][0] == 0x4C00 and len(writes) == 4 + 88
    rows = [word >> 8 & 0xF for _, word in writes[4:]]
    assert rows == sorted(rows)


def test_edf_order():
    early = host.deadline(0, CONFIG)
    late = host.deadline(1000, CONFIG)
    assert early == 4 * 3 * 2112 + 0x8400
    order = host.edf_order([("b", late, 0), ("a", early, 5), ("c", late, 2), ("d", late, 1)])
    assert order == ["a", "b", "d", "c"]
    # a short frame started after a long one goes first
    long_frame = FrameConfig(n=2048, ncp=64, k=1600, symbols=13, num_layers=4, nzc=1601, root=7)
    short_frame = FrameConfig(n=512, ncp=16, k=400, symbols=1, num_layers=1, nzc=401, root=7)
    assert host.deadline(1000, short_frame) < host.deadline(0, long_frame)


def test_drr_shares_follow_weights():
    weights = {0: 15, 1: 10, 2: 5, 3: 1, 4: 0}
    scheduler = host.DeficitRoundRobin(weights)
    eligible = {user: True for user in weights}
    grants = [scheduler.grant(eligible) for _ in range(3100)]
    counts = np.array([grants.count(user) for user in range(5)])
    share = counts[:4] / counts.sum()
    target = np.array([15, 10, 5, 1]) / 31
    assert counts[4] == 0
    assert np.all(np.abs(share - target) <= 0.1 * target)


def test_drr_idle_user_loses_deficit():
    scheduler = host.DeficitRoundRobin({0: 15, 1: 15})
    assert not scheduler.visit(0, True)
    assert scheduler.deficit[0] == 15
    assert not scheduler.visit(0, False)
    assert scheduler.deficit[0] == 0
    assert not scheduler.visit(0, True)
    assert scheduler.visit(0, True) and scheduler.deficit[0] == 14


def test_script_lines():
    script = host.Script()
    script.write(0x30, 1)
    script.read(0x34, 0x8000_0009, 0x8000_00FF)
    script.read(0x1000, 0, resp="SLVERR")
    script.poll(0x324, 0x3F, 1, 200000)
    script.idle(10)
    assert script.text().splitlines() == [
        "W 0030 00000001", "R 0034 80000009 800000ff", "R 1000 00000000 ffffffff SLVERR",
        "P 0324 0000003f 00000001 200000", "D 10"]


def test_frame_binding():
    assert host.bind(5, armed_id=5, last_started=5) == host.BIND_VALIDATE
    assert host.bind(5) == host.BIND_WAIT
    assert host.bind(6, armed_id=9, last_started=5) == host.BIND_WAIT
    assert host.bind(5, armed_id=9, last_started=5) == host.BIND_LATE
    assert host.bind(3, last_started=5) == host.BIND_LATE
    # serial-number compare across the wrap
    assert host.bind(2, last_started=250) == host.BIND_WAIT
    assert host.bind(250, last_started=2) == host.BIND_LATE
    assert host.bind(5 + 128, last_started=5) == host.BIND_LATE


def test_frame_records_refuse_the_seventeenth_start():
    records = host.FrameRecords()
    assert records.admit(1)
    assert records.start(1) == host.START_RUN
    for frame_id in range(2, 15):
        assert records.start(frame_id) == host.START_RUN
    # a job that joins its frame's unstarted record needs no new one
    assert records.admit(15) and records.admit(15)
    assert records.start(15) == host.START_RUN
    assert not records.admit(16)
    assert records.start(16) == host.START_RUN
    assert records.full and not records.admit(17)
    assert records.late_status(16) == host.LATE
    assert records.start(17) == host.START_REFUSED
    assert records.late_status(17) == host.INPUT_ERROR
    assert records.start(18, armed=False) == host.START_DROPPED
    assert len(records.records) == host.FRAME_RECORDS
    records.release(16)
    assert not records.records
    assert records.admit(18) and records.start(18) == host.START_RUN
    records.commit(17)
    assert records.late_status(17) == host.LATE


def test_frame_records_orphan_unstarted_records():
    records = host.FrameRecords()
    assert records.admit(3)
    assert records.start(4) == host.START_RUN
    assert records.records == [[3, True], [4, True]]
    assert records.admit(5)
    assert records.records[-1] == [5, False]


def test_frame_records_wait_for_job_slots_and_indices():
    records = host.FrameRecords()
    # eight jobs of 26 codewords per frame: two frames take 416 of the 512 indices
    for frame_id in (1, 2):
        assert all(records.admit(frame_id, 26) for _ in range(8))
        assert records.start(frame_id) == host.START_RUN
    assert records.admit(3, 26) and records.admit(3, 26) and records.admit(3, 26)
    assert not records.admit(3, 26)
    assert records.start(3) == host.START_RUN
    # a waiting job creates no record, so the next frame start takes one
    assert not records.admit(4, 26)
    assert records.records[-1] == [3, True]
    assert records.start(4) == host.START_RUN and len(records.records) == 4
    records.release(4)
    assert records.admit(5, 26)
    # 32 job slots hold back the next job even with indices to spare
    records = host.FrameRecords()
    assert all(records.admit(1) for _ in range(host.JOB_SLOTS))
    assert not records.admit(1) and not records.admit(2)


def test_completion_line_masks_unchecked_fields():
    completion = host.Completion(tag=0x0A05, user=2, status=host.WINDOW, frame_id=17, num_cw=3, window_count=1,
                                 done_time=0x1234)
    fields = host.completion_line(completion, ["tag", "user", "status", "window_count"]).split()
    assert fields[0] == "0a05" and len(fields) == 17
    words = [int(text, 16) for text in fields[1::2]]
    masks = [int(text, 16) for text in fields[2::2]]
    assert masks[0] == 0x00FFFFFF and words[0] == 0x0A05 | 2 << 16 | host.WINDOW << 20
    assert masks[4] == 0xFF and words[4] == 1
    assert masks[6] == 0 and words[6] == 0


def test_buffer_lines_cover_output_and_harq_output():
    descriptor = base_descriptor(num_cw=2)
    output, harq = host.buffer_sizes(descriptor, CODE)
    lines = [line.split() for line in host.buffer_lines(descriptor, CODE)]
    assert lines[0] == ["1234", f"{WINDOW[0]:010x}", f"{WINDOW[0] + output - 1:010x}"]
    assert lines[1] == ["1234", f"{WINDOW[0] + 0x4000:010x}", f"{WINDOW[0] + 0x4000 + harq - 1:010x}"]


def test_script_collect_lines():
    script = host.Script()
    script.collect(3, 5000)
    script.collect_tag(0x1_0A05, 10)
    assert script.lines == ["C 3 5000", "T 0a05 10"]


def test_grid_reason_last():
    assert check(base_descriptor(ranges=[(0, 47), (96, 143)])) == host.REASON_GRID
    assert check(base_descriptor(ranges=[(16, 79), (96, 127)])) == host.REASON_GRID
    assert check(base_descriptor(ranges=[(0, 63), (96, 127)], length=0)) == host.REASON_LENGTH
