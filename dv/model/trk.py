"""itc_trk: Farrow resampling at the tracked delay, 7-bit correlator input, symbol framing with slips,
symbol records, the seeded flag, and the delay-lock and carrier loops closed around the correlator."""

from __future__ import annotations

import bisect
from dataclasses import dataclass, field

import numpy as np

from .acq import window_all, window_any
from .rxin import signed32, turns_of
from .sfd import DECISION_DELAY, Decider
from .timebase import LANES, TIME_MASK

CORR_MIN = -64
CORR_MAX = 63
STREAM_DELAY = 8
FRAME_START_CYCLES = 14
FRAME_LEAD_SAMPLES = 42
DELTA_BITS = 17
SEED_DELAY = 2
SEED_PROMPTS = 2
SYM_MASK = (1 << 16) - 1
PHASE_MASK = (1 << 32) - 1

THETA_FRACTION = 32
THETA_ONE = 1 << THETA_FRACTION
MU_FRACTION = 14
MU_SHIFT = THETA_FRACTION - MU_FRACTION
FARROW_PAD = 8
LOOP_DELAY = 20
RATE_LIMIT = 1 << 20
STEP_LIMIT = (1 << 30) - 1
SLIP_LATE = 3 << (THETA_FRACTION - 1)
SLIP_EARLY = -(1 << (THETA_FRACTION - 1))
EQ_LIMIT = 4095
EQ_FRACTION = 12
LOOP_SCALE = 1 << 20
CORDIC_STEPS = 14
CORDIC_INPUT_BITS = 14
CORDIC_TABLE = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)
CORDIC_HALF_TURN = 1 << 15
SEED_WORD_CYCLES = 14
SEED_PRODUCTS = 4
SEED_RATE_CYCLES = 9
GEAR_PRODUCTS = 16
GEAR_SHIFT = 3
GEAR_COUNT_STOP = (1 << 16) - 1


@dataclass
class TrkStream:
    """trk_acq_stream by receive cycle r: input cycle start + r + 6, output cycle start + r + 14."""

    valid: np.ndarray
    hold: np.ndarray
    tag: np.ndarray
    i: np.ndarray
    q: np.ndarray
    framed: np.ndarray
    seeded: np.ndarray
    sym_start: np.ndarray
    use_lag: np.ndarray
    theta: np.ndarray | None = None
    skip: np.ndarray | None = None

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
    rate: int = 0
    nco_turns: int = 0


@dataclass
class LoopUpdate:
    """One loop update, written as pending in clock cycle `cycle`."""

    sym: int
    decision_cycle: int
    cycle: int
    rate: int
    step: int
    word: int | None
    carrier: bool
    dll: bool


@dataclass
class Framing:
    """Symbol-start lattice in receive sample numbers (sample 3 r + lane)."""

    detect_cycle: int
    peak_time: int
    first_sample: int
    period: int
    records: list[SymbolRecord] = field(default_factory=list)
    starts_list: list[int] = field(default_factory=list)
    slips: list[tuple[int, int]] = field(default_factory=list)
    skips: list[int] = field(default_factory=list)
    dropped: list[int] = field(default_factory=list)
    updates: list[LoopUpdate] = field(default_factory=list)
    decisions: list = field(default_factory=list)
    match: tuple[int | None, int | None] = (None, None)
    seeded_cycle: int | None = None

    def starts(self, limit: int) -> np.ndarray:
        if self.starts_list:
            values = np.asarray(self.starts_list, dtype=np.int64)
            return values[values < limit]
        if self.first_sample >= limit:
            return np.zeros(0, dtype=np.int64)
        return np.arange(self.first_sample, limit, self.period, dtype=np.int64)

    def clock_offset(self, cycle: int) -> int:
        """trk_ctl_result.clock_offset seen in a clock cycle."""
        value = 0
        for update in self.updates:
            if update.cycle <= cycle:
                value = update.rate
        return value


def saturate(values: np.ndarray) -> np.ndarray:
    return np.clip(values, CORR_MIN, CORR_MAX)


