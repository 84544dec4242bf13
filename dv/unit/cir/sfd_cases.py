"""cocotb cases of itc_sfd against the receive model, run by test_sfd.py."""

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
from model.sfd import ItcSfd, SfdResult
from model.timebase import LANES, TIME_MASK
from model.trk import SymbolRecord

CLOCK_NS = 3
SYM_NONE = 0xFFFF
SYM_MASK = 0xFFFF
Y_MAX = 127 * 64
TIMESTAMP_LIMIT = 600
DECISIONS = {0: 0, 1: 1, 3: -1}


@dataclass
class Stream:
    valid: np.ndarray
    hold: np.ndarray
    framed: np.ndarray
    sym: np.ndarray
    use_lag: np.ndarray
    sym_start: np.ndarray
    tap: np.ndarray
    y_i: np.ndarray
    y_q: np.ndarray


@dataclass
class Events:
    """Side inputs by stream cycle: symbol records, the first-path result and acc_done."""

    records: dict = field(default_factory=dict)    # cycle -> (sym, time, mu, phase, freq)
    first_path: tuple | None = None                # (cycle, offset, frac)
    acc_done: tuple | None = None                  # (cycle, last_sym)


@dataclass
class Frame:
    preamble: int                 # framed preamble symbols before the pattern
    after: int = 6                # symbols after the pattern
    amplitude: float = 3000.0
    noise: float = 150.0
    phase: float = 0.7
    rotation: float = 0.0         # carrier drift per symbol, radians
    lead_cycles: int = 30
    record_shift: int = 0         # record cycle relative to the symbol start in the stream
    holds: tuple = ()             # (symbol, lane offset of the hold start, cycles)
    start_time: int = (1 << 40) - 5000
    mu_values: tuple = (0,)
    acc_last: int | None = None   # last accumulated symbol, None for no acc_done
    acc_cycle: int | None = None
    fp_offset: int = -3
    fp_frac: int = 0
    fp_cycle: int | None = None
    body: tuple = ()              # symbols between the preamble and the pattern
    slips: tuple = ()             # (symbol, +1 or -1): an extra lag at slip_tap, or tap N - 1 lost
    slip_tap: int = 0


def seed() -> int:
    return int(os.environ.get("CIR_SEED", "1"))


def config(length: int, peak_tap: int, pattern: tuple, match_min: int) -> RxConfig:
    return RxConfig(code=(1,) * length, peak_tap=peak_tap, pattern=pattern, match_min=match_min)


