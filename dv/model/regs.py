"""Register file of the APB port: map, access types, reset values, W1C, shadowing and the start checks."""

from __future__ import annotations

from dataclasses import dataclass

from . import sts
from .listen import DE_DELAY_MIN
from .sfd import pattern_errors, pattern_symbols

ID_VALUE = 0x49544301
WORD_MASK = 0xFFFFFFFF
FRAME_MASK = 0xFFFF
PPROT_NONSECURE = 0b010

OP_RECEIVE = 1
OP_TRANSMIT = 2
OP_LISTEN = 3
OP_ABORT = 4
OPERATION_NAMES = {OP_RECEIVE: "receive", OP_TRANSMIT: "transmit", OP_LISTEN: "listen"}

WHEN_NOW = 0
WHEN_TIME = 1
WHEN_SYNC = 2

STATUS_BITS = {
    "RX_TS": 0,
    "RX_STS": 1,
    "RX_PAYLOAD": 2,
    "TX_DONE": 3,
    "LISTEN_DONE": 4,
    "OP_END": 5,
    "BUSY": 8,
    "STS_FAIL": 9,
    "CRC_FAIL": 10,
    "TS_INVALID": 11,
    "ADC_GAP": 16,
    "PRE_TIMEOUT": 17,
    "SFD_TIMEOUT": 18,
    "FRAME_TIMEOUT": 19,
    "CIR_SHORT": 20,
    "TX_LATE": 21,
    "TB_JUMP": 22,
    "CFG_ERR": 23,
    "ABORTED": 24,
    "LISTEN_LATE": 25,
}
STATUS_MASK = sum(1 << bit for bit in STATUS_BITS.values())


def status(*names: str) -> int:
    return sum(1 << STATUS_BITS[name] for name in names)


def status_names(value: int) -> list[str]:
    return [name for name, bit in STATUS_BITS.items() if (value >> bit) & 1]


def bits(*fields: tuple[int, int]) -> int:
    """Mask of the fields given as (msb, lsb)."""
    return sum(((1 << (msb - lsb + 1)) - 1) << lsb for msb, lsb in fields)


@dataclass(frozen=True)
class Register:
    name: str
    address: int
    access: str
    mask: int
    reset: int = 0
    shadowed: bool = False
    # set by the design, so the model knows the value only after reset
    hardware: bool = False


def _config(name: str, address: int, *fields: tuple[int, int]) -> Register:
    return Register(name, address, "RW", bits(*fields), shadowed=True)


def _result(name: str, address: int, *fields: tuple[int, int]) -> Register:
    return Register(name, address, "RO", bits(*fields), hardware=True)