def loops_on(cfg) -> bool:
    return bool(int(cfg.dll_prop_shift) or int(cfg.dll_rate_shift) or int(cfg.carrier_shift))


def farrow(raw: np.ndarray, samples: np.ndarray, theta: np.ndarray) -> np.ndarray:
    """Cubic Lagrange output of `samples` at delays theta (32 fraction bits); raw is padded by FARROW_PAD.

    raw may stack several components on its first axis (I and Q), which share samples and theta.
    """
    mu = theta >> MU_SHIFT
    whole = mu >> MU_FRACTION
    f = mu & ((1 << MU_FRACTION) - 1)
    first = samples + whole - 1 + FARROW_PAD
    x_m = raw[..., first]
    x_0 = raw[..., first + 1]
    x_1 = raw[..., first + 2]
    x_2 = raw[..., first + 3]
    c1 = -2 * x_m - 3 * x_0 + 6 * x_1 - x_2
    c2 = 3 * x_m - 6 * x_0 + 3 * x_1
    c3 = -x_m + 3 * x_0 - 3 * x_1 + x_2
    v2 = 16 * c2 + ((c3 * f) >> 10)
    v1 = 16 * c1 + ((v2 * f) >> 14)
    v0 = (v1 * f) >> 14
    w = 256 * x_0 + ((v0 * 2731) >> 10)
    return np.minimum(np.maximum((w + 128) >> 8, CORR_MIN), CORR_MAX)


def cordic_angle(product_i: int, product_q: int) -> int:
    """Phase of (P_I, P_Q) in units of 2^-16 turn, signed 16 bits."""
    magnitude_bits = (abs(product_i) | abs(product_q)).bit_length()
    shift = max(0, magnitude_bits - CORDIC_INPUT_BITS)
    x = product_i >> shift
    y = product_q >> shift
    angle = 0
    if x < 0:
        x, y, angle = -x, -y, CORDIC_HALF_TURN
    for index in range(CORDIC_STEPS):
        if y >= 0:
            x, y, angle = x + (y >> index), y - (x >> index), angle + CORDIC_TABLE[index]
        else:
            x, y, angle = x - (y >> index), y + (x >> index), angle - CORDIC_TABLE[index]
    angle &= 0xFFFF
    return angle - (1 << 16) if angle >> 15 else angle


def reciprocal(length: int) -> int:
    return (2 * (1 << 20) + length) // (2 * length)


def clamp(value: int, limit: int) -> int:
    return max(-limit, min(limit, value))


