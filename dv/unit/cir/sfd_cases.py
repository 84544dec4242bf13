"""cocotb tests of itc_sfd against sfd_ref, run by test_sfd.py."""

from __future__ import annotations

import os
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import sfd_ref
from sfd_ref import Events, SfdConfig

CLOCK_NS = 3
SYM_NONE = 0xFFFF
Y_MAX = 127 * 64
TIMESTAMP_LIMIT = 600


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


def seed() -> int:
    return int(os.environ.get("CIR_SEED", "1"))


def generate(rng, cfg: SfdConfig, frame: Frame):
    n_taps = 8 * cfg.length
    symbols = [1] * frame.preamble + sfd_ref.pattern(cfg) + [1] * frame.after
    lanes = []
    tap = 0
    for _ in range(3 * frame.lead_cycles):
        lanes.append([0, 1, 0, tap, SYM_NONE, 0, 0])
        tap = (tap + 1) % n_taps
    starts = []
    for k, value in enumerate(symbols):
        starts.append(len(lanes) // 3)
        angle = frame.phase + frame.rotation * k
        for t in range(n_taps):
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
                d = int(parts[3])
                decisions.append((int(parts[1]), int(parts[2]), {0: 0, 1: 1, 3: -1}[d]))
            elif parts[0] == "M":
                match = int(parts[1])
            elif parts[0] == "R":
                result = [int(v) for v in parts[1:]]
    return decisions, match, result


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.load = self.go = self.stop = 0

    async def receive(self, cfg: SfdConfig, stream: Stream, events: Events):
        dut = self.dut
        write_hex(stream, events, "sfd_in.hex")
        dut.code_len.value = cfg.length
        dut.peak_tap.value = cfg.peak_tap
        dut.sfd_len.value = cfg.sfd_len
        dut.sfd_pos.value = cfg.pos
        dut.sfd_neg.value = cfg.neg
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


def check(dut, cfg, stream, events, seen, starts, expect_short=None, expect_match=True):
    want = sfd_ref.run(cfg, stream, events)
    decisions, match, result = seen
    assert decisions == want.decisions, (
        f"decisions differ: first mismatch "
        f"{next(((a, b) for a, b in zip(decisions, want.decisions) if a != b), None)}, "
        f"{len(decisions)} seen, {len(want.decisions)} expected")
    assert match == want.match_cycle, f"match at {match}, expected {want.match_cycle}"
    if expect_match:
        assert match is not None, "pattern not found"
    if want.result is None:
        assert result is None, f"unexpected result {result}"
        return want
    assert result is not None, "no result"
    cycle, short, stamp, marker_sym, rec_sym, rec_time, rec_mu, rec_phase, rec_freq = result
    w_cycle, w_short, w_stamp, w_marker, record = want.result
    assert (cycle, short, stamp, marker_sym) == (w_cycle, w_short, w_stamp, w_marker), (
        f"result {(cycle, short, stamp, marker_sym)}, expected {(w_cycle, w_short, w_stamp, w_marker)}")
    seen_record = (rec_sym, rec_time, rec_mu & 0xFFFF, rec_phase, rec_freq)
    assert seen_record == record, f"marker record {seen_record}, expected {record}"
    if expect_short is not None:
        assert short == expect_short
    if not short:
        # end of the pattern in stream cycles: the marker symbol start
        marker_start = starts[marker_sym]
        dut._log.info("timestamp %d cycles after the marker start at the correlator output, "
                      "p = %d, L = %d", cycle - marker_start, cfg.peak_tap, cfg.length)
    return want


@cocotb.test()
async def preamble_and_pattern(dut):
    """A pattern with 0 and -1 symbols, soft match, record before and after the match."""
    rng = np.random.default_rng(seed() + 10)
    bench = await start_bench(dut)
    # s = (+1, 0, -1, -1)
    cfg = SfdConfig(length=8, peak_tap=4, sfd_len=4, pos=0b0001, neg=0b1100, match_min=4)
    frame = Frame(preamble=30, acc_last=20, fp_cycle=400, fp_offset=-5, fp_frac=-17,
                  mu_values=(0, 127, 128, -129, 32767, -32768))
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    want = check(dut, cfg, stream, events, seen, starts, expect_short=0)
    assert want.marker_sym == 34

    # a late peak tap: the marker record arrives before the match
    cfg = SfdConfig(length=8, peak_tap=63, sfd_len=8, pos=0b10100101, neg=0b01011010,
                    match_min=7)
    frame = Frame(preamble=25, record_shift=-27, acc_last=15, fp_cycle=300, fp_offset=30,
                  fp_frac=63, rotation=0.05)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    check(dut, cfg, stream, events, seen, starts, expect_short=0)


@cocotb.test()
async def long_code_latency(dut):
    """L = 127 with the peak at N - 1: the timestamp latency after the pattern."""
    rng = np.random.default_rng(seed() + 11)
    bench = await start_bench(dut)
    cfg = SfdConfig(length=127, peak_tap=1015, sfd_len=4, pos=0b0011, neg=0b1100, match_min=4)
    frame = Frame(preamble=6, after=2, acc_last=1, fp_cycle=100, fp_offset=-400,
                  record_shift=-344, lead_cycles=10)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    check(dut, cfg, stream, events, seen, starts, expect_short=0)
    decisions, match, result = seen
    # the correlator adds D + 8 = 344 cycles at L = 127, so the marker start reaches the
    # correlator input, where tracking issues its record, 344 cycles before the output
    marker = frame.preamble + cfg.sfd_len
    latency = result[0] - (starts[marker] - 344)
    dut._log.info("L = 127, p = N - 1: result %d cycles after the pattern ends at the "
                  "correlator input", latency)
    n_taps = 8 * cfg.length
    delay = (8 * (cfg.length - 1) + (cfg.length - 1) % 3) // 3
    bound = max(4, (cfg.peak_tap + 2 - n_taps) // 3 + delay + 16)
    assert latency <= bound, f"timestamp {latency} cycles after the marker record, bound {bound}"
    assert latency <= TIMESTAMP_LIMIT


@cocotb.test()
async def cir_short_rule(dut):
    """Accumulation into the pattern, accumulation not done, and the boundary symbol."""
    rng = np.random.default_rng(seed() + 12)
    bench = await start_bench(dut)
    cfg = SfdConfig(length=8, peak_tap=10, sfd_len=4, pos=0b0001, neg=0b1110, match_min=4)
    # first pattern symbol is 20: last accumulated 20 is short, 19 is not
    for last, short in ((20, 1), (19, 0), (None, 1)):
        frame = Frame(preamble=20, acc_last=last, fp_cycle=200)
        stream, events, starts = generate(rng, cfg, frame)
        seen = await bench.receive(cfg, stream, events)
        check(dut, cfg, stream, events, seen, starts, expect_short=short)
    # acc_done in the cycle of the match counts as not done
    frame = Frame(preamble=20, acc_last=19, fp_cycle=200)
    stream, events, starts = generate(rng, cfg, frame)
    want = sfd_ref.run(cfg, stream, events)
    frame.acc_cycle = want.match_cycle
    stream, events, starts = generate(np.random.default_rng(seed() + 12 + 99), cfg, frame)
    want = sfd_ref.run(cfg, stream, events)
    seen = await bench.receive(cfg, stream, events)
    check(dut, cfg, stream, events, seen, starts)


@cocotb.test()
async def gain_steps_and_noise(dut):
    """Held cycles clear the reference; noisy prompts and a soft match with one error."""
    rng = np.random.default_rng(seed() + 13)
    bench = await start_bench(dut)
    cfg = SfdConfig(length=8, peak_tap=20, sfd_len=6, pos=0b000101, neg=0b110010, match_min=5)
    frame = Frame(preamble=90, amplitude=900, noise=300, holds=((3, 2, 4), (40, 10, 8), (70, 6, 1)),
                  acc_last=80, fp_cycle=1000, rotation=0.02)
    stream, events, starts = generate(rng, cfg, frame)
    seen = await bench.receive(cfg, stream, events)
    want = check(dut, cfg, stream, events, seen, starts, expect_match=False)
    assert want.reference_clears >= 3