REGISTERS = [
    # control
    Register("ID", 0x0000, "RO", WORD_MASK, reset=ID_VALUE),
    Register("CMD", 0x0004, "WO", bits((2, 0), (5, 4), (8, 8))),
    Register("STATUS", 0x0008, "W1C", STATUS_MASK, hardware=True),
    Register("IRQ_EN", 0x000C, "RW", STATUS_MASK),
    Register("STATE", 0x0010, "RO", bits((2, 0), (3, 3), (7, 4), (31, 16)), hardware=True),
    Register("START_TIME_LO", 0x0014, "RW", WORD_MASK),
    Register("START_TIME_HI", 0x0018, "RW", bits((7, 0))),
    Register("TURN_DELAY", 0x001C, "RW", WORD_MASK),
    Register("TB_LO", 0x0020, "RO", WORD_MASK, hardware=True),
    Register("TB_HI", 0x0024, "RO", bits((7, 0)), hardware=True),
    # configuration
    _config("CODE_CFG", 0x0100, (6, 0), (19, 8), (28, 24)),
    _config("SFD_PATTERN", 0x0104, (31, 0)),
    _config("SFD_MATCH", 0x0108, (4, 0)),
    _config("RX_ACC", 0x010C, (10, 0), (26, 16)),
    _config("RX_PEAK", 0x0110, (9, 0)),
    _config("ACQ_CFG0", 0x0114, (7, 0), (11, 8), (23, 16)),
    _config("ACQ_CFG1", 0x0118, (7, 0), (11, 8), (25, 16), (31, 31)),
    _config("FPD_CFG0", 0x011C, (7, 0), (15, 8), (19, 16), (29, 24)),
    _config("FPD_CFG1", 0x0120, (9, 0)),
    _config("AGC_CFG", 0x0124, (0, 0), (12, 8), (19, 16), (27, 24)),
    _config("AGC_POWER", 0x0128, (31, 0)),
    _config("NCO_FREQ", 0x012C, (31, 0)),
    _config("RX_PRE_TIMEOUT", 0x0130, (23, 0)),
    _config("RX_SFD_TIMEOUT", 0x0134, (23, 0)),
    _config("RX_FRAME_TIMEOUT", 0x0138, (23, 0)),
    _config("TX_ANT_DELAY", 0x013C, (15, 0)),
    _config("STS_CFG", 0x0140, (6, 0), (15, 8), (31, 16)),
    _config("PAY_CFG0", 0x0144, (11, 0), (16, 12), (23, 17), (27, 24)),
    _config("PAY_CFG1", 0x0148, (31, 0)),
    _config("LED_CFG0", 0x0150, (9, 0), (14, 10), (22, 16), (29, 24)),
    _config("LED_CFG1", 0x0154, (7, 0), (12, 8), (20, 16), (31, 31)),
    _config("LED_CFG2", 0x0158, (9, 0)),
    _config("TRK_CFG0", 0x0160, (4, 0), (12, 8), (20, 16)),
    _config("TRK_CFG1", 0x0164, (31, 0)),
    # results
    _result("RX_INFO", 0x0200, (17, 0)),
    _result("RX_TS_LO", 0x0204, (31, 0)),
    _result("RX_TS_HI", 0x0208, (7, 0)),
    _result("FP_INDEX", 0x020C, (10, 0), (22, 16)),
    _result("FP_TAP", 0x0210, (9, 0), (25, 16)),
    *[_result(f"FP_VALUE{index}", 0x0214 + 4 * index, (31, 0)) for index in range(6)],
    _result("PEAK_MAG", 0x022C, (24, 0)),
    _result("NOISE", 0x0230, (24, 0)),
    _result("THRESHOLD", 0x0234, (24, 0)),
    _result("CLOCK_OFFSET", 0x0238, (31, 0)),
    _result("NCO_PHASE", 0x023C, (31, 0)),
    _result("NCO_FREQ_RX", 0x0240, (31, 0)),
    _result("RX_DIAG", 0x0244, (4, 0), (31, 16)),
    _result("RX_ACC_COUNT", 0x0248, (10, 0)),
    _result("STS_INFO", 0x0250, (17, 0)),
    _result("STS_FP", 0x0254, (10, 0)),
    _result("STS_PEAK", 0x0258, (24, 0)),
    _result("STS_NOISE", 0x025C, (24, 0)),
    _result("PAY_INFO", 0x0260, (17, 0), (30, 24)),
    _result("TX_INFO", 0x0270, (16, 0)),
    _result("TX_TS_LO", 0x0274, (31, 0)),
    _result("TX_TS_HI", 0x0278, (7, 0)),
    _result("LED_INFO", 0x0280, (16, 0)),
    _result("LED_RESULT", 0x0284, (9, 0), (25, 16), (31, 26)),
    _result("LED_START_LO", 0x0288, (31, 0)),
    _result("LED_START_HI", 0x028C, (7, 0)),
    _result("NCO_TIME_LO", 0x0290, (31, 0)),
    _result("NCO_TIME_HI", 0x0294, (7, 0)),
]
BY_NAME = {register.name: register for register in REGISTERS}
BY_ADDRESS = {register.address: register for register in REGISTERS}

# a read of the low word captures the high word
CAPTURES = {"TB_LO": "TB_HI", "RX_TS_LO": "RX_TS_HI", "TX_TS_LO": "TX_TS_HI", "LED_START_LO": "LED_START_HI"}


@dataclass(frozen=True)
class Window:
    name: str
    first: int
    last: int
    access: str
    shadowed: bool = False
    hardware: bool = False

    @property
    def words(self) -> int:
        return (self.last - self.first) // 4 + 1

    def contains(self, address: int) -> bool:
        return self.first <= address <= self.last