class ItcTrk:
    """Stream stage, framing and loops. Cycle numbers are clock cycles; r counts receive cycles from the start."""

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
            skip=np.zeros((cycles, LANES), dtype=bool),
        )

    def output_cycle(self, start: int, r: int) -> int:
        return start + r + self.input_delay + STREAM_DELAY

    def first_start(self, cfg, stream: TrkStream, start: int, detect_cycle: int, peak_time: int) -> int:
        """Receive sample number of the first symbol start after a detection in clock cycle detect_cycle."""
        period = 8 * int(cfg.code_len)
        ready = detect_cycle + 1
        ready_r = ready - self.input_delay - start
        tag_ready = int(stream.tag[ready_r]) if 0 <= ready_r < stream.cycles else 0
        base = (int(peak_time) - 64 * int(cfg.peak_tap)) & TIME_MASK
        delta = (((base - tag_ready) & TIME_MASK) >> 6) & ((1 << DELTA_BITS) - 1)
        if delta >> (DELTA_BITS - 1):
            delta -= 1 << DELTA_BITS
        if int(cfg.peak_tap):
            offset = (delta - FRAME_LEAD_SAMPLES) % period
        else:
            # p = 0 keeps the lead sample of symbol 0 inside the framing
            offset = (delta - FRAME_LEAD_SAMPLES - 1) % period + 1
        return LANES * (ready_r + FRAME_START_CYCLES) + offset

    def frame(self, cfg, stream: TrkStream, rxin, start: int, detect_cycle: int, peak_time: int) -> Framing:
        """Start the lattice from a detection in clock cycle detect_cycle and label the stream (loops off)."""
        period = 8 * int(cfg.code_len)
        first_sample = self.first_start(cfg, stream, start, detect_cycle, peak_time)
        framing = Framing(detect_cycle, int(peak_time), first_sample, period)

        limit = LANES * stream.cycles
        starts = framing.starts(limit)
        rows, lanes = np.divmod(starts, LANES)
        stream.sym_start[rows, lanes] = True
        if starts.size:
            stream.framed[rows[0]:] = True
        for number, (row, lane) in enumerate(zip(rows.tolist(), lanes.tolist())):
            update_row = (int(starts[number]) + int(cfg.peak_tap)) // LANES
            if update_row >= stream.cycles:
                break
            word = int(rxin.nco_words[row])
            unwrapped = int(rxin.nco_phase[row]) + (int(rxin.nco_turns[row]) << 32) + lane * signed32(word)
            framing.records.append(SymbolRecord(
                sym=number & SYM_MASK,
                cycle=self.output_cycle(start, update_row),
                r=row,
                lane=lane,
                start_time=(int(stream.tag[row]) + 64 * lane) & TIME_MASK,
                mu=0,
                nco_phase=unwrapped & PHASE_MASK,
                nco_freq=word,
                rate=0,
                nco_turns=_turns(unwrapped),
            ))
        self.framing = framing
        return framing

    def seed(self, cfg, stream: TrkStream, prompt_cycles: list[int], start: int) -> int | None:
        """Raise seeded from the first output cycle at or after a2 + 2 without a symbol start (loops off).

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

    def track(self, cfg, rxin, start: int, detect_cycle: int, peak_time: int, acq_offset: int,
              sts_blocks: int = 0, sts_codes=None) -> tuple[TrkStream, Framing]:
        """Closed-loop run from a detection: resampled stream, framing, records, decisions and updates.

        rxin is steered in place with the carrier loop's words. sts_codes are the chips of the sequence
        blocks, which the correlator uses for the lags of symbols marker to marker + K - 1.
        """
        tracker = Tracker(self, cfg, rxin, start, detect_cycle, peak_time, acq_offset, sts_blocks, sts_codes)
        tracker.run()
        self.framing = tracker.framing
        return tracker.stream, tracker.framing


def _turns(unwrapped: int) -> int:
    turns = (int(unwrapped) >> 32) & 0xFFFF
    return turns - (1 << 16) if turns >> 15 else turns


@dataclass
class Pending:
    cycle: int
    rate: int
    step: int


class Tracker:
    """The loops in stream order: march the resampler symbol by symbol, decide, update, repeat.

    Every update takes effect at least 20 cycles after its decision, well past the samples that
    decision needed, so the stream is final up to the horizon reached for each decision.
    """

    def __init__(self, unit: ItcTrk, cfg, rxin, start: int, detect_cycle: int, peak_time: int,
                 acq_offset: int, sts_blocks: int, sts_codes=None):
        self.unit = unit
        self.cfg = cfg
        self.rxin = rxin
        self.start = start
        self.acq_offset = acq_offset
        self.sts_blocks = int(sts_blocks)
        self.length = int(cfg.code_len)
        self.period = 8 * self.length
        self.peak_tap = int(cfg.peak_tap)
        self.chips = _chips(cfg)
        self.block_chips = [np.asarray(code, dtype=np.int64) for code in (sts_codes or [])][:self.sts_blocks]
        self.cycles = rxin.cycles
        self.samples = LANES * self.cycles

        # acq-side flags that do not depend on the loops
        self.span_cycles = (2 + 8 * (self.length - 1)) // LANES + 1
        self.acq_valid = window_all(rxin.valid, self.span_cycles)
        self.acq_hold = window_any(rxin.hold, self.span_cycles) & (
            np.arange(self.cycles) + self.span_cycles <= self.cycles)

        # front end, derotated lazily as the words become final
        self.words = rxin.nco_words.copy()
        self.unwrapped = np.zeros(self.cycles, dtype=np.int64)
        self.unwrapped[0:1] = int(rxin.nco_phase[0]) if self.cycles else 0
        self.rx_done = 0
        self.raw = np.zeros((2, self.samples + 2 * FARROW_PAD), dtype=np.int64)
        self.safe_row = 0

        # resampler state
        self.theta = np.zeros(self.samples, dtype=np.int64)
        self.out_i = np.zeros(self.samples, dtype=np.int64)
        self.out_q = np.zeros(self.samples, dtype=np.int64)
        self.row_rate = np.zeros(self.cycles, dtype=np.int64)
        self.sym_start = np.zeros(self.samples, dtype=bool)
        self.use_lag = np.ones(self.samples, dtype=bool)
        self.skip = np.zeros(self.samples, dtype=bool)
        self.done = 0
        self.filtered = 0
        self.line = 0
        self.rate = 0
        self.rate_switch: tuple[int, int] | None = None
        self.pending: list[Pending] = []
        self.update_values: list[tuple[int, int, int]] = []
        self.seed_angles: list[int] = []
        self.last_update: int | None = None

        # framing
        first = unit.first_start(cfg, unit.stream(rxin), start, detect_cycle, peak_time)
        self.framing = Framing(detect_cycle, int(peak_time), first, self.period)
        # with p = 0 a symbol's start is only known after its own lead sample
        self.starts = [first] if self.peak_tap else []
        self.dropped: dict[int, int] = {}
        self.skipped: dict[int, int] = {}
        self.lead_sample = first + self.peak_tap - 1
        self.framed_row = first // LANES

        # loops
        self.rate_carrier = 0
        self.rate_dll = 0
        self.word = signed32(cfg.nco_freq)
        self.carrier_seeded = False
        self.carrier_updates = 0
        self.seed_cycle: int | None = None
        self.seed_row_min: int | None = None
        self.seed_row: int | None = None
        self.decider = Decider(cfg)
        self.sequence_ended = False
        self.prompt_rows: list[int] = []

    # front end

    def _steer(self, row: int, word: int) -> None:
        if row < self.rx_done:
            raise AssertionError(f"NCO word for receive cycle {row} after it was derotated")
        self.words[max(row, 0):] = word & PHASE_MASK

    def _derotate_to(self, row_end: int) -> None:
        from .rxin import derotate, signed_words

        row_end = min(row_end, self.cycles)
        if row_end <= self.rx_done:
            return
        rows = slice(self.rx_done, row_end)
        words = signed_words(self.words[rows])
        first = self.unwrapped[self.rx_done]
        unwrapped = first + np.concatenate([[0], np.cumsum(3 * words[:-1])])
        self.unwrapped[rows] = unwrapped
        if row_end < self.cycles:
            self.unwrapped[row_end] = unwrapped[-1] + 3 * int(words[-1])
        out_i, out_q = derotate(self.rxin.xd_i[rows], self.rxin.xd_q[rows], unwrapped & PHASE_MASK,
                                self.words[rows])
        valid = self.rxin.valid[rows][:, None]
        begin = FARROW_PAD + LANES * self.rx_done
        end = FARROW_PAD + LANES * row_end
        self.raw[0, begin:end] = np.where(valid, out_i, 0).reshape(-1)
        self.raw[1, begin:end] = np.where(valid, out_q, 0).reshape(-1)
        self.rxin.i[rows] = out_i
        self.rxin.q[rows] = out_q
        self.rx_done = row_end

    # resampler and framing

    def input_cycle(self, sample: int) -> int:
        return self.start + self.unit.input_delay + sample // LANES

    def _advance(self, target: int) -> None:
        """Make theta, the labels and the output final for samples below target."""
        target = min(target, self.samples)
        while self.done < target:
            n = self.done
            if self.rate_switch is not None and n == LANES * self.rate_switch[0]:
                self.rate = self.rate_switch[1]
                self.rate_switch = None
            if n % LANES == 0:
                self.row_rate[n // LANES] = self.rate
            if n == self.lead_sample:
                self._lead(n)
                continue
            stop = target
            if self.lead_sample >= n:
                stop = min(stop, self.lead_sample)
            if self.rate_switch is not None:
                stop = min(stop, LANES * self.rate_switch[0])
            count = stop - n
            self.theta[n:stop] = self.line - self.rate * np.arange(count, dtype=np.int64)
            self.row_rate[(n + LANES - 1) // LANES:(stop + LANES - 1) // LANES] = self.rate
            self.line = int(self.theta[stop - 1]) - self.rate
            self.done = stop


    def _filter_to(self, end: int) -> None:
        """Resampled output of every sample below end; theta must be final there."""
        end = min(end, self.done)
        if end <= self.filtered:
            return

        # the filter looks up to three samples ahead
        self._derotate_to(max((end + 3) // LANES + 1, self.safe_row))
        samples = np.arange(self.filtered, end, dtype=np.int64)
        theta = self.theta[self.filtered:end]
        both = farrow(self.raw, samples[None, :], theta[None, :])
        self.out_i[self.filtered:end] = both[0]
        self.out_q[self.filtered:end] = both[1]
        self.filtered = end

    def _lead(self, n: int) -> None:
        step = 0
        taken = None
        while self.pending and self.pending[0].cycle <= self.input_cycle(n):
            taken = self.pending.pop(0)
            step = max(-STEP_LIMIT, min(STEP_LIMIT, step + taken.step))
        value = self.line + step
        slip = -1 if value >= SLIP_LATE else 1 if value < SLIP_EARLY else 0
        symbol = len(self.update_values)
        self.last_update = n
        self.theta[n] = value + (THETA_ONE if slip == 1 else 0)
        self.line = value + slip * THETA_ONE - self.rate
        self.done = n + 1

        # mu is taken at the update sample, one after the lead, without the slip
        record_mu = value - self.rate
        if slip == 1 and not self.peak_tap:
            record_mu += THETA_ONE
        self.update_values.append((n + 1, record_mu, self.rate))
        if slip:
            self.framing.slips.append((n, slip))
        if slip == -1:
            # a late slip on the last sample of a finite stream drops nothing
            if n + 1 < self.samples:
                self.use_lag[n + 1] = False
            self.dropped[symbol] = n + 1
            self.framing.dropped.append(n + 1)
        if slip == 1 and self.peak_tap:
            self.skip[n] = True
            self.skipped[symbol] = n
            self.framing.skips.append(n)
        if taken is not None:
            self.rate_switch = (n // LANES + 1, taken.rate)
        if self.peak_tap:
            self.starts.append(self.starts[-1] + self.period - slip)
        else:
            # an early slip moves this symbol's start onto the lead sample
            self.starts.append(n if slip == 1 else n + 1)
        self.lead_sample = n + self.period - slip

        # seeded, carrier rule: the first lead sample at or after the seed cycle
        if self.seed_cycle is not None and self.seed_row_min is None and self.input_cycle(n) >= self.seed_cycle:
            output_base = self.start + self.unit.input_delay + STREAM_DELAY
            earliest = max(self.seed_cycle + SEED_WORD_CYCLES, self.input_cycle(n) + SEED_RATE_CYCLES)
            self.seed_row_min = max(earliest - output_base, 0)

    def _resolve_seed(self) -> None:
        if self.seed_row is not None or self.seed_row_min is None or not self.starts:
            return
        row = self.seed_row_min
        # every start below the last known one is known, and the next lies at least N - 1 later
        horizon = self.starts[-1] + self.period - 1
        start_rows = {start // LANES for start in self.starts}
        while LANES * row + LANES <= horizon:
            if row not in start_rows:
                self.seed_row = row
                self.framing.seeded_cycle = self.unit.output_cycle(self.start, row)
                return
            row += 1

    def _seeded_row(self, row: int) -> bool:
        """acq seeded flag of an acq row (the window of trk seeded over the correlator span)."""
        self._resolve_seed()
        if self.seed_row is None:
            if self.seed_row_min is not None and row >= self.seed_row_min:
                raise AssertionError("seeded queried before the rise is known")
            return False
        return row >= self.seed_row and row + self.span_cycles <= self.cycles

    def _lag_row_ok(self, sample: int) -> bool:
        row = sample // LANES
        return (0 <= row < self.cycles and bool(self.acq_valid[row]) and row >= self.framed_row
                and row + self.span_cycles <= self.cycles)

    def _symbol_of(self, sample: int) -> int:
        # bisect on the list itself, because np.searchsorted would copy the whole list for every lag
        return bisect.bisect_right(self.starts, sample) - 1

    def _tap(self, sample: int) -> int:
        symbol = self._symbol_of(sample)
        tap = sample - self.starts[symbol]
        dropped = self.dropped.get(symbol)
        if dropped is not None and dropped < sample:
            tap -= 1
        skipped = self.skipped.get(symbol)
        if skipped is not None and skipped <= sample:
            tap += 1
        return tap % self.period

    def _correlate(self, sample: int, chips: np.ndarray | None = None) -> tuple[int, int]:
        chips = self.chips if chips is None else chips
        span = sample + 8 * np.arange(self.length)
        # up to the next lead sample nothing pending can change, so run ahead in one piece
        self._advance(max(int(span[-1]) + 1, self.lead_sample))
        if self.filtered <= int(span[-1]):
            # with p = 0 the framing runs a symbol ahead, past samples that a later word derotates
            self._filter_to(int(span[-1]) + 1 if not self.peak_tap else self.done)
        return int(chips @ self.out_i[span]), int(chips @ self.out_q[span])

    def _code_of(self, symbol: int) -> np.ndarray:
        """Chips that despread the lags around the prompt of a symbol.

        The prompt of symbol marker + b lies in block b on either side of s0, and s0 lies about N/2 lags
        from p, so the early and late lags share that block.
        """
        if self.block_chips and self.decider.match_sym is not None:
            block = (symbol - self.decider.match_sym - 1) & SYM_MASK
            if block < len(self.block_chips):
                return self.block_chips[block]
        return self.chips

    # loops

    def run(self) -> None:
        cfg = self.cfg
        held_rows = np.flatnonzero(self.acq_valid & self.acq_hold)
        held_rows = held_rows[held_rows >= self.framed_row].tolist()
        held_index = 0
        previous = None
        symbol = 0
        decisions = {}
        match_seen = False
        while True:
            # the slip of the symbol's lead sample must be known
            while len(self.starts) <= symbol + 1:
                if self.done >= self.samples:
                    break
                self._advance(self.lead_sample + 1)
            if len(self.starts) <= symbol + 1 or self.lead_sample >= self.samples:
                break
            prompt = self._prompt(symbol)
            if prompt is None:
                symbol += 1
                previous = None
                continue
            row = prompt // LANES
            if row + self.span_cycles > self.cycles:
                break

            # no word decided from here on reaches the front end before this row
            self.safe_row = self.acq_offset + row + DECISION_DELAY + LOOP_DELAY - self.start

            # held cycles ahead of the prompt restart the reference
            while held_index < len(held_rows) and held_rows[held_index] < row:
                self.decider.held()
                held_index += 1
            chips = self._code_of(symbol)
            y_p = self._correlate(prompt, chips)
            held = bool(self.acq_hold[row])
            decision_cycle = self.acq_offset + row + DECISION_DELAY
            seeded = not self.decider.seed_seen and self._seeded_row(row)
            decision = self.decider.prompt(y_p[0], y_p[1], held, symbol & SYM_MASK, decision_cycle, seeded)
            if held_index < len(held_rows) and held_rows[held_index] == row:
                self.decider.held()
                held_index += 1
            decisions[symbol] = decision.value
            self.prompt_rows.append(row)
            if len(self.prompt_rows) == SEED_PROMPTS and not int(cfg.carrier_shift):
                self.seed_row_min = max(self.acq_offset + row + SEED_DELAY
                                        - self.unit.output_cycle(self.start, 0), 0)

            # lags and loop updates
            early, late = self._neighbours(prompt)
            # the first symbol past the sequence stops the loops for the rest of the receive
            if self.decider.match_sym is not None and not self.sequence_ended:
                marker = (self.decider.match_sym + 1) & SYM_MASK
                distance = (symbol - marker) & SYM_MASK
                self.sequence_ended = self.sts_blocks <= distance < (1 << 15)
            if not self.sequence_ended:
                self._loops(symbol, prompt, y_p, early, late, decision, previous, decision_cycle, chips)
            previous = (symbol, row, y_p, decision.value)
            if self.decider.match_sym is not None and not match_seen:
                match_seen = True
                self.framing.match = (self.decider.match_sym, self.decider.match_cycle)
            symbol += 1

        self._advance(self.samples)
        self._filter_to(self.samples)
        self._resolve_seed()
        self.framing.decisions = list(self.decider.decisions)
        self._finish()

    def _prompt(self, symbol: int) -> int | None:
        update = self.starts[symbol] + self.peak_tap
        sample = update + 1 if self.dropped.get(symbol) == update else update
        if symbol in self.skipped:
            sample = self.skipped[symbol]
        if sample >= self.starts[symbol + 1] or not self._lag_row_ok(sample):
            return None
        return sample

    def _neighbours(self, prompt: int):
        early = prompt - 1
        while early >= 0 and not self.use_lag[early]:
            early -= 1
        late = prompt + 1
        self._advance(late + 2)
        while late < self.samples and not self.use_lag[late]:
            late += 1
        if early < 0 or not self._lag_row_ok(early) or self.starts[0] > early:
            early = None
        elif self._tap(early) != (self.peak_tap - 1) % self.period:
            early = None
        if (late >= self.samples or not self._lag_row_ok(late) or late // LANES > prompt // LANES + 1
                or self._tap(late) != (self.peak_tap + 1) % self.period):
            late = None
        return early, late

    def _loops(self, symbol, prompt, y_p, early, late, decision, previous, decision_cycle, chips) -> None:
        cfg = self.cfg
        carrier_shift = int(cfg.carrier_shift)
        prop_shift = int(cfg.dll_prop_shift)
        rate_shift = int(cfg.dll_rate_shift)
        word = None
        carrier = False
        step = 0
        dll = False

        # carrier loop
        if carrier_shift and previous is not None and previous[0] == symbol - 1:
            product_i = y_p[0] * previous[2][0] + y_p[1] * previous[2][1]
            product_q = y_p[1] * previous[2][0] - y_p[0] * previous[2][1]
            if not self.carrier_seeded:
                # the seed takes w = +1, from prompts outside held cycles
                held = self.acq_hold[prompt // LANES] or self.acq_hold[previous[1]]
                if not held and (product_i or product_q):
                    self.seed_angles.append(cordic_angle(product_i, product_q))
                    if len(self.seed_angles) == SEED_PRODUCTS:
                        mean = sum(self.seed_angles) // SEED_PRODUCTS
                        self.word = signed32(int(cfg.nco_freq) + ((mean * reciprocal(self.length)) >> 7))
                        self.carrier_seeded = True
                        self.carrier_updates = SEED_PRODUCTS
                        self.seed_cycle = decision_cycle + LOOP_DELAY
                        carrier = True
            else:
                both_seeded = self._seeded_row(prompt // LANES) and self._seeded_row(previous[1])
                number = min(self.carrier_updates + 1, GEAR_COUNT_STOP)
                shift = min(carrier_shift, max(GEAR_SHIFT, number.bit_length() - 1))
                if number < GEAR_PRODUCTS and shift < carrier_shift:
                    # gear products lie in the preamble like the seed, so they ignore the young reference
                    held = self.acq_hold[prompt // LANES] or self.acq_hold[previous[1]]
                    weight = 0 if held else 1
                else:
                    weight = decision.value * previous[3]
                if weight and (product_i or product_q) and both_seeded:
                    angle = cordic_angle(weight * product_i, weight * product_q)
                    delta = (angle * reciprocal(self.length)) >> 7
                    self.word = signed32(self.word + (delta >> shift))
                    self.carrier_updates += 1
                    carrier = True
            if carrier:
                self.rate_carrier = (self.word * int(cfg.rate_ratio)) >> 32
                word = self.word

        # delay-lock loop
        if (prop_shift or rate_shift) and early is not None and late is not None and decision.value:
            rows = (early // LANES, prompt // LANES, late // LANES)
            if all(self._seeded_row(row) for row in rows):
                y_e = self._correlate(early, chips)
                y_l = self._correlate(late, chips)
                error = (y_l[0] - y_e[0]) * y_p[0] + (y_l[1] - y_e[1]) * y_p[1]
                bits = (abs(y_p[0]) | abs(y_p[1])).bit_length()
                if bits:
                    normalized = max(-EQ_LIMIT, min(EQ_LIMIT, (error << EQ_FRACTION) >> (2 * bits)))
                    if prop_shift:
                        step = (normalized * LOOP_SCALE) >> prop_shift
                    if rate_shift:
                        self.rate_dll = clamp(self.rate_dll - ((normalized * LOOP_SCALE) >> rate_shift),
                                              RATE_LIMIT)
                    dll = True

        if not (carrier or dll):
            return
        rate = clamp(self.rate_carrier + self.rate_dll, RATE_LIMIT)
        cycle = decision_cycle + LOOP_DELAY
        if self.last_update is not None and self.input_cycle(self.last_update) >= cycle:
            raise AssertionError("a loop update was written after the update sample that should take it")
        self.pending.append(Pending(cycle, rate, step))
        if carrier:
            self._steer(cycle - self.start, word)
        self.framing.updates.append(LoopUpdate(symbol & SYM_MASK, decision_cycle, cycle, rate, step, word,
                                               carrier, dll))

    def _finish(self) -> None:
        cycles = self.cycles
        framing = self.framing
        starts = [start for start in self.starts if start < self.samples]
        framing.starts_list = starts
        sym_start = np.zeros(self.samples, dtype=bool)
        sym_start[starts] = True
        framed = np.zeros(cycles, dtype=bool)
        seeded = np.zeros(cycles, dtype=bool)
        if starts:
            framed[starts[0] // LANES:] = True
        if self.seed_row is not None:
            seeded[self.seed_row:] = True
        rxin = self.rxin
        rxin.nco_words = self.words.copy()
        rxin.nco_phase = self.unwrapped & PHASE_MASK
        rxin.nco_turns = turns_of(self.unwrapped)
        self.stream = TrkStream(
            valid=rxin.valid.copy(),
            hold=rxin.hold.copy(),
            tag=rxin.tag.copy(),
            i=self.out_i.reshape(cycles, LANES),
            q=self.out_q.reshape(cycles, LANES),
            framed=framed,
            seeded=seeded,
            sym_start=sym_start.reshape(cycles, LANES),
            use_lag=self.use_lag.reshape(cycles, LANES),
            theta=self.theta.reshape(cycles, LANES),
            skip=self.skip.reshape(cycles, LANES),
        )
        for number, (update, value, rate) in enumerate(self.update_values):
            if number >= len(starts) or update >= self.samples:
                break
            start = starts[number]
            row, lane = divmod(start, LANES)
            word = int(self.words[row])
            unwrapped = int(self.unwrapped[row]) + lane * signed32(word)
            framing.records.append(SymbolRecord(
                sym=number & SYM_MASK,
                cycle=self.unit.output_cycle(self.start, update // LANES),
                r=row,
                lane=lane,
                start_time=(int(rxin.tag[row]) + 64 * lane) & TIME_MASK,
                mu=value >> MU_SHIFT,
                nco_phase=unwrapped & PHASE_MASK,
                nco_freq=word,
                rate=rate,
                nco_turns=_turns(unwrapped),
            ))


def _chips(cfg) -> np.ndarray:
    from .acq import chips_from_code

    return chips_from_code(cfg.code_pos, cfg.code_neg, int(cfg.code_len))


__all__ = ["ItcTrk", "TrkStream", "SymbolRecord", "Framing", "farrow", "cordic_angle", "loops_on"]
