from __future__ import annotations

import os
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from model import acq
from model.acq import AcqStream
from model.cir import Accumulation
from model.fpd import FpdResult
from model.receive import RxConfig
from model.sfd import Decision, ItcSfd, SfdResult
from model.timebase import LANES, TIME_MASK
from model.trk import SymbolRecord

CLOCK_NS = 3
SYM_NONE = 0xFFFF
SYM_MASK = 0xFFFF
Y_MAX = 127 * 64
TIMESTAMP_LIMIT = 600
DECISIONS = {0: 0, 1: 1, 3: -1}
DECISION_DELAY = 3
REF_COUNT = 64
REF_SHIFT = 6
COUNT_DELAY = 2
DONE_DELAY = 10
FIRST_PATH_AFTER_DONE = 100
RESULT_AFTER_MATCH = 8
TAIL_CYCLES = 80
PPM_40_RATE = 171_799


@dataclass
class Stream:
    valid: np.ndarray
    hold: np.ndarray
    framed: np.ndarray
    seeded: np.ndarray
    sym: np.ndarray
    use_lag: np.ndarray
    sym_start: np.ndarray
    tap: np.ndarray
    y_i: np.ndarray
    y_q: np.ndarray
    start: np.ndarray | None = None   # a start command in the cycle of the word
    abort: np.ndarray | None = None   # an abort command in the cycle of the word


@dataclass
class Events:
    """Side inputs by stream cycle: symbol records, the first-path result and the accumulation status."""

    records: dict = field(default_factory=dict)    # cycle -> (sym, time, mu, rate, phase, freq)
    first_path: tuple | None = None                # (cycle, offset, frac)
    acc_done: tuple | None = None                  # (cycle, last_sym)
    acc_count: np.ndarray | None = None            # by cycle
    last_sym: np.ndarray | None = None             # by cycle
    acc_first: int | None = None                   # first symbol of the final accumulation
    stale_first_path: dict = field(default_factory=dict)  # cycle -> (offset, frac) of further results
    stale_done: set = field(default_factory=set)        # cycles of further acc_done pulses
    final_ahead: int = 0                           # final_sym - last_sym, the symbols that owed lanes add


@dataclass
class Frame:
    preamble: int                 # framed preamble symbols before the pattern
    after: int = 6                # symbols after the pattern
    tail: tuple = ()              # values of the symbols after the pattern, all +1 when empty
    amplitude: float = 3000.0
    noise: float = 150.0
    phase: float = 0.7
    rotation: float = 0.0         # carrier drift per symbol, radians
    rotation_unseeded: float | None = None  # drift per symbol ahead of the seed
    lead_cycles: int = 30
    record_shift: int = 0         # record cycle relative to the symbol start in the stream
    holds: tuple = ()             # (symbol, lane offset of the hold start, cycles)
    start_time: int = (1 << 40) - 5000
    mu_values: tuple = (0,)
    rates: tuple = (0,)
    seed_symbol: int = 0          # seeded from one cycle ahead of this symbol's start
    acc_first: int | None = None  # first accumulated symbol, 8 ahead of the last when None
    acc_last: int | None = None   # last accumulated symbol, None for no accumulation
    acc_restart: int | None = None  # the count drops to 0 and starts again at this symbol
    acc_cycle: int | None = None  # acc_done cycle, DONE_DELAY after the last count step when None
    fp_offset: int = -3
    fp_frac: int = 0
    fp_after: int = FIRST_PATH_AFTER_DONE
    body: tuple = ()              # symbols between the preamble and the pattern
    slips: tuple = ()             # (symbol, +1 or -1): an extra lag at slip_tap, or tap N - 1 lost
    slip_tap: int = 0


def seed() -> int:
    return int(os.environ.get("CIR_SEED", "1"))


def config(length: int, peak_tap: int, pattern: tuple, match_min: int, sb_window: int = 0) -> RxConfig:
    return RxConfig(code=(1,) * length, peak_tap=peak_tap, pattern=pattern, match_min=match_min,
                    sb_window=sb_window)


def symbol_values(cfg: RxConfig, frame: Frame) -> list[int]:
    tail = list(frame.tail) if frame.tail else [1] * frame.after
    return [1] * frame.preamble + list(frame.body) + list(cfg.pattern) + tail


