"""itc_trk, framing part: 7-bit correlator input, symbol-start lattice from the acquisition hand-off,
symbol records and the seeded flag. mu is 0 and the NCO word is the register value until the loops exist."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from .timebase import LANES, TIME_MASK

CORR_MIN = -64
CORR_MAX = 63
STREAM_DELAY = 1
FRAME_START_CYCLES = 14
FRAME_LEAD_SAMPLES = 42
DELTA_BITS = 17
SEED_DELAY = 2
SEED_PROMPTS = 2
SYM_MASK = (1 << 16) - 1
PHASE_MASK = (1 << 32) - 1


@dataclass
class TrkStream:
    """trk_acq_stream by receive cycle r: input cycle start + r + 6, output cycle start + r + 7."""

    valid: np.ndarray
    hold: np.ndarray
    tag: np.ndarray
    i: np.ndarray
    q: np.ndarray
    framed: np.ndarray
    seeded: np.ndarray
    sym_start: np.ndarray
    use_lag: np.ndarray

    @property
    def cycles(self) -> int:
        return self.valid.size


@dataclass
class SymbolRecord:
    sym: int
    cycle: int
    r: int
    lane: int
    start_time: int
    mu: int
    nco_phase: int
    nco_freq: int


@dataclass
class Framing:
    """Symbol-start lattice in receive sample numbers (sample 3 r + lane)."""

    detect_cycle: int
    peak_time: int
    first_sample: int
    period: int
    records: list[SymbolRecord] = field(default_factory=list)

    def starts(self, limit: int) -> np.ndarray:
        if self.first_sample >= limit:
            return np.zeros(0, dtype=np.int64)
        return np.arange(self.first_sample, limit, self.period, dtype=np.int64)


def saturate(values: np.ndarray) -> np.ndarray:
    return np.clip(values, CORR_MIN, CORR_MAX)


class ItcTrk:
    """Stream stage and framing. Cycle numbers are clock cycles; r counts receive cycles from the start."""

    input_delay = 6

    def __init__(self):
        self.reset()

    def reset(self) -> None:
        self.framing: Framing | None = None

    def stream(self, rxin) -> TrkStream:
        cycles = rxin.cycles
        return TrkStream(
            valid=rxin.valid.copy(),
            hold=rxin.hold.copy(),
            tag=rxin.tag.copy(),
            i=saturate(rxin.i),
            q=saturate(rxin.q),
            framed=np.zeros(cycles, dtype=bool),
            seeded=np.zeros(cycles, dtype=bool),
            sym_start=np.zeros((cycles, LANES), dtype=bool),
            use_lag=np.ones((cycles, LANES), dtype=bool),
        )

    def output_cycle(self, start: int, r: int) -> int:
        return start + r + self.input_delay + STREAM_DELAY

    def frame(self, cfg, stream: TrkStream, rxin, start: int, detect_cycle: int, peak_time: int) -> Framing:
        """Start the lattice from a detection in clock cycle detect_cycle and label the stream."""
        period = 8 * int(cfg.code_len)
        ready = detect_cycle + 1
        ready_r = ready - self.input_delay - start
        tag_ready = int(stream.tag[ready_r]) if 0 <= ready_r < stream.cycles else 0
        base = (int(peak_time) - 64 * int(cfg.peak_tap)) & TIME_MASK
        delta = (((base - tag_ready) & TIME_MASK) >> 6) & ((1 << DELTA_BITS) - 1)
        if delta >> (DELTA_BITS - 1):
            delta -= 1 << DELTA_BITS
        offset = (delta - FRAME_LEAD_SAMPLES) % period
        first_sample = LANES * (ready_r + FRAME_START_CYCLES) + offset
        framing = Framing(detect_cycle, int(peak_time), first_sample, period)

        limit = LANES * stream.cycles
        starts = framing.starts(limit)
        rows, lanes = np.divmod(starts, LANES)
        stream.sym_start[rows, lanes] = True
        if starts.size:
            stream.framed[rows[0]:] = True
        frequency = int(rxin.nco_freq)
        for number, (row, lane) in enumerate(zip(rows.tolist(), lanes.tolist())):
            framing.records.append(SymbolRecord(
                sym=number & SYM_MASK,
                cycle=self.output_cycle(start, row),
                r=row,
                lane=lane,
                start_time=(int(stream.tag[row]) + 64 * lane) & TIME_MASK,
                mu=0,
                nco_phase=(int(rxin.nco_phase[row]) + lane * frequency) & PHASE_MASK,
                nco_freq=frequency,
            ))
        self.framing = framing
        return framing

    def seed(self, cfg, stream: TrkStream, prompt_cycles: list[int], start: int) -> int | None:
        """Raise seeded from the first output cycle at or after a2 + 2 without a symbol start.

        prompt_cycles are the clock cycles of acq_trk_stream that carry prompt lags, in order.
        Returns the clock cycle in which seeded rises, or None.
        """
        if len(prompt_cycles) < SEED_PROMPTS:
            return None
        earliest = prompt_cycles[SEED_PROMPTS - 1] + SEED_DELAY
        first_r = max(earliest - self.input_delay - STREAM_DELAY - start, 0)
        if first_r >= stream.cycles:
            return None
        candidates = np.flatnonzero(~stream.sym_start[first_r:].any(axis=1))
        if not candidates.size:
            return None
        rise_r = first_r + int(candidates[0])
        stream.seeded[rise_r:] = True
        return self.output_cycle(start, rise_r)
