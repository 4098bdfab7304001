from dataclasses import dataclass, field

from . import coding

# register map
ID = 0x0000
ID_VALUE = 0x424E4301
CTRL = 0x0004
STATUS = 0x0008
IRQ_STATUS = 0x000C
IRQ_ENABLE = 0x0010
ERR_STATUS = 0x0014
CYCLE = 0x0018
FRAME_CFG0 = 0x0020
FRAME_CFG1 = 0x0024
FRAME_CFG2 = 0x0028
FRAME_CFG3 = 0x002C
FRAME_COMMIT = 0x0030
FRAME_ARMED = 0x0034
FRAME_CURRENT = 0x0038
WATCHDOG = 0x0040
LATENCY = 0x0044
CRC_POLY = 0x0048
JOB_ABORT = 0x004C
COMPL_THRESH = 0x0050
NOISE_FLOOR = 0x0054
CODE_CTRL = 0x0058
CODE_STATUS = 0x005C
FRAME_DROPS = 0x0060
OVERFLOWS = 0x0064
NOISE_FRAME = 0x0068
NOISE_VAR = 0x006C
FRAME_REFUSALS = 0x0074
JOB_DESC = 0x0200
JOB_PUSH = 0x0240
JOB_LEVEL = 0x0244
COMPL_ENTRY = 0x0300
COMPL_POP = 0x0320
COMPL_LEVEL = 0x0324
USER_BASE = 0x0400
USER_STRIDE = 0x20

USER_CTRL = 0x00
WINDOW_BASE_LO = 0x04
WINDOW_BASE_HI = 0x08
WINDOW_LIMIT_LO = 0x0C
WINDOW_LIMIT_HI = 0x10
DECODE_BUDGET = 0x14
USER_ERRORS0 = 0x18
USER_ERRORS1 = 0x1C
USER_SLOT_DROPS = 0x0600

LATENCY_RESET = 0x8400
NOISE_FLOOR_RESET = 0x0004
BUDGET_OFF = 0xFFFFFF
FRAME_VALID = 1 << 31

CODE_VALIDATE = 1
CODE_INVALIDATE = 2

FFT_CODE = {512: 0, 1024: 1, 2048: 2}
MODULATION = {2: 0, 4: 1, 6: 2, 8: 3}
QM = {value: key for key, value in MODULATION.items()}

# completion status
OK = 0
DECODE_FAIL = 1
INVALID = 2
LATE = 3
INPUT_ERROR = 4
QUOTA = 5
WINDOW = 6
AXI_ERROR = 7
WATCHDOG_STATUS = 8
ABORT = 9

# invalid reasons
REASON_NONE = 0
REASON_USER = 1
REASON_CODE = 2
REASON_LAYERS = 3
REASON_RANGES = 4
REASON_OVERLAP = 5
REASON_CAPACITY = 6
REASON_LENGTH = 7
REASON_WINDOW = 8
REASON_HARQ = 9
REASON_PASSES = 10
REASON_BUDGET = 11
REASON_DUPLICATE = 12
REASON_COUNT = 13
REASON_E_RANGE = 14
REASON_GRID = 15

# the first reason in this order is reported, which is not numeric order
REASON_ORDER = (REASON_USER, REASON_CODE, REASON_LAYERS, REASON_RANGES, REASON_OVERLAP, REASON_DUPLICATE,
                REASON_COUNT, REASON_LENGTH, REASON_E_RANGE, REASON_CAPACITY, REASON_PASSES, REASON_WINDOW,
                REASON_HARQ, REASON_BUDGET, REASON_GRID)

ADDRESS_MASK = (1 << 40) - 1


def user_register(user, offset):
    return USER_BASE + user * USER_STRIDE + offset


def slot_drops_register(user):
    return USER_SLOT_DROPS + 4 * user


def noise_frame_word(frame_id, count):
    """NOISE_FRAME after count stored estimates, the last of frame frame_id."""
    return FRAME_VALID | (count & 0xFF) << 8 | frame_id & 0xFF


def frame_words(config, frame_id, tap_window):
    return [
        frame_id & 0xFF | FFT_CODE[config.n] << 8 | config.ncp << 16,
        config.symbols | config.k << 8 | config.num_layers << 24,
        config.nzc | config.root << 16,
        tap_window,
    ]