def generate(rng, cfg: RxConfig, frame: Frame):
    n_taps = cfg.period
    symbols = symbol_values(cfg, frame)

    # every record must land inside the stream
    lead = max(frame.lead_cycles, -frame.record_shift + 2)
    lanes = []
    tap = 0
    for _ in range(3 * lead):
        lanes.append([0, 1, 0, tap, SYM_NONE, 0, 0])
        tap = (tap + 1) % n_taps
    starts = []
    angle = frame.phase
    unseeded = frame.rotation if frame.rotation_unseeded is None else frame.rotation_unseeded
    for k, value in enumerate(symbols):
        starts.append(len(lanes) // 3)
        if k:
            angle += unseeded if k <= frame.seed_symbol else frame.rotation
        slip = dict(frame.slips).get(k, 0)
        for t in range(n_taps):
            if slip < 0 and t == n_taps - 1:
                continue
            if slip > 0 and t == frame.slip_tap:
                lanes.append([1, 0, 0, t, k, int(round(rng.normal(0, frame.noise))),
                              int(round(rng.normal(0, frame.noise)))])
            y_i = y_q = 0
            if t == cfg.peak_tap:
                y_i = value * frame.amplitude * np.cos(angle) + rng.normal(0, frame.noise)
                y_q = value * frame.amplitude * np.sin(angle) + rng.normal(0, frame.noise)
            else:
                y_i = rng.normal(0, frame.noise)
                y_q = rng.normal(0, frame.noise)
            lanes.append([1, 1, 1 if t == 0 else 0, t, k,
                          int(np.clip(round(y_i), -Y_MAX, Y_MAX)),
                          int(np.clip(round(y_q), -Y_MAX, Y_MAX))])
    while len(lanes) % 3:
        lanes.append([1, 1, 0, 0, len(symbols) - 1, 0, 0])
    ends = len(lanes) // 3

    # accumulation steps, acc_done and the first-path result
    steps = []
    done = None
    first = None
    if frame.acc_last is not None:
        first = frame.acc_first if frame.acc_first is not None else max(0, frame.acc_last - 7)
        base = first
        for k in range(first, frame.acc_last + 1):
            at = starts[k + 1] + COUNT_DELAY
            if frame.acc_restart is not None and k == frame.acc_restart:
                steps.append((starts[k] + COUNT_DELAY + 3, 0, k - 1))
                base = k
            steps.append((at, k - base + 1, k))
        first = base
        done_cycle = frame.acc_cycle if frame.acc_cycle is not None else steps[-1][0] + DONE_DELAY - COUNT_DELAY
        done = (done_cycle, frame.acc_last)
    first_path = None
    if done is not None:
        first_path = (done[0] + frame.fp_after, frame.fp_offset, frame.fp_frac)
    cycles = max(ends, first_path[0] if first_path else 0) + TAIL_CYCLES
    while len(lanes) < 3 * cycles:
        lanes.append([1, 1, 0, 0, len(symbols) - 1, 0, 0])

    table = np.array(lanes, dtype=np.int64).reshape(cycles, 3, 7)
    valid = np.ones(cycles, dtype=np.int64)
    framed = np.zeros(cycles, dtype=np.int64)
    framed[starts[0]:] = 1
    seeded = np.zeros(cycles, dtype=np.int64)
    seed_at = starts[frame.seed_symbol] - 1 if frame.seed_symbol < len(starts) else cycles
    seeded[seed_at:] = 1
    hold = np.zeros(cycles, dtype=np.int64)
    for symbol, offset, length in frame.holds:
        at = starts[symbol] + offset
        hold[at:at + length] = 1
    sym = table[:, 0, 4].copy()
    stream = Stream(valid, hold, framed, seeded, sym, table[:, :, 1].copy(), table[:, :, 2].copy(),
                    table[:, :, 3].copy(), table[:, :, 5].copy(), table[:, :, 6].copy())

    events = Events(first_path=first_path, acc_done=done, acc_first=first)
    events.acc_count = np.zeros(cycles, dtype=np.int64)
    events.last_sym = np.zeros(cycles, dtype=np.int64)
    for at, count, last in steps:
        events.acc_count[at:] = count
        events.last_sym[at:] = last & SYM_MASK
    for k, at in enumerate(starts):
        cycle = at + frame.record_shift
        mu = frame.mu_values[k % len(frame.mu_values)]
        rate = frame.rates[k % len(frame.rates)]
        time = (frame.start_time + 64 * n_taps * k) % (1 << 40)
        phase = int(rng.integers(0, 1 << 32))
        freq = int(rng.integers(0, 1 << 32))
        assert 0 <= cycle < cycles, f"record of symbol {k} at cycle {cycle} lies outside the stream"
        events.records[cycle] = (k, time, mu & 0xFFFF, rate & 0xFFFFFFFF, phase, freq)
    return stream, events, starts


def move_acc_done(events: Events, cycle: int, frame: Frame) -> None:
    """acc_done in another cycle, with the first-path result after it."""
    events.acc_done = (cycle, events.acc_done[1])
    events.first_path = (cycle + frame.fp_after, frame.fp_offset, frame.fp_frac)


def write_hex(stream: Stream, events: Events, path: str) -> None:
    with open(path, "w") as out:
        for c in range(len(stream.valid)):
            word = 0

            def push(value, bits):
                nonlocal word
                word = (word << bits) | (int(value) & ((1 << bits) - 1))

            push(stream.valid[c], 1)
            push(stream.hold[c], 1)
            push(stream.framed[c], 1)
            push(stream.seeded[c], 1)
            push(stream.sym[c], 16)
            for k in (2, 1, 0):
                push(stream.use_lag[c, k], 1)
            for k in (2, 1, 0):
                push(stream.sym_start[c, k], 1)
            for arr in (stream.tap, stream.y_i, stream.y_q):
                for k in (2, 1, 0):
                    push(arr[c, k], 16)
            record = events.records.get(c)
            push(record is not None, 1)
            push(record[0] if record else 0, 16)
            push(record[1] if record else 0, 48)
            push(record[2] if record else 0, 16)
            push(record[3] if record else 0, 32)
            push(record[4] if record else 0, 32)
            push(record[5] if record else 0, 32)
            first = events.first_path
            if first is None or first[0] != c:
                first = (c, *events.stale_first_path[c]) if c in events.stale_first_path else None
            push(first is not None, 1)
            push(first[1] if first else 0, 16)
            push(first[2] if first else 0, 8)
            done = events.acc_done
            push((done is not None and done[0] == c) or c in events.stale_done, 1)
            push(events.acc_count[c], 16)
            push(events.last_sym[c], 16)
            push(stream.start is not None and stream.start[c], 1)
            push(stream.abort is not None and stream.abort[c], 1)
            out.write(f"{word:x}\n")


def read_record(path: str):
    decisions, match, result = [], None, None
    negated: list[int] = []
    results: list[list[int]] = []
    matches: list[int] = []
    with open(path) as source:
        for line in source:
            parts = line.split()
            if parts[0] == "S":
                decisions.append((int(parts[1]), int(parts[2]), DECISIONS[int(parts[3])]))
            elif parts[0] == "M":
                match = int(parts[1])
                matches.append(match)
            elif parts[0] == "N":
                negated.append(int(parts[1]))
            elif parts[0] == "R":
                result = [int(v) for v in parts[1:]]
                results.append(result)
    return Seen(decisions, match, result, negated, matches, results)


@dataclass
class Seen:
    """What the testbench recorded: unpacks as (decisions, match, result) of the last receive."""

    decisions: list
    match: int | None
    result: list | None
    negated: list
    matches: list
    results: list

    def __iter__(self):
        return iter((self.decisions, self.match, self.result))


# model adapters

def signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def model_stream(stream: Stream) -> AcqStream:
    """The played stream as the model's acq_unit_stream, stream cycle c at clock cycle c."""
    cycles = len(stream.valid)
    starts = stream.sym_start.astype(bool)
    later = np.zeros((cycles, LANES), dtype=np.int64)
    later[:, 1:] = np.cumsum(starts[:, 1:], axis=1)
    zeros = np.zeros((cycles, LANES), dtype=np.int64)
    return AcqStream(
        offset=0,
        valid=stream.valid.astype(bool),
        hold=stream.hold.astype(bool),
        framed=stream.framed.astype(bool),
        seeded=stream.seeded.astype(bool),
        tag=np.zeros(cycles, dtype=np.int64),
        y_i=stream.y_i.astype(np.int64),
        y_q=stream.y_q.astype(np.int64),
        energy=zeros,
        eps=zeros,
        tap=stream.tap.astype(np.int64),
        sym=(stream.sym[:, None] + later) & SYM_MASK,
        sym_start=starts,
        use_lag=stream.use_lag.astype(bool),
    )


def model_inputs(events: Events):
    """Records, first-path result and accumulation outcome in the model's types."""
    records = [SymbolRecord(sym=sym, cycle=cycle, r=cycle, lane=0, start_time=time & TIME_MASK,
                            mu=signed(mu, 16), nco_phase=phase, nco_freq=freq, rate=signed(rate, 32))
               for cycle, (sym, time, mu, rate, phase, freq) in sorted(events.records.items())]
    fpd = None
    if events.first_path is not None:
        cycle, offset, frac = events.first_path
        fpd = FpdResult(cycle=cycle, peak_tap=0, peak_mag=0, noise=0, threshold=0, fp_tap=0, fp_offset=offset,
                        fp_frac=frac, fp_i=(0, 0, 0), fp_q=(0, 0, 0), noise_words=0, searchback_words=0)
    if events.acc_done is None:
        accumulation = Accumulation(bank_i=None, bank_q=None, count=0, done_cycle=None, lock_cycle=None,
                                    last_sym=int(events.last_sym[-1]), first_sym=None)
    else:
        done_cycle, last_sym = events.acc_done
        count = int(events.acc_count[done_cycle])
        assert (last_sym - events.acc_first + 1) & SYM_MASK == count, "acc_done before the last count step"
        accumulation = Accumulation(bank_i=None, bank_q=None, count=count, done_cycle=done_cycle,
                                    lock_cycle=None, last_sym=last_sym, first_sym=events.acc_first,
                                    final_sym=(last_sym + events.final_ahead) & SYM_MASK)
    return records, fpd, accumulation


def expect(cfg: RxConfig, stream: Stream, events: Events, decisions=None) -> SfdResult:
    records, fpd, accumulation = model_inputs(events)
    return ItcSfd().run(cfg, model_stream(stream), records, fpd, accumulation, decisions)


# decisions and match written from the start-of-frame specification, apart from the model

def negated_threshold(pattern, match_min: int) -> int:
    """T_neg: above the negated agreement of every noiseless preamble window running into the pattern."""
    length = len(pattern)
    peak = 0
    for j in range(length + 1):
        window = [1] * (length - j) + list(pattern[:j])
        peak = max(peak, sum(window[m] == -pattern[m] for m in range(length)))
    return max(match_min, peak + 1)


RUN_MIN = 16
RUN_TOLERANCE = 16
HEAD_LENGTH = 16
HEAD_SKIP = 4
HEAD_OTHERS = 1
RUN_STOP = (1 << 16) - 1


@dataclass
class Specified:
    decisions: list
    match_sym: int | None
    match_cycle: int | None
    restart_cycle: int | None
    negated_cycle: int | None   # cycle of the decision whose window refused the frame, either reason
    tie: bool                   # both counts reached their thresholds on the match decision
    refusal: str | None = None  # "run" or "negated"
    refused_sym: int | None = None

    @property
    def given(self) -> tuple:
        """Decisions, match and refusal in the form the model takes them."""
        refused_cycle = self.negated_cycle
        return (self.decisions, self.match_sym, self.match_cycle,
                (self.refused_sym, refused_cycle, self.refusal) if refused_cycle is not None else ())


def specified_decisions(cfg: RxConfig, stream: Stream, restart: bool = True):
    """(decisions, match symbol, match cycle, cycle of the restart prompt) of one receive."""
    spec = specified(cfg, stream, restart)
    return spec.decisions, spec.match_sym, spec.match_cycle, spec.restart_cycle


def specified(cfg: RxConfig, stream: Stream, restart: bool = True, since_restart: bool = True,
              threshold: int | None = None) -> Specified:
    """One receive: since_restart False and another threshold give the negated rules that the design replaced,
    without numbers or run."""
    pattern = list(cfg.pattern)
    length = len(pattern)
    t_neg = negated_threshold(pattern, cfg.match_min) if threshold is None else threshold
    s_i = s_q = n = 0
    sym_seen = False
    restarted = False
    restart_cycle = None
    match_sym = match_cycle = None
    refused_cycle = refused_sym = refusal = None
    tie = False
    number = None               # number of the next decision, None before the seeded restart
    numbered: list[int] = []    # decisions from the restart's own on
    history: list[int] = []
    decisions: list[Decision] = []
    for c in range(len(stream.valid)):
        if not (stream.valid[c] and stream.framed[c]):
            continue
        lanes = [lane for lane in range(LANES)
                 if stream.tap[c, lane] == cfg.peak_tap and stream.use_lag[c, lane]]
        starts = stream.sym_start[c].astype(bool)
        held = bool(stream.hold[c])
        searching = match_sym is None and refused_cycle is None
        if lanes and (sym_seen or starts[:lanes[0] + 1].any()):
            lane = lanes[0]
            y_i = int(stream.y_i[c, lane])
            y_q = int(stream.y_q[c, lane])
            sym = int(stream.sym[c] + np.count_nonzero(starts[1:lane + 1])) & SYM_MASK
            if restart and stream.seeded[c] and not restarted:
                restarted = True
                restart_cycle = c
                if match_sym is None:
                    s_i = s_q = n = 0
                if searching:
                    number, numbered = 0, []
            if held:
                value = 0
            elif n == 0:
                value = 1
            else:
                z = y_i * s_i + y_q * s_q
                power = s_i * s_i + s_q * s_q
                value = 1 if 2 * n * z > power else -1 if 2 * n * z < -power else 0
            if value and match_sym is None:
                if n < REF_COUNT:
                    n += 1
                else:
                    s_i -= s_i >> REF_SHIFT
                    s_q -= s_q >> REF_SHIFT
                s_i += value * y_i
                s_q += value * y_q
            decisions.append(Decision(sym, value, c + DECISION_DELAY, y_i, y_q))
            history.append(value)
            if searching and not since_restart:
                # the replaced negated rule: every window of the receive, no run
                window = history[-length:]
                if len(window) == length:
                    count = sum(window[m] == pattern[m] for m in range(length))
                    negated = sum(window[m] == -pattern[m] for m in range(length))
                    if count >= cfg.match_min:
                        match_sym, match_cycle, tie = sym, c + DECISION_DELAY, negated >= t_neg
                    elif negated >= t_neg:
                        refused_cycle, refused_sym, refusal = c + DECISION_DELAY, sym, "negated"
            elif searching and number is not None:
                numbered.append(value)
                i = number
                number += 1
                if i >= length - 1:
                    window = numbered[i - length + 1:i + 1]
                    run = numbered[1:i - length + 1]
                    count = sum(window[m] == pattern[m] for m in range(length))
                    negated = sum(window[m] == -pattern[m] for m in range(length))
                    others = sum(v != 1 for v in run)
                    head = sum(v != 1 for v in run[HEAD_SKIP:HEAD_LENGTH])
                    # both counts stop at 2^16 - 1, and a stopped run is not qualified
                    qualified = (len(run) >= RUN_MIN and head <= HEAD_OTHERS and RUN_TOLERANCE * others <= len(run)
                                 and len(run) < RUN_STOP)
                    if count >= cfg.match_min and qualified:
                        match_sym, match_cycle, tie = sym, c + DECISION_DELAY, negated >= t_neg
                    elif count >= cfg.match_min:
                        refused_cycle, refused_sym, refusal = c + DECISION_DELAY, sym, "run"
                    elif negated >= t_neg:
                        refused_cycle, refused_sym, refusal = c + DECISION_DELAY, sym, "negated"
        sym_seen = sym_seen or bool(starts.any())

        # a held cycle clears the reference and restarts the numbers
        if held:
            if match_sym is None:
                s_i = s_q = n = 0
            if number is not None and match_sym is None and refused_cycle is None:
                number, numbered = 0, []
    return Specified(decisions, match_sym, match_cycle, restart_cycle, refused_cycle, tie, refusal, refused_sym)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.load = self.go = self.stop = 0

    async def receive(self, cfg: RxConfig, stream: Stream, events: Events):
        dut = self.dut
        write_hex(stream, events, "sfd_in.hex")
        dut.code_len.value = cfg.code_len
        dut.peak_tap.value = cfg.peak_tap
        dut.sb_window.value = cfg.sb_window
        dut.final_ahead.value = events.final_ahead
        dut.sfd_len.value = cfg.sfd_len
        dut.sfd_pos.value = cfg.sfd_pos
        dut.sfd_neg.value = cfg.sfd_neg
        dut.match_min.value = cfg.match_min
        dut.length.value = len(stream.valid)
        self.load ^= 1
        dut.load_request.value = self.load
        await ClockCycles(dut.clk, 2)
        self.go ^= 1
        dut.go_request.value = self.go
        await ClockCycles(dut.clk, len(stream.valid) + 4)
        self.stop ^= 1
        dut.stop_request.value = self.stop
        await ClockCycles(dut.clk, 3)
        return read_record("sfd_out.txt")


async def start_bench(dut) -> Bench:
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.load_request.value = 0
    dut.go_request.value = 0
    dut.stop_request.value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    return Bench(dut)


def check(dut, cfg, stream, events, seen, starts, expect_short=None, expect_match=True,
          decisions=None) -> SfdResult:
    want = expect(cfg, stream, events, decisions)
    decided, match, result = seen

    # decisions after the match use the frozen reference
    model = [(d.cycle, d.sym, d.value) for d in want.decisions + want.after_match]
    assert decided == model, (
        f"decisions differ: first mismatch "
        f"{next(((a, b) for a, b in zip(decided, model) if a != b), None)}, "
        f"{len(decided)} seen, {len(model)} expected")
    assert match == want.match_cycle, f"match at {match}, expected {want.match_cycle}"
    if expect_match:
        assert match is not None, "pattern not found"
    if want.cycle is None:
        assert result is None, f"unexpected result {result}"
        return want
    assert result is not None, "no result"
    (cycle, short, stamp, marker_sym, rec_sym, rec_time, rec_mu, rec_rate, rec_phase, rec_freq,
     centre_time, centre_phase, centre_freq) = result
    expected = (want.cycle, int(want.cir_short), want.timestamp, want.marker_sym)
    assert (cycle, short, stamp, marker_sym) == expected, (
        f"result (cycle, cir_short, timestamp, marker_sym) {(cycle, short, stamp, marker_sym)}, "
        f"expected {expected}")
    marker = want.marker
    seen_record = (rec_sym, rec_time, signed(rec_mu, 16), signed(rec_rate, 32), rec_phase, rec_freq)
    want_record = (marker.sym, marker.start_time, marker.mu, marker.rate, marker.nco_phase, marker.nco_freq)
    assert seen_record == want_record, f"marker record {seen_record}, expected {want_record}"
    centre = (want.centre.time, want.centre.phase, want.centre.freq)
    assert (centre_time, centre_phase, centre_freq) == centre, (
        f"centre (time, phase, freq) {(centre_time, centre_phase, centre_freq)}, expected {centre}")
    if expect_short is not None:
        assert short == expect_short, f"cir_short {short}, the case is built for {expect_short}"
    if not short:
        assert centre_time != 0 and stamp != 0, "timestamp or centre time left at 0"
        dut._log.info("timestamp %d cycles after the marker start at the correlator output, "
                      "p = %d, L = %d", cycle - starts[marker_sym], cfg.peak_tap, cfg.code_len)
    return want


def held_runs(stream: Stream, before: int) -> int:
    """Runs of framed held cycles before a stream cycle."""
    held = (stream.valid & stream.framed & stream.hold)[:before].astype(np.int64)
    return int(np.count_nonzero(np.diff(np.concatenate([[0], held])) == 1))


def tracked(cfg: RxConfig) -> int:
    """Record shift of a symbol start issued by tracking as its tap-0 sample enters the correlator."""
    return -acq.latency(cfg.code_len)


async def pattern_receives(dut, records_tracked: bool) -> None:
    rng = np.random.default_rng(seed() + 10)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=4, pattern=(1, 0, -1, -1), match_min=4)
    frame = Frame(preamble=30, acc_first=6, acc_last=20, fp_offset=-5, fp_frac=-17,
                  mu_values=(0, 127, 128, -129, 32767, -32768),
                  rates=(PPM_40_RATE, -PPM_40_RATE, 3, -1),
                  record_shift=tracked(cfg) if records_tracked else 0)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    want = check(dut, cfg, stream, events, seen, starts, expect_short=0)
    assert want.marker_sym == 34

    # a late peak tap: the marker record arrives before the match, extreme rates
    cfg = config(8, peak_tap=63, pattern=(1, -1, 1, -1, -1, 1, -1, 1), match_min=7)
    frame = Frame(preamble=25, record_shift=tracked(cfg), acc_last=15, fp_offset=30, fp_frac=63,
                  rotation=0.05, mu_values=(-8000, 9000, 1), rates=((1 << 31) - 1, -(1 << 31), 12345))
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    check(dut, cfg, stream, events, seen, starts, expect_short=0)


