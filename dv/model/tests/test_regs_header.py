import re
from pathlib import Path

import pytest

from bnc_model import host

HEADER = Path(__file__).resolve().parents[3] / "sw" / "bnc_regs.h"


def read_header():
    """Object-like and function-like macros of the register header, as text."""
    macros = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+(BNC_\w+)(\((\w+)(?:,\s*(\w+))?\))?\s+(.+?)\s*(/\*.*)?$", line)
        if match:
            name, _, first, second, body, _ = match.groups()
            macros[name] = ([argument for argument in (first, second) if argument], body)
    return macros


MACROS = read_header()


def value(name, *arguments):
    """Value of a header macro, with its C integer suffixes dropped and other macros expanded."""
    parameters, body = MACROS[name]
    assert len(parameters) == len(arguments), name
    for parameter, argument in zip(parameters, arguments):
        body = re.sub(rf"\b{parameter}\b", str(argument), body)
    body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body)
    body = re.sub(r"\bBNC_\w+\b", lambda match: str(value(match.group(0))), body)
    return eval(body, {"__builtins__": {}})


def field(name):
    return value(name + "_MASK"), value(name + "_SHIFT")


GLOBAL_REGISTERS = ["ID", "CTRL", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "ERR_STATUS", "CYCLE", "FRAME_CFG0",
                    "FRAME_CFG1", "FRAME_CFG2", "FRAME_CFG3", "FRAME_COMMIT", "FRAME_ARMED", "FRAME_CURRENT",
                    "WATCHDOG", "LATENCY", "CRC_POLY", "JOB_ABORT", "COMPL_THRESH", "NOISE_FLOOR", "CODE_CTRL",
                    "CODE_STATUS", "FRAME_DROPS", "OVERFLOWS", "NOISE_FRAME", "NOISE_VAR", "FRAME_REFUSALS",
                    "JOB_PUSH", "JOB_LEVEL", "COMPL_POP", "COMPL_LEVEL"]


@pytest.mark.parametrize("name", GLOBAL_REGISTERS)
def test_global_offsets(name):
    assert value("BNC_" + name) == getattr(host, name)


def test_arrays_and_user_table():
    for word in range(16):
        assert value("BNC_JOB_DESC", word) == host.JOB_DESC + 4 * word
    for word in range(8):
        assert value("BNC_COMPL_ENTRY", word) == host.COMPL_ENTRY + 4 * word
    offsets = {"CTRL": host.USER_CTRL, "WINDOW_BASE_LO": host.WINDOW_BASE_LO, "WINDOW_BASE_HI": host.WINDOW_BASE_HI,
               "WINDOW_LIMIT_LO": host.WINDOW_LIMIT_LO, "WINDOW_LIMIT_HI": host.WINDOW_LIMIT_HI,
               "DECODE_BUDGET": host.DECODE_BUDGET, "ERRORS0": host.USER_ERRORS0, "ERRORS1": host.USER_ERRORS1}
    for user in range(16):
        for name, offset in offsets.items():
            assert value("BNC_USER_" + name, user) == host.user_register(user, offset)
        assert value("BNC_USER_SLOT_DROPS", user) == host.slot_drops_register(user)


def test_reset_values():
    assert value("BNC_ID_VALUE") == host.ID_VALUE
    assert value("BNC_LATENCY_RESET") == host.LATENCY_RESET
    assert value("BNC_NOISE_FLOOR_RESET") == host.NOISE_FLOOR_RESET
    assert value("BNC_DECODE_BUDGET_OFF") == host.BUDGET_OFF


def test_frame_words():
    class Config:
        n, ncp, symbols, k, num_layers, nzc, root = 2048, 0x3FF, 0xF, 0x7FF, 7, 0x7FF, 0x7FF
    words = host.frame_words(Config, 0xFF, 0x3FF)
    assert words[0] == value("BNC_CFG0_FRAME_ID_MASK") | value("BNC_CFG0_FFT_SIZE_MASK") & 2 << 8 \
        | value("BNC_CFG0_CP_LEN_MASK")
    assert words[1] == value("BNC_CFG1_NUM_SYMBOLS_MASK") | value("BNC_CFG1_NUM_SC_MASK") \
        | value("BNC_CFG1_NUM_LAYERS_MASK")
    assert words[2] == value("BNC_CFG2_ZC_LENGTH_MASK") | value("BNC_CFG2_ZC_ROOT_MASK")
    assert words[3] == value("BNC_CFG3_TAP_WINDOW_MASK")
    assert host.noise_frame_word(0xFF, 0xFF) == value("BNC_NOISE_VALID") | value("BNC_NOISE_FRAME_ID_MASK") \
        | value("BNC_NOISE_COUNT_MASK")