def split_address(address):
    return address & 0xFFFFFFFF, address >> 32 & 0xFF


@dataclass
class Descriptor:
    tag: int
    user: int
    frame_id: int
    qm: int
    code: int
    rv: int
    new_data: int
    layer_mask: int
    ranges: list
    pass_weight: int
    max_passes: int
    num_cw: int
    length: int
    harq_in: int = 0
    harq_out: int = 0
    out_addr: int = 0

    def pack(self):
        words = [0] * 16
        words[0] = self.tag & 0xFFFF | (self.user & 0xF) << 16 | (self.frame_id & 0xFF) << 20
        words[1] = (MODULATION[self.qm] | (self.code & 7) << 2 | (self.rv & 3) << 5
                    | (self.new_data & 1) << 7 | (self.layer_mask & 0xF) << 8
                    | (len(self.ranges) - 1 & 3) << 12 | (self.pass_weight & 0xF) << 16
                    | (self.max_passes & 0xF) << 20)
        words[2] = self.num_cw & 0x1FF | (self.length & 0xFFFF) << 16
        for index, (first, last) in enumerate(self.ranges):
            words[3 + index] = first & 0x7FF | (last & 0x7FF) << 16
        for index, address in ((7, self.harq_in), (9, self.harq_out), (11, self.out_addr)):
            words[index], words[index + 1] = split_address(address)
        return words

    @classmethod
    def unpack(cls, words):
        last_range = words[1] >> 12 & 3
        ranges = [(words[3 + r] & 0x7FF, words[3 + r] >> 16 & 0x7FF) for r in range(last_range + 1)]
        address = lambda index: words[index] | (words[index + 1] & 0xFF) << 32
        return cls(
            tag=words[0] & 0xFFFF, user=words[0] >> 16 & 0xF, frame_id=words[0] >> 20 & 0xFF,
            qm=QM[words[1] & 3], code=words[1] >> 2 & 7, rv=words[1] >> 5 & 3,
            new_data=words[1] >> 7 & 1, layer_mask=words[1] >> 8 & 0xF, ranges=ranges,
            pass_weight=words[1] >> 16 & 0xF, max_passes=words[1] >> 20 & 0xF,
            num_cw=words[2] & 0x1FF, length=words[2] >> 16 & 0xFFFF,
            harq_in=address(7), harq_out=address(9), out_addr=address(11))


# completion fields: (word, shift, width)
COMPLETION_FIELDS = {
    "tag": (0, 0, 16), "user": (0, 16, 4), "status": (0, 20, 4), "frame_id": (0, 24, 8),
    "num_cw": (1, 0, 9), "crc_pass": (1, 16, 9),
    "decode_fail": (2, 0, 9), "passes": (2, 16, 16),
    "overflow_count": (3, 0, 16), "drop_count": (3, 16, 16),
    "window_count": (4, 0, 8), "read_error_count": (4, 8, 8), "write_error_count": (4, 16, 8),
    "invalid_reason": (4, 24, 4), "harq_valid": (4, 28, 1), "data_valid": (4, 29, 1),
    "input_error": (4, 30, 1),
    "first_pass_time": (5, 0, 32), "done_time": (6, 0, 32), "extra_passes": (7, 0, 16),
    "slot_drop_count": (7, 16, 8),
}


@dataclass
class Completion:
    tag: int = 0
    user: int = 0
    status: int = 0
    frame_id: int = 0
    num_cw: int = 0
    crc_pass: int = 0
    decode_fail: int = 0
    passes: int = 0
    overflow_count: int = 0
    drop_count: int = 0
    window_count: int = 0
    read_error_count: int = 0
    write_error_count: int = 0
    invalid_reason: int = 0
    harq_valid: int = 0
    data_valid: int = 0
    input_error: int = 0
    first_pass_time: int = 0
    done_time: int = 0
    extra_passes: int = 0
    slot_drop_count: int = 0

    def pack(self):
        words = [0] * 8
        for name, (word, shift, width) in COMPLETION_FIELDS.items():
            words[word] |= (getattr(self, name) & (1 << width) - 1) << shift
        return words

    @classmethod
    def unpack(cls, words):
        values = {name: words[word] >> shift & (1 << width) - 1
                  for name, (word, shift, width) in COMPLETION_FIELDS.items()}
        return cls(**values)

    @staticmethod
    def masks(checked):
        """Per-word masks that cover the named fields."""
        words = [0] * 8
        for name in checked:
            word, shift, width = COMPLETION_FIELDS[name]
            words[word] |= (1 << width) - 1 << shift
        return words