def generate(rng, cfg: RxConfig, frame: Frame):
    n_taps = cfg.period
    symbols = [1] * frame.preamble + list(frame.body) + list(cfg.pattern) + [1] * frame.after
    lanes = []
    tap = 0
    for _ in range(3 * frame.lead_cycles):
        lanes.append([0, 1, 0, tap, SYM_NONE, 0, 0])
        tap = (tap + 1) % n_taps
    starts = []
    for k, value in enumerate(symbols):
        starts.append(len(lanes) // 3)
        angle = frame.phase + frame.rotation * k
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
    cycles = len(lanes) // 3 + 80
    while len(lanes) < 3 * cycles:
        lanes.append([1, 1, 0, 0, len(symbols) - 1, 0, 0])
    table = np.array(lanes, dtype=np.int64).reshape(cycles, 3, 7)
    framed_from = starts[0]
    valid = np.ones(cycles, dtype=np.int64)
    framed = np.zeros(cycles, dtype=np.int64)
    framed[framed_from:] = 1
    hold = np.zeros(cycles, dtype=np.int64)
    for symbol, offset, length in frame.holds:
        at = starts[symbol] + offset
        hold[at:at + length] = 1
    sym = table[:, 0, 4].copy()
    stream = Stream(valid, hold, framed, sym, table[:, :, 1].copy(), table[:, :, 2].copy(),
                    table[:, :, 3].copy(), table[:, :, 5].copy(), table[:, :, 6].copy())

    events = Events()
    for k, at in enumerate(starts):
        cycle = at + frame.record_shift
        mu = frame.mu_values[k % len(frame.mu_values)]
        time = (frame.start_time + 64 * n_taps * k) % (1 << 40)
        phase = int(rng.integers(0, 1 << 32))
        freq = int(rng.integers(0, 1 << 32))
        if 0 <= cycle < cycles:
            events.records[cycle] = (k, time, mu & 0xFFFF, phase, freq)
    if frame.acc_last is not None:
        acc_cycle = frame.acc_cycle if frame.acc_cycle is not None else starts[frame.acc_last + 1] + 10
        events.acc_done = (acc_cycle, frame.acc_last)
    if frame.fp_cycle is not None:
        events.first_path = (frame.fp_cycle, frame.fp_offset, frame.fp_frac)
    return stream, events, starts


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
            first = events.first_path
            hit = first is not None and first[0] == c
            push(hit, 1)
            push(first[1] if hit else 0, 16)
            push(first[2] if hit else 0, 8)
            done = events.acc_done
            hit = done is not None and done[0] == c
            push(hit, 1)
            push(done[1] if hit else 0, 16)
            out.write(f"{word:x}\n")


def read_record(path: str):
    decisions, match, result = [], None, None
    with open(path) as source:
        for line in source:
            parts = line.split()
            if parts[0] == "S":
                decisions.append((int(parts[1]), int(parts[2]), DECISIONS[int(parts[3])]))
            elif parts[0] == "M":
                match = int(parts[1])
            elif parts[0] == "R":
                result = [int(v) for v in parts[1:]]
    return decisions, match, result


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
        seeded=np.zeros(cycles, dtype=bool),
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
                            mu=signed(mu, 16), nco_phase=phase, nco_freq=freq)
               for cycle, (sym, time, mu, phase, freq) in sorted(events.records.items())]
    fpd = None
    if events.first_path is not None:
        cycle, offset, frac = events.first_path
        fpd = FpdResult(cycle=cycle, peak_tap=0, peak_mag=0, noise=0, threshold=0, fp_tap=0, fp_offset=offset,
                        fp_frac=frac, fp_i=(0, 0, 0), fp_q=(0, 0, 0), noise_words=0, searchback_words=0)
    done_cycle, last_sym = events.acc_done if events.acc_done is not None else (None, 0)
    accumulation = Accumulation(bank_i=None, bank_q=None, count=0, done_cycle=done_cycle, lock_cycle=None,
                                last_sym=last_sym, first_sym=None)
    return records, fpd, accumulation


def expect(cfg: RxConfig, stream: Stream, events: Events) -> SfdResult:
    records, fpd, accumulation = model_inputs(events)
    return ItcSfd().run(cfg, model_stream(stream), records, fpd, accumulation)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.load = self.go = self.stop = 0

    async def receive(self, cfg: RxConfig, stream: Stream, events: Events):
        dut = self.dut
        write_hex(stream, events, "sfd_in.hex")
        dut.code_len.value = cfg.code_len
        dut.peak_tap.value = cfg.peak_tap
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