@cocotb.test()
async def preamble_and_pattern(dut):
    """A pattern with 0 and -1 symbols, soft match, record before and after the match."""
    await pattern_receives(dut, records_tracked=False)


@cocotb.test()
async def preamble_and_pattern_tracked(dut):
    """The same receives with every record as far ahead as tracking issues it."""
    await pattern_receives(dut, records_tracked=True)


@cocotb.test()
async def long_code_latency(dut):
    """L = 127 with the peak at N - 1: the timestamp latency after the pattern."""
    rng = np.random.default_rng(seed() + 11)
    bench = await start_bench(dut)
    cfg = config(127, peak_tap=1015, pattern=(1, 1, -1, -1), match_min=4)
    frame = Frame(preamble=20, after=2, acc_first=0, acc_last=1, fp_offset=-400, rates=(-PPM_40_RATE,),
                  record_shift=tracked(cfg), lead_cycles=10)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    check(dut, cfg, stream, events, seen, starts, expect_short=0)
    decisions, match, result = seen

    # the marker start reaches the correlator input, where tracking issues its record,
    # the correlator latency ahead of the output
    marker = frame.preamble + cfg.sfd_len
    latency = result[0] - (starts[marker] + tracked(cfg))
    dut._log.info("L = 127, p = N - 1: result %d cycles after the pattern ends at the "
                  "correlator input", latency)
    # the match 3 cycles after the last pattern prompt leaves the correlator, the result 8 after the match
    n_taps = cfg.period
    bound = (cfg.peak_tap + 2 - n_taps) // 3 + acq.latency(cfg.code_len) + DECISION_DELAY + RESULT_AFTER_MATCH
    assert latency <= bound, f"timestamp {latency} cycles after the marker record, bound {bound}"
    assert latency <= TIMESTAMP_LIMIT


