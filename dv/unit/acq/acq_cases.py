from __future__ import annotations

import os
from dataclasses import dataclass, field
from pathlib import Path
from types import SimpleNamespace

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from model.acq import CHIP_SAMPLES, Detection, ItcAcq, chips_from_code, correlate, latency, line_delay
from model.cir import Returned, tl_update
from model.timebase import LANES, TB_STEP, TIME_MASK, UNITS_PER_NS as UNITS
from model.trk import TrkStream

CLOCK_NS = 3
CIR_TAPS = 1024


@dataclass
class Config:
    length: int
    pos: int
    neg: int
    kappa: int = 0xC0
    rho_shift: int = 2
    lam: int = 0x0C
    warmup: int = 4
    dwell: int = 2
    window_enable: int = 0
    window_ns: int = 4
    phase_valid: int = 0
    phase_time: int = 0
    period_ns: int = 0
    tag_start: int = 0
    abort_at: int = 0
    tl_latency: int = 3
    peak_tap: int = 0
    blocks: int = 0
    match_at: int = 0
    codes: list = field(default_factory=list)


@dataclass
class Stream:
    """Per input cycle: flags (cycles,), lane flags and samples (cycles, 3)."""

    valid: np.ndarray
    hold: np.ndarray
    framed: np.ndarray
    seeded: np.ndarray
    use_lag: np.ndarray
    sym_start: np.ndarray
    xi: np.ndarray
    xq: np.ndarray
    skip: np.ndarray | None = None

    @property
    def cycles(self) -> int:
        return int(self.valid.size)

    def skip_flags(self) -> np.ndarray:
        return self.skip if self.skip is not None else np.zeros_like(self.use_lag)


@dataclass
class Expected:
    lanes: dict = field(default_factory=dict)
    detections: list = field(default_factory=list)
    arms: list = field(default_factory=list)
    disarms: list = field(default_factory=list)
    found: Detection | None = None


def chips(cfg: Config) -> np.ndarray:
    return chips_from_code(cfg.pos, cfg.neg, cfg.length)


def to_words(stream: Stream) -> list:
    """Player words {valid, hold, framed, seeded, lane2, lane1, lane0}, lane = {use_lag, sym_start, skip, i, q}."""
    words = []
    skip = stream.skip_flags()
    for c in range(stream.cycles):
        word = int(stream.valid[c])
        word = (word << 1) | int(stream.hold[c])
        word = (word << 1) | int(stream.framed[c])
        word = (word << 1) | int(stream.seeded[c])
        for lane in reversed(range(LANES)):
            word = (word << 1) | int(stream.use_lag[c, lane])
            word = (word << 1) | int(stream.sym_start[c, lane])
            word = (word << 1) | int(skip[c, lane])
            word = (word << 7) | (int(stream.xi[c, lane]) & 0x7F)
            word = (word << 7) | (int(stream.xq[c, lane]) & 0x7F)
        words.append(word)
    return words


# model adapters

def model_config(cfg: Config) -> SimpleNamespace:
    return SimpleNamespace(code_len=cfg.length, code_pos=cfg.pos, code_neg=cfg.neg, kappa=cfg.kappa,
                           rho_shift=cfg.rho_shift, lambda_=cfg.lam, warmup=cfg.warmup, dwell=cfg.dwell,
                           window_enable=cfg.window_enable, window_ns=cfg.window_ns)


def trk_stream(cfg: Config, stream: Stream) -> TrkStream:
    # the start cycle (word 0) and the cycles from the abort on are outside the operation
    live = np.ones(stream.cycles, dtype=bool)
    live[0] = False
    if cfg.abort_at:
        live[cfg.abort_at:] = False
    tag = (cfg.tag_start + TB_STEP * np.arange(stream.cycles, dtype=np.int64)) & TIME_MASK
    return TrkStream(valid=stream.valid.astype(bool) & live, hold=stream.hold.astype(bool) & live, tag=tag,
                     i=stream.xi.astype(np.int64), q=stream.xq.astype(np.int64),
                     framed=stream.framed.astype(bool) & live, seeded=stream.seeded.astype(bool) & live,
                     sym_start=stream.sym_start.astype(bool) & live[:, None],
                     use_lag=stream.use_lag.astype(bool) & live[:, None])


def returned_stream(cfg: Config, out, rows: int) -> Returned:
    # the testbench plays the cir engine here, so this loop is no reference of itc_acq
    engaged = out.valid & ~out.framed
    engaged[rows:] = False
    ef_mem = [0] * CIR_TAPS
    ea_mem = [0] * CIR_TAPS
    ef = np.zeros((out.cycles, LANES), dtype=np.int64)
    ea = np.zeros((out.cycles, LANES), dtype=np.int64)
    for r in np.flatnonzero(engaged):
        for lane in range(LANES):
            tap = int(out.tap[r, lane])
            ef_mem[tap], ea_mem[tap] = tl_update(ef_mem[tap], ea_mem[tap], int(out.eps[r, lane]), cfg.rho_shift)
            ef[r, lane] = ef_mem[tap]
            ea[r, lane] = ea_mem[tap]
    return Returned(out.offset + cfg.tl_latency, engaged, out.tag, out.tap, ef, ea)


def model_expected(cfg: Config, stream: Stream, slots: int) -> Expected:
    """Every output cycle below slots (cycle o after start) and the detection, from the model."""
    model = ItcAcq()
    settings = model_config(cfg)
    offset = latency(cfg.length)
    out = model.stream(settings, trk_stream(cfg, stream), offset)
    if cfg.abort_at:
        out.valid[max(0, cfg.abort_at + 1 - offset):] = False
    arms = model.statistic(settings, out)

    result = Expected()
    rows = max(0, slots - offset)
    for r in np.flatnonzero(out.valid[:rows]):
        lanes = [{"use_lag": int(out.use_lag[r, k]), "sym_start": int(out.sym_start[r, k]),
                  "tap": int(out.tap[r, k]), "yi": int(out.y_i[r, k]), "yq": int(out.y_q[r, k]),
                  "eps": int(out.eps[r, k])} for k in range(LANES)]
        result.lanes[offset + int(r)] = {"hold": int(out.hold[r]), "framed": int(out.framed[r]),
                                         "seeded": int(out.seeded[r]), "tag": int(out.tag[r]),
                                         "sym": int(out.sym[r, 0]), "lanes": lanes}
    result.arms = [(offset + r, time) for r, time in arms.arms]
    result.disarms = [offset + r for r in arms.disarms]

    # arm state changes one cycle before its output cycle, and a returned cycle is judged a cycle after it arrives
    listen = SimpleNamespace(valid=bool(cfg.phase_valid), phase_time=cfg.phase_time, period_ns=cfg.period_ns)
    found = model.decide(settings, returned_stream(cfg, out, rows), arms, offset - 2, listen)
    if found is not None and not (cfg.abort_at and found.cycle > cfg.abort_at + 1):
        result.found = found
        result.detections = [(int(found.cycle), int(found.peak_time))]
    return result


def outcome(result: Expected) -> dict:
    found = result.found
    if found is None:
        return {"detected": False}
    return {"detected": True, "first_hits": found.first_hits, "first_hit": found.first_hit_time,
            "candidate": found.candidate_time, "peak": found.peak_time}


def random_code(rng, length: int, zero_fraction: float = 0.2) -> tuple[int, int]:
    pos = neg = 0
    while pos == 0 and neg == 0:
        pos = neg = 0
        for k in range(length):
            draw = rng.random()
            if draw < zero_fraction:
                continue
            if rng.random() < 0.5:
                pos |= 1 << k
            else:
                neg |= 1 << k
    # chips beyond L must be ignored, so fill them with junk
    for k in range(length, 127):
        if rng.random() < 0.5:
            pos |= 1 << k
        else:
            neg |= 1 << k
    # both bits set is a zero chip
    k = int(rng.integers(0, length))
    pos |= 1 << k
    neg |= 1 << k
    return pos, neg


