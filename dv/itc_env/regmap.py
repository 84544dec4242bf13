from __future__ import annotations

from dataclasses import dataclass, field

from model.regs import STATUS_BITS


@dataclass(frozen=True)
class Field:
    msb: int
    lsb: int
    signed: bool = False

    @property
    def width(self) -> int:
        return self.msb - self.lsb + 1

    @property
    def mask(self) -> int:
        return ((1 << self.width) - 1) << self.lsb

    def get(self, word: int) -> int:
        value = (word >> self.lsb) & ((1 << self.width) - 1)
        if self.signed and value >> (self.width - 1):
            value -= 1 << self.width
        return value

    def put(self, word: int, value: int) -> int:
        limit = 1 << self.width
        if self.signed:
            if not -(limit >> 1) <= value < (limit >> 1):
                raise ValueError(f"{value} does not fit a signed {self.width}-bit field")
        elif not 0 <= value < limit:
            raise ValueError(f"{value} does not fit a {self.width}-bit field")
        return (word & ~self.mask) | ((value & (limit - 1)) << self.lsb)


@dataclass(frozen=True)
class Register:
    name: str
    address: int
    access: str
    fields: dict[str, Field] = field(default_factory=dict)
    reset: int | None = None


def _f(msb: int, lsb: int | None = None, signed: bool = False) -> Field:
    return Field(msb, msb if lsb is None else lsb, signed)


_WORD = {"VALUE": _f(31, 0)}
_TIME_HIGH = {"VALUE": _f(7, 0)}
_GROUP_INFO = {"FRAME": _f(15, 0), "VALID": _f(16)}