WINDOWS = [
    Window("CODE", 0x0400, 0x041C, "RW", shadowed=True),
    Window("KEY", 0x0500, 0x052C, "WO", shadowed=True),
    Window("TX_BUF", 0x0800, 0x087C, "RW"),
    Window("RX_BUF", 0x0900, 0x097C, "RO"),
    Window("ADE", 0x1000, 0x1FFC, "RO", hardware=True),
    Window("CIR0", 0x4000, 0x5FFC, "RO", hardware=True),
    Window("CIR1", 0x6000, 0x7FFC, "RO", hardware=True),
]
WINDOW_BY_NAME = {window.name: window for window in WINDOWS}
STORED_WINDOWS = ("CODE", "KEY", "TX_BUF")
BUF_BYTES = 128


def locate(address: int) -> tuple[Register | Window | None, int]:
    """The register or window at a byte address and the word index inside a window."""
    address &= 0xFFFC
    if address in BY_ADDRESS:
        return BY_ADDRESS[address], 0
    for window in WINDOWS:
        if window.contains(address):
            return window, (address - window.first) // 4
    return None, 0


def is_mapped(address: int) -> bool:
    return locate(address)[0] is not None


def strobe_mask(strobe: int) -> int:
    return sum(0xFF << (8 * lane) for lane in range(4) if (strobe >> lane) & 1)


@dataclass(frozen=True)
class Command:
    op: int
    when: int
    turn: bool

    @property
    def is_start(self) -> bool:
        return self.op in OPERATION_NAMES and self.when != 3

    @property
    def is_abort(self) -> bool:
        return self.op == OP_ABORT and self.when != 3


def command_word(op: int, when: int = WHEN_NOW, turn: bool = False) -> int:
    return (op & 0x7) | (when & 0x3) << 4 | int(turn) << 8


def decode_command(data: int, strobe: int = 0xF) -> Command:
    data &= strobe_mask(strobe)
    return Command(data & 0x7, (data >> 4) & 0x3, bool((data >> 8) & 1))


# configuration fields, as (register, msb, lsb)
FIELDS = {
    "L": ("CODE_CFG", 6, 0),
    "NPRE": ("CODE_CFG", 19, 8),
    "M": ("CODE_CFG", 28, 24),
    "POS": ("SFD_PATTERN", 15, 0),
    "NEG": ("SFD_PATTERN", 31, 16),
    "MATCH": ("SFD_MATCH", 4, 0),
    "ACC": ("RX_ACC", 10, 0),
    "LOCK": ("RX_ACC", 26, 16),
    "PEAK": ("RX_PEAK", 9, 0),
    "TS": ("LED_CFG0", 9, 0),
    "TSTEP": ("LED_CFG0", 14, 10),
    "TW": ("LED_CFG0", 22, 16),
    "PG": ("LED_CFG0", 29, 24),
    "K": ("STS_CFG", 6, 0),
    "SYMBOL": ("PAY_CFG0", 11, 0),
    "BURST": ("PAY_CFG0", 16, 12),
    "BYTES": ("PAY_CFG0", 23, 17),
    "WINDOW": ("FPD_CFG0", 29, 24),
    "FRACTION": ("FPD_CFG0", 15, 8),
    "SEARCHBACK": ("FPD_CFG1", 9, 0),
    "DE_DELAY": ("LED_CFG1", 7, 0),
    "DUMP": ("LED_CFG1", 12, 8),
    "RESET": ("LED_CFG1", 20, 16),
    "DLL_PROP": ("TRK_CFG0", 4, 0),
    "DLL_RATE": ("TRK_CFG0", 12, 8),
}


# fields split over two registers, low part first
SPLIT_FIELDS = {
    "GAP": (("PAY_CFG1", 31, 16), ("PAY_CFG0", 27, 24)),
}


def field_parts(name: str) -> tuple[tuple[str, int, int], ...]:
    return SPLIT_FIELDS.get(name) or (FIELDS[name],)


def field(values: dict[str, int], name: str) -> int:
    value = 0
    shift = 0
    for register, msb, lsb in field_parts(name):
        width = msb - lsb + 1
        value |= ((values.get(register, 0) >> lsb) & ((1 << width) - 1)) << shift
        shift += width
    return value