def completion_line(completion, checked):
    """Line of the testbench completion file: TAG, then every word with its mask."""
    words = completion.pack()
    masks = Completion.masks(checked)
    return f"{completion.tag:04x} " + " ".join(f"{word & mask:08x} {mask:08x}" for word, mask in zip(words, masks))


def buffer_lines(descriptor, code):
    """Byte ranges the job may write (decoded data and HARQ output), inclusive, for the testbench."""
    output_size, harq_size = buffer_sizes(descriptor, code)
    return [f"{descriptor.tag:04x} {descriptor.out_addr:010x} {descriptor.out_addr + output_size - 1:010x}",
            f"{descriptor.tag:04x} {descriptor.harq_out:010x} {descriptor.harq_out + harq_size - 1:010x}"]


def completion_status(completion, aborted=False, watchdog=False, late=False):
    if aborted:
        return ABORT
    if watchdog:
        return WATCHDOG_STATUS
    if completion.invalid_reason:
        return INVALID
    if late:
        return LATE
    if completion.input_error:
        return INPUT_ERROR
    if completion.window_count:
        return WINDOW
    if completion.read_error_count or completion.write_error_count:
        return AXI_ERROR
    if completion.drop_count:
        return QUOTA
    if completion.decode_fail:
        return DECODE_FAIL
    return OK


@dataclass
class User:
    enable: int = 0
    quota: int = 0
    window_base: int = 0
    window_limit: int = 0
    decode_budget: int = BUDGET_OFF

    def writes(self, user):
        base_lo, base_hi = split_address(self.window_base)
        limit_lo, limit_hi = split_address(self.window_limit)
        return [
            (user_register(user, USER_CTRL), self.enable & 1 | (self.quota & 0x3FF) << 16),
            (user_register(user, WINDOW_BASE_LO), base_lo),
            (user_register(user, WINDOW_BASE_HI), base_hi),
            (user_register(user, WINDOW_LIMIT_LO), limit_lo),
            (user_register(user, WINDOW_LIMIT_HI), limit_hi),
            (user_register(user, DECODE_BUDGET), self.decode_budget & 0xFFFFFF),
        ]

    def inside(self, address, size):
        return self.window_base <= address and address + size <= self.window_limit


def buffer_sizes(descriptor, code):
    output = descriptor.num_cw * coding.decoded_stride(code)
    harq = descriptor.num_cw * coding.harq_stride(code)
    return output, harq


