"""Model of the listen sequencer (itc_led)."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from .timebase import LANES, TB_STEP, UNITS_PER_NS, signed_time, time_add

TS_RANGE = (20, 1000)
TSTEP_RANGE = (1, 20)
TW_RANGE = (4, 100)
PG_RANGE = (1, 63)
# the slowest comparator model of the DE table needs 5 ns in every lane
DE_DELAY_MIN = 5
ADE_BITS = 6
ADE_WORD_COUNTS = 8
ADE_WORDS = 128
START_LEAD_CYCLES = 8
SYNC_CYCLES = 2
READ_LATENCY = 3
SEARCH_CYCLES = 10
CAPTURE_NS = 3
LATE_CYCLES = 3


@dataclass(frozen=True)
class LedConfig:
    ts_ns: int
    tstep_ns: int
    tw_ns: int
    pg: int
    de_delay_ns: int = DE_DELAY_MIN
    dump_ns: int = 2
    reset_ns: int = 2
    sb_window: int = 0
    handoff: bool = False

    @property
    def positions(self) -> int:
        return -(-self.ts_ns // self.tstep_ns)

    @property
    def pairs(self) -> int:
        return self.pg * self.positions

    @property
    def sweep_ns(self) -> int:
        return 2 * self.pg * self.positions * self.ts_ns

    # register images

    def cfg0(self) -> int:
        return ((self.ts_ns & 0x3FF) | (self.tstep_ns & 0x1F) << 10 | (self.tw_ns & 0x7F) << 16
                | (self.pg & 0x3F) << 24)

    def cfg1(self) -> int:
        return ((self.de_delay_ns & 0xFF) | (self.dump_ns & 0x1F) << 8 | (self.reset_ns & 0x1F) << 16
                | int(self.handoff) << 31)

    def cfg2(self) -> int:
        return self.sb_window & 0x3FF

    @classmethod
    def from_registers(cls, cfg0: int, cfg1: int, cfg2: int) -> "LedConfig":
        return cls(
            ts_ns=cfg0 & 0x3FF,
            tstep_ns=(cfg0 >> 10) & 0x1F,
            tw_ns=(cfg0 >> 16) & 0x7F,
            pg=(cfg0 >> 24) & 0x3F,
            de_delay_ns=cfg1 & 0xFF,
            dump_ns=(cfg1 >> 8) & 0x1F,
            reset_ns=(cfg1 >> 16) & 0x1F,
            sb_window=cfg2 & 0x3FF,
            handoff=bool((cfg1 >> 31) & 1),
        )


def config_errors(cfg: LedConfig) -> list[str]:
    """Reasons the control unit refuses a listen start; empty when accepted."""
    errors = []
    for name, value, (low, high) in (("Ts", cfg.ts_ns, TS_RANGE), ("tstep", cfg.tstep_ns, TSTEP_RANGE),
                                     ("Tw", cfg.tw_ns, TW_RANGE), ("PG", cfg.pg, PG_RANGE)):
        if not low <= value <= high:
            errors.append(f"{name} {value} outside {low} to {high}")
    if cfg.tstep_ns >= cfg.ts_ns:
        errors.append("tstep not below Ts")
    if cfg.de_delay_ns < DE_DELAY_MIN:
        errors.append(f"DE delay {cfg.de_delay_ns} below {DE_DELAY_MIN}")
    if cfg.ts_ns - cfg.tw_ns - 2 * cfg.tstep_ns < cfg.de_delay_ns + cfg.reset_ns + CAPTURE_NS:
        errors.append("downward gap cannot hold the DE delay, the capture and the reset")
    if cfg.ts_ns + cfg.tstep_ns - cfg.tw_ns < cfg.dump_ns:
        errors.append("int_plus to int_minus gap cannot hold the dump")
    return errors


def position_of_pair(pair: int, positions: int, pg: int) -> int:
    pass_index, rank = divmod(pair, positions)
    return positions - 1 - rank if (pg - 1 - pass_index) % 2 == 0 else rank


@dataclass(frozen=True)
class PairEdges:
    pair: int
    position: int
    int_plus: int
    dump: int
    int_minus: int
    sample: int
    reset: int


def pair_edges(cfg: LedConfig, pair: int, start_lane: int) -> PairEdges:
    """Edge nanoseconds of one pair, counted from the sweep start."""
    position = position_of_pair(pair, cfg.positions, cfg.pg)
    plus = 2 * pair * cfg.ts_ns + position * cfg.tstep_ns
    minus = plus + cfg.ts_ns + cfg.tstep_ns
    sample = minus + cfg.tw_ns + cfg.de_delay_ns
    reset = sample + LANES - (sample + start_lane) % LANES
    return PairEdges(pair, position, plus, plus + cfg.tw_ns, minus, sample, reset)


def schedule(cfg: LedConfig, start_lane: int) -> list[PairEdges]:
    return [pair_edges(cfg, pair, start_lane) for pair in range(cfg.pairs)]


def strobe_intervals(cfg: LedConfig, start_lane: int) -> dict[str, list[tuple[int, int]]]:
    """Half-open [from, to) nanosecond intervals of every strobe; empty pulses left out."""
    intervals = {"int_plus": [], "int_minus": [], "dump": [], "reset": []}
    for edges in schedule(cfg, start_lane):
        intervals["int_plus"].append((edges.int_plus, edges.int_plus + cfg.tw_ns))
        intervals["int_minus"].append((edges.int_minus, edges.int_minus + cfg.tw_ns))
        if cfg.dump_ns:
            intervals["dump"].append((edges.dump, edges.dump + cfg.dump_ns))
        if cfg.reset_ns:
            intervals["reset"].append((edges.reset, edges.reset + cfg.reset_ns))
    return intervals


def listen_on_cycles(cfg: LedConfig, start_lane: int) -> tuple[int, int]:
    """First and last output cycle of rf_listen_on, counted from the cycle that holds T0."""
    last = schedule(cfg, start_lane)[-1]
    last_ns = last.reset + max(cfg.reset_ns, 1) - 1
    return 0, (last_ns + start_lane) // LANES


def capture_cycle(sample_ns: int, start_lane: int) -> int:
    """Output cycle, from the cycle holding T0, whose closing edge captures the DE bit."""
    return (sample_ns + start_lane) // LANES


def result_cycle(cfg: LedConfig, max_index: int, start_lane: int) -> int:
    """Output cycle, from the cycle holding T0, with the result valid.

    The result waits for the first cycle that begins at or after T0 + 2 PG N Ts, and
    for the search, which ends 10 + m // 8 cycles after the last DE capture.
    """
    last = pair_edges(cfg, cfg.pairs - 1, start_lane)
    searched = capture_cycle(last.sample, start_lane) + SEARCH_CYCLES + max_index // ADE_WORD_COUNTS
    swept = -(-(cfg.sweep_ns + start_lane) // LANES)
    return max(swept, searched)


def result_cancelled(abort_cycle: int, result_cycle: int) -> bool:
    """Whether an abort reaching the unit in abort_cycle leaves no result of the sweep.

    An abort before the report cycle suppresses the report, and one in the report cycle
    cancels it. The control unit sends the abort one cycle after it sees the end.
    """
    return abort_cycle <= result_cycle


def first_readable_request(result_cycle: int) -> int:
    """First cycle in which an ADE read request returns the counts of a result that stands."""
    return result_cycle + 1


def expected_masks(cfg: LedConfig, start_time: int, start_lane: int) -> dict[int, dict[str, int]]:
    """Non-zero strobe masks keyed by the tb_time of their output cycle."""
    cycle_zero = time_add(start_time, -UNITS_PER_NS * start_lane)
    masks: dict[int, dict[str, int]] = {}
    for name, spans in strobe_intervals(cfg, start_lane).items():
        for first, last in spans:
            for ns in range(first, last):
                cycle, lane = divmod(ns + start_lane, LANES)
                time = time_add(cycle_zero, TB_STEP * cycle)
                entry = masks.setdefault(time, {"int_plus": 0, "int_minus": 0, "dump": 0, "reset": 0})
                entry[name] |= 1 << lane
    return masks


def edges_from_masks(times, masks, start_time: int) -> list[tuple[int, int]]:
    """Rising and falling nanoseconds (from start_time) of one strobe seen as per-cycle masks.

    Each entry is (rise, fall) with the pulse high in rise to fall - 1. Recorded cycles
    that carry no bit of this strobe are simply absent; gaps between cycles count as low.
    """
    high = []
    for time, mask in zip(times, masks):
        offset = signed_time(int(time) - start_time)
        if offset % UNITS_PER_NS:
            raise ValueError("strobe cycle off the nanosecond grid of the sweep start")
        base = offset // UNITS_PER_NS
        for lane in range(LANES):
            if (int(mask) >> lane) & 1:
                high.append(base + lane)
    high.sort()
    pulses = []
    for ns in high:
        if pulses and pulses[-1][1] == ns:
            pulses[-1][1] = ns + 1
        else:
            pulses.append([ns, ns + 1])
    return [(first, last) for first, last in pulses]


@dataclass(frozen=True)
class StartTiming:
    """Sweep start T0 and its lane, from the start decision of itc_led.

    A late start runs no sweep. start_cycle is then the judging cycle e, and the late
    pulse comes LATE_CYCLES after it.
    """

    start_time: int
    start_lane: int
    start_cycle: int
    late: bool = False


def immediate_start(unit_tb: int) -> StartTiming:
    """unit_tb is ctl_unit_tb in the start cycle (tb_time of the cycle before)."""
    return StartTiming(time_add(unit_tb, START_LEAD_CYCLES * TB_STEP), 0, 0)


def timed_start(unit_tb_by_cycle, time_at: int) -> StartTiming:
    """Start at a time; unit_tb_by_cycle(c) gives ctl_unit_tb c cycles after the start cycle."""
    cycle = 0
    while True:
        base = time_add(unit_tb_by_cycle(cycle), START_LEAD_CYCLES * TB_STEP)
        ahead = signed_time(time_at - base)
        if ahead <= 2 * UNITS_PER_NS:
            break
        cycle += 1

    if ahead <= -UNITS_PER_NS:
        return StartTiming(base, 0, cycle, late=True)
    lane = max(0, -(-ahead // UNITS_PER_NS))
    return StartTiming(time_add(base, UNITS_PER_NS * lane), lane, cycle)


def nominal_timed_start(start_command_tb: int, time_at: int) -> StartTiming:
    """timed_start on a timebase that advances by 192 every cycle."""
    return timed_start(lambda cycle: time_add(start_command_tb, TB_STEP * cycle), time_at)


def accumulate(cfg: LedConfig, bits) -> np.ndarray:
    """ADE counts of eq. 10 from the DE bits of the pairs in time order."""
    bits = np.asarray(bits, dtype=np.int64)
    if bits.shape != (cfg.pairs,):
        raise ValueError(f"a sweep needs {cfg.pairs} DE bits, got {bits.shape}")
    order = np.array([position_of_pair(pair, cfg.positions, cfg.pg) for pair in range(cfg.pairs)])
    return np.bincount(order, weights=bits, minlength=cfg.positions).astype(np.int64)


def maximum(ade) -> tuple[int, int]:
    """(M, m): the largest count and its lowest index."""
    ade = np.asarray(ade)
    index = int(np.argmax(ade))
    return int(ade[index]), index


def searchback(ade, max_index: int, window: int) -> int:
    """Lowest index of the cluster of positions at or above max - 1 that ends at max_index."""
    ade = np.asarray(ade)
    threshold = int(ade[max_index]) - 1
    found = max_index
    while True:
        earlier = [index for index in range(max(0, found - window), found) if ade[index] >= threshold]
        if not earlier:
            return found
        found = earlier[0]


def searchback_streaming(ade, max_index: int, window: int) -> int:
    """The same search as one forward pass over 0 to max_index, as the unit runs it."""
    ade = np.asarray(ade)
    threshold = int(ade[max_index]) - 1
    found = 0
    below_run = window
    for index in range(max_index + 1):
        if ade[index] >= threshold:
            if below_run >= window:
                found = index
            below_run = 0
        else:
            below_run += 1
    return found


def ade_memory_words(cfg: LedConfig, ade) -> list[int]:
    words = [0] * (-(-cfg.positions // ADE_WORD_COUNTS))
    for index, count in enumerate(ade):
        words[index // ADE_WORD_COUNTS] |= int(count) << (ADE_BITS * (index % ADE_WORD_COUNTS))
    return words


@dataclass
class LedResult:
    found_index: int
    max_index: int
    max_value: int
    sweep_start: int
    phase_time: int
    period_ns: int
    ade: np.ndarray = field(repr=False)


class ItcLed:
    """itc_led at its boundary: active configuration and DE bits in, strobes and result out."""

    def __init__(self):
        self.reset()

    def reset(self) -> None:
        self.busy = False
        self.ade_valid = False
        self.ade = np.zeros(0, dtype=np.int64)
        self.positions = 0
        self.phase_valid = False
        self.phase = None
        self.stepped = False
        self.result: LedResult | None = None

    def start(self) -> None:
        """A listen start, which withdraws the hand-off of the last result."""
        self.busy = True
        self.stepped = False
        self.phase_valid = False
        self.phase = None

    def step(self) -> None:
        """A timebase step, with or without tb_sync.

        The hand-off falls, and a sweep that sees the step from its start cycle to its
        report cycle hands nothing off. Call it after start() for a step in the start cycle.
        """
        self.phase_valid = False
        self.phase = None
        if self.busy:
            self.stepped = True

    def late(self) -> None:
        """A late timed start runs no sweep. The result and counts stay, and the hand-off stays withdrawn."""
        self.busy = False

    def abort(self, fired: bool = True) -> None:
        """An abort before the report cycle.

        Only a sweep that has fired leaves the memory part-written. An abort while a timed
        start still waits leaves the counts of the previous sweep readable.
        """
        self.busy = False
        if fired:
            self.ade_valid = False

    def cancel(self) -> None:
        """An abort in the cycle of the result report: the counts and the hand-off never become valid."""
        self.busy = False
        self.ade_valid = False
        self.phase_valid = False
        self.phase = None

    def sweep(self, cfg: LedConfig, timing: StartTiming, bits) -> LedResult:
        ade = accumulate(cfg, bits)
        value, index = maximum(ade)
        found = searchback(ade, index, cfg.sb_window)
        result = LedResult(
            found_index=found,
            max_index=index,
            max_value=value,
            sweep_start=timing.start_time,
            phase_time=time_add(timing.start_time, UNITS_PER_NS * found * cfg.tstep_ns),
            period_ns=cfg.ts_ns,
            ade=ade,
        )
        self.ade = ade
        self.positions = cfg.positions
        self.busy = False
        self.ade_valid = True
        self.phase_valid = cfg.handoff and not self.stepped
        self.phase = (result.phase_time, result.period_ns) if self.phase_valid else None
        self.result = result
        return result

    def read(self, index: int) -> tuple[int, bool]:
        """(data, err) of the ADE window for one position."""
        if self.busy or not self.ade_valid:
            return 0, True
        if index >= self.positions:
            return 0, False
        return int(self.ade[index]), False

    @staticmethod
    def result_cycle_bound(cfg: LedConfig, max_index: int) -> int:
        """Cycles from the last DE capture to the result, at most over the start lanes."""
        spans = []
        for lane in range(LANES):
            last = pair_edges(cfg, cfg.pairs - 1, lane)
            spans.append(result_cycle(cfg, max_index, lane) - capture_cycle(last.sample, lane))
        return max(spans)


__all__ = [
    "DE_DELAY_MIN",
    "ItcLed",
    "LedConfig",
    "LedResult",
    "PairEdges",
    "StartTiming",
    "accumulate",
    "ade_memory_words",
    "capture_cycle",
    "config_errors",
    "edges_from_masks",
    "expected_masks",
    "first_readable_request",
    "immediate_start",
    "listen_on_cycles",
    "maximum",
    "nominal_timed_start",
    "pair_edges",
    "position_of_pair",
    "result_cancelled",
    "result_cycle",
    "schedule",
    "searchback",
    "searchback_streaming",
    "strobe_intervals",
    "timed_start",
    "LATE_CYCLES",
]