async def short_receives(dut, records_tracked: bool) -> None:
    rng = np.random.default_rng(seed() + 12)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=10, pattern=(1, -1, -1, -1), match_min=4)

    # first pattern symbol is 20: last accumulated 20 is short, 19 is not
    for last, short in ((20, 1), (19, 0), (None, 1)):
        frame = Frame(preamble=20, acc_last=last, record_shift=tracked(cfg) if records_tracked else 0)
        stream, events, starts = generate(rng, cfg, frame)
        seen = await bench.receive(cfg, stream, events)
        check(dut, cfg, stream, events, seen, starts, expect_short=short)


@cocotb.test()
async def cir_short_owed(dut):
    """Owed lanes in the first pattern symbol are short, in the last preamble symbol not. With the taps read
    below the peak wrapping through tap 0 (p < W + 4) the boundary is one symbol earlier."""
    rng = np.random.default_rng(seed() + 14)
    bench = await start_bench(dut)
    # first pattern symbol is 20
    cases = (
        (10, 0, 17, 3, 1), (10, 0, 17, 2, 0),
        (3, 0, 17, 2, 1), (3, 0, 17, 1, 0), (3, 0, 19, 0, 1), (3, 0, 18, 0, 0), (4, 0, 19, 0, 0),
        (10, 7, 17, 2, 1), (10, 7, 17, 1, 0), (10, 6, 19, 0, 0),
        (40, 63, 17, 3, 1), (40, 63, 17, 2, 0),
    )
    for peak_tap, window, last, ahead, short in cases:
        cfg = config(8, peak_tap=peak_tap, pattern=(1, -1, -1, -1), match_min=4, sb_window=window)
        frame = Frame(preamble=20, acc_last=last)
        stream, events, starts = generate(rng, cfg, frame)
        events.final_ahead = ahead
        seen = await bench.receive(cfg, stream, events)
        check(dut, cfg, stream, events, seen, starts, expect_short=short)