_TABLE = [
    # control
    Register("ID", 0x0000, "RO", reset=0x49544301),
    Register("CMD", 0x0004, "WO", {"OP": _f(2, 0), "WHEN": _f(5, 4), "TURN": _f(8)}),
    Register("STATUS", 0x0008, "W1C"),
    Register("IRQ_EN", 0x000C, "RW"),
    Register("STATE", 0x0010, "RO", {"OPERATION": _f(2, 0), "WAITING": _f(3), "RX_PHASE": _f(7, 4),
                                     "FRAME": _f(31, 16)}),
    Register("START_TIME_LO", 0x0014, "RW", _WORD),
    Register("START_TIME_HI", 0x0018, "RW", _TIME_HIGH),
    Register("TURN_DELAY", 0x001C, "RW", _WORD),
    Register("TB_LO", 0x0020, "RO", _WORD),
    Register("TB_HI", 0x0024, "RO", _TIME_HIGH),
    # configuration
    Register("CODE_CFG", 0x0100, "RW", {"L": _f(6, 0), "PREAMBLE": _f(19, 8), "M": _f(28, 24)}),
    Register("SFD_PATTERN", 0x0104, "RW", {"PLUS": _f(15, 0), "MINUS": _f(31, 16)}),
    Register("SFD_MATCH", 0x0108, "RW", {"MINIMUM": _f(4, 0)}),
    Register("RX_ACC", 0x010C, "RW", {"SYMBOLS": _f(10, 0), "LOCK_SYMBOLS": _f(26, 16)}),
    Register("RX_PEAK", 0x0110, "RW", {"TAP": _f(9, 0)}),
    Register("ACQ_CFG0", 0x0114, "RW", {"KAPPA": _f(7, 0), "SHIFT": _f(11, 8), "LAMBDA": _f(23, 16)}),
    Register("ACQ_CFG1", 0x0118, "RW", {"WARMUP": _f(7, 0), "DWELL": _f(11, 8), "LISTEN_HALF_WIDTH": _f(25, 16),
                                        "LISTEN_WINDOW": _f(31)}),
    Register("FPD_CFG0", 0x011C, "RW", {"NOISE_MULTIPLIER": _f(7, 0), "PEAK_FRACTION": _f(15, 8),
                                        "NOISE_BLOCK_LOG2": _f(19, 16), "CHANNEL_WINDOW": _f(29, 24)}),
    Register("FPD_CFG1", 0x0120, "RW", {"SEARCHBACK": _f(9, 0)}),
    Register("AGC_CFG", 0x0124, "RW", {"ENABLE": _f(0), "INITIAL_GAIN": _f(12, 8), "WINDOW_LOG2": _f(19, 16),
                                       "DC_SHIFT": _f(27, 24)}),
    Register("AGC_POWER", 0x0128, "RW", {"HIGH": _f(15, 0), "LOW": _f(31, 16)}),
    Register("NCO_FREQ", 0x012C, "RW", {"VALUE": _f(31, 0, signed=True)}),
    Register("RX_PRE_TIMEOUT", 0x0130, "RW", {"CYCLES": _f(23, 0)}),
    Register("RX_SFD_TIMEOUT", 0x0134, "RW", {"CYCLES": _f(23, 0)}),
    Register("RX_FRAME_TIMEOUT", 0x0138, "RW", {"CYCLES": _f(23, 0)}),
    Register("TX_ANT_DELAY", 0x013C, "RW", {"DELAY": _f(15, 0)}),
    Register("STS_CFG", 0x0140, "RW", {"BLOCKS": _f(6, 0), "TOLERANCE": _f(15, 8), "FLOOR": _f(31, 16)}),
    Register("PAY_CFG0", 0x0144, "RW", {"SYMBOL_NS": _f(11, 0), "BURST": _f(16, 12), "BYTES": _f(23, 17),
                                        "GAP_HIGH": _f(27, 24)}),
    Register("PAY_CFG1", 0x0148, "RW", {"BURST_CODE": _f(15, 0), "GAP_LOW": _f(31, 16)}),
    Register("LED_CFG0", 0x0150, "RW", {"TS": _f(9, 0), "TSTEP": _f(14, 10), "TW": _f(22, 16), "PG": _f(29, 24)}),
    Register("LED_CFG1", 0x0154, "RW", {"DE_DELAY": _f(7, 0), "DUMP": _f(12, 8), "RESET": _f(20, 16),
                                        "HANDOFF": _f(31)}),
    Register("LED_CFG2", 0x0158, "RW", {"SEARCHBACK": _f(9, 0)}),
    Register("TRK_CFG0", 0x0160, "RW", {"DLL_PROPORTIONAL": _f(4, 0), "DLL_RATE": _f(12, 8),
                                        "CARRIER": _f(20, 16)}),
    Register("TRK_CFG1", 0x0164, "RW", {"RATE_RATIO": _f(31, 0)}),
    # results
    Register("RX_INFO", 0x0200, "RO", {**_GROUP_INFO, "TS_INVALID": _f(17)}),
    Register("RX_TS_LO", 0x0204, "RO", _WORD),
    Register("RX_TS_HI", 0x0208, "RO", _TIME_HIGH),
    Register("FP_INDEX", 0x020C, "RO", {"OFFSET": _f(10, 0, signed=True), "FRACTION": _f(22, 16, signed=True)}),
    Register("FP_TAP", 0x0210, "RO", {"TAP": _f(9, 0), "PEAK_TAP": _f(25, 16)}),
    *[
        Register(f"FP_VALUE{index}", 0x0214 + 4 * index, "RO", {"VALUE": _f(31, 0, signed=True)})
        for index in range(6)
    ],
    Register("PEAK_MAG", 0x022C, "RO", {"VALUE": _f(24, 0)}),
    Register("NOISE", 0x0230, "RO", {"VALUE": _f(24, 0)}),
    Register("THRESHOLD", 0x0234, "RO", {"VALUE": _f(24, 0)}),
    Register("CLOCK_OFFSET", 0x0238, "RO", {"VALUE": _f(31, 0, signed=True)}),
    Register("NCO_PHASE", 0x023C, "RO", _WORD),
    Register("NCO_FREQ_RX", 0x0240, "RO", {"VALUE": _f(31, 0, signed=True)}),
    Register("RX_DIAG", 0x0244, "RO", {"GAIN": _f(4, 0), "SATURATED": _f(31, 16)}),
    Register("RX_ACC_COUNT", 0x0248, "RO", {"SYMBOLS": _f(10, 0)}),
    Register("STS_INFO", 0x0250, "RO", {**_GROUP_INFO, "CONSISTENT": _f(17)}),
    Register("STS_FP", 0x0254, "RO", {"OFFSET": _f(10, 0, signed=True)}),
    Register("STS_PEAK", 0x0258, "RO", {"VALUE": _f(24, 0)}),
    Register("STS_NOISE", 0x025C, "RO", {"VALUE": _f(24, 0)}),
    Register("PAY_INFO", 0x0260, "RO", {**_GROUP_INFO, "CRC_GOOD": _f(17), "BYTES": _f(30, 24)}),
    Register("TX_INFO", 0x0270, "RO", _GROUP_INFO),
    Register("TX_TS_LO", 0x0274, "RO", _WORD),
    Register("TX_TS_HI", 0x0278, "RO", _TIME_HIGH),
    Register("LED_INFO", 0x0280, "RO", _GROUP_INFO),
    Register("LED_RESULT", 0x0284, "RO", {"FOUND": _f(9, 0), "MAXIMUM_INDEX": _f(25, 16), "MAXIMUM": _f(31, 26)}),
    Register("LED_START_LO", 0x0288, "RO", _WORD),
    Register("LED_START_HI", 0x028C, "RO", _TIME_HIGH),
    Register("NCO_TIME_LO", 0x0290, "RO", _WORD),
    Register("NCO_TIME_HI", 0x0294, "RO", _TIME_HIGH),
]