def validate(descriptor, config, users, codes, admitted):
    """Reason code of a descriptor (0 when valid).

    config is the armed FrameConfig, users a list of User, codes a dict from entry
    to a valid Code, admitted the descriptors already admitted for the same FRAME_ID.
    """
    reasons = []
    user = users[descriptor.user]
    code = codes.get(descriptor.code)
    layers = [layer for layer in range(4) if descriptor.layer_mask >> layer & 1]
    ranges = descriptor.ranges

    if not user.enable:
        reasons.append(REASON_USER)
    if code is None:
        reasons.append(REASON_CODE)
    if descriptor.layer_mask == 0 or descriptor.layer_mask >> config.num_layers:
        reasons.append(REASON_LAYERS)

    ranges_bad = any(first > last or last >= config.k for first, last in ranges)
    ranges_bad |= any(ranges[r][0] <= ranges[r - 1][1] for r in range(1, len(ranges)))
    if ranges_bad:
        reasons.append(REASON_RANGES)

    covered = {(layer, sc) for first, last in ranges for sc in range(first, last + 1) for layer in layers}
    for other in admitted:
        other_layers = [layer for layer in range(4) if other.layer_mask >> layer & 1]
        other_cells = {(layer, sc) for first, last in other.ranges
                       for sc in range(first, last + 1) for layer in other_layers}
        if covered & other_cells:
            reasons.append(REASON_OVERLAP)
            break

    width = sum(last - first + 1 for first, last in ranges)
    if descriptor.num_cw * descriptor.length != config.symbols * width * len(layers) * descriptor.qm:
        reasons.append(REASON_CAPACITY)
    length = descriptor.length
    if length == 0 or length % descriptor.qm or length // descriptor.qm >= 1 << 14:
        reasons.append(REASON_LENGTH)
    if code is not None and length > (66 if descriptor.new_data else 61) * code.ncb:
        reasons.append(REASON_E_RANGE)
    if any(first % 32 or (last + 1) % 32 for first, last in ranges):
        reasons.append(REASON_GRID)

    if code is not None:
        output_size, harq_size = buffer_sizes(descriptor, code)
        buffers = [(descriptor.out_addr, output_size), (descriptor.harq_out, harq_size)]
        if not descriptor.new_data:
            buffers.append((descriptor.harq_in, harq_size))
        if any(address % 16 or not user.inside(address, size) for address, size in buffers):
            reasons.append(REASON_WINDOW)
        if not descriptor.new_data:
            if (descriptor.harq_in < descriptor.harq_out + harq_size
                    and descriptor.harq_out < descriptor.harq_in + harq_size):
                reasons.append(REASON_HARQ)

    if descriptor.max_passes == 0:
        reasons.append(REASON_PASSES)
    if code is not None and user.decode_budget != BUDGET_OFF:
        if descriptor.num_cw * code.circulants * code.max_iterations > user.decode_budget * config.symbols:
            reasons.append(REASON_BUDGET)
    if any(other.user == descriptor.user for other in admitted):
        reasons.append(REASON_DUPLICATE)
    if descriptor.num_cw == 0:
        reasons.append(REASON_COUNT)
    return min(reasons, key=REASON_ORDER.index) if reasons else REASON_NONE


# frame binding of the job at the head of the queue

BIND_VALIDATE = "validate"
BIND_WAIT = "wait"
BIND_LATE = "late"


def newer(first, second):
    return 1 <= (first - second) % 256 <= 127


def bind(frame_id, armed_id=None, last_started=None):
    """armed_id is the FRAME_ID of the armed configuration (None when nothing is armed),
    last_started that of the last frame started (None before the first)."""
    if armed_id is not None and armed_id == frame_id:
        return BIND_VALIDATE
    if last_started is None or newer(frame_id, last_started):
        return BIND_WAIT
    return BIND_LATE


# frame records

STATUS_JOB_BUSY = 1 << 3
STATUS_JOB_WAIT = 1 << 4
STATUS_COMPL_FULL = 1 << 5
STATUS_RECORDS_FULL = 1 << 6
ERR_FRAME_REFUSED = 1 << 11

FRAME_RECORDS = 16
# admission creates a record only while at most this many are in use
ADMISSION_RECORDS = 14
JOB_SLOTS = 32
CODEWORD_INDICES = 512

START_RUN = "start"
START_REFUSED = "refused"
START_DROPPED = "dropped"


class FrameRecords:
    """The scheduler's frame records as seen at the ports: which jobs are admitted and which
    frame starts are refused. Records leave oldest first, when the caller says a frame is done."""

    def __init__(self):
        # [FRAME_ID, started], oldest first
        self.records = []
        # FRAME_IDs whose last frame start was refused, so that their late jobs are input errors
        self.refused = set()
        # job slots and codeword indices held per record, given back when the record leaves
        self.held = {}

    @property
    def full(self):
        return len(self.records) == FRAME_RECORDS

    def admit(self, frame_id, codewords=0):
        """True when a job of frame_id with that many codewords can be admitted now, False when it
        waits for a record, a job slot or codeword indices."""
        jobs = sum(count for count, _ in self.held.values())
        indices = sum(used for _, used in self.held.values())
        if jobs == JOB_SLOTS or indices + codewords > CODEWORD_INDICES:
            return False
        if not (self.records and self.records[-1] == [frame_id, False]):
            if len(self.records) > ADMISSION_RECORDS:
                return False
            self.records.append([frame_id, False])
        count, used = self.held.get(frame_id, (0, 0))
        self.held[frame_id] = (count + 1, used + codewords)
        return True

    def commit(self, frame_id):
        self.refused.discard(frame_id)

    def late_status(self, frame_id):
        """STATUS of a job that reaches binding after its frame has started or been refused."""
        return INPUT_ERROR if frame_id in self.refused else LATE

    def start(self, frame_id, armed=True):
        if not armed:
            return START_DROPPED
        if self.full:
            self.refused.add(frame_id)
            return START_REFUSED
        self.refused.discard(frame_id)
        # unstarted records of other frames are orphans, and leave with their jobs
        for record in self.records:
            if not record[1] and record[0] != frame_id:
                record[1] = True
        mine = [record for record in self.records if record == [frame_id, False]]
        if mine:
            mine[0][1] = True
        else:
            self.records.append([frame_id, True])
        return START_RUN

    def release(self, frame_id):
        """Release every record up to and including frame_id's, oldest first."""
        while self.records:
            record = self.records.pop(0)
            self.held.pop(record[0], None)
            if record[0] == frame_id:
                return
        raise ValueError(f"frame {frame_id} holds no record")