COMPLETION_NAMES = {
    "tag": "COMPL0_TAG", "user": "COMPL0_USER", "status": "COMPL0_STATUS", "frame_id": "COMPL0_FRAME_ID",
    "num_cw": "COMPL1_NUM_CW", "crc_pass": "COMPL1_CRC_PASS", "decode_fail": "COMPL2_DECODE_FAIL",
    "passes": "COMPL2_PASSES", "overflow_count": "COMPL3_OVERFLOW", "drop_count": "COMPL3_DROP",
    "window_count": "COMPL4_WINDOW", "read_error_count": "COMPL4_READ_ERROR",
    "write_error_count": "COMPL4_WRITE_ERROR", "invalid_reason": "COMPL4_REASON",
    "extra_passes": "COMPL7_EXTRA_PASSES", "slot_drop_count": "COMPL7_SLOT_DROP_COUNT",
}


def test_completion_fields():
    covered = set()
    for name, macro in COMPLETION_NAMES.items():
        word, shift, width = host.COMPLETION_FIELDS[name]
        assert int(macro[5]) == word, name
        assert field("BNC_" + macro) == ((1 << width) - 1 << shift, shift), name
        covered.add(name)
    for name, macro in (("harq_valid", "HARQ_VALID"), ("data_valid", "DATA_VALID"), ("input_error", "INPUT_ERROR")):
        word, shift, width = host.COMPLETION_FIELDS[name]
        assert (word, width) == (4, 1) and value("BNC_COMPL4_" + macro) == 1 << shift, name
        covered.add(name)
    assert value("BNC_COMPL5_FIRST_PASS_TIME") == host.COMPLETION_FIELDS["first_pass_time"][0]
    assert value("BNC_COMPL6_DONE_TIME") == host.COMPLETION_FIELDS["done_time"][0]
    covered |= {"first_pass_time", "done_time"}
    assert covered == set(host.COMPLETION_FIELDS)


def test_codes():
    statuses = {"OK": host.OK, "DECODE_FAIL": host.DECODE_FAIL, "INVALID": host.INVALID, "LATE": host.LATE,
                "INPUT_ERROR": host.INPUT_ERROR, "QUOTA": host.QUOTA, "WINDOW": host.WINDOW,
                "AXI_ERROR": host.AXI_ERROR, "WATCHDOG": host.WATCHDOG_STATUS, "ABORT": host.ABORT}
    for name, code in statuses.items():
        assert value("BNC_STATUS_" + name) == code, name
    for name in ("USER", "CODE", "LAYERS", "RANGES", "OVERLAP", "CAPACITY", "LENGTH", "WINDOW", "HARQ", "PASSES",
                 "BUDGET", "DUPLICATE", "COUNT", "E_RANGE", "GRID"):
        assert value("BNC_INVALID_" + name) == getattr(host, "REASON_" + name), name
    assert value("BNC_CODE_CMD_VALIDATE") == host.CODE_VALIDATE
    assert value("BNC_CODE_CMD_INVALIDATE") == host.CODE_INVALIDATE


def test_descriptor_fields():
    full = host.Descriptor(tag=0xFFFF, user=0xF, frame_id=0xFF, qm=8, code=7, rv=3, new_data=1, layer_mask=0xF,
                           ranges=[(0x7FF, 0x7FF)] * 4, pass_weight=0xF, max_passes=0xF, num_cw=0x1FF,
                           length=0xFFFF, harq_in=(1 << 40) - 1, harq_out=(1 << 40) - 1, out_addr=(1 << 40) - 1)
    words = full.pack()
    assert words[0] == value("BNC_DESC0_TAG_MASK") | value("BNC_DESC0_USER_MASK") | value("BNC_DESC0_FRAME_ID_MASK")
    assert words[1] == (value("BNC_DESC1_MODULATION_MASK") | value("BNC_DESC1_CODE_MASK") | value("BNC_DESC1_RV_MASK")
                        | value("BNC_DESC1_NEW_DATA_MASK") | value("BNC_DESC1_LAYER_MASK_MASK")
                        | value("BNC_DESC1_LAST_RANGE_MASK") | value("BNC_DESC1_PASS_WEIGHT_MASK")
                        | value("BNC_DESC1_MAX_PASSES_MASK"))
    assert words[2] == value("BNC_DESC2_NUM_CW_MASK") | value("BNC_DESC2_E_MASK")
    for r in range(4):
        assert words[value("BNC_DESC_RANGE_WORD", r)] == value("BNC_DESC_RANGE_FIRST_MASK") \
            | value("BNC_DESC_RANGE_LAST_MASK")
    for low, high in (("HARQ_IN_LO", "HARQ_IN_HI"), ("HARQ_OUT_LO", "HARQ_OUT_HI"), ("OUT_LO", "OUT_HI")):
        assert words[value("BNC_DESC_" + low)] == 0xFFFFFFFF
        assert words[value("BNC_DESC_" + high)] == value("BNC_DESC_ADDR_HI_MASK")
    assert value("BNC_MOD_QAM256") == host.MODULATION[8]


def test_every_mask_has_its_shift():
    # BNC_FIELD_GET and BNC_FIELD_PUT need NAME_MASK and NAME_SHIFT, and the shift is the mask's lowest bit
    for name in MACROS:
        if name.endswith("_MASK"):
            stem = name[:-len("_MASK")]
            assert stem + "_SHIFT" in MACROS, name
            mask = value(name)
            assert mask and value(stem + "_SHIFT") == (mask & -mask).bit_length() - 1, name