@cocotb.test()
async def cir_short_rule(dut):
    """Accumulation into the pattern, accumulation not done, and the boundary symbol."""
    await short_receives(dut, records_tracked=False)


@cocotb.test()
async def cir_short_rule_tracked(dut):
    """The same receives with every record as far ahead as tracking issues it."""
    await short_receives(dut, records_tracked=True)


async def match_cycle_receive(dut, records_tracked: bool) -> None:
    rng = np.random.default_rng(seed() + 12 + 99)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=10, pattern=(1, -1, -1, -1), match_min=4)
    frame = Frame(preamble=20, acc_last=19, record_shift=tracked(cfg) if records_tracked else 0)
    stream, events, starts = generate(rng, cfg, frame)
    _, _, match_cycle = ItcSfd().decide(cfg, model_stream(stream))
    assert match_cycle is not None, "the model finds no match in the case"
    move_acc_done(events, match_cycle, frame)
    seen = await bench.receive(cfg, stream, events)
    check(dut, cfg, stream, events, seen, starts, expect_short=1)


@cocotb.test()
async def cir_short_match_cycle(dut):
    """acc_done in the cycle of the match is not seen before it, so the CIR is short."""
    await match_cycle_receive(dut, records_tracked=False)


@cocotb.test()
async def cir_short_match_cycle_tracked(dut):
    """The same receive with every record as far ahead as tracking issues it."""
    await match_cycle_receive(dut, records_tracked=True)


async def gain_step_receive(dut, records_tracked: bool) -> None:
    rng = np.random.default_rng(seed() + 13)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=20, pattern=(1, -1, 1, 0, -1, -1), match_min=5)
    frame = Frame(preamble=90, amplitude=900, noise=300, holds=((3, 2, 4), (40, 10, 8), (70, 6, 1)),
                  acc_first=36, acc_restart=42, acc_last=80, rotation=0.02, rates=(-PPM_40_RATE, 7),
                  mu_values=(100, -300, 2000), record_shift=tracked(cfg) if records_tracked else 0)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    want = check(dut, cfg, stream, events, seen, starts, expect_match=False)
    before = len(stream.valid) if want.match_cycle is None else want.match_cycle
    assert held_runs(stream, before) >= 3, "the plan must clear the reference three times"


@cocotb.test()
async def gain_steps_and_noise(dut):
    """Held cycles clear the reference and the accumulation restarts; noisy prompts, a soft match."""
    await gain_step_receive(dut, records_tracked=False)


@cocotb.test()
async def gain_steps_and_noise_tracked(dut):
    """The same receive with every record as far ahead as tracking issues it."""
    await gain_step_receive(dut, records_tracked=True)


@cocotb.test()
async def prompt_repeated(dut):
    """Symbols of N + 1 lags that repeat the prompt lag with use_lag clear, one in the pattern."""
    rng = np.random.default_rng(seed() + 14)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=20, pattern=(1, -1, 1, -1), match_min=4)
    frame = Frame(preamble=20, acc_last=10, record_shift=tracked(cfg),
                  slips=((5, 1), (12, 1), (21, 1)), slip_tap=20)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    check(dut, cfg, stream, events, seen, starts, expect_short=0)


@cocotb.test()
async def prompt_lost(dut):
    """A preamble symbol of N - 1 lags with p = N - 1 gets no decision."""
    rng = np.random.default_rng(seed() + 15)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=63, pattern=(1, -1, 1, -1), match_min=4)
    frame = Frame(preamble=20, acc_last=10, record_shift=tracked(cfg), slips=((7, -1),))
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    want = check(dut, cfg, stream, events, seen, starts, expect_short=0)
    assert 7 not in [decision.sym for decision in want.decisions], "symbol 7 keeps its prompt lag"


@cocotb.test()
async def decisions_without_match(dut):
    """match_min above M: every symbol is decided, and the reference runs past 64 updates."""
    rng = np.random.default_rng(seed() + 16)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=7, pattern=(1, -1, 1, -1), match_min=5)
    body = tuple(int(v) for v in rng.choice([1, -1, 0], size=160, p=[0.45, 0.45, 0.1]))
    frame = Frame(preamble=8, body=body, amplitude=2500, noise=350, rotation=0.004,
                  holds=((60, 3, 2), (120, 20, 3)), record_shift=tracked(cfg), acc_last=4)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    want = check(dut, cfg, stream, events, seen, starts, expect_match=False)
    values = [decision.value for decision in want.decisions]
    assert want.match_cycle is None and min(values) == -1 and values.count(0) > 0

    # full-scale prompts keep the reference inside its 21 bits
    cfg = config(31, peak_tap=40, pattern=(1, 1, -1, -1), match_min=5)
    body = tuple(int(v) for v in rng.choice([1, -1], size=100))
    frame = Frame(preamble=4, body=body, amplitude=8000, noise=60, phase=2.2, rotation=-0.003,
                  record_shift=tracked(cfg), acc_last=2)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    check(dut, cfg, stream, events, seen, starts, expect_match=False)


# seeded restart of the reference

SEED_CFG = dict(length=8, peak_tap=29, pattern=(1, -1, 1, 1, -1, -1, 1, -1), match_min=8)
SEED_SYMBOL = 14
SEED_ROTATION = 2.04
SEED_KINDS = ("restart", "held restart", "seed after the pattern", "restart again")