def check(dut, cfg, stream, events, seen, starts, expect_short=None, expect_match=True) -> SfdResult:
    want = expect(cfg, stream, events)
    decisions, match, result = seen

    # decisions after the match use the frozen reference
    model = [(d.cycle, d.sym, d.value) for d in want.decisions + want.after_match]
    assert decisions == model, (
        f"decisions differ: first mismatch "
        f"{next(((a, b) for a, b in zip(decisions, model) if a != b), None)}, "
        f"{len(decisions)} seen, {len(model)} expected")
    assert match == want.match_cycle, f"match at {match}, expected {want.match_cycle}"
    if expect_match:
        assert match is not None, "pattern not found"
    if want.cycle is None:
        assert result is None, f"unexpected result {result}"
        return want
    assert result is not None, "no result"
    cycle, short, stamp, marker_sym, rec_sym, rec_time, rec_mu, rec_phase, rec_freq = result
    expected = (want.cycle, int(want.cir_short), want.timestamp, want.marker_sym)
    assert (cycle, short, stamp, marker_sym) == expected, (
        f"result (cycle, cir_short, timestamp, marker_sym) {(cycle, short, stamp, marker_sym)}, "
        f"expected {expected}")
    marker = want.marker
    seen_record = (rec_sym, rec_time, signed(rec_mu, 16), rec_phase, rec_freq)
    want_record = (marker.sym, marker.start_time, marker.mu, marker.nco_phase, marker.nco_freq)
    assert seen_record == want_record, f"marker record {seen_record}, expected {want_record}"
    if expect_short is not None:
        assert short == expect_short, f"cir_short {short}, the case is built for {expect_short}"
    if not short:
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
    frame = Frame(preamble=30, acc_last=20, fp_cycle=400, fp_offset=-5, fp_frac=-17,
                  mu_values=(0, 127, 128, -129, 32767, -32768),
                  record_shift=tracked(cfg) if records_tracked else 0)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    want = check(dut, cfg, stream, events, seen, starts, expect_short=0)
    assert want.marker_sym == 34

    # a late peak tap: the marker record arrives before the match
    cfg = config(8, peak_tap=63, pattern=(1, -1, 1, -1, -1, 1, -1, 1), match_min=7)
    frame = Frame(preamble=25, record_shift=tracked(cfg), acc_last=15, fp_cycle=300, fp_offset=30,
                  fp_frac=63, rotation=0.05)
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
    frame = Frame(preamble=6, after=2, acc_last=1, fp_cycle=100, fp_offset=-400,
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
    n_taps = cfg.period
    _, delay = acq.line_delay(cfg.code_len)
    bound = max(4, (cfg.peak_tap + 2 - n_taps) // 3 + delay + 16)
    assert latency <= bound, f"timestamp {latency} cycles after the marker record, bound {bound}"
    assert latency <= TIMESTAMP_LIMIT


async def short_receives(dut, records_tracked: bool) -> None:
    rng = np.random.default_rng(seed() + 12)
    bench = await start_bench(dut)
    cfg = config(8, peak_tap=10, pattern=(1, -1, -1, -1), match_min=4)

    # first pattern symbol is 20: last accumulated 20 is short, 19 is not
    for last, short in ((20, 1), (19, 0), (None, 1)):
        frame = Frame(preamble=20, acc_last=last, fp_cycle=200,
                      record_shift=tracked(cfg) if records_tracked else 0)
        stream, events, starts = generate(rng, cfg, frame)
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
    frame = Frame(preamble=20, acc_last=19, fp_cycle=200, record_shift=tracked(cfg) if records_tracked else 0)
    stream, events, starts = generate(rng, cfg, frame)
    _, _, match_cycle = ItcSfd().decide(cfg, model_stream(stream))
    assert match_cycle is not None, "the model finds no match in the case"
    events.acc_done = (match_cycle, 19)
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
                  acc_last=80, fp_cycle=1000, rotation=0.02,
                  record_shift=tracked(cfg) if records_tracked else 0)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    want = check(dut, cfg, stream, events, seen, starts, expect_match=False)
    before = len(stream.valid) if want.match_cycle is None else want.match_cycle
    assert held_runs(stream, before) >= 3, "the plan must clear the reference three times"


@cocotb.test()
async def gain_steps_and_noise(dut):
    """Held cycles clear the reference; noisy prompts and a soft match with one error."""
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
    frame = Frame(preamble=20, acc_last=10, fp_cycle=400, record_shift=tracked(cfg),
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
    frame = Frame(preamble=20, acc_last=10, fp_cycle=400, record_shift=tracked(cfg), slips=((7, -1),))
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
                  holds=((60, 3, 2), (120, 20, 3)), record_shift=tracked(cfg), acc_last=4, fp_cycle=300)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    want = check(dut, cfg, stream, events, seen, starts, expect_match=False)
    values = [decision.value for decision in want.decisions]
    assert want.match_cycle is None and min(values) == -1 and values.count(0) > 0

    # full-scale prompts keep the reference inside its 21 bits
    cfg = config(31, peak_tap=40, pattern=(1, 1, -1, -1), match_min=5)
    body = tuple(int(v) for v in rng.choice([1, -1], size=100))
    frame = Frame(preamble=4, body=body, amplitude=8000, noise=60, phase=2.2, rotation=-0.003,
                  record_shift=tracked(cfg), acc_last=2, fp_cycle=300)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    check(dut, cfg, stream, events, seen, starts, expect_match=False)