def random_stream(rng, length: int, cycles: int, gaps: bool = True) -> Stream:
    taps = CHIP_SAMPLES * length
    valid = np.ones(cycles, dtype=np.int64)
    hold = np.zeros(cycles, dtype=np.int64)
    framed = np.zeros(cycles, dtype=np.int64)
    seeded = np.zeros(cycles, dtype=np.int64)
    use_lag = np.ones((cycles, 3), dtype=np.int64)
    sym_start = np.zeros((cycles, 3), dtype=np.int64)
    if gaps:
        at = int(rng.integers(cycles // 4, cycles // 2))
        valid[at:at + int(rng.integers(1, 4))] = 0
        valid[: int(rng.integers(0, 3))] = 0
        at = int(rng.integers(cycles // 8, cycles // 3))
        hold[at:at + int(rng.integers(1, 20))] = 1
    frame_at = int(rng.integers(cycles // 2, 3 * cycles // 4))
    framed[frame_at:] = 1
    seeded[frame_at + int(rng.integers(1, cycles // 8)):] = 1
    sample = 3 * frame_at + int(rng.integers(0, 3))
    while sample < 3 * cycles:
        sym_start[sample // 3, sample % 3] = 1
        sample += taps + int(rng.choice([-1, 0, 0, 0, 1]))
    drops = rng.random((cycles, 3)) < 0.02
    drops[:frame_at] = False
    use_lag[drops] = 0
    xi = rng.integers(-64, 64, size=(cycles, 3))
    xq = rng.integers(-64, 64, size=(cycles, 3))
    return Stream(valid, hold, framed, seeded, use_lag, sym_start, xi, xq)


def preamble_stream(rng, cfg: Config, cycles: int, first_lag: int, amplitude: float,
                    sigma: float, spacing: int = 0) -> Stream:
    """Code symbols every spacing samples (N by default) from first_lag on, with complex
    noise, saturated to 7 bits."""
    code = chips(cfg)
    taps = spacing or CHIP_SAMPLES * cfg.length
    samples = 3 * cycles
    angle = rng.uniform(0, 2 * np.pi)
    clean_i = np.zeros(samples)
    clean_q = np.zeros(samples)
    start = first_lag
    while start + taps <= samples:
        idx = start + CHIP_SAMPLES * np.arange(cfg.length)
        clean_i[idx] += amplitude * code * np.cos(angle)
        clean_q[idx] += amplitude * code * np.sin(angle)
        start += taps
    xi = np.clip(np.rint(clean_i + rng.normal(0, sigma, samples)), -64, 63).astype(np.int64)
    xq = np.clip(np.rint(clean_q + rng.normal(0, sigma, samples)), -64, 63).astype(np.int64)
    zeros = np.zeros(cycles, dtype=np.int64)
    return Stream(np.ones(cycles, dtype=np.int64), zeros.copy(), zeros.copy(), zeros.copy(),
                  np.ones((cycles, 3), dtype=np.int64), np.zeros((cycles, 3), dtype=np.int64),
                  xi.reshape(cycles, 3), xq.reshape(cycles, 3))


def m_sequence(length: int = 127) -> tuple[int, int]:
    """Chips of the maximal-length sequence of x^7 + x^6 + 1 as (pos, neg)."""
    state = 0x7F
    pos = neg = 0
    for k in range(length):
        bit = state & 1
        feedback = ((state >> 0) ^ (state >> 1)) & 1
        state = (state >> 1) | (feedback << 6)
        if bit:
            pos |= 1 << k
        else:
            neg |= 1 << k
    return pos, neg


def multipath_stream(cfg: Config, cycles: int, paths: list, angle: float) -> Stream:
    """Noiseless preamble arriving over several paths of (first lag, amplitude). An amplitude
    can also be a list with one value per symbol, the last value repeating."""
    code = chips(cfg)
    taps = CHIP_SAMPLES * cfg.length
    samples = 3 * cycles
    clean = np.zeros(samples)
    for first_lag, amplitude in paths:
        steps = list(np.atleast_1d(amplitude))
        start = first_lag
        symbol = 0
        while start + taps <= samples:
            level = steps[min(symbol, len(steps) - 1)]
            clean[start + CHIP_SAMPLES * np.arange(cfg.length)] += level * code
            start += taps
            symbol += 1
    xi = np.clip(np.rint(clean * np.cos(angle)), -64, 63).astype(np.int64)
    xq = np.clip(np.rint(clean * np.sin(angle)), -64, 63).astype(np.int64)
    zeros = np.zeros(cycles, dtype=np.int64)
    return Stream(np.ones(cycles, dtype=np.int64), zeros.copy(), zeros.copy(), zeros.copy(),
                  np.ones((cycles, 3), dtype=np.int64), np.zeros((cycles, 3), dtype=np.int64),
                  xi.reshape(cycles, 3), xq.reshape(cycles, 3))


async def reset(dut) -> None:
    for name in ("load_request", "go_request", "dump_request"):
        getattr(dut, name).value = 0
    dut.length.value = 0
    dut.abort_at.value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


def apply_config(dut, cfg: Config) -> None:
    dut.code_len.value = cfg.length
    dut.code_pos.value = cfg.pos
    dut.code_neg.value = cfg.neg
    dut.kappa.value = cfg.kappa
    dut.rho_shift.value = cfg.rho_shift
    dut.lambda_cfg.value = cfg.lam
    dut.warmup.value = cfg.warmup
    dut.dwell.value = cfg.dwell
    dut.window_enable.value = cfg.window_enable
    dut.window_ns.value = cfg.window_ns
    dut.phase_valid.value = cfg.phase_valid
    dut.phase_time.value = cfg.phase_time
    dut.period_ns.value = cfg.period_ns
    dut.tag_start.value = cfg.tag_start
    dut.abort_at.value = cfg.abort_at
    dut.peak_tap.value = cfg.peak_tap
    dut.sts_blocks.value = cfg.blocks
    dut.match_at.value = cfg.match_at


async def run_stream(dut, cfg: Config, stream: Stream, slots: int):
    """Play one operation and return the recorded lags and detections."""
    words = to_words(stream)
    Path("acq_in.hex").write_text("".join(f"{word:014x}\n" for word in words))
    codes = list(cfg.codes) + [0] * (64 - len(cfg.codes))
    Path("acq_codes.hex").write_text("".join(f"{code:032x}\n" for code in codes))
    apply_config(dut, cfg)
    dut.length.value = len(words)
    dut.load_request.value = 1 - int(dut.load_request.value)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.go_request.value = 1 - int(dut.go_request.value)
    await RisingEdge(dut.clk)
    # start is high in the next cycle, which is cycle 0
    await ClockCycles(dut.clk, slots + 1)
    dut.dump_request.value = 1 - int(dut.dump_request.value)
    await ClockCycles(dut.clk, 2)
    return read_record()


def read_record(split: bool = False):
    """Parse the recorder file; with split, one (lanes, detections) pair per operation."""
    runs = [({}, [])]
    last_cycle = -1
    for line in Path("acq_out.txt").read_text().splitlines():
        fields = line.split()
        cycle = int(fields[1])
        if split and cycle < last_cycle:
            runs.append(({}, []))
        last_cycle = cycle
        lanes, detections = runs[-1]
        if fields[0] == "S":
            values = [int(v) for v in fields[1:]]
            record = {"hold": values[1], "framed": values[2], "seeded": values[3],
                      "tag": values[4], "sym": values[5], "lanes": []}
            for k in range(3):
                use_lag, sym_start, tap, yi, yq, eps = values[6 + 6 * k: 12 + 6 * k]
                record["lanes"].append({"use_lag": use_lag, "sym_start": sym_start, "tap": tap,
                                        "yi": yi, "yq": yq, "eps": eps})
            lanes[cycle] = record
        elif fields[0] == "D":
            detections.append((cycle, int(fields[2])))
    return runs if split else runs[0]


def read_sequence() -> tuple[dict, list]:
    """Sequence flags (sts, sts_first) per lane of every cycle with an sts lane, and the takes."""
    flags = {}
    takes = []
    for line in Path("acq_out.txt").read_text().splitlines():
        fields = line.split()
        if fields[0] == "Q":
            values = [int(v) for v in fields[2:]]
            flags[int(fields[1])] = [(values[2 * k], values[2 * k + 1]) for k in range(3)]
        elif fields[0] == "T":
            takes.append((int(fields[1]), int(fields[2])))
    return flags, takes


def compare(dut, expected: Expected, lanes: dict, detections: list, slots: int) -> None:
    want = {slot: rec for slot, rec in expected.lanes.items() if slot < slots}
    missing = sorted(set(want) - set(lanes))
    extra = sorted(set(lanes) - set(want))
    assert not missing, f"valid lags missing at cycles {missing[:8]}"
    assert not extra, f"unexpected valid lags at cycles {extra[:8]}"
    errors = 0
    for slot in sorted(want):
        if lanes[slot] != want[slot]:
            errors += 1
            if errors <= 4:
                dut._log.error("cycle %d\n got  %s\n want %s", slot, lanes[slot], want[slot])
    assert errors == 0, f"{errors} of {len(want)} output cycles differ"
    assert detections == expected.detections, (
        f"detections {detections}, expected {expected.detections}")
    dut._log.info("%d output cycles and %d detections match", len(want), len(detections))


def seed_of(name: str) -> int:
    return int(os.environ.get("ACQ_SEED", "1")) * 1000 + sum(map(ord, name))


async def start_clock(dut) -> None:
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    await reset(dut)


async def random_case(dut, length: int, cycles: int, tag_start: int, name: str) -> None:
    rng = np.random.default_rng(seed_of(name))
    pos, neg = random_code(rng, length)
    cfg = Config(length=length, pos=pos, neg=neg, kappa=int(rng.integers(0, 256)),
                 warmup=int(rng.integers(0, 3)), dwell=int(rng.integers(0, 3)),
                 lam=int(rng.integers(0, 16)), tag_start=tag_start)
    stream = random_stream(rng, length, cycles)
    slots = cycles + latency(length) + 4
    lanes, detections = await run_stream(dut, cfg, stream, slots)
    compare(dut, model_expected(cfg, stream, slots), lanes, detections, slots)
    assert len(lanes) > cycles // 3


@cocotb.test()
async def correlator_l8(dut):
    """Random code, samples and flags at L = 8, timebase wrapping mid-stream."""
    await start_clock(dut)
    await random_case(dut, 8, 1500, TIME_MASK + 1 - 192 * 700, "l8")


@cocotb.test()
async def correlator_l31(dut):
    """Random code, samples and flags at L = 31."""
    await start_clock(dut)
    await random_case(dut, 31, 1800, 0x12_3456_7890, "l31")


@cocotb.test()
async def correlator_l127(dut):
    """Random code, samples and flags at L = 127, timebase wrapping inside the span."""
    await start_clock(dut)
    await random_case(dut, 127, 2600, TIME_MASK + 1 - 192 * 100 + 17, "l127")


@cocotb.test()
async def abort_and_restart(dut):
    """Abort in mid-stream, then a new operation with another code length."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("abort"))
    pos, neg = random_code(rng, 16)
    cfg = Config(length=16, pos=pos, neg=neg, tag_start=5000, abort_at=300)
    stream = random_stream(rng, 16, 600, gaps=False)
    slots = 600
    lanes, detections = await run_stream(dut, cfg, stream, slots)
    compare(dut, model_expected(cfg, stream, slots), lanes, detections, slots)
    assert max(lanes) == 300, "output must stop in the cycle after abort"

    pos, neg = random_code(rng, 11)
    cfg = Config(length=11, pos=pos, neg=neg, tag_start=77)
    stream = random_stream(rng, 11, 700)
    slots = 760
    lanes, detections = await run_stream(dut, cfg, stream, slots)
    compare(dut, model_expected(cfg, stream, slots), lanes, detections, slots)


async def preamble_case(dut, name: str, cfg: Config, cycles: int, amplitude: float,
                        sigma: float, first_lag: int):
    rng = np.random.default_rng(seed_of(name))
    stream = preamble_stream(rng, cfg, cycles, first_lag, amplitude, sigma)
    slots = cycles + latency(cfg.length) + 4
    lanes, detections = await run_stream(dut, cfg, stream, slots)
    expected = model_expected(cfg, stream, slots)
    compare(dut, expected, lanes, detections, slots)
    return expected


def peak_distance(cfg: Config, time: int, first_lag: int) -> int:
    """Distance in lags from a detected time to the nearest true peak."""
    taps = CHIP_SAMPLES * cfg.length
    lag = ((time - cfg.tag_start) & TIME_MASK) // UNITS
    offset = (lag - first_lag) % taps
    return min(offset, taps - offset)


@cocotb.test()
async def reset_mid_stream(dut):
    """Reset in mid-stream, then a start in the first cycle after reset ends."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("reset"))
    pos, neg = random_code(rng, 9, zero_fraction=0.0)
    cfg = Config(length=9, pos=pos & 0x1FF, neg=neg & 0x1FF, kappa=0x80, rho_shift=2,
                 lam=0x0C, warmup=2, dwell=2, tag_start=123 << 8)
    cycles = 800
    stream = preamble_stream(rng, cfg, cycles, 30, 8.0, 6.0)
    words = to_words(stream)
    Path("acq_in.hex").write_text("".join(f"{word:014x}\n" for word in words))
    codes = list(cfg.codes) + [0] * (64 - len(cfg.codes))
    Path("acq_codes.hex").write_text("".join(f"{code:032x}\n" for code in codes))
    apply_config(dut, cfg)
    dut.length.value = len(words)
    dut.load_request.value = 1 - int(dut.load_request.value)
    await ClockCycles(dut.clk, 2)
    dut.go_request.value = 1 - int(dut.go_request.value)
    await RisingEdge(dut.clk)
    # cycles 0 to cut - 1 of the first operation run before reset
    cut = 150
    await ClockCycles(dut.clk, cut)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    dut.go_request.value = 1 - int(dut.go_request.value)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    slots = cycles + latency(9) + 4
    await ClockCycles(dut.clk, slots + 1)
    dut.dump_request.value = 1 - int(dut.dump_request.value)
    await ClockCycles(dut.clk, 2)
    runs = read_record(split=True)
    assert len(runs) == 2, "the second operation must start right after reset"
    first = model_expected(cfg, stream, slots)
    first.lanes = {slot: rec for slot, rec in first.lanes.items() if slot < cut}
    first.detections = [d for d in first.detections if d[0] < cut]
    assert first.lanes, "the first operation must produce lags before reset"
    compare(dut, first, *runs[0], cut)
    second = model_expected(cfg, stream, slots)
    compare(dut, second, *runs[1], slots)
    assert len(second.detections) == 1


@cocotb.test()
async def restart_without_abort(dut):
    """A start while an operation runs, with lags of that operation still in the Trigg-Leach stand-in. Their
    returns arrive after the start and must not be taken, so the second operation equals a fresh one."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("restart"))
    pos, neg = random_code(rng, 9, zero_fraction=0.0)
    cfg = Config(length=9, pos=pos & 0x1FF, neg=neg & 0x1FF, kappa=0x80, rho_shift=2,
                 lam=0x0C, warmup=2, dwell=2, tag_start=321 << 8)
    cycles = 800
    stream = preamble_stream(rng, cfg, cycles, 30, 8.0, 6.0)
    words = to_words(stream)
    Path("acq_in.hex").write_text("".join(f"{word:014x}\n" for word in words))
    codes = list(cfg.codes) + [0] * (64 - len(cfg.codes))
    Path("acq_codes.hex").write_text("".join(f"{code:032x}\n" for code in codes))
    apply_config(dut, cfg)
    dut.length.value = len(words)
    dut.load_request.value = 1 - int(dut.load_request.value)
    await ClockCycles(dut.clk, 2)
    dut.go_request.value = 1 - int(dut.go_request.value)
    await RisingEdge(dut.clk)
    cut = 150
    await ClockCycles(dut.clk, cut)
    dut.go_request.value = 1 - int(dut.go_request.value)
    await RisingEdge(dut.clk)
    slots = cycles + latency(9) + 4
    await ClockCycles(dut.clk, slots + 1)
    dut.dump_request.value = 1 - int(dut.dump_request.value)
    await ClockCycles(dut.clk, 2)
    runs = read_record(split=True)
    assert len(runs) == 2, "the second operation must start without an abort"
    first = model_expected(cfg, stream, slots)
    assert any(cut - 4 <= slot < cut for slot in first.lanes), "the first operation must have lags in flight"
    # the lag of the first operation in the start cycle is stamped 0 by the player
    lanes, detections = runs[1]
    lanes = {slot: record for slot, record in lanes.items() if slot > 0}
    second = model_expected(cfg, stream, slots)
    compare(dut, second, lanes, detections, slots)
    assert len(second.detections) == 1


@cocotb.test()
async def acquisition(dut):
    """Preamble in noise: the verified peak matches the reference and the true peak."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("acquisition"))
    pos, neg = random_code(rng, 31, zero_fraction=0.0)
    cfg = Config(length=31, pos=pos & ((1 << 31) - 1), neg=neg & ((1 << 31) - 1),
                 kappa=0x80, rho_shift=3, lam=0x0C, warmup=3, dwell=2,
                 tag_start=0xFF_FFFF_0000)
    first_lag = 101
    expected = await preamble_case(dut, "acquisition", cfg, 1400, 6.0, 8.0, first_lag)
    assert len(expected.detections) == 1, "the preamble must be acquired"
    assert peak_distance(cfg, expected.detections[0][1], first_lag) <= 1


@cocotb.test()
async def listen_window(dut):
    """The listen window keeps a correct phase and rejects every lag away from a wrong one."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("window"))
    pos, neg = random_code(rng, 31, zero_fraction=0.0)
    length = 31
    taps = CHIP_SAMPLES * length
    first_lag = 57
    tag_start = 0x40_0000_0000
    true_time = tag_start + UNITS * first_lag
    for shift, name in ((0, "window_right"), (taps // 2, "window_wrong")):
        phase_time = (true_time - 9 * taps * UNITS + shift * UNITS) & TIME_MASK
        cfg = Config(length=length, pos=pos & ((1 << 31) - 1), neg=neg & ((1 << 31) - 1),
                     kappa=0x80, rho_shift=3, lam=0x0C, warmup=3, dwell=2,
                     window_enable=1, window_ns=3, phase_valid=1, phase_time=phase_time,
                     period_ns=taps, tag_start=tag_start)
        expected = await preamble_case(dut, name, cfg, 1400, 6.0, 8.0, first_lag)
        period = taps * UNITS
        for _, time in expected.detections:
            delta = ((time - phase_time) & TIME_MASK) % period
            assert delta <= cfg.window_ns * 64 or delta >= period - cfg.window_ns * 64
        if shift == 0:
            assert len(expected.detections) == 1, "the preamble must be acquired in the window"
        else:
            for _, time in expected.detections:
                assert peak_distance(cfg, time, first_lag) > 1


@cocotb.test()
async def listen_window_fraction(dut):
    """A predicted phase with a sub-nanosecond fraction, the true peak half a nanosecond outside each edge."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("window_fraction"))
    length = 31
    pos, neg = random_code(rng, length, zero_fraction=0.0)
    taps = CHIP_SAMPLES * length
    period = taps * UNITS
    first_lag = 57
    tag_start = 0x40_0000_0000
    true_time = tag_start + UNITS * first_lag
    window_ns = 3
    edge = window_ns * UNITS
    # the peak lies 32 units past one edge or before the other, so it is outside by half a nanosecond
    for distance, name in ((edge + 32, "fraction_after"), (period - edge - 32, "fraction_before")):
        phase_time = (true_time - 9 * period - distance) & TIME_MASK
        cfg = Config(length=length, pos=pos & ((1 << length) - 1), neg=neg & ((1 << length) - 1),
                     kappa=0x80, rho_shift=3, lam=0x0C, warmup=3, dwell=2,
                     window_enable=1, window_ns=window_ns, phase_valid=1, phase_time=phase_time,
                     period_ns=taps, tag_start=tag_start)
        expected = await preamble_case(dut, name, cfg, 1400, 6.0, 8.0, first_lag)
        for _, time in expected.detections:
            assert peak_distance(cfg, time, first_lag) >= 1, f"{name}: the peak lag was taken"


@cocotb.test()
async def decision_in_noise(dut):
    """Noise with loose thresholds: candidates, dropped dwells and a detection, all exact."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("noise"))
    totals = {"dropped": 0, "verified": 0}
    for length, dwell, lam in ((8, 3, 10), (12, 2, 11), (8, 0, 12), (9, 6, 13)):
        pos, neg = random_code(rng, length, zero_fraction=0.1)
        cfg = Config(length=length, pos=pos, neg=neg, kappa=int(rng.integers(40, 70)),
                     rho_shift=int(rng.integers(1, 4)), lam=lam,
                     warmup=1, dwell=dwell, tag_start=int(rng.integers(0, 1 << 40)))
        cycles = 1200
        zeros = np.zeros(cycles, dtype=np.int64)
        stream = Stream(np.ones(cycles, dtype=np.int64), zeros.copy(), zeros.copy(),
                        zeros.copy(), np.ones((cycles, 3), dtype=np.int64),
                        np.zeros((cycles, 3), dtype=np.int64),
                        np.clip(np.rint(rng.normal(0, 10, (cycles, 3))), -64, 63).astype(np.int64),
                        np.clip(np.rint(rng.normal(0, 10, (cycles, 3))), -64, 63).astype(np.int64))
        slots = cycles + latency(length) + 4
        lanes, detections = await run_stream(dut, cfg, stream, slots)
        expected = model_expected(cfg, stream, slots)
        compare(dut, expected, lanes, detections, slots)
        dut._log.info("L %d dwell %d: %s", length, dwell, outcome(expected))
        if expected.found is not None:
            totals["dropped"] += expected.found.first_hits - 1
            totals["verified"] += int(dwell > 0)

    # a short burst of preamble: the candidate forms, then its dwell fails
    pos, neg = random_code(rng, 8, zero_fraction=0.0)
    cfg = Config(length=8, pos=pos & 0xFF, neg=neg & 0xFF, kappa=0x40, rho_shift=1, lam=12,
                 warmup=1, dwell=10, tag_start=0)
    cycles = 900
    stream = preamble_stream(rng, cfg, cycles, 5, 10.0, 6.0)
    burst = preamble_stream(rng, cfg, cycles, 5, 0.0, 6.0)
    stream.xi[85:] = burst.xi[85:]
    stream.xq[85:] = burst.xq[85:]
    slots = cycles + latency(8) + 4
    lanes, detections = await run_stream(dut, cfg, stream, slots)
    expected = model_expected(cfg, stream, slots)
    compare(dut, expected, lanes, detections, slots)
    dut._log.info("burst: %s", outcome(expected))
    assert totals["dropped"] > 0 and totals["verified"] > 0, totals


@cocotb.test()
async def dwell_neighbour_lags(dut):
    """A peak that moves by one lag per symbol passes the dwell through the side lags."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("neighbours"))
    # a code with low periodic sidelobes, so that only the main lobe is a candidate
    best = None
    for _ in range(300):
        draw = rng.choice([-1, 1], size=16)
        sidelobe = max(abs(int(np.dot(draw, np.roll(draw, shift)))) for shift in range(1, 16))
        if best is None or sidelobe < best[0]:
            best = (sidelobe, draw)
    pos = sum(1 << k for k in range(16) if best[1][k] > 0)
    neg = sum(1 << k for k in range(16) if best[1][k] < 0)
    for drift in (-1, 1):
        cfg = Config(length=16, pos=pos, neg=neg, kappa=0xC0, rho_shift=0,
                     lam=12, warmup=1, dwell=1, tag_start=3 << 30)
        taps = CHIP_SAMPLES * cfg.length
        cycles = 700
        # the start cycle takes no samples, so the preamble is played one cycle later
        stream = after_start_cycle(preamble_stream(rng, cfg, cycles, 40, 10.0, 5.0, spacing=taps + drift))
        first_lag = 43
        slots = cycles + latency(16) + 4
        lanes, detections = await run_stream(dut, cfg, stream, slots)
        expected = model_expected(cfg, stream, slots)
        compare(dut, expected, lanes, detections, slots)
        dut._log.info("drift %d: %s", drift, outcome(expected))
        assert len(expected.detections) == 1
        # the candidate is on a true peak, and the dwell centre one symbol on misses the next by one lag
        spacing = taps + drift
        candidate = ((expected.found.candidate_time - cfg.tag_start) & TIME_MASK) // UNITS
        centre = ((expected.found.peak_time - cfg.tag_start) & TIME_MASK) // UNITS
        assert (candidate - first_lag) % spacing == 0
        assert centre == candidate + taps and (centre - first_lag) % spacing == -drift % spacing


@cocotb.test()
async def hold_restarts_warmup(dut):
    """A gain-settling hold during the warm-up restarts the mean and the warm-up."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("hold"))
    pos, neg = random_code(rng, 8, zero_fraction=0.0)
    cfg = Config(length=8, pos=pos & 0xFF, neg=neg & 0xFF, kappa=0x80, rho_shift=2,
                 lam=0x0C, warmup=2, dwell=1, tag_start=1 << 20)
    cycles = 900
    stream = preamble_stream(rng, cfg, cycles, 13, 8.0, 6.0)
    stream.hold[120:140] = 1
    slots = cycles + latency(8) + 4
    lanes, detections = await run_stream(dut, cfg, stream, slots)
    expected = model_expected(cfg, stream, slots)
    compare(dut, expected, lanes, detections, slots)
    assert expected.disarms, "the hold must disarm"
    assert len(expected.detections) == 1


@cocotb.test()
async def sidelobe_first(dut):
    """Noiseless m-sequence at L = 127: a sidelobe hits first, the hand-off is still the peak."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("sidelobe"))
    pos, neg = m_sequence()
    taps = CHIP_SAMPLES * 127
    for dwell in (2, 0):
        first_lag = int(rng.integers(400, 800))
        cfg = Config(length=127, pos=pos, neg=neg, kappa=0xC0, rho_shift=2, lam=0x0C,
                     warmup=4, dwell=dwell, tag_start=int(rng.integers(0, 1 << 40)))
        cycles = 3300
        stream = multipath_stream(cfg, cycles, [(first_lag, 10.0)], rng.uniform(0, 2 * np.pi))
        slots = cycles + latency(127) + 4
        lanes, detections = await run_stream(dut, cfg, stream, slots)
        expected = model_expected(cfg, stream, slots)
        compare(dut, expected, lanes, detections, slots)
        dut._log.info("dwell %d, peak at lag %d: %s", dwell, first_lag, outcome(expected))
        assert expected.found is not None and expected.found.first_hits == 1
        first_hit = expected.found.first_hit_time
        assert peak_distance(cfg, first_hit, first_lag) > 1, "the first hit must be a sidelobe"
        assert expected.found.candidate_time != (first_hit + UNITS * taps) & TIME_MASK
        assert len(expected.detections) == 1, "the preamble must be acquired"
        assert peak_distance(cfg, expected.detections[0][1], first_lag) == 0

    # a listen window around the first sidelobe hit keeps the scan away from the peak
    window_ns = 16
    cfg.window_enable = 1
    cfg.window_ns = window_ns
    cfg.phase_valid = 1
    cfg.phase_time = (first_hit - 5 * taps * UNITS) & TIME_MASK
    cfg.period_ns = taps
    cfg.dwell = 1
    expected = model_expected(cfg, stream, slots)
    lanes, detections = await run_stream(dut, cfg, stream, slots)
    compare(dut, expected, lanes, detections, slots)
    dut._log.info("window on the first hit: %s", outcome(expected))
    period = taps * UNITS
    for _, time in expected.detections:
        delta = ((time - cfg.phase_time) & TIME_MASK) % period
        assert delta <= window_ns * UNITS or delta >= period - window_ns * UNITS
        assert peak_distance(cfg, time, first_lag) > 1


@cocotb.test()
async def scan_ties(dut):
    """Equal paths on adjacent lags inside a listen window: the hand-off is one of them, as the model picks it."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("ties"))
    pos, neg = m_sequence()
    taps = CHIP_SAMPLES * 127
    # (paths as offset and amplitude, offset of the first hit); the unsaturated statistic no longer
    # makes the two equal paths tie exactly, so the model decides which of them is handed off
    setups = (
        # first hit on offset 0, with offset 1 in the search cycle and offset 0 again a symbol later
        (((0, 40.0), (1, 40.0)), 0),
        # first hit on the weak early path in lane 2, so offsets 0 and 1 meet in one scan cycle
        (((-4, 6.0), (0, 40.0), (1, 40.0)), -4),
    )
    for paths, first_offset in setups:
        # lane 0 of a cycle carries offset 0
        first_lag = 3 * int(rng.integers(150, 233))
        cfg = Config(length=127, pos=pos, neg=neg, kappa=0xC0, rho_shift=0, lam=0x0C,
                     warmup=3, dwell=1, tag_start=int(rng.integers(0, 1 << 40)))
        # a window of 4 ns around offset 0 keeps out the chip-aligned sidelobes, which also hit
        cfg.window_enable = 1
        cfg.window_ns = 4
        cfg.phase_valid = 1
        cfg.phase_time = (cfg.tag_start + UNITS * (first_lag - 5 * taps)) & TIME_MASK
        cfg.period_ns = taps
        cycles = 2900
        stream = multipath_stream(cfg, cycles, [(first_lag + offset, amplitude)
                                                for offset, amplitude in paths],
                                  rng.uniform(0, 2 * np.pi))
        slots = cycles + latency(127) + 4
        lanes, detections = await run_stream(dut, cfg, stream, slots)
        expected = model_expected(cfg, stream, slots)
        compare(dut, expected, lanes, detections, slots)
        dut._log.info("paths at lag %d + %s: %s", first_lag, paths, outcome(expected))

        def offset_of(time):
            lag = ((time - cfg.tag_start) & TIME_MASK) // UNITS
            offset = (lag - first_lag) % taps
            return offset - taps if offset > taps // 2 else offset

        assert len(expected.detections) == 1 and expected.found.first_hits == 1
        assert offset_of(expected.found.first_hit_time) == first_offset
        assert offset_of(expected.detections[0][1]) in (0, 1)


@cocotb.test()
async def scan_end_dwell(dut):
    """The returned cycle that ends the scan already serves the first dwell symbol."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("scan_end"))
    pos, neg = m_sequence()
    taps = CHIP_SAMPLES * 127
    cycles = 2000
    slots = cycles + latency(127) + 4
    # a path that grows every symbol, alone or one lag after a weak path that hits first
    growing = [6.0, 8.0, 10.0, 12.0, 14.0, 16.0, 18.0, 20.0]
    for end_lane, dwell in ((0, 2), (1, 2), (2, 0)):
        cfg = Config(length=127, pos=pos, neg=neg, kappa=0xC0, rho_shift=0, lam=0x0C,
                     warmup=2, dwell=dwell, tag_start=int(rng.integers(0, 1 << 40)))
        quiet = multipath_stream(cfg, cycles, [], 0.0)
        arm_time = model_expected(cfg, quiet, slots).arms[0][1]
        arm_lag = ((arm_time - cfg.tag_start) & TIME_MASK) // UNITS
        first_hit = arm_lag + 1 + (end_lane - (arm_lag + 1 + taps)) % 3
        first_lag = first_hit % taps + taps
        if dwell:
            paths = [(first_lag, 5.0), (first_lag + 1, growing)]
            peak_lag = first_hit + 1 + taps
        else:
            # the last scanned lag is the largest, so the scan ends on a new maximum
            paths = [(first_lag, growing)]
            peak_lag = first_hit + taps
        stream = multipath_stream(cfg, cycles, paths, rng.uniform(0, 2 * np.pi))
        lanes, detections = await run_stream(dut, cfg, stream, slots)
        expected = model_expected(cfg, stream, slots)
        compare(dut, expected, lanes, detections, slots)
        dut._log.info("last scanned lag in lane %d, dwell %d: %s", end_lane, dwell, outcome(expected))
        assert len(expected.detections) == 1 and expected.found.first_hits == 1
        hit_lag = ((expected.found.first_hit_time - cfg.tag_start) & TIME_MASK) // UNITS
        assert hit_lag == first_hit
        assert (first_hit + taps) % 3 == end_lane
        lag = ((expected.detections[0][1] - cfg.tag_start) & TIME_MASK) // UNITS
        assert (lag - peak_lag) % taps == 0, "the growing path must be taken from the scanned symbol"


@cocotb.test()
async def scan_dropped(dut):
    """A hold during the scan and a scan with no lag in the listen window both drop it."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("scan_dropped"))
    pos, neg = m_sequence()
    taps = CHIP_SAMPLES * 127
    _, delay = line_delay(127)
    cycles = 5200
    slots = cycles + latency(127) + 4
    first_lag = int(rng.integers(400, 800))
    cfg = Config(length=127, pos=pos, neg=neg, kappa=0xC0, rho_shift=2, lam=0x0C,
                 warmup=4, dwell=2, tag_start=int(rng.integers(0, 1 << 40)))
    stream = multipath_stream(cfg, cycles, [(first_lag, 10.0)], rng.uniform(0, 2 * np.pi))
    plain = model_expected(cfg, stream, slots)
    assert plain.found is not None and plain.found.first_hits == 1
    first_hit = plain.found.first_hit_time
    hit_lag = ((first_hit - cfg.tag_start) & TIME_MASK) // UNITS
    arm_time = plain.arms[0][1]
    arm_lag = ((arm_time - cfg.tag_start) & TIME_MASK) // UNITS

    # held input reaches the output stream about a third of a symbol after the first hit
    held = hit_lag // 3 + delay + taps // 9
    for dwell in (2, 0):
        cfg.dwell = dwell
        plain = model_expected(cfg, stream, slots)
        stream.hold[held:held + 5] = 1
        expected = model_expected(cfg, stream, slots)
        lanes, detections = await run_stream(dut, cfg, stream, slots)
        stream.hold[:] = 0
        compare(dut, expected, lanes, detections, slots)
        dut._log.info("hold in the scan, dwell %d: %s", dwell, outcome(expected))
        assert len(expected.detections) == 1
        # the hold drops the first hit, and the search only resumes after the next arm
        assert expected.found.first_hits == 2
        assert expected.disarms and expected.arms[-1][0] > expected.disarms[-1]
        assert peak_distance(cfg, expected.detections[0][1], first_lag) == 0
        assert expected.detections[0][0] > plain.detections[0][0] + 4 * taps // 3

    # a window that closes on the first hit and opens again only after the scanned symbol
    cfg.dwell = 2
    period_ns = taps + 7
    window_ns = 2
    assert hit_lag - arm_lag < period_ns
    cfg.window_enable = 1
    cfg.window_ns = window_ns
    cfg.phase_valid = 1
    cfg.period_ns = period_ns
    cfg.phase_time = (first_hit - UNITS * (window_ns + 5 * period_ns)) & TIME_MASK
    expected = model_expected(cfg, stream, slots)
    lanes, detections = await run_stream(dut, cfg, stream, slots)
    compare(dut, expected, lanes, detections, slots)
    dut._log.info("empty window in the scan: %s", outcome(expected))
    assert expected.found is None or expected.found.first_hits > 1


def pulse_stream(cfg: Config, cycles: int, first_lag: int, level: float, angle: float) -> Stream:
    """Noiseless preamble with a three-sample pulse (0.7, 1, 0.7), peak sample at full scale."""
    code = chips(cfg)
    taps = CHIP_SAMPLES * cfg.length
    samples = 3 * cycles
    clean = np.zeros(samples)
    start = first_lag
    while start + taps + 1 < samples:
        for shift, weight in ((-1, 0.7), (0, 1.0), (1, 0.7)):
            clean[start + shift + CHIP_SAMPLES * np.arange(cfg.length)] += weight * level * code
        start += taps
    xi = np.clip(np.rint(clean * np.cos(angle)), -64, 63).astype(np.int64)
    xq = np.clip(np.rint(clean * np.sin(angle)), -64, 63).astype(np.int64)
    zeros = np.zeros(cycles, dtype=np.int64)
    return Stream(np.ones(cycles, dtype=np.int64), zeros.copy(), zeros.copy(), zeros.copy(),
                  np.ones((cycles, 3), dtype=np.int64), np.zeros((cycles, 3), dtype=np.int64),
                  xi.reshape(cycles, 3), xq.reshape(cycles, 3))


@cocotb.test()
async def noiseless_l127_peak(dut):
    """Full-scale noiseless L = 127 preamble: the hand-off is the peak lag itself, not a neighbour."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("noiseless_l127"))
    pos, neg = m_sequence()
    taps = CHIP_SAMPLES * 127
    cycles = 3300
    slots = cycles + latency(127) + 4
    for dwell, angle in ((2, 0.0), (1, np.pi / 4), (0, 0.0)):
        first_lag = int(rng.integers(400, 800))
        cfg = Config(length=127, pos=pos, neg=neg, kappa=0xC0, rho_shift=2, lam=0x0C,
                     warmup=4, dwell=dwell, tag_start=int(rng.integers(0, 1 << 40)))
        stream = pulse_stream(cfg, cycles, first_lag, 63.0, angle)
        assert np.abs(stream.xi).max() == 63 or np.abs(stream.xq).max() >= 44
        lanes, detections = await run_stream(dut, cfg, stream, slots)
        dut._log.info("dwell %d, peak at lag %d: detections %s", dwell, first_lag, detections)
        assert len(detections) == 1, "the preamble must be acquired"
        lag = ((detections[0][1] - cfg.tag_start) & TIME_MASK) // UNITS
        assert lag % taps == first_lag % taps, f"hand-off at lag {lag}, peak at {first_lag} modulo {taps}"
        compare(dut, model_expected(cfg, stream, slots), lanes, detections, slots)



@cocotb.test()
async def scan_confirm_wrap(dut):
    """A path split over the last and the first tap, as a receiver opened on the first symbol sees it.
    A scan winner next to the look-back tap across the wrap counts as a dwell symbol, and one two
    taps away does not, which costs one more symbol."""
    await start_clock(dut)
    # (L, path at lag 0 and path `before` lags ahead of N with their amplitudes per symbol,
    # look-back tap, scan winner tap, lag of the scan winner)
    cases = (
        (8, 16.0, 1, [16.0], 63, 0, 4 * 64),
        (8, 16.0, 1, [8.0] * 3 + [25.6], 0, 63, 4 * 64 - 1),
        (8, 16.0, 2, [8.0] * 3 + [25.6], 0, 62, 4 * 64 - 2),
        (127, [2.0] * 2 + [5.2], 1, [4.0], 1015, 0, 3 * 1016),
        (127, 4.0, 1, [2.0] * 2 + [6.4], 0, 1015, 3 * 1016 - 1),
        (127, [2.0] * 2 + [5.2], 2, [4.0], 1014, 0, 3 * 1016),
        (127, 4.0, 2, [2.0] * 2 + [6.4], 0, 1014, 3 * 1016 - 2),
    )
    for length, first, before, second, look_tap, winner_tap, winner_lag in cases:
        pos, neg = m_sequence(length)
        taps = CHIP_SAMPLES * length
        cycles = 9 * taps // LANES
        slots = cycles + latency(length) + 4
        cfg = Config(length=length, pos=pos, neg=neg, warmup=2, dwell=1, tag_start=12345 << 6)
        # the start cycle takes no samples, so the paths are played one cycle later to keep the taps
        stream = after_start_cycle(multipath_stream(cfg, cycles, [(0, first), (taps - before, second)], 0.7))
        lanes, detections = await run_stream(dut, cfg, stream, slots)
        dut._log.info("L %d, look-back tap %d, winner tap %d: detections %s", length, look_tap, winner_tap,
                      detections)
        assert len(detections) == 1, "the preamble must be acquired"
        lag = ((detections[0][1] - cfg.tag_start) & TIME_MASK) // UNITS

        # with V = 1 a confirmed scan hands off its winner, an unconfirmed one the same tap a symbol on
        distance = min((winner_tap - look_tap) % taps, (look_tap - winner_tap) % taps)
        assert winner_lag % taps == winner_tap
        handoff = LANES + (winner_lag if distance <= 1 else winner_lag + taps)
        assert lag == handoff, f"hand-off at lag {lag}, expected {handoff}"
        compare(dut, model_expected(cfg, stream, slots), lanes, detections, slots)


def framed_stream(rng, length: int, cycles: int, frame_at: int, peak_tap: int) -> Stream:
    """Random samples, framed from frame_at, with symbols of N - 1, N or N + 1 samples whose
    slip lies at tap p as the tracking loop places it."""
    taps = CHIP_SAMPLES * length
    ones = np.ones(cycles, dtype=np.int64)
    framed = np.zeros(cycles, dtype=np.int64)
    framed[frame_at:] = 1
    seeded = np.zeros(cycles, dtype=np.int64)
    seeded[frame_at + 40:] = 1
    use_lag = np.ones(3 * cycles, dtype=np.int64)
    sym_start = np.zeros(3 * cycles, dtype=np.int64)
    sample = 3 * frame_at + int(rng.integers(0, 3))
    while sample < 3 * cycles:
        sym_start[sample] = 1
        slip = int(rng.choice([-1, 0, 0, 1]))
        if slip > 0 and sample + peak_tap < 3 * cycles:
            use_lag[sample + peak_tap] = 0
        sample += taps + slip
    xi = rng.integers(-64, 64, size=(cycles, 3))
    xq = rng.integers(-64, 64, size=(cycles, 3))
    return Stream(ones, np.zeros(cycles, dtype=np.int64), framed, seeded, use_lag.reshape(cycles, 3),
                  sym_start.reshape(cycles, 3), xi, xq)


def sequence_lanes(expected: Expected, length: int, peak_tap: int, match_sym: int, blocks: int):
    """Lanes (cycle, lane) of every block, by the rule of the specification."""
    taps = CHIP_SAMPLES * length
    step = (peak_tap - taps // 2) // 8
    switch_tap = (8 * step) % taps
    first_sym = match_sym + 1 + (-1 if step < 0 else 0)
    order = [(cycle, k, rec["lanes"][k]["tap"], lane_symbol(rec, k))
             for cycle, rec in sorted(expected.lanes.items()) for k in range(3)]
    bounds = []
    for block in range(blocks + 1):
        want = (first_sym + block) & 0xFFFF
        index = next(i for i, (_, _, tap, sym) in enumerate(order) if sym == want and tap == switch_tap)
        bounds.append(index)
    return [[(cycle, k) for cycle, k, _, _ in order[bounds[b]:bounds[b + 1]]] for b in range(blocks)]


def lane_symbol(record: dict, lane: int) -> int:
    starts = any(record["lanes"][k]["sym_start"] for k in range(1, lane + 1))
    return (record["sym"] + int(starts)) & 0xFFFF


@cocotb.test()
async def sequence_blocks(dut):
    """Coefficient switch to the block codes after the match, checked against a direct correlation."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("sequence_blocks"))
    # p = 63 and 71 at L = 16 put block 0 the fewest lags (N/2 - 7) after the prompt lag
    for length, peak_tap, blocks in ((16, 32, 3), (16, 63, 1), (16, 71, 2), (16, 127, 1), (31, 148, 3),
                                     (127, 0, 1), (127, 600, 3)):
        taps = CHIP_SAMPLES * length
        pos, neg = random_code(rng, length)
        codes = [sum(int(bit) << k for k, bit in enumerate(rng.integers(0, 2, size=127)))
                 for _ in range(blocks)]
        frame_at = 3 * latency(length)
        cycles = frame_at + (12 + blocks) * taps // 3 + 2 * latency(length)
        stream = framed_stream(rng, length, cycles, frame_at, peak_tap)
        cfg = Config(length=length, pos=pos, neg=neg, lam=0xFF, warmup=8, dwell=7,
                     tag_start=int(rng.integers(0, 1 << 40)), peak_tap=peak_tap, blocks=blocks,
                     codes=codes)
        slots = cycles + latency(length) + 4
        expected = model_expected(cfg, stream, slots)

        # the prompt lane of a symbol in the middle, and the match 5 cycles after its output cycle
        prompt_sym = None
        for cycle, rec in sorted(expected.lanes.items()):
            for k in range(3):
                lane = rec["lanes"][k]
                sym = lane_symbol(rec, k)
                if rec["framed"] and lane["tap"] == peak_tap and lane["use_lag"] and sym != 0xFFFF \
                        and sym >= 4 and prompt_sym is None:
                    prompt_sym, cfg.match_at = sym, cycle + 5
                    break
            if prompt_sym is not None:
                break
        assert prompt_sym is not None

        block_lanes = sequence_lanes(expected, length, peak_tap, prompt_sym, blocks)
        offset = latency(length)
        x_i = stream.xi.reshape(-1)
        x_q = stream.xq.reshape(-1)
        want_flags = {}
        for block, members in enumerate(block_lanes):
            chip = np.array([-1 if (codes[block] >> k) & 1 else 1 for k in range(length)])
            y_i = correlate(chip, x_i)
            y_q = correlate(chip, x_q)
            for cycle, k in members:
                t = 3 * (cycle - offset) + k
                expected.lanes[cycle]["lanes"][k]["yi"] = int(y_i[t])
                expected.lanes[cycle]["lanes"][k]["yq"] = int(y_q[t])
                want_flags.setdefault(cycle, [(0, 0)] * 3)
                want_flags[cycle][k] = (1, int(block == 0))
        want_takes = [(members[0][0] - 7, block) for block, members in enumerate(block_lanes)]

        lanes, detections = await run_stream(dut, cfg, stream, slots)
        flags, takes = read_sequence()
        dut._log.info("L %d, p %d, K %d: %d sequence lanes, takes %s", length, peak_tap, blocks,
                      sum(len(m) for m in block_lanes), takes)
        assert takes == want_takes, f"takes {takes}, expected {want_takes}"
        assert flags == want_flags, "sequence flags differ"
        assert all(taps - 1 <= len(members) <= taps + 1 for members in block_lanes)
        # eps of the unframed part is covered by the other cases
        for rec in list(lanes.values()) + list(expected.lanes.values()):
            for lane in rec["lanes"]:
                lane["eps"] = 0
        compare(dut, expected, lanes, detections, slots)


@cocotb.test()
async def trigg_leach_tie(dut):
    """Noiseless preamble with λ = 1: a lag whose ε never goes negative has e_f = e_a exactly, so the test meets a tie."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("trigg_leach_tie"))
    pos, neg = m_sequence()
    cycles = 3300
    slots = cycles + latency(127) + 4
    first_lag = int(rng.integers(400, 800))
    cfg = Config(length=127, pos=pos, neg=neg, kappa=0xC0, rho_shift=2, lam=0x10,
                 warmup=4, dwell=2, tag_start=int(rng.integers(0, 1 << 40)))
    stream = pulse_stream(cfg, cycles, first_lag, 63.0, 0.0)
    expected = model_expected(cfg, stream, slots)
    assert len(expected.detections) == 1, "the model must acquire on the tie"
    lanes, detections = await run_stream(dut, cfg, stream, slots)
    compare(dut, expected, lanes, detections, slots)


@cocotb.test()
async def scan_lane_tie(dut):
    """Flat two-sample pulse with κ = 0: lags a and a + 1 have equal ε and e_f, and the earlier lane must win the scan."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("scan_lane_tie"))
    pos, neg = m_sequence()
    cycles = 3300
    slots = cycles + latency(127) + 4
    taps = CHIP_SAMPLES * 127
    for offset in range(LANES):
        first_lag = 3 * int(rng.integers(140, 260)) + offset
        cfg = Config(length=127, pos=pos, neg=neg, kappa=0, rho_shift=2, lam=0x0C,
                     warmup=4, dwell=2, tag_start=int(rng.integers(0, 1 << 40)))
        code = chips(cfg)
        clean = np.zeros(3 * cycles)
        start = first_lag
        while start + taps + 1 < clean.size:
            for shift in (0, 1):
                clean[start + shift + CHIP_SAMPLES * np.arange(cfg.length)] += 63.0 * code
            start += taps
        samples = np.clip(np.rint(clean), -64, 63).astype(np.int64).reshape(cycles, 3)
        zeros = np.zeros(cycles, dtype=np.int64)
        stream = Stream(np.ones(cycles, dtype=np.int64), zeros.copy(), zeros.copy(), zeros.copy(),
                        np.ones((cycles, 3), dtype=np.int64), np.zeros((cycles, 3), dtype=np.int64),
                        samples, np.zeros((cycles, 3), dtype=np.int64))
        expected = model_expected(cfg, stream, slots)
        assert len(expected.detections) == 1, "the model must acquire"
        lanes, detections = await run_stream(dut, cfg, stream, slots)
        dut._log.info("tie at lags %d and %d: detections %s", first_lag, first_lag + 1, detections)
        compare(dut, expected, lanes, detections, slots)


def after_start_cycle(stream: Stream) -> Stream:
    """The stream delayed by one cycle behind an empty start cycle, with its length kept."""

    def shift(values: np.ndarray) -> np.ndarray:
        return np.concatenate([np.zeros_like(values[:1]), values[:-1]])

    return Stream(shift(stream.valid), shift(stream.hold), shift(stream.framed), shift(stream.seeded),
                  shift(stream.use_lag), shift(stream.sym_start), shift(stream.xi), shift(stream.xq),
                  None if stream.skip is None else shift(stream.skip))


def slipped_framing(rng, length: int, peak_tap: int, cycles: int, frame_at: int):
    """Framing flags with random early and late slips placed as the tracking unit places them, and the
    transmitter lag that every sample holds, counted from lag 0 of the first symbol.

    The lead sample of a symbol follows lag kN + p - 2. An early slip makes it jump to the lag after the next
    one, and a late slip repeats its lag on the next sample, which is dropped and labelled with the lag after it.
    """
    taps = CHIP_SAMPLES * length
    samples = 3 * cycles
    use_lag = np.ones(samples, dtype=np.int64)
    sym_start = np.zeros(samples, dtype=np.int64)
    skip = np.zeros(samples, dtype=np.int64)
    lag = np.full(samples, -1, dtype=np.int64)
    counts = {"early": 0, "late": 0}
    early_lanes = set()
    target = peak_tap - 2 if peak_tap >= 2 else taps + peak_tap - 2
    previous = -1
    drop = False
    repeat = False
    for sample in range(3 * frame_at + int(rng.integers(0, 3)), samples):
        if drop:
            label = previous + 1
            use_lag[sample] = 0
            drop, repeat = False, True
        elif repeat:
            label = previous
            repeat = False
        else:
            slip = 0
            if previous == target:
                slip = int(rng.choice([-1, -1, 0, 1, 1]))
                target += taps
                counts["early"] += slip > 0
                counts["late"] += slip < 0
            label = previous + (2 if slip > 0 else 1)
            if slip > 0 and label % taps:
                skip[sample] = 1
                early_lanes.add(sample % 3)
            drop = slip < 0
        if label // taps > previous // taps:
            sym_start[sample] = 1
        lag[sample] = label
        previous = label
    return (use_lag.reshape(cycles, 3), sym_start.reshape(cycles, 3), skip.reshape(cycles, 3), lag, counts,
            early_lanes)


@cocotb.test()
async def skip_lane_taps(dut):
    """Skip lanes of early slips at p = 0, 1, N/2, N - 2 and N - 1 with L = 8 and 127: every used lane is labelled
    with the lag it holds, by the rule that a skip lane advances the tap by two."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("skip_lane_taps"))
    for length, symbols in ((8, 60), (127, 30)):
        taps = CHIP_SAMPLES * length
        for peak_tap in (0, 1, taps // 2, taps - 2, taps - 1):
            pos, neg = random_code(rng, length)
            frame_at = int(rng.integers(40, 60))
            cycles = frame_at + symbols * taps // 3
            use_lag, sym_start, skip, lag, counts, early_lanes = slipped_framing(rng, length, peak_tap, cycles,
                                                                                 frame_at)
            framed = np.zeros(cycles, dtype=np.int64)
            framed[frame_at:] = 1
            stream = Stream(np.ones(cycles, dtype=np.int64), np.zeros(cycles, dtype=np.int64), framed,
                            framed.copy(), use_lag, sym_start, rng.integers(-64, 64, size=(cycles, 3)),
                            rng.integers(-64, 64, size=(cycles, 3)), skip)
            cfg = Config(length=length, pos=pos, neg=neg, lam=0xFF, warmup=8, dwell=7,
                         tag_start=int(rng.integers(0, 1 << 40)), peak_tap=peak_tap)
            slots = cycles + latency(length) + 4
            lanes, _ = await run_stream(dut, cfg, stream, slots)
            offset = latency(length)
            errors = []
            checked = 0
            for cycle in sorted(lanes):
                record = lanes[cycle]
                for k in range(3):
                    sample = 3 * (cycle - offset) + k
                    got = record["lanes"][k]
                    flags = (use_lag.reshape(-1)[sample], sym_start.reshape(-1)[sample])
                    if (got["use_lag"], got["sym_start"]) != flags:
                        errors.append(f"cycle {cycle} lane {k}: flags {got['use_lag']}, {got['sym_start']}")
                    if lag[sample] < 0:
                        continue
                    want_symbol = lag[sample] // taps
                    lane_sym = lane_symbol(record, k)
                    if got["tap"] != lag[sample] % taps or lane_sym != want_symbol & 0xFFFF:
                        errors.append(f"cycle {cycle} lane {k}: tap {got['tap']} of symbol {lane_sym}, "
                                      f"holds lag {lag[sample] % taps} of symbol {want_symbol}")
                    checked += 1
            dut._log.info("L %d, p %d: %d lanes after the first start, slips %s, early lanes %s", length, peak_tap,
                          checked, counts, sorted(early_lanes))
            assert not errors, f"L {length}, p {peak_tap}: " + "; ".join(errors[:4])
            assert checked > (symbols - 2) * taps, f"L {length}, p {peak_tap}: only {checked} lanes checked"
            assert counts["early"] >= 3 and counts["late"] >= 3, f"L {length}, p {peak_tap}: slips {counts}"
            if peak_tap:
                assert early_lanes == {0, 1, 2}, f"L {length}, p {peak_tap}: skip lanes only at {early_lanes}"