def seeded_frames(rng):
    """(cfg, frame, stream, events, starts) of the seeded receives, played back to back."""
    cfg = config(**SEED_CFG)
    receives = []

    # about 117 degrees per symbol ahead of the seed, as at 40 ppm and L = 127
    frame = Frame(preamble=40, seed_symbol=SEED_SYMBOL, rotation_unseeded=SEED_ROTATION, rotation=0.01,
                  acc_first=SEED_SYMBOL, acc_last=30, tail=(1, -1, -1, 1, -1, 1), record_shift=tracked(cfg),
                  rates=(PPM_40_RATE,), mu_values=(40, -40, 900))
    receives.append((cfg, frame, *generate(rng, cfg, frame)))

    # the restart prompt in a held cycle
    stream, events, starts = generate(rng, cfg, frame)
    _, _, _, restart_cycle = specified_decisions(cfg, stream)
    stream.hold[restart_cycle] = 1
    receives.append((cfg, frame, stream, events, starts))

    # a seed after the pattern numbers no window that could match
    frame = Frame(preamble=30, seed_symbol=30 + len(cfg.pattern) + 2, rotation=0.03, acc_first=8, acc_last=24,
                  tail=(1, -1, -1, 1, -1, 1), record_shift=tracked(cfg))
    receives.append((cfg, frame, *generate(rng, cfg, frame)))

    # the first receive again: the restart flag of the earlier receives must not carry over
    receives.append(receives[0])
    return receives


@cocotb.test()
async def seeded_restart(dut):
    """The first seeded prompt clears the reference before its decision, unless the match came first."""
    rng = np.random.default_rng(seed() + 17)
    bench = await start_bench(dut)
    receives = seeded_frames(rng)
    assert len(receives) == len(SEED_KINDS)
    for index, (cfg, frame, stream, events, starts) in enumerate(receives):
        dut._log.info("seeded receive: %s", SEED_KINDS[index])
        decisions, match_sym, match_cycle, restart_cycle = specified_decisions(cfg, stream)
        without, *_ = specified_decisions(cfg, stream, restart=False)
        seen = await bench.receive(cfg, stream, events)
        check(dut, cfg, stream, events, seen, starts, expect_short=0, expect_match=index != 2,
              decisions=(decisions, match_sym, match_cycle))
        restart = next(d for d in decisions if d.cycle == restart_cycle + DECISION_DELAY)
        held = bool(stream.hold[restart_cycle])
        if index in (0, len(SEED_KINDS) - 1):
            assert restart_cycle + DECISION_DELAY < match_cycle and restart.value == 1 and not held
            assert [d.value for d in decisions] != [d.value for d in without], "the restart changes nothing"
        elif index == 1:
            assert restart_cycle + DECISION_DELAY < match_cycle and restart.value == 0 and held
        elif index == 2:
            last_pattern = frame.preamble + cfg.sfd_len - 1
            assert restart.sym > last_pattern and restart.value == 1 and not held
            assert match_sym is None and seen.matches == [] and seen.negated == [] and seen.results == []
            assert any(d.value == -1 for d in decisions if d.cycle > restart.cycle), (
                "no -1 pattern symbol is decided after the restart")


# negated pattern, written from the specification apart from the model

def prompt_cycles(cfg: RxConfig, stream: Stream) -> list[int]:
    """Stream cycles that hold a prompt lane of a framed symbol."""
    spec = specified(cfg, stream)
    return [d.cycle - DECISION_DELAY for d in spec.decisions]


def check_negated(cfg: RxConfig, stream: Stream, seen: Seen, spec: Specified, until: int | None = None) -> None:
    """Decisions, no match, and the CIR-short result 8 cycles after the refusal, which the model also makes."""
    model = ItcSfd()
    model.decide(cfg, model_stream(stream))
    assert model.refused == (spec.refused_sym, spec.negated_cycle, spec.refusal), (
        f"model refusal {model.refused}, specified {(spec.refused_sym, spec.negated_cycle, spec.refusal)}")
    last = len(stream.valid) + 4 if until is None else until
    want = [(d.cycle, d.sym, d.value) for d in spec.decisions if d.cycle <= last]
    assert seen.decisions == want, (
        f"decisions differ: first mismatch "
        f"{next(((a, b) for a, b in zip(seen.decisions, want) if a != b), None)}, "
        f"{len(seen.decisions)} seen, {len(want)} expected")
    assert spec.match_cycle is None and spec.negated_cycle is not None
    assert seen.matches == [], f"match at {seen.matches} after a negated pattern"
    assert seen.negated == [spec.negated_cycle], f"negated match at {seen.negated}, expected {spec.negated_cycle}"
    cycle = spec.negated_cycle + RESULT_AFTER_MATCH
    if cycle > last:
        assert seen.results == [], f"result {seen.results} after the abort"
        return
    assert len(seen.results) == 1, f"results {seen.results}"
    result = seen.results[0]
    assert result[0] == cycle and result[1] == 1, f"result (cycle, cir_short) {result[:2]}, expected ({cycle}, 1)"
    assert result[2:] == [0] * (len(result) - 2), f"timestamp, marker and centre not 0: {result[2:]}"


H1_PATTERN = (-1, 1, 1, -1, 1, -1, -1, -1)  # no head, negated, equals a tail


def negated_frame(cfg: RxConfig, preamble: int = 24) -> Frame:
    """Seeded on pattern symbol 0, with the carrier turning fast ahead of the seed."""
    return Frame(preamble=preamble, seed_symbol=preamble, rotation_unseeded=SEED_ROTATION, rotation=0.01,
                 acc_first=4, acc_last=12, record_shift=tracked(cfg), after=10)


@cocotb.test()
async def negated_seed_on_pattern(dut):
    """A seed on a -1 first pattern symbol inverts the reference and ends the receive as CIR short."""
    rng = np.random.default_rng(seed() + 20)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=12, pattern=H1_PATTERN, match_min=8)
    frame = negated_frame(cfg)
    stream, events, starts = generate(rng, cfg, frame)
    spec = specified(cfg, stream)
    last_pattern = frame.preamble + cfg.sfd_len - 1
    assert spec.negated_cycle == next(d.cycle for d in spec.decisions if d.sym == last_pattern)
    seen = await bench.receive(cfg, stream, events)
    check_negated(cfg, stream, seen, spec)


@cocotb.test()
async def negated_zero_symbol(dut):
    """s = [-1 x7, 0] with match_min 6 has T_neg = 8, so a seed on symbol 0 still ends as CIR short."""
    rng = np.random.default_rng(seed() + 21)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=30, pattern=(-1,) * 7 + (0,), match_min=6)
    assert negated_threshold(cfg.pattern, cfg.match_min) == 8
    frame = negated_frame(cfg, preamble=20)
    stream, events, starts = generate(rng, cfg, frame)
    spec = specified(cfg, stream)
    assert spec.negated_cycle is not None
    seen = await bench.receive(cfg, stream, events)
    check_negated(cfg, stream, seen, spec)

    # a pattern of -1 symbols only is never found negated, and the +1 symbols after it, decided -1, match it
    # over a run whose head is the inverted pattern, so the frame is refused
    cfg = config(8, peak_tap=30, pattern=(-1,) * 8, match_min=6)
    assert negated_threshold(cfg.pattern, cfg.match_min) == 9
    frame = negated_frame(cfg, preamble=20)
    stream, events, starts = generate(rng, cfg, frame)
    spec = specified(cfg, stream)
    assert spec.match_sym is None and spec.refusal == "run"
    assert spec.refused_sym > frame.preamble + cfg.sfd_len - 1
    seen = await bench.receive(cfg, stream, events)
    check_negated(cfg, stream, seen, spec)