def put_field(values: dict[str, int], name: str, value: int) -> None:
    for register, msb, lsb in field_parts(name):
        width = msb - lsb + 1
        mask = ((1 << width) - 1) << lsb
        values[register] = (values.get(register, 0) & ~mask) | (((value & ((1 << width) - 1)) << lsb) & mask)
        value >>= width


def chip_field(code_words, index: int) -> int:
    return (code_words[index // 16] >> (2 * (index % 16))) & 0b11


def code_is_zero(code_words, length: int) -> bool:
    # 10 counts as a zero chip
    return all(chip_field(code_words, index) in (0b00, 0b10) for index in range(length))


def nonzero_chips(code_words, length: int) -> int:
    return sum(chip_field(code_words, index) in (0b01, 0b11) for index in range(length))


CIR_CHIPS_MIN = 8
FIRST_PATH_BUDGET_NS = 1200
MAX_BLOCKS = 64
DLL_PROP_MIN = 2
DLL_RATE_MARGIN = 3
COUNTER_LIMIT = 1 << 128
KEY_WORDS = 4
COUNTER_WORDS = 4


def key_counter(key_words, first: int) -> int:
    return sum(int(key_words[first + word]) << (32 * word) for word in range(COUNTER_WORDS))


def transmit_counter(key_words) -> int:
    return key_counter(key_words, KEY_WORDS)


def receive_counter(key_words) -> int:
    return key_counter(key_words, KEY_WORDS + COUNTER_WORDS)


def counter_errors(op: int, values: dict[str, int], key_words, mark: int, turn: bool = False) -> list[str]:
    """High-water mark refusals of a start with K > 0."""
    blocks = field(values, "K")
    if blocks == 0 or blocks > MAX_BLOCKS:
        return []
    errors = []
    tx_counter = transmit_counter(key_words)
    rx_counter = receive_counter(key_words)
    if op == OP_RECEIVE:
        if rx_counter < mark or rx_counter + blocks > COUNTER_LIMIT:
            errors.append("receive counter below the mark or its range past 2^128")
        return errors
    if tx_counter < mark or tx_counter + blocks > COUNTER_LIMIT:
        errors.append("transmit counter below the mark or its range past 2^128")
    if turn and (rx_counter < tx_counter + blocks or rx_counter + blocks > COUNTER_LIMIT):
        errors.append("turnaround receive range below the end of the transmit range or past 2^128")
    return errors


def mark_after(op: int, values: dict[str, int], key_words, mark: int, turn: bool = False) -> int:
    blocks = field(values, "K")
    if blocks == 0:
        return mark
    if op == OP_RECEIVE or turn:
        return receive_counter(key_words) + blocks
    return transmit_counter(key_words) + blocks


def payload_spacing_limit(values: dict[str, int]) -> int:
    return 3 * 8 * field(values, "L") + 32 * (field(values, "BURST") + 1)


def payload_silence_limit(values: dict[str, int]) -> int:
    return 8 * field(values, "L") * (field(values, "K") + 2) + 8


def receive_payload_errors(values: dict[str, int]) -> list[str]:
    symbol = field(values, "SYMBOL")
    if symbol == 0:
        return []
    errors = []
    burst = field(values, "BURST")
    gap = field(values, "GAP")
    if not 1 <= burst <= 16:
        errors.append("burst length outside 1 to 16")
    if field(values, "WINDOW") == 0:
        errors.append("channel window 0")
    if symbol < payload_spacing_limit(values):
        errors.append("payload symbol below 3·N + 32·(B + 1)")
    if gap < 8 * field(values, "L") * field(values, "K") + FIRST_PATH_BUDGET_NS:
        errors.append("payload gap below the sequence and the first-path budget")
    if gap < payload_silence_limit(values):
        errors.append("payload gap below the sequence and two silent symbols")
    return errors


def transmit_payload_errors(values: dict[str, int]) -> list[str]:
    symbol = field(values, "SYMBOL")
    if symbol == 0:
        return []
    errors = []
    if not 1 <= field(values, "BURST") <= 16:
        errors.append("burst length outside 1 to 16")
    if symbol < payload_spacing_limit(values):
        errors.append("payload symbol below 3·N + 32·(B + 1)")
    if field(values, "GAP") < payload_silence_limit(values):
        errors.append("payload gap below the sequence and two silent symbols")
    return errors


def receive_errors(values: dict[str, int], code_words) -> list[str]:
    errors = []
    length = field(values, "L")
    if length < 8:
        errors.append("code length below 8")
    if code_is_zero(code_words, length):
        errors.append("all-zero code")
    if not 4 <= field(values, "M") <= 16:
        errors.append("start-of-frame length outside 4 to 16")
    else:
        pattern = pattern_symbols(field(values, "POS"), field(values, "NEG"), field(values, "M"))
        errors += pattern_errors(pattern, field(values, "MATCH"))
    if not 1 <= field(values, "ACC") <= 1024:
        errors.append("accumulation count outside 1 to 1,024")
    if field(values, "LOCK") > field(values, "ACC") - 2:
        errors.append("lock count above the accumulation count less 2")
    if field(values, "PEAK") >= 8 * length:
        errors.append("peak tap at or above 8·L")
    if dll_unstable(values):
        errors.append("delay-lock loop shifts outside the stable range")
    chips = nonzero_chips(code_words, length)
    if chips and 1 <= field(values, "ACC") and field(values, "ACC") * chips < CIR_CHIPS_MIN:
        errors.append("fewer than 8 accumulated chips")
    if field(values, "FRACTION") < PEAK_FRACTION_MIN:
        errors.append("peak fraction below 0x30")
    if shift_lag(code_words, length) is not None:
        errors.append("code equal to a cyclic shift of itself or of its negation")
    if sidelobe_lag(values, code_words) is not None:
        errors.append("code sidelobe within 8/256 of the peak fraction in the searchback window")
    if field(values, "K") > MAX_BLOCKS:
        errors.append("more than 64 sequence blocks")
    if field(values, "K") > 0 and length < 16:
        errors.append("sequence with a code shorter than 16")
    if field(values, "K") > 0 and field(values, "K") * length < sts.BLOCK_CHIPS_MIN:
        errors.append(f"sequence of fewer than {sts.BLOCK_CHIPS_MIN} block chips")
    errors += receive_payload_errors(values)
    return errors


PEAK_FRACTION_MIN = 0x30


def dll_unstable(values: dict[str, int]) -> bool:
    proportional = field(values, "DLL_PROP")
    rate = field(values, "DLL_RATE")
    log2_period = 3 + max(field(values, "L") - 1, 0).bit_length()
    if (proportional or rate) and proportional < DLL_PROP_MIN:
        return True
    return bool(rate) and rate < 2 * proportional + log2_period + DLL_RATE_MARGIN


def chip_value(code_words, index: int) -> int:
    return {0b01: 1, 0b11: -1}.get(chip_field(code_words, index), 0)


def autocorrelation(chips: list[int], lag: int) -> int:
    return sum(chips[index] * chips[(index + lag) % len(chips)] for index in range(len(chips)))


def shift_lag(code_words, length: int) -> int | None:
    """First lag k from 1 to floor(L/2) with |R(k)| = R(0), for a code with a nonzero chip."""
    chips = [chip_value(code_words, index) for index in range(length)]
    peak = autocorrelation(chips, 0)
    if peak == 0:
        return None
    for lag in range(1, length // 2 + 1):
        if abs(autocorrelation(chips, lag)) == peak:
            return lag
    return None


def sidelobe_lag(values: dict[str, int], code_words) -> int | None:
    """First chip lag k, up to ceil(W/8) with W the searchback window clamped to 4·L - 1, at which
    256·|R(k)| + 8·R(0) > b·R(0) for the periodic autocorrelation R of the code."""
    length = field(values, "L")
    if length < 8:
        return None
    chips = [chip_value(code_words, index) for index in range(length)]
    peak = autocorrelation(chips, 0)
    fraction = field(values, "FRACTION")
    window = min(field(values, "SEARCHBACK"), 4 * length - 1)
    for lag in range(1, (window + 7) // 8 + 1):
        sidelobe = abs(autocorrelation(chips, lag))
        if 256 * sidelobe + 8 * peak > fraction * peak:
            return lag
    return None


def transmit_errors(values: dict[str, int], code_words, turn: bool) -> list[str]:
    errors = []
    length = field(values, "L")
    if length < 8:
        errors.append("code length below 8")
    if code_is_zero(code_words, length):
        errors.append("all-zero code")
    if not 4 <= field(values, "M") <= 16:
        errors.append("start-of-frame length outside 4 to 16")
    if field(values, "NPRE") < 16:
        errors.append("preamble below 16 symbols")
    if field(values, "K") > MAX_BLOCKS:
        errors.append("more than 64 sequence blocks")
    errors += transmit_payload_errors(values)
    if turn:
        errors += [error for error in receive_errors(values, code_words) if error not in errors]
    return errors


def listen_errors(values: dict[str, int]) -> list[str]:
    errors = []
    period = field(values, "TS")
    step = field(values, "TSTEP")
    width = field(values, "TW")
    if not 20 <= period <= 1000:
        errors.append("Ts outside 20 to 1,000")
    if not 1 <= step <= 20 or step >= period:
        errors.append("tstep outside 1 to 20 or not below Ts")
    if not 4 <= width <= 100:
        errors.append("Tw outside 4 to 100")
    if field(values, "PG") == 0:
        errors.append("PG is 0")
    if field(values, "DE_DELAY") < DE_DELAY_MIN:
        errors.append(f"DE delay below {DE_DELAY_MIN}")
    if period - width - 2 * step < field(values, "DE_DELAY") + field(values, "RESET") + 3:
        errors.append("downward gap too short for DE sample, reset and capture")
    if period + step - width < field(values, "DUMP"):
        errors.append("gap after int_plus too short for the dump pulse")
    return errors


def config_errors(op: int, values: dict[str, int], code_words, turn: bool = False,
                  key_words=None, mark: int = 0) -> list[str]:
    if op == OP_LISTEN:
        return listen_errors(values)
    if op == OP_RECEIVE:
        errors = receive_errors(values, code_words)
    else:
        errors = transmit_errors(values, code_words, turn)
    key_words = key_words if key_words is not None else [0] * (KEY_WORDS + 2 * COUNTER_WORDS)
    return errors + counter_errors(op, values, key_words, mark, turn)


@dataclass
class Outcome:
    kind: str
    command: Command
    errors: tuple[str, ...] = ()


class RegisterFile:
    """Software view of one instance: staging and active copies, STATUS, IRQ_EN and the frame counter.

    The model does not run operations. The test tells it which STATUS bits the design set and
    whether an operation runs or waits, and the model judges commands from that. For RX_BUF it is
    told when a receive fires, which bytes the decoder wrote and whether the payload group committed.
    """

    def __init__(self):
        self.reset()

    def reset(self) -> None:
        self.values = {register.name: register.reset for register in REGISTERS}
        self.windows = {name: [0] * WINDOW_BY_NAME[name].words for name in STORED_WINDOWS}
        self.active: dict | None = None
        self.active_op = 0
        self.frame = 0
        self.busy = False
        self.mark = 0
        self.rx_bytes = bytearray(BUF_BYTES)
        self.payload_open = False

    # access

    def response_error(self, address: int, prot: int = 0) -> bool:
        target, _ = locate(address)
        if target is None:
            return True
        if isinstance(target, Window) and target.name == "KEY" and prot & PPROT_NONSECURE:
            return True
        return False

    def read(self, address: int, prot: int = 0) -> tuple[int | None, bool]:
        """(data, pslverr); data is None where only the design knows the value."""
        if self.response_error(address, prot):
            return 0, True
        target, index = locate(address)
        if isinstance(target, Window):
            if target.name == "RX_BUF":
                return int.from_bytes(self.rx_bytes[4 * index:4 * index + 4], "little"), False
            if target.access == "WO":
                return 0, False
            if target.hardware:
                return None, False
            return self.windows[target.name][index], False
        if target.access == "WO":
            return 0, False
        return self.values[target.name], False

    def capture(self, low_name: str, value: int) -> None:
        """Record the 40-bit value whose low word a read returned, so the high word is captured."""
        self.values[CAPTURES[low_name]] = (value >> 32) & 0xFF

    def write(self, address: int, data: int, strobe: int = 0xF, prot: int = 0,
              hardware_set: int = 0) -> tuple[bool, Command | None]:
        """(pslverr, command written to CMD or None).

        hardware_set holds STATUS bits that the design sets in the same cycle, which win over the clear.
        """
        if self.response_error(address, prot):
            return True, None
        target, index = locate(address)
        lanes = strobe_mask(strobe)
        if isinstance(target, Window):
            if target.name in STORED_WINDOWS:
                words = self.windows[target.name]
                words[index] = (words[index] & ~lanes) | (data & lanes)
            if target.name == "KEY" and index < KEY_WORDS:
                self.mark = 0
            return False, None
        if target.access == "RW":
            keep = self.values[target.name] & ~(lanes & target.mask)
            self.values[target.name] = keep | (data & lanes & target.mask)
        elif target.access == "W1C":
            self.values[target.name] &= ~(data & lanes & target.mask)
            self.values[target.name] |= hardware_set & target.mask
        elif target.access == "WO":
            return False, decode_command(data, strobe)
        return False, None

    # status and interrupt

    def set_status(self, value: int) -> None:
        self.values["STATUS"] = (self.values["STATUS"] | value) & STATUS_MASK

    @property
    def status(self) -> int:
        return self.values["STATUS"]

    @property
    def irq(self) -> bool:
        return bool(self.values["STATUS"] & self.values["IRQ_EN"])

    # shadowing

    def staging(self) -> dict[str, int]:
        values = {register.name: self.values[register.name] for register in REGISTERS if register.shadowed}
        values["START_TIME_LO"] = self.values["START_TIME_LO"]
        values["START_TIME_HI"] = self.values["START_TIME_HI"]
        values["TURN_DELAY"] = self.values["TURN_DELAY"]
        return values

    @property
    def code_words(self) -> list[int]:
        return list(self.windows["CODE"])

    @property
    def start_time(self) -> int:
        return self.values["START_TIME_HI"] << 32 | self.values["START_TIME_LO"]

    def judge(self, command: Command) -> Outcome:
        """Decide a CMD write against the busy flag; an accepted start loads the active copy."""
        if command.is_abort:
            if not self.busy:
                return Outcome("none", command)
            self.end_operation()
            self.set_status(status("ABORTED", "OP_END"))
            return Outcome("aborted", command)
        if not command.is_start:
            return Outcome("none", command)
        if self.busy:
            self.set_status(status("BUSY"))
            return Outcome("busy", command)
        turn = command.turn and command.op == OP_TRANSMIT
        key_words = self.windows["KEY"]
        errors = config_errors(command.op, self.staging(), self.code_words, turn, key_words, self.mark)
        if errors:
            self.set_status(status("CFG_ERR"))
            return Outcome("config", command, tuple(errors))
        if command.op != OP_LISTEN:
            self.mark = mark_after(command.op, self.staging(), key_words, self.mark, turn)
        self.active = {**self.staging(), "CODE": self.code_words}
        self.active_op = command.op
        self.frame = (self.frame + 1) & FRAME_MASK
        self.busy = True
        return Outcome("accepted", command)

    # receive payload and RX_BUF

    def receive_fired(self) -> None:
        """The accepted receive runs. With a payload configured, RX_BUF clears and takes the decoded bytes."""
        self.payload_open = field(self.active or {}, "SYMBOL") != 0
        if self.payload_open:
            self.rx_bytes = bytearray(BUF_BYTES)

    def payload_bytes(self, data: bytes, first: int = 0) -> None:
        """Bytes that the decoder wrote while the receive runs."""
        if self.payload_open:
            self.rx_bytes[first:first + len(data)] = data

    def commit_payload(self, crc_ok: bool, count: int) -> None:
        """The payload group, numbered with the frame of the receive. RX_BUF keeps the bytes."""
        if not self.payload_open:
            return
        self.values["PAY_INFO"] = (self.frame & FRAME_MASK) | 1 << 16 | int(crc_ok) << 17 | (count & 0x7F) << 24
        self.payload_open = False

    def end_operation(self) -> None:
        """Any end of the operation. A receive whose payload group did not commit leaves RX_BUF zero."""
        if self.payload_open:
            self.rx_bytes = bytearray(BUF_BYTES)
        self.payload_open = False
        self.busy = False