REGISTERS: dict[str, Register] = {register.name: register for register in _TABLE}


ERROR_MASK = sum(1 << bit for bit in STATUS_BITS.values() if bit >= 16)

OPERATIONS = {"RECEIVE": 1, "TRANSMIT": 2, "LISTEN": 3, "ABORT": 4}
START_WHEN = {"NOW": 0, "AT_TIME": 1, "AT_SYNC": 2}
RX_PHASES = {"IDLE": 0, "SEARCH": 1, "SEED": 2, "ACCUMULATE": 3, "FIRST_PATH": 4, "START_OF_FRAME": 5, "DONE": 6}

# windows: (first byte address, last byte address)
WINDOWS = {
    "CODE": (0x0400, 0x041C),
    "KEY": (0x0500, 0x052C),
    "TX_BUF": (0x0800, 0x087C),
    "RX_BUF": (0x0900, 0x097C),
    "ADE": (0x1000, 0x1FFC),
    "CIR0": (0x4000, 0x5FFC),
    "CIR1": (0x6000, 0x7FFC),
}

CHIP_CODES = {0: 0b00, 1: 0b01, -1: 0b11}


def status_mask(*names: str) -> int:
    return sum(1 << STATUS_BITS[name] for name in names)


def field_value(register: Register, word: int = 0, **fields: int) -> int:
    for name, value in fields.items():
        word = register.fields[name].put(word, value)
    return word


def decode(register: Register, word: int) -> dict[str, int]:
    return {name: item.get(word) for name, item in register.fields.items()}


def code_words(chips) -> list[int]:
    """Pack a ternary code into CODE window words, 16 chips per word."""
    chips = [int(chip) for chip in chips]
    words = [0] * ((len(chips) + 15) // 16)
    for index, chip in enumerate(chips):
        words[index // 16] |= CHIP_CODES[chip] << (2 * (index % 16))
    return words


def is_mapped(address: int) -> bool:
    if any(register.address == address for register in _TABLE):
        return True
    return any(first <= address <= last for first, last in WINDOWS.values())
