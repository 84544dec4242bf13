"""Model of the transmitter (itc_tx)."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from . import coding, sts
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
BURST_RANGE = (1, 16)
BURST_SPACING_NS = 8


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
class PayConfig:
    """PAY_CFG0 and PAY_CFG1; sym_ns = 0 is a frame without payload."""

    sym_ns: int = 0
    burst: int = 1
    bytes: int = 0
    burst_code: int = 0
    gap_ns: int = 0

    def registers(self) -> tuple[int, int]:
        cfg0 = ((self.sym_ns & 0xFFF) | (self.burst & 0x1F) << 12 | (self.bytes & 0x7F) << 17
                | (self.gap_ns >> 16 & 0xF) << 24)
        cfg1 = (self.burst_code & 0xFFFF) | (self.gap_ns & 0xFFFF) << 16
        return cfg0, cfg1

    @classmethod
    def from_registers(cls, cfg0: int, cfg1: int) -> "PayConfig":
        gap = (cfg0 >> 24 & 0xF) << 16 | (cfg1 >> 16) & 0xFFFF
        return cls((cfg0 & 0xFFF), (cfg0 >> 12) & 0x1F, (cfg0 >> 17) & 0x7F, cfg1 & 0xFFFF, gap)

    @property
    def enabled(self) -> bool:
        return self.sym_ns != 0

    @property
    def symbols(self) -> int:
        return coding.coded_length(self.bytes) if self.enabled else 0

    def burst_chips(self) -> np.ndarray:
        return np.array([-1 if (self.burst_code >> b) & 1 else 1 for b in range(self.burst)], dtype=np.int64)

    def half_ns(self) -> int:
        return self.sym_ns // 2


def buffer_words(data: bytes) -> list[int]:
    """TX_BUF or RX_BUF words: byte n in word n/4, lane n mod 4."""
    words = [0] * 32
    for index, byte in enumerate(bytes(data)):
        words[index // 4] |= byte << (8 * (index % 4))
    return words


def buffer_bytes(words, count: int) -> bytes:
    return bytes((int(words[index // 4]) >> (8 * (index % 4))) & 0xFF for index in range(count))


@dataclass(frozen=True)
class TxConfig:
    code: tuple[int, ...]
    preamble_symbols: int = 16
    pattern: tuple[int, ...] = (1, -1, 1, -1)
    ant_delay: int = 0
    sts: sts.StsConfig = sts.StsConfig()
    key: int = 0
    counter: int = 0
    pay: PayConfig = PayConfig()
    payload: bytes = b""

    @property
    def length(self) -> int:
        return len(self.code)

    @property
    def chips_per_frame(self) -> int:
        """Chips up to the ranging marker."""
        return self.length * (self.preamble_symbols + len(self.pattern))

    @property
    def sequence_chips(self) -> int:
        return self.length * self.sts.blocks

    @property
    def end_ns(self) -> int:
        """E, the end of the frame in ns after the marker."""
        if self.pay.enabled:
            return self.pay.gap_ns + self.pay.symbols * self.pay.sym_ns
        return 8 * self.sequence_chips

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
    """Checks of the transmit start that need no counter; the counter rule is sts.CounterMark's."""
    errors = []
    if not CODE_LENGTH_RANGE[0] <= cfg.length <= CODE_LENGTH_RANGE[1]:
        errors.append(f"code length {cfg.length} outside {CODE_LENGTH_RANGE}")
    if not PREAMBLE_RANGE[0] <= cfg.preamble_symbols <= PREAMBLE_RANGE[1]:
        errors.append(f"preamble length {cfg.preamble_symbols} outside {PREAMBLE_RANGE}")
    if not SFD_LENGTH_RANGE[0] <= len(cfg.pattern) <= SFD_LENGTH_RANGE[1]:
        errors.append(f"pattern length {len(cfg.pattern)} outside {SFD_LENGTH_RANGE}")
    if not any(cfg.code):
        errors.append("all-zero code")
    if cfg.sts.blocks > sts.BLOCKS_MAX:
        errors.append(f"{cfg.sts.blocks} sequence blocks above {sts.BLOCKS_MAX}")
    if cfg.pay.enabled:
        if not BURST_RANGE[0] <= cfg.pay.burst <= BURST_RANGE[1]:
            errors.append(f"burst {cfg.pay.burst} outside {BURST_RANGE}")
        if cfg.pay.sym_ns < 16 * cfg.pay.burst:
            errors.append(f"payload symbol {cfg.pay.sym_ns} ns too short for a burst of {cfg.pay.burst}")
        if cfg.pay.gap_ns < 8 * cfg.sequence_chips:
            errors.append(f"payload gap {cfg.pay.gap_ns} ns inside the sequence")
    return errors