@cocotb.test()
async def negated_tie(dut):
    """The pattern and its negation complete on the same decision: the pattern wins."""
    rng = np.random.default_rng(seed() + 22)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=5, pattern=(0, 0, 0, -1, 0, 1, -1, 1), match_min=5)
    assert negated_threshold(cfg.pattern, cfg.match_min) == 5
    frame = Frame(preamble=32, body=(1, 1, 0, 0), acc_first=2, acc_last=8, record_shift=tracked(cfg))
    stream, events, starts = generate(rng, cfg, frame)
    spec = specified(cfg, stream)
    assert spec.tie and spec.negated_cycle is None, "the case has no tie"
    seen = await bench.receive(cfg, stream, events)
    check(dut, cfg, stream, events, seen, starts, expect_short=0,
          decisions=spec.given)
    assert seen.negated == []


# (carrier turn per symbol ahead of the seed, seed symbol, symbol whose decision the unrestricted count fires on)
BEFORE_SEED = ((np.pi / 2, 8, 8), (np.pi / 2, 10, 8), (1.9, 9, 11))


@cocotb.test()
async def negated_before_restart(dut):
    """Windows that start ahead of the seeded restart never count towards the negated pattern: a window that
    ends on the restart, one wholly before it and one that ends after it."""
    rng = np.random.default_rng(seed() + 23)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=40, pattern=(0, 1, 0, -1, 1, 0, 0, -1), match_min=6)
    assert negated_threshold(cfg.pattern, cfg.match_min) == 6
    for rotation, seed_symbol, fires in BEFORE_SEED:
        frame = Frame(preamble=64, seed_symbol=seed_symbol, rotation_unseeded=rotation, rotation=0.0, phase=0.3,
                      acc_first=seed_symbol + 2, acc_last=seed_symbol + 33, record_shift=tracked(cfg), noise=60)
        stream, events, starts = generate(rng, cfg, frame)
        spec = specified(cfg, stream)
        if rotation == np.pi / 2:
            # a quarter turn per symbol decides +1, 0, -1, 0 and so on
            values = [d.value for d in spec.decisions[:8]]
            assert values == [1, 0, -1, 0, 1, 0, -1, 0], f"pre-seed decisions {values}"
        unrestricted = specified(cfg, stream, since_restart=False)
        assert unrestricted.negated_cycle == spec.decisions[fires].cycle, "the case does not test the window rule"
        assert spec.negated_cycle is None and spec.match_sym == frame.preamble + cfg.sfd_len - 1
        dut._log.info("seed on symbol %d, unrestricted count fires on symbol %d", seed_symbol, fires)
        seen = await bench.receive(cfg, stream, events)
        check(dut, cfg, stream, events, seen, starts, expect_short=0,
              decisions=spec.given)
        assert seen.negated == []


@cocotb.test()
async def negated_clean_preamble(dut):
    """s = [-1 x4, +1 x4] with match_min 7: a clean preamble running into the pattern matches normally."""
    rng = np.random.default_rng(seed() + 24)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=17, pattern=(-1, -1, -1, -1, 1, 1, 1, 1), match_min=7)
    assert negated_threshold(cfg.pattern, cfg.match_min) == 9
    frame = Frame(preamble=24, seed_symbol=3, acc_first=5, acc_last=14, record_shift=tracked(cfg))
    stream, events, starts = generate(rng, cfg, frame)
    spec = specified(cfg, stream)
    before = specified(cfg, stream, threshold=max(cfg.match_min, cfg.pattern.count(-1) + 1))
    assert before.negated_cycle is not None, "the former threshold does not fire on the case"
    assert spec.negated_cycle is None and spec.match_sym == frame.preamble + cfg.sfd_len - 1
    seen = await bench.receive(cfg, stream, events)
    check(dut, cfg, stream, events, seen, starts, expect_short=0,
          decisions=spec.given)
    assert seen.negated == []


@cocotb.test()
async def negated_abort_boundary(dut):
    """The negated result comes in cycle m + 8: an abort in m + 7 removes it, one in m + 8 does not."""
    rng = np.random.default_rng(seed() + 25)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=12, pattern=H1_PATTERN, match_min=8)
    stream, events, starts = generate(rng, cfg, negated_frame(cfg))
    spec = specified(cfg, stream)
    for delay in (RESULT_AFTER_MATCH - 1, RESULT_AFTER_MATCH):
        abort_cycle = spec.negated_cycle + delay
        stream.abort = np.zeros(len(stream.valid), dtype=np.int64)
        stream.abort[abort_cycle] = 1
        dut._log.info("abort in cycle m + %d", delay)
        seen = await bench.receive(cfg, stream, events)
        check_negated(cfg, stream, seen, spec, until=abort_cycle)


# back-to-back receives started in mid-frame

def splice(parts):
    """Join streams, each cut after a number of words, with a start on the last word of every cut part."""
    streams, events, offsets = [], [], []
    offset = 0
    for stream, event, cut in parts:
        length = len(stream.valid) if cut is None else cut + 1
        streams.append((stream, length))
        events.append((event, length))
        offsets.append(offset)
        offset += length
    joined = Stream(*[np.concatenate([getattr(s, name)[:n] for s, n in streams])
                      for name in ("valid", "hold", "framed", "seeded", "sym", "use_lag", "sym_start", "tap",
                                   "y_i", "y_q")])
    joined.start = np.zeros(offset, dtype=np.int64)
    joined.abort = np.zeros(offset, dtype=np.int64)
    merged = Events()
    merged.acc_count = np.concatenate([e.acc_count[:n] for e, n in events])
    merged.last_sym = np.concatenate([e.last_sym[:n] for e, n in events])
    for (event, length), base in zip(events, offsets):
        for cycle, record in event.records.items():
            if cycle < length:
                merged.records[cycle + base] = record
        last = base == offsets[-1]
        if event.first_path is not None and event.first_path[0] < length:
            if last:
                merged.first_path = (event.first_path[0] + base, *event.first_path[1:])
            else:
                merged.stale_first_path[event.first_path[0] + base] = event.first_path[1:]
        if event.acc_done is not None and event.acc_done[0] < length:
            if last:
                merged.acc_done = (event.acc_done[0] + base, event.acc_done[1])
                merged.acc_first = event.acc_first
            else:
                merged.stale_done.add(event.acc_done[0] + base)
        if not last:
            # the word of the start carries a prompt, a record, a count step, acc_done and a first path
            cut = base + length - 1
            joined.start[cut] = 1
            merged.records[cut] = event.records[min(event.records)]
            merged.acc_count[cut] = merged.acc_count[cut - 1] + 1
            merged.stale_done.add(cut)
            merged.stale_first_path[cut] = (11, -7)
    return joined, merged, offsets