# scheduler decisions

def frame_end(frame_start, config):
    return frame_start + 4 * (config.symbols + 1) * (config.n + config.ncp)


def deadline(frame_start, config, latency=LATENCY_RESET):
    return frame_end(frame_start, config) + latency


def edf_order(jobs):
    """First-pass job order of (name, deadline, slot) entries, ties to the lower job slot.

    The codewords of one job follow in index order, skipping dropped ones.
    """
    return [name for name, _, _ in sorted(jobs, key=lambda item: (item[1], item[2]))]


PASS_COST = 16


@dataclass
class DeficitRoundRobin:
    weights: dict
    deficit: dict = field(default_factory=dict)
    position: int = 0

    def visit(self, user, eligible):
        """One visit; returns True when the visit grants a pass."""
        if not eligible:
            self.deficit[user] = 0
            return False
        self.deficit[user] = self.deficit.get(user, 0) + self.weights[user]
        if self.deficit[user] >= PASS_COST:
            self.deficit[user] -= PASS_COST
            return True
        return False

    def grant(self, eligible):
        """Visit users in ascending cyclic order from the last position until one is granted.

        eligible maps user to True while it has an eligible codeword. Returns the
        user granted, or None when no user can be granted.
        """
        users = sorted(self.weights)
        if not any(eligible.get(user) and self.weights[user] for user in users):
            return None
        while True:
            user = users[self.position % len(users)]
            self.position += 1
            if self.visit(user, eligible.get(user, False)):
                return user


class Script:
    """Register script for the testbench host driver."""

    def __init__(self):
        self.lines = []

    def comment(self, text):
        self.lines.append(f"# {text}")

    def write(self, address, data, resp="OKAY"):
        suffix = "" if resp == "OKAY" else f" {resp}"
        self.lines.append(f"W {address:04x} {data & 0xFFFFFFFF:08x}{suffix}")

    def read(self, address, expected, mask=0xFFFFFFFF, resp="OKAY"):
        suffix = "" if resp == "OKAY" else f" {resp}"
        self.lines.append(f"R {address:04x} {expected & mask:08x} {mask:08x}{suffix}")

    def poll(self, address, mask, value, timeout):
        self.lines.append(f"P {address:04x} {mask:08x} {value & mask:08x} {timeout}")

    def idle(self, cycles):
        self.lines.append(f"D {cycles}")

    def collect(self, count, timeout):
        """Drain count completions in any order, each compared with its TAG's record."""
        self.lines.append(f"C {count} {timeout}")

    def wait_interrupts(self, mask, value, timeout):
        """Wait until the interrupt outputs (bit 0 completion, 1 error, 2 frame) under mask equal value."""
        self.lines.append(f"I {mask:02x} {value & mask:02x} {timeout}")

    def wait_write(self, address, timeout):
        """Wait until the memory port accepts a write burst at address."""
        self.lines.append(f"E {address:010x} {timeout}")

    def collect_tag(self, tag, timeout):
        """Take the next completion, which must carry tag."""
        self.lines.append(f"T {tag & 0xFFFF:04x} {timeout}")

    def writes(self, pairs):
        for address, data in pairs:
            self.write(address, data)

    def text(self):
        return "\n".join(self.lines) + "\n"

    def save(self, path):
        with open(path, "w") as handle:
            handle.write(self.text())