def frame_chips(cfg: TxConfig) -> np.ndarray:
    """Preamble and pattern chips, then the sequence blocks, all on the 8 ns chip grid from chip 0."""
    code = np.asarray(cfg.code, dtype=np.int64)
    symbols = [code] * cfg.preamble_symbols + [code * int(sign) for sign in cfg.pattern]
    symbols += sts.frame_codes(cfg.key, cfg.counter, cfg.sts.blocks, cfg.length)
    return np.concatenate(symbols)


def payload_pulses(pay: PayConfig, data: bytes, marker: int, bits=None) -> tuple[np.ndarray, np.ndarray]:
    """(time, value) of every payload pulse, times unwrapped from the marker.

    Payload symbol n starts gap_ns + n * sym_ns after the marker. The 133 bit picks the half and the
    171 bit the polarity (1 is -1), and the burst starts at the beginning of its half. bits replaces the
    encoder input (data, CRC and tail) for stimulus that no transmitter sends.
    """
    if not pay.enabled:
        return np.zeros(0, dtype=np.int64), np.zeros(0, dtype=np.int64)
    if bits is None:
        bits = coding.payload_bits(bytes(data)[:pay.bytes])
    coded = coding.conv_encode(bits)
    burst = pay.burst_chips()
    symbol = np.arange(coded.shape[0], dtype=np.int64)
    start_ns = pay.gap_ns + pay.sym_ns * symbol + pay.half_ns() * coded[:, 0]
    offsets_ns = BURST_SPACING_NS * np.arange(pay.burst, dtype=np.int64)
    times = int(marker) + UNITS_PER_NS * (start_ns[:, None] + offsets_ns[None, :])
    values = (1 - 2 * coded[:, 1])[:, None] * burst[None, :]
    return times.reshape(-1), values.reshape(-1)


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
    payload_times: np.ndarray = field(default_factory=lambda: np.zeros(0, dtype=np.int64), repr=False)
    payload_values: np.ndarray = field(default_factory=lambda: np.zeros(0, dtype=np.int64), repr=False)
    end_ns: int = 0

    @property
    def end_time(self) -> int:
        return time_add(self.marker_time, UNITS_PER_NS * self.end_ns)

    def pulses(self) -> tuple[np.ndarray, np.ndarray]:
        """(time, value) of every pulse, times unwrapped from chip 0."""
        indices = np.flatnonzero(self.chips)
        times = self.chip0 + CHIP_UNITS * indices
        return (np.concatenate([times.astype(np.int64), self.payload_times]),
                np.concatenate([self.chips[indices], self.payload_values]))

    @property
    def last_pulse(self) -> int:
        times, _ = self.pulses()
        return int(times[-1])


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
        marker = time_add(chip0, CHIP_UNITS * cfg.chips_per_frame)
        payload_times, payload_values = payload_pulses(cfg.pay, cfg.payload, chip0 + CHIP_UNITS * cfg.chips_per_frame)
        return TxFrame(
            chip0=chip0,
            chips=chips,
            first_pulse=time_add(chip0, CHIP_UNITS * cfg.first_chip),
            marker_time=marker,
            timestamp=time_add(marker, cfg.ant_delay),
            fine_delay=(chip0 - grid_time) % UNITS_PER_NS,
            payload_times=payload_times,
            payload_values=payload_values,
            end_ns=cfg.end_ns,
        )

    def send(self, frame: TxFrame) -> None:
        self.frame = frame
        self.fine_delay = frame.fine_delay
        self.status_timestamp = frame.timestamp
        self.status_marker = frame.marker_time

    @staticmethod
    def output_cycles(decision: FireDecision, cfg: TxConfig) -> dict[str, int]:
        """Cycles from c_s of rf_tx_on, chip 0, the marker slot, the end slot and done."""
        marker_position = decision.slot + 8 * cfg.chips_per_frame
        end_position = marker_position + cfg.end_ns
        output = decision.output_cycle
        end_cycle = output + end_position // LANES
        return {
            "rf_on": decision.cycle + 1,
            "chip0": output,
            "marker": output + marker_position // LANES,
            "end": end_cycle,
            "rf_off": end_cycle + 1,
            "done": end_cycle + 1,
        }
