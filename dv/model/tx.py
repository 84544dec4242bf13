"""Model of the transmitter (itc_tx)."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from .timebase import LANES, TB_STEP, UNITS_PER_NS, signed_time, time_add

CHIP_UNITS = 512
LEAD_CYCLES = 16
LEAD = LEAD_CYCLES * TB_STEP
FIRST_LOOK_CYCLES = 3
FIRE_TO_CHIP_CYCLES = LEAD_CYCLES - 2
RF_AHEAD_CYCLES = LEAD_CYCLES - 3
CODE_LENGTH_RANGE = (8, 127)
PREAMBLE_RANGE = (16, 4095)
SFD_LENGTH_RANGE = (4, 16)
CHIP_FIELD = {0: 0b00, 1: 0b01, -1: 0b11}


def ternary(positive: int, negative: int) -> int:
    if positive and not negative:
        return 1
    if negative and not positive:
        return -1
    return 0


def decode_code_words(words, length: int) -> list[int]:
    """Chips of the CODE window: 00 zero, 01 plus one, 11 minus one, 10 zero."""
    chips = []
    for index in range(length):
        value = (words[index // 16] >> (2 * (index % 16))) & 0b11
        chips.append({0b00: 0, 0b01: 1, 0b11: -1, 0b10: 0}[value])
    return chips


def encode_code_words(chips, raw_fields: dict[int, int] | None = None) -> list[int]:
    """CODE window words for a chip list; raw_fields forces the 2-bit field of some chips."""
    words = [0] * 8
    for index, chip in enumerate(chips):
        value = CHIP_FIELD[int(chip)]
        if raw_fields and index in raw_fields:
            value = raw_fields[index]
        words[index // 16] |= value << (2 * (index % 16))
    return words


@dataclass(frozen=True)
class TxConfig:
    code: tuple[int, ...]
    preamble_symbols: int = 16
    pattern: tuple[int, ...] = (1, -1, 1, -1)
    ant_delay: int = 0

    @property
    def length(self) -> int:
        return len(self.code)

    @property
    def chips_per_frame(self) -> int:
        return self.length * (self.preamble_symbols + len(self.pattern))

    @property
    def first_chip(self) -> int:
        return first_nonzero(self.code)

    # register images

    def code_cfg(self) -> int:
        return (self.length & 0x7F) | (self.preamble_symbols & 0xFFF) << 8 | (len(self.pattern) & 0x1F) << 24

    def sfd_pattern(self) -> int:
        plus = sum(1 << m for m, value in enumerate(self.pattern) if value > 0)
        minus = sum(1 << m for m, value in enumerate(self.pattern) if value < 0)
        return plus | minus << 16

    def code_words(self) -> list[int]:
        return encode_code_words(self.code)

    @classmethod
    def from_registers(cls, code_cfg: int, sfd_pattern: int, code_words, ant_delay: int) -> "TxConfig":
        length = code_cfg & 0x7F
        pattern_length = (code_cfg >> 24) & 0x1F
        pattern = tuple(ternary((sfd_pattern >> m) & 1, (sfd_pattern >> (16 + m)) & 1)
                        for m in range(pattern_length))
        return cls(
            code=tuple(decode_code_words(code_words, length)),
            preamble_symbols=(code_cfg >> 8) & 0xFFF,
            pattern=pattern,
            ant_delay=ant_delay & 0xFFFF,
        )


def first_nonzero(code) -> int:
    for index, chip in enumerate(code):
        if chip:
            return index
    return 0


def config_errors(cfg: TxConfig) -> list[str]:
    errors = []
    if not CODE_LENGTH_RANGE[0] <= cfg.length <= CODE_LENGTH_RANGE[1]:
        errors.append(f"code length {cfg.length} outside {CODE_LENGTH_RANGE}")
    if not PREAMBLE_RANGE[0] <= cfg.preamble_symbols <= PREAMBLE_RANGE[1]:
        errors.append(f"preamble length {cfg.preamble_symbols} outside {PREAMBLE_RANGE}")
    if not SFD_LENGTH_RANGE[0] <= len(cfg.pattern) <= SFD_LENGTH_RANGE[1]:
        errors.append(f"pattern length {len(cfg.pattern)} outside {SFD_LENGTH_RANGE}")
    if not any(cfg.code):
        errors.append("all-zero code")
    return errors


def frame_chips(cfg: TxConfig) -> np.ndarray:
    code = np.asarray(cfg.code, dtype=np.int64)
    symbols = [code] * cfg.preamble_symbols + [code * int(sign) for sign in cfg.pattern]
    return np.concatenate(symbols)


def chip0_time(first_pulse_time: int, cfg: TxConfig) -> int:
    return time_add(first_pulse_time, -CHIP_UNITS * cfg.first_chip)


def is_late(chip0: int, now: int) -> bool:
    """A target inside the lead or in the past, on a timebase that runs without steps."""
    return signed_time(chip0 - now) < LEAD


@dataclass(frozen=True)
class FireDecision:
    """Outcome of the per-cycle comparison, cycles counted from c_s."""

    late: bool
    cycle: int
    remainder: int = 0

    @property
    def slot(self) -> int:
        return self.remainder // UNITS_PER_NS

    @property
    def fine_delay(self) -> int:
        return self.remainder % UNITS_PER_NS

    @property
    def output_cycle(self) -> int:
        return self.cycle + FIRE_TO_CHIP_CYCLES


def decide(chip0: int, tb_at_cycle, limit_cycles: int = 1 << 24) -> FireDecision:
    """Run the comparison of S with the timebase from d = c_s + 3.

    tb_at_cycle(c) is tb_time at the port c cycles after c_s. The time left,
    S - tb(d - 2), is read as a signed 40-bit value before the lead is taken
    off, so a target 2^39 units or more ahead reads as past and is late.
    """
    for cycle in range(FIRST_LOOK_CYCLES, FIRST_LOOK_CYCLES + limit_cycles):
        remainder = signed_time(chip0 - tb_at_cycle(cycle - 2)) - LEAD
        if remainder < 0:
            return FireDecision(True, cycle)
        if remainder < TB_STEP:
            return FireDecision(False, cycle, remainder)
    raise RuntimeError("no decision within the cycle limit")


def immediate_chip0(tb_at_start: int) -> int:
    return time_add(tb_at_start, TB_STEP + LEAD)


@dataclass
class TxFrame:
    chip0: int
    chips: np.ndarray = field(repr=False)
    first_pulse: int
    marker_time: int
    timestamp: int
    fine_delay: int

    def pulses(self) -> tuple[np.ndarray, np.ndarray]:
        """(time, value) of every nonzero chip, times unwrapped from chip 0."""
        indices = np.flatnonzero(self.chips)
        times = self.chip0 + CHIP_UNITS * indices
        return times.astype(np.int64), self.chips[indices]


class ItcTx:
    """itc_tx at its boundary: active configuration and command in, slots and status out."""

    def __init__(self):
        self.reset()

    def reset(self) -> None:
        self.fine_delay = 0
        self.status_timestamp = 0
        self.status_marker = 0
        self.frame: TxFrame | None = None

    def frame_at(self, cfg: TxConfig, chip0: int, grid_time: int) -> TxFrame:
        """The frame with chip 0 at chip0; grid_time is any tb_time of the running timebase."""
        chips = frame_chips(cfg)
        marker = time_add(chip0, CHIP_UNITS * chips.size)
        return TxFrame(
            chip0=chip0,
            chips=chips,
            first_pulse=time_add(chip0, CHIP_UNITS * cfg.first_chip),
            marker_time=marker,
            timestamp=time_add(marker, cfg.ant_delay),
            fine_delay=(chip0 - grid_time) % UNITS_PER_NS,
        )

    def send(self, frame: TxFrame) -> None:
        self.frame = frame
        self.fine_delay = frame.fine_delay
        self.status_timestamp = frame.timestamp
        self.status_marker = frame.marker_time

    @staticmethod
    def output_cycles(decision: FireDecision, cfg: TxConfig) -> dict[str, int]:
        """Cycles from c_s of rf_tx_on, chip 0, the marker slot and done."""
        marker_position = decision.slot + 8 * cfg.chips_per_frame
        output = decision.output_cycle
        marker_cycle = output + marker_position // LANES
        return {
            "rf_on": decision.cycle + 1,
            "chip0": output,
            "marker": marker_cycle,
            "rf_off": marker_cycle + 1,
            "done": marker_cycle + 1,
        }
