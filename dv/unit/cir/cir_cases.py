"""cocotb tests of itc_cir against cir_ref, run by test_cir.py."""

from __future__ import annotations

import os
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import cir_ref
import fpd_ref
from cir_ref import Config, Stream
from fpd_ref import FpdConfig

CLOCK_NS = 3
SYM_NONE = 0xFFFF
Y_MAX = 127 * 64


@dataclass
class Plan:
    """Framing of one generated receive."""

    tl_cycles: int
    first_tap: int = 0
    symbols: int = 20
    slip_rate: float = 0.0
    slip_tap: int = 0
    seeded_symbol: int = 2
    holds: tuple = ()
    tail_cycles: int = 40
    lead_invalid: int = 0
    y_scale: int = Y_MAX
    y_constant: bool = False
    channel: tuple = ()          # (tap, i, q) added to every framed lag of that tap


def seed() -> int:
    return int(os.environ.get("CIR_SEED", "1"))


def generate(rng, cfg: Config, plan: Plan) -> Stream:
    n_taps = cfg.taps
    lanes = []   # per lane: [valid, hold, framed, use_lag, sym_start, tap, sym]

    # free-running taps before framing
    tap = plan.first_tap
    for _ in range(3 * plan.tl_cycles):
        lanes.append([1, 0, 0, 1, 0, tap, SYM_NONE])
        tap = (tap + 1) % n_taps
    for index in range(3 * plan.lead_invalid):
        lanes[index][0] = 0
    offset = int(rng.integers(0, 3))
    for _ in range(offset):
        lanes.append([1, 0, 1, 1, 0, tap, SYM_NONE])
        tap = (tap + 1) % n_taps

    # framed symbols, N - 1, N or N + 1 lags
    for symbol in range(plan.symbols):
        slip = 0
        if plan.slip_rate and rng.random() < plan.slip_rate:
            slip = int(rng.choice([-1, 1]))
        tap = 0
        count = n_taps + slip
        first = True
        dropped = False
        for _ in range(count):
            use = 1
            if slip == 1 and tap == plan.slip_tap and not dropped:
                use = 0
                dropped = True
            lanes.append([1, 0, 1, use, 1 if first else 0, tap, symbol])
            first = False
            if use:
                tap = (tap + 1) % n_taps
    cycles = (len(lanes) + 2) // 3 + plan.tail_cycles
    while len(lanes) < 3 * cycles:
        lanes.append([1, 0, 1, 1, 0, tap, plan.symbols - 1])
        tap = (tap + 1) % n_taps

    table = np.array(lanes, dtype=np.int64).reshape(cycles, 3, 7)
    valid = table[:, 0, 0].copy()
    framed = table[:, 2, 2].copy()
    hold = np.zeros(cycles, dtype=np.int64)
    for at, length in plan.holds:
        hold[at:at + length] = 1
    use_lag = table[:, :, 3].copy()
    sym_start = table[:, :, 4].copy()
    taps = table[:, :, 5].copy()

    # symbol number of lane 0 after lane 0 has been counted
    sym = np.zeros(cycles, dtype=np.int64)
    for c in range(cycles):
        sym[c] = table[c, 0, 6]

    # seeded from the first cycle after the start of symbol seeded_symbol
    seeded = np.zeros(cycles, dtype=np.int64)
    starts = np.argwhere(sym_start == 1)
    if len(starts) > plan.seeded_symbol:
        seeded[starts[plan.seeded_symbol][0] + 1:] = 1

    if plan.y_constant:
        y_i = np.full((cycles, 3), plan.y_scale, dtype=np.int64)
        y_q = np.full((cycles, 3), -plan.y_scale, dtype=np.int64)
    else:
        y_i = rng.integers(-plan.y_scale, plan.y_scale + 1, size=(cycles, 3))
        y_q = rng.integers(-plan.y_scale, plan.y_scale + 1, size=(cycles, 3))
    for tap_at, path_i, path_q in plan.channel:
        hit = (framed[:, None] == 1) & (taps == tap_at)
        y_i[hit] = np.clip(y_i[hit] + path_i, -Y_MAX, Y_MAX)
        y_q[hit] = np.clip(y_q[hit] + path_q, -Y_MAX, Y_MAX)
    eps = rng.integers(-(1 << 23), 1 << 23, size=(cycles, 3))
    extremes = rng.random((cycles, 3)) < 0.05
    eps[extremes] = rng.choice([-(1 << 23), (1 << 23) - 1, 0, -1, 1], size=int(extremes.sum()))
    return Stream(valid, hold, framed, seeded, sym, use_lag, sym_start, taps, y_i, y_q, eps)


