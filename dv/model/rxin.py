"""itc_rxin: ingest, receive window and ADC gap, DC tracking, saturation count, gain loop, NCO and derotation."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from .timebase import LANES, TIME_MASK

ADC_MIN = -32
ADC_MAX = 31
OUT_MIN = -128
OUT_MAX = 127
PHASE_MASK = (1 << 32) - 1
TABLE_SIZE = 512
TABLE_AMPLITUDE = 128
SAT_COUNT_MAX = (1 << 16) - 1
GAIN_MAX = 31
DECIDE_CYCLES = 3
START_PULSE_DELAY = 1
SYNC_FLOPS = 2

_indices = np.arange(TABLE_SIZE)
COS_TABLE = np.round(TABLE_AMPLITUDE * np.cos(2.0 * np.pi * _indices / TABLE_SIZE)).astype(np.int64)
SIN_TABLE = np.round(TABLE_AMPLITUDE * np.sin(2.0 * np.pi * _indices / TABLE_SIZE)).astype(np.int64)


def signed32(value: int) -> int:
    value = int(value) & PHASE_MASK
    return value - (1 << 32) if value >> 31 else value


def signed_words(words) -> np.ndarray:
    words = np.asarray(words, dtype=np.int64) & PHASE_MASK
    return np.where(words >> 31, words - (1 << 32), words)


def unwrapped_phases(first_phase: int, words: np.ndarray) -> np.ndarray:
    """Phi of lane 0 per cycle: first_phase with 0 turns, then +3 f per cycle with f signed."""
    steps = 3 * signed_words(words)
    return int(first_phase) + np.concatenate([[0], np.cumsum(steps[:-1])]).astype(np.int64)


def turns_of(unwrapped: np.ndarray) -> np.ndarray:
    """Bits [47:32] of the 48-bit unwrapped phase, signed."""
    turns = (np.asarray(unwrapped, dtype=np.int64) >> 32) & 0xFFFF
    return np.where(turns >> 15, turns - (1 << 16), turns)


def derotate(xd_i: np.ndarray, xd_q: np.ndarray, phase0: np.ndarray, words: np.ndarray):
    """8-bit derotated samples of cycles with lane-0 phase phase0 and frequency words `words`."""
    frequency = signed_words(words)
    lane_phase = (np.asarray(phase0, dtype=np.int64)[:, None] + frequency[:, None] * np.arange(LANES)[None, :]) \
        & PHASE_MASK
    index = (((lane_phase + (1 << 22)) & PHASE_MASK) >> 23).astype(np.int64)
    cosine = COS_TABLE[index]
    sine = SIN_TABLE[index]
    y_i = xd_i * cosine + xd_q * sine
    y_q = xd_q * cosine - xd_i * sine
    out_i = np.minimum(np.maximum((y_i + 64) >> 7, OUT_MIN), OUT_MAX)
    out_q = np.minimum(np.maximum((y_q + 64) >> 7, OUT_MIN), OUT_MAX)
    return out_i, out_q


@dataclass
class PortStream:
    """ADC and timebase at the ports, one row per clock cycle, row k presented in clock cycle k."""

    tb: np.ndarray
    adc_i: np.ndarray
    adc_q: np.ndarray
    adc_valid: np.ndarray
    tb_sync: np.ndarray | None = None

    def __post_init__(self):
        self.tb = np.asarray(self.tb, dtype=np.int64) & TIME_MASK
        self.adc_i = np.asarray(self.adc_i, dtype=np.int64).reshape(-1, LANES)
        self.adc_q = np.asarray(self.adc_q, dtype=np.int64).reshape(-1, LANES)
        self.adc_valid = np.asarray(self.adc_valid, dtype=bool)
        if self.tb_sync is None:
            self.tb_sync = np.zeros(self.tb.size, dtype=bool)
        self.tb_sync = np.asarray(self.tb_sync, dtype=bool)
        if not (self.tb.size == self.adc_i.shape[0] == self.adc_q.shape[0] == self.adc_valid.size
                == self.tb_sync.size):
            raise ValueError("every port array needs one row per cycle")

    @property
    def cycles(self) -> int:
        return self.tb.size

    @classmethod
    def uniform(cls, first_time: int, i_samples, q_samples, valid=None) -> "PortStream":
        """A timebase stepping by 192 from first_time in row 0."""
        i_samples = np.asarray(i_samples, dtype=np.int64).reshape(-1, LANES)
        cycles = i_samples.shape[0]
        tb = (int(first_time) + 192 * np.arange(cycles, dtype=np.int64)) & TIME_MASK
        if valid is None:
            valid = np.ones(cycles, dtype=bool)
        return cls(tb, i_samples, q_samples, valid)


@dataclass
class GainEvent:
    cycle: int
    code: int


@dataclass
class RxinOutput:
    """rxin_trk_stream for receive cycles r = 0, 1, ... (ingest cycle start + r)."""

    start: int
    valid: np.ndarray
    hold: np.ndarray
    tag: np.ndarray
    nco_phase: np.ndarray
    nco_freq: int
    i: np.ndarray
    q: np.ndarray
    gain_events: list[GainEvent] = field(default_factory=list)
    gap_cycle: int | None = None
    saturated: np.ndarray = field(default=None, repr=False)
    lock_cycle: int | None = None
    nco_turns: np.ndarray = field(default=None, repr=False)
    nco_words: np.ndarray = field(default=None, repr=False)
    xd_i: np.ndarray = field(default=None, repr=False)
    xd_q: np.ndarray = field(default=None, repr=False)

    def steer(self, words: np.ndarray) -> None:
        """Derotate again with one frequency word per receive cycle (the carrier loop's words)."""
        words = np.asarray(words, dtype=np.int64) & PHASE_MASK
        unwrapped = unwrapped_phases(int(self.nco_phase[0]) if self.cycles else 0, words)
        self.nco_words = words
        self.nco_phase = unwrapped & PHASE_MASK
        self.nco_turns = turns_of(unwrapped)
        self.i, self.q = derotate(self.xd_i, self.xd_q, self.nco_phase, words)

    @property
    def cycles(self) -> int:
        return self.valid.size

    def gain_at(self, cycle: int) -> int:
        code = 0
        for event in self.gain_events:
            if event.cycle <= cycle:
                code = event.code
        return code

    def sat_count(self, end_cycle: int) -> int:
        """Saturation count seen in clock cycle end_cycle (ingest cycles up to end_cycle - 2)."""
        last = end_cycle - 2 - self.start
        if last < 0:
            return 0
        return int(min(SAT_COUNT_MAX, int(self.saturated[:last + 1].sum())))


def settle_low_cycles(pulse_cycle: int, settle_cycles: int) -> tuple[int, int]:
    """First and last cycle with agc_gain_settled low for the testbench front end."""
    return pulse_cycle + 1, pulse_cycle + max(int(settle_cycles), 1)


class ItcRxin:
    """Front end as a function of the receive: port stream, start, lock and end in; stream and events out."""

    def __init__(self):
        self.reset()

    def reset(self) -> None:
        self.gain = 0

    def run(self, cfg, ports: PortStream, start: int, end: int, lock_cycle: int | None = None,
            settle_cycles: int = 8, nco_freq: int | None = None) -> RxinOutput:
        """start is the clock cycle of the start pulse, end the first cycle outside the receive.

        lock_cycle is the first clock cycle with cir_rxin_lock high, None for never.
        """
        cycles = end - start
        rows = np.arange(cycles) + start - 1
        if rows.size and (rows[0] < 0 or rows[-1] >= ports.cycles):
            raise ValueError("the port stream does not cover the receive")
        raw_i = ports.adc_i[rows]
        raw_q = ports.adc_q[rows]
        adc_valid = ports.adc_valid[rows]
        tag = ports.tb[rows]
        lock_r = cycles + 2 if lock_cycle is None else lock_cycle - start

        # adc gap
        gaps = np.flatnonzero(~adc_valid)
        gap_cycle = int(start + gaps[0] + 1) if gaps.size else None

        # saturation
        saturated = ((raw_i == ADC_MIN) | (raw_i == ADC_MAX) | (raw_q == ADC_MIN) | (raw_q == ADC_MAX))
        saturated = np.where(adc_valid[:, None], saturated, False).sum(axis=1)

        # gain loop
        energy = (raw_i ** 2 + raw_q ** 2).sum(axis=1)
        hold, gain_events = self._gain_loop(cfg, cycles, start, energy, lock_r, settle_cycles)
        self.gain = gain_events[-1].code if gain_events else self.gain

        # dc tracking
        d_i, d_q = self._dc_estimates(cfg, raw_i, raw_q, adc_valid, hold, lock_r)
        xd_i = np.floor_divide(raw_i * (1 << 16) - d_i[:, None] + (1 << 14), 1 << 15)
        xd_q = np.floor_divide(raw_q * (1 << 16) - d_q[:, None] + (1 << 14), 1 << 15)

        # nco and derotation
        frequency = signed32(cfg.nco_freq if nco_freq is None else nco_freq)
        base = ((frequency * int(tag[0])) >> 6) & PHASE_MASK if cycles else 0
        words = np.full(cycles, frequency & PHASE_MASK, dtype=np.int64)
        unwrapped = unwrapped_phases(base, words)
        phase0 = unwrapped & PHASE_MASK
        out_i, out_q = derotate(xd_i, xd_q, phase0, words)

        return RxinOutput(
            start=start,
            valid=adc_valid.copy(),
            hold=hold,
            tag=tag.copy(),
            nco_phase=phase0,
            nco_freq=frequency & PHASE_MASK,
            i=out_i,
            q=out_q,
            gain_events=gain_events,
            gap_cycle=gap_cycle,
            saturated=saturated,
            lock_cycle=lock_cycle,
            nco_turns=turns_of(unwrapped),
            nco_words=words,
            xd_i=xd_i,
            xd_q=xd_q,
        )

    @staticmethod
    def _gain_loop(cfg, cycles: int, start: int, energy: np.ndarray, lock_r: int, settle_cycles: int):
        """Hold flags per receive cycle and the update pulses, event by event."""
        hold = np.zeros(cycles, dtype=bool)
        events: list[GainEvent] = []
        if cycles == 0:
            return hold, events
        hold[0] = True
        window = 1 << int(cfg.window_log2)
        code = int(cfg.gain_init)
        prefix = np.concatenate([[0], np.cumsum(energy)])

        # a pulse due in the abort cycle after the end is cancelled, the code on the port stays
        pulse = START_PULSE_DELAY
        if pulse < cycles:
            events.append(GainEvent(start + pulse, code))
        while pulse < cycles:
            # settle handshake, seen through the synchronizer
            low_first, low_last = settle_low_cycles(pulse, settle_cycles)
            seen_low = low_first + SYNC_FLOPS
            seen_high = low_last + 1 + SYNC_FLOPS
            measure = max(seen_low + 1, seen_high) + 1
            hold[pulse:min(measure, cycles)] = True
            if not cfg.agc_enable or measure - 1 >= lock_r or measure >= cycles:
                break
            stepped = False
            while measure < cycles:
                window_end = measure + window - 1
                if lock_r <= window_end:
                    break
                decide = window_end + DECIDE_CYCLES
                if decide >= cycles or lock_r <= decide:
                    break
                power = int(prefix[window_end + 1] - prefix[measure]) >> int(cfg.window_log2)
                if power > cfg.power_high and code > 0:
                    code -= 1
                elif power < cfg.power_low and code < GAIN_MAX:
                    code += 1
                else:
                    measure = decide + 1
                    continue
                pulse = decide + 1
                if pulse < cycles:
                    events.append(GainEvent(start + pulse, code))
                stepped = True
                break
            if not stepped:
                break
        return hold, events

    @staticmethod
    def _dc_estimates(cfg, raw_i, raw_q, adc_valid, hold, lock_r: int):
        """Estimate D seen by each receive cycle, before its own update."""
        cycles = raw_i.shape[0]
        d_i = np.zeros(cycles, dtype=np.int64)
        d_q = np.zeros(cycles, dtype=np.int64)
        shift = int(cfg.dc_shift)
        if shift == 0 or cycles == 0:
            return d_i, d_q
        k = shift + 1
        sum_i = raw_i.sum(axis=1).tolist()
        sum_q = raw_q.sum(axis=1).tolist()
        update = (adc_valid & ~hold).tolist()
        estimate_i = estimate_q = 0
        out_i = [0] * cycles
        out_q = [0] * cycles
        for r in range(cycles):
            out_i[r] = estimate_i
            out_q[r] = estimate_q
            if update[r] and r + 1 < lock_r:
                estimate_i += (sum_i[r] * 65536 - 3 * estimate_i) >> k
                estimate_q += (sum_q[r] * 65536 - 3 * estimate_q) >> k
        return np.array(out_i, dtype=np.int64), np.array(out_q, dtype=np.int64)