def shifted(seen: Seen, base: int, end: int | None) -> Seen:
    """The recorded events of one spliced receive, in its own cycles."""
    inside = (lambda c: base <= c) if end is None else (lambda c: base <= c <= end)
    decisions = [(c - base, s, v) for c, s, v in seen.decisions if inside(c)]
    matches = [c - base for c in seen.matches if inside(c)]
    results = [[r[0] - base] + r[1:] for r in seen.results if inside(r[0])]
    negated = [c - base for c in seen.negated if inside(c)]
    return Seen(decisions, matches[-1] if matches else None, results[-1] if results else None, negated,
                matches, results)


@cocotb.test()
async def restart_mid_frame(dut):
    """Starts without an abort while a prompt is 0, 1 and 2 cycles in flight, after a match, after the seeded
    restart and in the pattern: each receive sees only its own stream."""
    rng = np.random.default_rng(seed() + 26)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=29, pattern=(1, -1, 1, 1, -1, -1, 1, -1), match_min=8)
    frames = [Frame(preamble=24, acc_first=3, acc_last=10, record_shift=tracked(cfg), seed_symbol=2),
              Frame(preamble=30, acc_first=8, acc_last=20, record_shift=tracked(cfg), seed_symbol=6,
                    rotation_unseeded=SEED_ROTATION),
              Frame(preamble=10, acc_first=1, acc_last=4, record_shift=tracked(cfg), seed_symbol=1),
              Frame(preamble=22, acc_first=6, acc_last=16, record_shift=tracked(cfg), seed_symbol=4,
                    rotation_unseeded=SEED_ROTATION, rates=(PPM_40_RATE,), mu_values=(40, -300))]
    generated = [generate(rng, cfg, frame) for frame in frames]
    specs = [specified(cfg, stream) for stream, events, _ in generated]

    # cut after the match, after the seeded restart and in the pattern, with a prompt 0, 1 and 2 cycles back
    prompts = [prompt_cycles(cfg, stream) for stream, _, _ in generated]
    cuts = [next(c for c in prompts[0] if c > specs[0].match_cycle),
            next(c for c in prompts[1] if c > specs[1].restart_cycle + 100) + 1,
            prompts[2][frames[2].preamble + 3] + 2]
    parts = [(stream, events, cut) for (stream, events, _), cut in zip(generated, cuts + [None])]
    stream, events, offsets = splice(parts)
    seen = await bench.receive(cfg, stream, events)

    for index, base in enumerate(offsets[:-1]):
        end = base + cuts[index]
        part = shifted(seen, base, end)
        want = [(d.cycle, d.sym, d.value) for d in specs[index].decisions if d.cycle <= cuts[index]]
        assert part.decisions == want, f"receive {index}: decisions differ"
        flushed = [d for d in seen.decisions if end < d[0] <= end + DECISION_DELAY]
        assert flushed == [], f"receive {index}: decisions {flushed} in the three cycles after the start"
        match = specs[index].match_cycle
        assert part.matches == ([match] if match is not None and match <= cuts[index] else [])
        assert part.negated == []
        stream_part, events_part, _ = generated[index]
        want_result = expect(cfg, stream_part, events_part,
                             (specs[index].decisions, specs[index].match_sym, match))
        if want_result.cycle is not None and want_result.cycle <= cuts[index]:
            assert [r[:4] for r in part.results] == [[want_result.cycle, int(want_result.cir_short),
                                                      want_result.timestamp, want_result.marker_sym]]
        else:
            assert part.results == [], f"receive {index}: result {part.results}"

    last_stream, last_events, last_starts = generated[-1]
    check(dut, cfg, last_stream, last_events, shifted(seen, offsets[-1], None), last_starts, expect_short=0,
          decisions=specs[-1].given)


# the run since the restart

RUN_CFG = dict(length=8, peak_tap=14, pattern=(1, -1, 1, 1, -1, -1, 1, -1), match_min=8)

# (preamble, body ahead of the pattern, refused): 0 symbols at run decisions 5 and 7, at 5 alone, at 1 and 3,
# at 3 and 5, and at 20 and 22, each time with 16 X <= R
HEAD_FRAMES = (
    (5, (0, 1, 0) + (1,) * 40, True),
    (5, (0,) + (1,) * 42, False),
    (1, (0, 1, 0) + (1,) * 42, False),
    (3, (0, 1, 0) + (1,) * 40, False),
    (20, (0, 1, 0) + (1,) * 30, False),
)


@cocotb.test()
async def run_head(dut):
    """Two decisions other than +1 among decisions 5 to 16 of the run refuse the frame. One there does not, nor
    do two among decisions 1 to 4, one on each side of decision 5, or two later in the run."""
    rng = np.random.default_rng(seed() + 27)
    bench = await start_bench(dut)
    cfg = config(**RUN_CFG)
    for preamble, body, refused in HEAD_FRAMES:
        start = preamble + len(body)
        frame = Frame(preamble=preamble, body=body, acc_first=start - 12, acc_last=start - 4,
                      record_shift=tracked(cfg))
        stream, events, starts = generate(rng, cfg, frame)
        spec = specified(cfg, stream)
        run = [d.value for d in spec.decisions[1:start]]
        assert run.count(0) == body.count(0) and 16 * run.count(0) <= start - 1, "the run is not as planned"
        dut._log.info("0 symbols at run decisions %s", [i + 1 for i, v in enumerate(run) if v != 1])
        seen = await bench.receive(cfg, stream, events)
        if refused:
            assert spec.refusal == "run" and spec.refused_sym == start + cfg.sfd_len - 1
            check_negated(cfg, stream, seen, spec)
        else:
            assert spec.match_sym == start + cfg.sfd_len - 1
            check(dut, cfg, stream, events, seen, starts, expect_short=0, decisions=spec.given)


@cocotb.test()
async def held_after_acc_done(dut):
    """A held cycle in the cycle of the first acc_done, or in the cycle after it, restarts the run, so a frame
    that ends 10 symbols later is refused. Without the held cycle the frame matches."""
    rng = np.random.default_rng(seed() + 28)
    bench = await start_bench(dut)
    cfg = config(**RUN_CFG)
    frame = Frame(preamble=40, acc_first=28, acc_last=36, record_shift=tracked(cfg))
    for delay, refused in ((0, True), (1, True), (None, False)):
        stream, events, starts = generate(rng, cfg, frame)
        if delay is not None:
            held = events.acc_done[0] + delay
            assert stream.valid[held] and stream.framed[held]
            stream.hold[held] = 1
        spec = specified(cfg, stream)
        dut._log.info("held cycle %d after acc_done", delay)
        seen = await bench.receive(cfg, stream, events)
        if refused:
            assert spec.refusal == "run" and spec.refused_sym == frame.preamble + cfg.sfd_len - 1
            check_negated(cfg, stream, seen, spec)
        else:
            assert spec.match_sym == frame.preamble + cfg.sfd_len - 1
            check(dut, cfg, stream, events, seen, starts, expect_short=0, decisions=spec.given)