def write_hex(stream: Stream, path: str) -> None:
    def field(value: int, bits: int) -> int:
        return int(value) & ((1 << bits) - 1)

    with open(path, "w") as out:
        for c in range(stream.cycles):
            word = 0

            def push(value, bits):
                nonlocal word
                word = (word << bits) | field(value, bits)

            push(stream.valid[c], 1)
            push(stream.hold[c], 1)
            push(stream.framed[c], 1)
            push(stream.seeded[c], 1)
            push(stream.sym[c], 16)
            for k in (2, 1, 0):
                push(stream.use_lag[c, k], 1)
            for k in (2, 1, 0):
                push(stream.sym_start[c, k], 1)
            for k in (2, 1, 0):
                push(stream.tap[c, k], 16)
            for k in (2, 1, 0):
                push(stream.y_i[c, k], 16)
            for k in (2, 1, 0):
                push(stream.y_q[c, k], 16)
            for k in (2, 1, 0):
                push(stream.eps[c, k], 32)
            out.write(f"{word:x}\n")


def read_record(path: str):
    tl, lock, done, first = {}, None, None, None
    with open(path) as source:
        for line in source:
            parts = line.split()
            if parts[0] == "T":
                cycle = int(parts[1])
                lanes = []
                for k in range(3):
                    tap, ef, ea = (int(v) for v in parts[4 + 3 * k: 7 + 3 * k])
                    lanes.append((tap, ef, ea))
                tl[cycle] = (int(parts[2]), int(parts[3]), lanes)
            elif parts[0] == "L":
                lock = int(parts[1])
            elif parts[0] == "D":
                done = (int(parts[1]), int(parts[2]), int(parts[3]))
            elif parts[0] == "F":
                first = [int(v) for v in parts[1:]]
    return tl, lock, done, first


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.load = 0
        self.go = 0
        self.stop = 0

    async def reset(self, cycles: int = 3) -> None:
        dut = self.dut
        dut.rst_n.value = 0
        dut.tb_cir_rd.value = 0
        dut.ctl_cir_rd.value = 0
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def configure(self, cfg: Config, stream: Stream, tag_start: int,
                        fpd: FpdConfig | None = None) -> None:
        dut = self.dut
        fpd = fpd or FpdConfig(peak_tap=0, noise_mult=0x30, peak_frac=0x40, sb_window=32,
                               noise_log2=6)
        dut.peak_tap.value = fpd.peak_tap
        dut.noise_mult.value = fpd.noise_mult
        dut.peak_frac.value = fpd.peak_frac
        dut.sb_window.value = fpd.sb_window
        dut.noise_log2.value = fpd.noise_log2
        write_hex(stream, "cir_in.hex")
        dut.code_len.value = cfg.length
        dut.acc_symbols.value = cfg.acc_symbols
        dut.lock_symbols.value = cfg.lock_symbols
        dut.rho_shift.value = cfg.rho_shift
        dut.length.value = stream.cycles
        dut.tag_start.value = tag_start
        self.load ^= 1
        dut.load_request.value = self.load
        await ClockCycles(dut.clk, 2)

    async def play(self, stream: Stream) -> None:
        self.go ^= 1
        self.dut.go_request.value = self.go
        await ClockCycles(self.dut.clk, stream.cycles + 4)

    async def abort(self) -> None:
        self.stop ^= 1
        self.dut.stop_request.value = self.stop
        await ClockCycles(self.dut.clk, 3)

    async def read_words(self, bank: int, words: int) -> list:
        """Issue one word read per cycle on the first-path port and collect the answers."""
        dut = self.dut
        answers = []
        for word in range(words + 2):
            await FallingEdge(dut.clk)
            if word < words:
                dut.tb_cir_rd.value = (1 << 8) | (bank << 7) | word
            else:
                dut.tb_cir_rd.value = 0
            if word >= 2:
                rsp = dut.cir_fpd_rd.value
                assert int(rsp) >> 384 == 1, f"word {word - 2}: no answer two cycles after the request"
                answers.append(int(rsp) & ((1 << 384) - 1))
        return answers

    async def read_tap(self, bank: int, tap: int, imag: int) -> tuple[int, int, int]:
        """One APB window read; returns (valid, err, data) exactly two cycles later."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.ctl_cir_rd.value = (1 << 12) | (bank << 11) | (tap << 1) | imag
        await FallingEdge(dut.clk)
        dut.ctl_cir_rd.value = 0
        rsp = int(dut.cir_ctl_rd.value)
        assert rsp >> 33 == 0, "APB answer one cycle after the request"
        await FallingEdge(dut.clk)
        rsp = int(dut.cir_ctl_rd.value)
        return rsp >> 33, (rsp >> 32) & 1, rsp & 0xFFFFFFFF


def owned(dut) -> int:
    return (int(dut.cir_unit_status.value) >> (16 + 11)) & 1


def unpack_word(value: int) -> list:
    taps = []
    for k in range(8):
        chunk = (value >> (48 * k)) & ((1 << 48) - 1)
        taps.append((cir_ref.wrap(chunk >> 24, 24), cir_ref.wrap(chunk & 0xFFFFFF, 24)))
    return taps


def check_tl(expected: cir_ref.Result, seen: dict, stream: Stream, tag_start: int) -> int:
    checked = 0
    for cycle, lanes in expected.tl.items():
        out = cycle + cir_ref.TL_LATENCY
        assert out in seen, f"no Trigg-Leach return for input cycle {cycle}"
        tag, sym, got = seen[out]
        assert tag == (tag_start + 192 * cycle) % (1 << 40), f"cycle {cycle}: tag {tag}"
        assert sym == int(stream.sym[cycle]), f"cycle {cycle}: sym {sym}"
        for k in range(3):
            tap, ef, ea = lanes[k]
            assert got[k] == (tap, ef, ea), (
                f"cycle {cycle} lane {k}: expected tap {tap} ef {ef} ea {ea}, seen {got[k]}")
        checked += 1
    extra = set(seen) - {c + cir_ref.TL_LATENCY for c in expected.tl}
    assert not extra, f"Trigg-Leach returns without a valid input cycle: {sorted(extra)[:5]}"
    return checked


FPD_FIXED = 35


def fpd_latency(length: int, result: fpd_ref.FpdResult) -> int:
    return length + result.words_noise + result.words_search + FPD_FIXED


async def run_receive(bench: Bench, rng, cfg: Config, plan: Plan, check_apb: bool = True,
                      fpd: FpdConfig | None = None):
    dut = bench.dut
    stream = generate(rng, cfg, plan)
    expected = cir_ref.run(cfg, stream)
    tag_start = int(rng.integers(0, 1 << 40))
    await bench.configure(cfg, stream, tag_start, fpd)
    await bench.play(stream)
    await ClockCycles(dut.clk, 420)

    # owned while the receive runs
    if check_apb:
        valid, err, data = await bench.read_tap(0, int(rng.integers(0, cfg.taps)), 0)
        assert (valid, err, data) == (1, 1, 0), "APB read while owned must answer err with zero data"
        assert owned(dut) == 1, "not owned during the receive"

    # bank 0 through the first-path port, while still owned
    if expected.done_cycle is not None:
        words = await bench.read_words(0, cfg.length)
        for w, value in enumerate(words):
            image = expected.banks[0][w]
            assert image is not None, f"model left word {w} undefined"
            got = unpack_word(value)
            for k in range(8):
                assert got[k] == image[k], (
                    f"bank 0 tap {8 * w + k}: expected {image[k]}, seen {got[k]}")
    await bench.abort()

    tl, lock, done, first = read_record("cir_out.txt")
    checked = check_tl(expected, tl, stream, tag_start)
    assert lock == expected.lock_cycle, f"lock at {lock}, expected {expected.lock_cycle}"
    if expected.done_cycle is None:
        assert done is None, f"unexpected acc_done {done}"
    else:
        assert done == (expected.done_cycle, cfg.acc_symbols or 1, expected.last_sym), (
            f"acc_done {done}, expected cycle {expected.done_cycle} count "
            f"{cfg.acc_symbols} last_sym {expected.last_sym}")

    # first path on the accumulated bank
    if expected.done_cycle is not None:
        fcfg = fpd or FpdConfig(peak_tap=0, noise_mult=0x30, peak_frac=0x40, sb_window=32,
                                noise_log2=6)
        taps = cir_ref.bank_taps(expected.banks[0], cfg.taps)
        want = fpd_ref.run(cfg.length, taps, fcfg)
        assert first is not None, "no first-path result"
        got = dict(zip(["cycle", "peak_tap", "peak_mag", "noise", "threshold", "fp_tap",
                        "fp_offset"], first[:7]))
        for name in ("peak_tap", "peak_mag", "noise", "threshold", "fp_tap", "fp_offset"):
            assert got[name] == getattr(want, name), (
                f"first path {name}: expected {getattr(want, name)}, seen {got[name]}")
        values = [(first[7 + 2 * k], first[8 + 2 * k]) for k in range(3)]
        assert values == [tuple(v) for v in want.fp_val], f"first-path values {values}"
        assert first[13] == 0, "fraction before interpolation"
        latency = got["cycle"] - done[0]
        assert latency == fpd_latency(cfg.length, want), (
            f"first path {latency} cycles after acc_done, specified "
            f"{fpd_latency(cfg.length, want)}")
        assert latency <= 400
        dut._log.info("first path: peak %d fp %d d %d, %d cycles after acc_done",
                      want.peak_tap, want.fp_tap, want.fp_offset, latency)
    else:
        assert first is None, "first-path result without accumulation"

    # after the receive the windows read the banks
    if check_apb:
        for _ in range(12):
            bank = int(rng.integers(0, 2))
            tap = int(rng.integers(0, cfg.taps))
            imag = int(rng.integers(0, 2))
            valid, err, data = await bench.read_tap(bank, tap, imag)
            assert (valid, err) == (1, 0), "APB read after the receive must succeed"
            image = cir_ref.bank_taps(expected.banks[bank], cfg.taps)[tap]
            if image is not None:
                want = image[imag] & 0xFFFFFF
                want = want - (1 << 24) if want >> 23 else want
                assert data == want & 0xFFFFFFFF, (
                    f"bank {bank} tap {tap} imag {imag}: expected {want}, seen {data:#x}")
    dut._log.info("L=%d acc=%d lock=%d: %d returned cycles, %d restarts, done %s",
                  cfg.length, cfg.acc_symbols, cfg.lock_symbols, checked, expected.restarts, done)
    return expected


async def start_bench(dut) -> Bench:
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.load_request.value = 0
    dut.go_request.value = 0
    dut.stop_request.value = 0
    bench = Bench(dut)
    await bench.reset()
    await ClockCycles(dut.clk, 2)
    return bench


@cocotb.test()
async def short_code(dut):
    """L = 8: Trigg-Leach from a mid-word tap, accumulation with slips, two receives."""
    rng = np.random.default_rng(seed())
    bench = await start_bench(dut)
    cfg = Config(length=8, acc_symbols=12, lock_symbols=4, rho_shift=3)
    plan = Plan(tl_cycles=200, first_tap=13, symbols=20, slip_rate=0.3, slip_tap=5)
    await run_receive(bench, rng, cfg, plan)
    cfg = Config(length=8, acc_symbols=7, lock_symbols=0, rho_shift=0)
    plan = Plan(tl_cycles=90, first_tap=63, symbols=14, slip_rate=0.5, slip_tap=63, seeded_symbol=3)
    await run_receive(bench, rng, cfg, plan)


@cocotb.test()
async def long_code(dut):
    """L = 127 with slips at a late tap and the unused rho extreme."""
    rng = np.random.default_rng(seed() + 1)
    bench = await start_bench(dut)
    cfg = Config(length=127, acc_symbols=6, lock_symbols=3, rho_shift=15)
    plan = Plan(tl_cycles=800, first_tap=1000, symbols=10, slip_rate=0.4, slip_tap=1014)
    await run_receive(bench, rng, cfg, plan)


@cocotb.test()
async def hold_restarts(dut):
    """Held cycles in the Trigg-Leach pass, before and after lock, and one in the wait."""
    rng = np.random.default_rng(seed() + 2)
    bench = await start_bench(dut)
    cfg = Config(length=8, acc_symbols=10, lock_symbols=5, rho_shift=2)
    n = cfg.taps // 3
    holds = ((40, 3), (150 + 5 * n, 4), (150 + 9 * n + 7, 1), (150 + 20 * n, 2))
    plan = Plan(tl_cycles=150, first_tap=0, symbols=36, slip_rate=0.2, slip_tap=2, holds=holds)
    expected = await run_receive(bench, rng, cfg, plan)
    assert expected.restarts >= 2, "the plan must restart the accumulation"
    cfg = Config(length=31, acc_symbols=5, lock_symbols=2, rho_shift=4)
    n = cfg.taps // 3
    holds = ((60 + 3 * n + 10, 2), (60 + 6 * n + 40, 1))
    plan = Plan(tl_cycles=60, first_tap=100, symbols=16, holds=holds)
    expected = await run_receive(bench, rng, cfg, plan)
    assert expected.restarts >= 1


@cocotb.test()
async def full_count(dut):
    """1,024 symbols of the largest correlator output stay inside 24 bits."""
    rng = np.random.default_rng(seed() + 3)
    bench = await start_bench(dut)
    cfg = Config(length=8, acc_symbols=1024, lock_symbols=16, rho_shift=5)
    plan = Plan(tl_cycles=30, symbols=1030, y_constant=True, y_scale=Y_MAX, slip_rate=0.01,
                slip_tap=7)
    await run_receive(bench, rng, cfg, plan)


@cocotb.test()
async def abort_and_reset(dut):
    """Abort mid-accumulation, reset mid-stream, and an APB read in the first cycle after reset."""
    rng = np.random.default_rng(seed() + 4)
    bench = await start_bench(dut)
    cfg = Config(length=8, acc_symbols=50, lock_symbols=50, rho_shift=3)
    plan = Plan(tl_cycles=60, symbols=60)
    stream = generate(rng, cfg, plan)
    await bench.configure(cfg, stream, 0)
    bench.go ^= 1
    dut.go_request.value = bench.go
    await ClockCycles(dut.clk, 60 + 10 * 22)
    await bench.abort()
    assert owned(dut) == 0, "owned after abort"
    valid, err, _ = await bench.read_tap(0, 5, 1)
    assert (valid, err) == (1, 0)

    # reset in mid-stream, then a request in the first cycle after the release
    await bench.configure(cfg, stream, 0)
    bench.go ^= 1
    dut.go_request.value = bench.go
    await ClockCycles(dut.clk, 60 + 5 * 22)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.ctl_cir_rd.value = (1 << 12) | 17
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.cir_ctl_rd.value) >> 33 == 0, "answer during reset"
        assert int(dut.cir_fpd_rd.value) >> 384 == 0, "answer during reset"
        assert int(dut.cir_unit_status.value) == 0, "status during reset"
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    dut.ctl_cir_rd.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.cir_ctl_rd.value) >> 33 == 1, "no answer to the first request after reset"
    assert (int(dut.cir_ctl_rd.value) >> 32) & 1 == 0, "not owned after reset"
    bench.stop ^= 1
    dut.stop_request.value = bench.stop
    await ClockCycles(dut.clk, 3)

    # a full receive after the reset still matches
    cfg = Config(length=8, acc_symbols=9, lock_symbols=3, rho_shift=1)
    plan = Plan(tl_cycles=80, first_tap=3, symbols=14, slip_rate=0.3, slip_tap=0)
    await run_receive(bench, rng, cfg, plan)


@cocotb.test()
async def first_path(dut):
    """Paths before the peak, one wrapping through tap 0, and the clamped block and window."""
    rng = np.random.default_rng(seed() + 5)
    bench = await start_bench(dut)

    cfg = Config(length=8, acc_symbols=16, lock_symbols=4, rho_shift=3)
    n_taps = cfg.taps
    plan = Plan(tl_cycles=40, symbols=22, y_scale=150,
                channel=((2, 3000, 1000), (n_taps - 3, 1200, -800), (9, -2500, 0)))
    fpd = FpdConfig(peak_tap=2, noise_mult=0x40, peak_frac=0x30, sb_window=10, noise_log2=4)
    await run_receive(bench, rng, cfg, plan, fpd=fpd)

    cfg = Config(length=127, acc_symbols=4, lock_symbols=2, rho_shift=3)
    plan = Plan(tl_cycles=40, symbols=8, y_scale=200,
                channel=((600, 3000, 0), (560, 900, 900), (700, 2000, 0)))
    fpd = FpdConfig(peak_tap=600, noise_mult=0x50, peak_frac=0x20, sb_window=64, noise_log2=15)
    await run_receive(bench, rng, cfg, plan, fpd=fpd)

    cfg = Config(length=127, acc_symbols=3, lock_symbols=1, rho_shift=3)
    n_taps = cfg.taps
    plan = Plan(tl_cycles=40, symbols=8, y_scale=100,
                channel=((3, 0, 4000), (n_taps - 6, 700, 700), (n_taps - 40, 2000, 0)))
    fpd = FpdConfig(peak_tap=3, noise_mult=0x80, peak_frac=0x10, sb_window=1023, noise_log2=0)
    await run_receive(bench, rng, cfg, plan, fpd=fpd)

    cfg = Config(length=31, acc_symbols=5, lock_symbols=5, rho_shift=3)
    plan = Plan(tl_cycles=40, symbols=9, y_scale=3000)
    fpd = FpdConfig(peak_tap=100, noise_mult=0xFF, peak_frac=0xFF, sb_window=247, noise_log2=7)
    await run_receive(bench, rng, cfg, plan, fpd=fpd)
