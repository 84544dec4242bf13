from __future__ import annotations

import os
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from model.acq import AcqStream
from model.cir import Accumulation, ItcCir, Returned
from model.fpd import FpdResult, ItcFpd
from model.receive import RxConfig
from model.timebase import LANES, TB_STEP, TIME_MASK

CLOCK_NS = 3
SYM_NONE = 0xFFFF
SYM_MASK = 0xFFFF
Y_MAX = 127 * 64
TAPS_PER_WORD = 8
CIR_BITS = 24
CIR_MASK = (1 << CIR_BITS) - 1
FPD_LIMIT = 400
FPD_DEFAULTS = dict(peak_tap=0, noise_mult=0x30, peak_frac=0x40, sb_window=32, noise_log2=6)


@dataclass
class Stream:
    """One row per cycle of acq_cir_stream; lane arrays have shape (cycles, 3)."""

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
    eps: np.ndarray
    sts: np.ndarray | None = None
    sts_first: np.ndarray | None = None

    @property
    def cycles(self) -> int:
        return len(self.valid)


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
    y_scale: int = Y_MAX
    y_constant: bool = False
    channel: tuple = ()          # (tap, i, q) added to every framed lag of that tap
    early: tuple = ()            # symbols without tap (p - 1) mod N, as the framing's early slip leaves them, never two in a row
    late: tuple = ()             # symbols that repeat tap p, the first lane without use_lag


@dataclass
class Expected:
    returned: Returned
    accumulation: Accumulation
    bank_i: list
    bank_q: list
    fpd: FpdResult | None


def seed() -> int:
    return int(os.environ.get("CIR_SEED", "1"))


def config(length: int, acc_symbols: int, lock_symbols: int, rho_shift: int, **fpd) -> RxConfig:
    fields = dict(FPD_DEFAULTS)
    fields.update(fpd)
    return RxConfig(code=(1,) * length, acc_symbols=acc_symbols, lock_symbols=lock_symbols,
                    rho_shift=rho_shift, **fields)


def generate(rng, cfg: RxConfig, plan: Plan) -> Stream:
    n_taps = cfg.period
    lanes = []   # per lane: [valid, hold, framed, use_lag, sym_start, tap, sym]

    # free-running taps before framing
    tap = plan.first_tap
    for _ in range(3 * plan.tl_cycles):
        lanes.append([1, 0, 0, 1, 0, tap, SYM_NONE])
        tap = (tap + 1) % n_taps
    offset = int(rng.integers(0, 3))
    for _ in range(offset):
        lanes.append([1, 0, 1, 1, 0, tap, SYM_NONE])
        tap = (tap + 1) % n_taps

    # framed symbols, N - 1, N or N + 1 lags, never two short ones in a row
    early_before = False
    for symbol in range(plan.symbols):
        if plan.early or plan.late:
            owed = (cfg.peak_tap - 1) % n_taps
            first = True
            for tap in range(n_taps):
                if symbol in plan.early and tap == owed:
                    continue
                if symbol in plan.late and tap == cfg.peak_tap:
                    lanes.append([1, 0, 1, 0, 1 if first else 0, tap, symbol])
                    first = False
                lanes.append([1, 0, 1, 1, 1 if first else 0, tap, symbol])
                first = False
            tap = 0
            continue
        slip = 0
        if plan.slip_rate and rng.random() < plan.slip_rate:
            slip = int(rng.choice([-1, 1]))
        if slip == -1 and early_before:
            slip = 0
        early_before = slip == -1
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
    sym = table[:, 0, 6].copy()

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


# model adapters

def model_stream(stream: Stream, tag_start: int) -> AcqStream:
    """The played stream as the model's acq_unit_stream, stream cycle c at clock cycle c."""
    cycles = stream.cycles
    starts = stream.sym_start.astype(bool)
    later = np.zeros((cycles, LANES), dtype=np.int64)
    later[:, 1:] = np.cumsum(starts[:, 1:], axis=1)
    return AcqStream(
        offset=0,
        valid=stream.valid.astype(bool),
        hold=stream.hold.astype(bool),
        framed=stream.framed.astype(bool),
        seeded=stream.seeded.astype(bool),
        tag=(tag_start + TB_STEP * np.arange(cycles, dtype=np.int64)) & TIME_MASK,
        y_i=stream.y_i.astype(np.int64),
        y_q=stream.y_q.astype(np.int64),
        energy=np.zeros((cycles, LANES), dtype=np.int64),
        eps=stream.eps.astype(np.int64),
        tap=stream.tap.astype(np.int64),
        sym=(stream.sym[:, None] + later) & SYM_MASK,
        sym_start=starts,
        use_lag=stream.use_lag.astype(bool),
        sts=None if stream.sts is None else stream.sts.astype(bool),
    )


def expect(cfg: RxConfig, stream: Stream, tag_start: int) -> Expected:
    acq = model_stream(stream, tag_start)
    cir = ItcCir()
    returned = cir.trigg_leach(cfg, acq)
    accumulation = cir.accumulate(cfg, acq)
    bank1 = returned.bank
    bank1_i = [int(v) if w else None for v, w in zip(bank1.ef, bank1.written)]
    bank1_q = [int(v) if w else None for v, w in zip(bank1.ea, bank1.written)]
    if accumulation.done_cycle is None:
        return Expected(returned, accumulation, [[None] * cfg.period, bank1_i], [[None] * cfg.period, bank1_q], None)
    fpd = ItcFpd().run(cfg, accumulation.bank_i, accumulation.bank_q, accumulation.done_cycle)
    return Expected(returned, accumulation, [[int(v) for v in accumulation.bank_i], bank1_i],
                    [[int(v) for v in accumulation.bank_q], bank1_q], fpd)


# player files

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
            for k in (2, 1, 0):
                push(0 if stream.sts is None else stream.sts[c, k], 1)
            for k in (2, 1, 0):
                push(0 if stream.sts_first is None else stream.sts_first[c, k], 1)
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
    tl, lock, done, first, counts = {}, None, None, None, []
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
                done = tuple(int(value) for value in parts[1:5])
            elif parts[0] == "F":
                first = [int(v) for v in parts[1:]]
            elif parts[0] == "C":
                counts.append((int(parts[1]), int(parts[2])))
    return tl, lock, done, first, counts


def read_sts_done(path: str) -> list[int]:
    with open(path) as source:
        return [int(line.split()[1]) for line in source if line.startswith("S ")]


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.load = 0
        self.go = 0
        self.stop = 0
        self.cycle = 0
        self.request_cycle = None

    async def count(self) -> None:
        """Cycle k runs from the k-th rising edge, so a falling edge sees the number of its cycle."""
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def reset(self, cycles: int = 3) -> None:
        dut = self.dut
        dut.rst_n.value = 0
        dut.tb_cir_rd.value = 0
        dut.ctl_cir_rd.value = 0
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def configure(self, cfg: RxConfig, stream: Stream, tag_start: int) -> None:
        dut = self.dut
        dut.peak_tap.value = cfg.peak_tap
        dut.noise_mult.value = cfg.noise_mult
        dut.peak_frac.value = cfg.peak_frac
        dut.sb_window.value = cfg.sb_window
        dut.noise_log2.value = cfg.noise_log2
        write_hex(stream, "cir_in.hex")
        dut.code_len.value = cfg.code_len
        dut.acc_symbols.value = cfg.acc_symbols
        dut.lock_symbols.value = cfg.lock_symbols
        dut.rho_shift.value = cfg.rho_shift
        dut.length.value = stream.cycles
        dut.tag_start.value = tag_start
        self.load ^= 1
        dut.load_request.value = self.load
        await ClockCycles(dut.clk, 2)

    async def play(self, stream: Stream, idle: bool = False) -> None:
        self.dut.go_idle.value = int(idle)
        self.go ^= 1
        self.dut.go_request.value = self.go
        await ClockCycles(self.dut.clk, stream.cycles + 4)

    async def own(self) -> None:
        """A start with an empty stream, so the banks are owned and keep what they hold."""
        self.dut.length.value = 0
        self.dut.go_idle.value = 0
        self.go ^= 1
        self.dut.go_request.value = self.go
        await ClockCycles(self.dut.clk, 3)
        assert owned(self.dut) == 1, "not owned after a start"

    async def abort(self) -> None:
        self.stop ^= 1
        self.dut.stop_request.value = self.stop
        await ClockCycles(self.dut.clk, 3)

    async def read_words(self, bank: int, words: int) -> list:
        """One word read per cycle on the first-path port, answers collected two cycles later."""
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
        self.request_cycle = self.cycle
        await FallingEdge(dut.clk)
        dut.ctl_cir_rd.value = 0
        rsp = int(dut.cir_ctl_rd.value)
        assert rsp >> 33 == 0, "APB answer one cycle after the request"
        await FallingEdge(dut.clk)
        rsp = int(dut.cir_ctl_rd.value)
        return rsp >> 33, (rsp >> 32) & 1, rsp & 0xFFFFFFFF


def owned(dut) -> int:
    return (int(dut.cir_unit_status.value) >> (16 + 16 + 11)) & 1


def unpack_word(value: int) -> list:
    """The (I, Q) fields of every tap of a word, as raw 24-bit values."""
    taps = []
    for k in range(TAPS_PER_WORD):
        chunk = (value >> (48 * k)) & ((1 << 48) - 1)
        taps.append((chunk >> CIR_BITS, chunk & CIR_MASK))
    return taps


def tap_fields(expected: Expected, bank: int, tap: int) -> tuple:
    return (expected.bank_i[bank][tap] & CIR_MASK, expected.bank_q[bank][tap] & CIR_MASK)


def count_changes(accumulation: Accumulation) -> list[tuple[int, int]]:
    """acc_count as the model steps it, one entry per change from the zero after start."""
    changes = []
    value = 0
    for cycle in sorted({when for when, _ in accumulation.count_events}):
        now = accumulation.count_at(cycle)
        if now != value:
            changes.append((cycle, now))
            value = now
    return changes


def check_tl(expected: Expected, seen: dict, stream: Stream) -> int:
    returned = expected.returned
    checked = 0
    for row in np.flatnonzero(returned.valid).tolist():
        out = returned.offset + row
        assert out in seen, f"no Trigg-Leach return for input cycle {row}"
        tag, sym, got = seen[out]
        assert tag == int(returned.tag[row]), f"cycle {row}: tag {tag}, expected {int(returned.tag[row])}"
        assert sym == int(stream.sym[row]), f"cycle {row}: sym {sym}"
        for k in range(LANES):
            want = (int(returned.tap[row, k]), int(returned.ef[row, k]), int(returned.ea[row, k]))
            assert got[k] == want, f"cycle {row} lane {k}: expected tap, ef, ea {want}, seen {got[k]}"
        checked += 1
    extra = set(seen) - {returned.offset + row for row in np.flatnonzero(returned.valid).tolist()}
    assert not extra, f"Trigg-Leach returns without a valid input cycle: {sorted(extra)[:5]}"
    return checked


async def run_receive(bench: Bench, rng, cfg: RxConfig, plan: Plan, check_apb: bool = True,
                      stream: Stream | None = None, before_abort=None) -> Expected:
    dut = bench.dut
    cir = ItcCir()
    stream = generate(rng, cfg, plan) if stream is None else stream
    tag_start = int(rng.integers(0, 1 << 40))
    expected = expect(cfg, stream, tag_start)
    accumulation = expected.accumulation
    await bench.configure(cfg, stream, tag_start)
    await bench.play(stream)
    await ClockCycles(dut.clk, 420)

    # owned while the receive runs
    if check_apb:
        want = cir.apb_read(True, expected.bank_i[0], expected.bank_q[0], 0, False)
        valid, err, data = await bench.read_tap(0, int(rng.integers(0, cfg.period)), 0)
        assert (valid, err, data) == (1, int(want[1]), want[0]), (
            f"APB read while owned: valid {valid} err {err} data {data:#x}, expected err and zero")
        assert owned(dut) == 1, "not owned during the receive"

    # bank 0 through the first-path port, while still owned
    if accumulation.done_cycle is not None:
        words = await bench.read_words(0, cfg.code_len)
        for w, value in enumerate(words):
            got = unpack_word(value)
            for k in range(TAPS_PER_WORD):
                tap = TAPS_PER_WORD * w + k
                want = tap_fields(expected, 0, tap)
                assert got[k] == want, f"bank 0 tap {tap}: expected {want}, seen {got[k]}"
    if before_abort is not None:
        await before_abort()
    await bench.abort()

    tl, lock, done, first, counts = read_record("cir_out.txt")
    checked = check_tl(expected, tl, stream)
    assert lock == accumulation.lock_cycle, f"lock at {lock}, expected {accumulation.lock_cycle}"
    want_counts = count_changes(accumulation)
    assert counts == want_counts, f"acc_count steps {counts[:8]}, expected {want_counts[:8]}"
    if accumulation.done_cycle is None:
        assert done is None, f"unexpected acc_done {done}"
    else:
        want = (accumulation.done_cycle, accumulation.count_at(accumulation.done_cycle), accumulation.last_sym,
                accumulation.final_sym)
        assert done == want, f"acc_done (cycle, count, last_sym, final_sym) {done}, expected {want}"

    # first path on the accumulated bank
    fpd = expected.fpd
    if fpd is not None:
        assert first is not None, "no first-path result"
        got = dict(zip(["cycle", "peak_tap", "peak_mag", "noise", "threshold", "fp_tap", "fp_offset"],
                       first[:7]))
        for name in ("cycle", "peak_tap", "peak_mag", "noise", "threshold", "fp_tap", "fp_offset"):
            assert got[name] == getattr(fpd, name), (
                f"first path {name}: expected {getattr(fpd, name)}, seen {got[name]}")
        values = [(first[7 + 2 * k], first[8 + 2 * k]) for k in range(3)]
        assert values == list(zip(fpd.fp_i, fpd.fp_q)), (
            f"first-path values {values}, expected {list(zip(fpd.fp_i, fpd.fp_q))}")
        assert first[13] == fpd.fp_frac, f"fraction {first[13]}, expected {fpd.fp_frac}"
        latency = got["cycle"] - done[0]
        assert latency <= FPD_LIMIT, f"first path {latency} cycles after acc_done"
        dut._log.info("first path: peak %d fp %d d %d, %d cycles after acc_done",
                      fpd.peak_tap, fpd.fp_tap, fpd.fp_offset, latency)
    else:
        assert first is None, "first-path result without accumulation"

    # after the receive the windows read the banks
    if check_apb:
        reads = 0
        for _ in range(40):
            bank = int(rng.integers(0, 2))
            tap = int(rng.integers(0, cfg.period))
            imag = int(rng.integers(0, 2))
            if expected.bank_i[bank][tap] is None:
                continue
            valid, err, data = await bench.read_tap(bank, tap, imag)
            want, want_err = cir.apb_read(False, expected.bank_i[bank], expected.bank_q[bank], tap, bool(imag))
            assert (valid, err) == (1, int(want_err)), "APB read after the receive must succeed"
            assert data == want, f"bank {bank} tap {tap} imag {imag}: expected {want:#x}, seen {data:#x}"
            reads += 1
            if reads == 12:
                break
    dut._log.info("L=%d acc=%d lock=%d: %d returned cycles, %d restarts, done %s",
                  cfg.code_len, cfg.acc_symbols, cfg.lock_symbols, checked, len(accumulation.restarts), done)
    return expected


async def start_bench(dut) -> Bench:
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.load_request.value = 0
    dut.go_request.value = 0
    dut.stop_request.value = 0
    dut.stop_live.value = 0
    dut.go_idle.value = 0
    bench = Bench(dut)
    cocotb.start_soon(bench.count())
    await bench.reset()
    await ClockCycles(dut.clk, 2)
    return bench


@cocotb.test()
async def short_code(dut):
    """L = 8: Trigg-Leach from a mid-word tap, accumulation with slips, two receives."""
    rng = np.random.default_rng(seed())
    bench = await start_bench(dut)
    cfg = config(8, acc_symbols=12, lock_symbols=4, rho_shift=3)
    plan = Plan(tl_cycles=200, first_tap=13, symbols=20, slip_rate=0.3, slip_tap=5)
    await run_receive(bench, rng, cfg, plan)
    cfg = config(8, acc_symbols=7, lock_symbols=0, rho_shift=0)
    plan = Plan(tl_cycles=90, first_tap=63, symbols=14, slip_rate=0.5, slip_tap=63, seeded_symbol=3)
    await run_receive(bench, rng, cfg, plan)


@cocotb.test()
async def long_code(dut):
    """L = 127 with slips at a late tap and the largest r."""
    rng = np.random.default_rng(seed() + 1)
    bench = await start_bench(dut)
    cfg = config(127, acc_symbols=6, lock_symbols=3, rho_shift=15)
    plan = Plan(tl_cycles=800, first_tap=1000, symbols=10, slip_rate=0.4, slip_tap=1014)
    await run_receive(bench, rng, cfg, plan)


@cocotb.test()
async def hold_restarts(dut):
    """Held cycles in the Trigg-Leach pass, before and after lock, and one in the wait."""
    rng = np.random.default_rng(seed() + 2)
    bench = await start_bench(dut)
    cfg = config(8, acc_symbols=10, lock_symbols=5, rho_shift=2)
    n = cfg.period // 3
    holds = ((40, 3), (150 + 5 * n, 4), (150 + 9 * n + 7, 1), (150 + 20 * n, 2))
    plan = Plan(tl_cycles=150, first_tap=0, symbols=36, slip_rate=0.2, slip_tap=2, holds=holds)
    expected = await run_receive(bench, rng, cfg, plan)
    assert len(expected.accumulation.restarts) >= 2, "the plan must restart the accumulation"
    cfg = config(31, acc_symbols=5, lock_symbols=2, rho_shift=4)
    n = cfg.period // 3
    holds = ((60 + 3 * n + 10, 2), (60 + 6 * n + 40, 1))
    plan = Plan(tl_cycles=60, first_tap=100, symbols=16, holds=holds)
    expected = await run_receive(bench, rng, cfg, plan)
    assert len(expected.accumulation.restarts) >= 1


@cocotb.test()
async def full_count(dut):
    """1,024 symbols of the largest correlator output stay inside 24 bits."""
    rng = np.random.default_rng(seed() + 3)
    bench = await start_bench(dut)
    cfg = config(8, acc_symbols=1024, lock_symbols=16, rho_shift=5)
    plan = Plan(tl_cycles=30, symbols=1030, y_constant=True, y_scale=Y_MAX, slip_rate=0.01, slip_tap=7)
    await run_receive(bench, rng, cfg, plan)


@cocotb.test()
async def abort_and_reset(dut):
    """Abort mid-accumulation, reset mid-stream, and an APB read in the first cycle after reset."""
    rng = np.random.default_rng(seed() + 4)
    bench = await start_bench(dut)
    cfg = config(8, acc_symbols=50, lock_symbols=50, rho_shift=3)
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
    cfg = config(8, acc_symbols=9, lock_symbols=3, rho_shift=1)
    plan = Plan(tl_cycles=80, first_tap=3, symbols=14, slip_rate=0.3, slip_tap=0)
    await run_receive(bench, rng, cfg, plan)


@cocotb.test()
async def idle_stream(dut):
    """A stream that reaches the engine after abort and before the next start changes nothing."""
    rng = np.random.default_rng(seed() + 6)
    bench = await start_bench(dut)
    cir = ItcCir()
    cfg = config(8, acc_symbols=6, lock_symbols=2, rho_shift=2)
    stream = generate(rng, cfg, Plan(tl_cycles=60, symbols=12))

    async def play_idle(after: str) -> None:
        await bench.configure(cfg, stream, 0)
        await bench.play(stream, idle=True)
        await ClockCycles(dut.clk, 420)
        assert owned(dut) == 0, f"owned without a start {after}"
        await bench.abort()
        tl, lock, done, first, counts = read_record("cir_out.txt")
        busy = [cycle for cycle, (_, _, lanes) in tl.items() if any(ef or ea for _, ef, ea in lanes)]
        assert not busy, f"Trigg-Leach state returned without a receive {after}, from cycle {min(busy)}"
        assert (lock, done, first, counts) == (None, None, None, []), (
            f"lock {lock}, acc_done {done}, first path {first}, acc_count steps {counts} {after}")

    # an idle engine neither updates, locks nor accumulates
    await play_idle("after reset")
    plan = Plan(tl_cycles=60, first_tap=5, symbols=12)
    expected = await run_receive(bench, rng, cfg, plan)
    await play_idle("after abort")

    # both banks still hold the receive, on both ports; word reads need an owner
    await bench.own()
    for bank in (0, 1):
        words = await bench.read_words(bank, cfg.code_len)
        for w, value in enumerate(words):
            got = unpack_word(value)
            for k in range(TAPS_PER_WORD):
                tap = TAPS_PER_WORD * w + k
                if expected.bank_i[bank][tap] is not None:
                    want = tap_fields(expected, bank, tap)
                    assert got[k] == want, f"bank {bank} tap {tap} on the word port: expected {want}, seen {got[k]}"
    await bench.abort()
    for bank in (0, 1):
        for tap in range(cfg.period):
            if expected.bank_i[bank][tap] is None:
                continue
            for imag in (0, 1):
                valid, err, data = await bench.read_tap(bank, tap, imag)
                want, want_err = cir.apb_read(False, expected.bank_i[bank], expected.bank_q[bank], tap,
                                              bool(imag))
                assert (valid, err, data) == (1, int(want_err), want), (
                    f"bank {bank} tap {tap} imag {imag}: expected {want:#x}, seen {data:#x} err {err}")


@cocotb.test()
async def abort_in_valid_cycle(dut):
    """An abort in a valid stream cycle of a running receive ends its returns, and the stream after it is idle."""
    rng = np.random.default_rng(seed() + 15)
    bench = await start_bench(dut)
    cfg = config(8, acc_symbols=50, lock_symbols=50, rho_shift=3)
    stream = generate(rng, cfg, Plan(tl_cycles=60, symbols=60))
    await bench.configure(cfg, stream, 0)
    bench.go ^= 1
    dut.go_request.value = bench.go
    await ClockCycles(dut.clk, 60 + 10 * 22)

    # abort in a cycle whose stream word is valid, and keep playing
    while True:
        await FallingEdge(dut.clk)
        upcoming = int(dut.cycle.value) + 1
        if upcoming + 40 < stream.cycles and stream.valid[upcoming]:
            break
    dut.stop_live.value = 1
    bench.stop ^= 1
    dut.stop_request.value = bench.stop
    await FallingEdge(dut.clk)
    abort_cycle = int(dut.cycle.value)
    assert abort_cycle == upcoming and int(dut.playing.value) == 1, "stream not playing in the abort cycle"
    await ClockCycles(dut.clk, stream.cycles - abort_cycle + 10)

    # close the record
    dut.stop_live.value = 0
    bench.stop ^= 1
    dut.stop_request.value = bench.stop
    await ClockCycles(dut.clk, 3)
    tl, _, _, _, _ = read_record("cir_out.txt")
    assert any(cycle <= abort_cycle for cycle in tl), "no Trigg-Leach return before the abort"
    late = sorted(cycle for cycle in tl if cycle > abort_cycle)
    assert not late, f"Trigg-Leach returns after the abort in stream cycle {abort_cycle}: {late[:5]}"
    assert owned(dut) == 0, "owned after abort"


@cocotb.test()
async def ownership_edges(dut):
    """APB reads in the start cycle, the abort cycle and the cycle after, and start with abort."""
    rng = np.random.default_rng(seed() + 7)
    bench = await start_bench(dut)
    cir = ItcCir()
    cfg = config(8, acc_symbols=6, lock_symbols=2, rho_shift=2)
    stream = generate(rng, cfg, Plan(tl_cycles=60, symbols=12))
    zeros = [0] * cfg.period
    command = {"start": 0, "abort": None}

    # toggles at a falling edge take effect in the next cycle
    async def pulse(start: bool, abort: bool) -> None:
        await FallingEdge(dut.clk)
        if start:
            bench.go ^= 1
            dut.go_request.value = bench.go
            command["start"], command["abort"] = bench.cycle + 1, None
        if abort:
            bench.stop ^= 1
            dut.stop_request.value = bench.stop
            command["abort"] = bench.cycle + 1

    async def expect_read(built_for: bool, what: str) -> None:
        valid, err, data = await bench.read_tap(int(rng.integers(0, 2)), int(rng.integers(0, cfg.period)), 0)
        refused = cir.apb_refused(bench.request_cycle, command["start"], command["abort"])
        assert refused == built_for, (
            f"{what}: the model gives err {int(refused)}, the case is built for {int(built_for)}")
        want, want_err = cir.apb_read(refused, zeros, zeros, 0, False)
        assert (valid, err) == (1, int(want_err)), f"{what}: valid {valid} err {err}, expected err {int(want_err)}"
        if want_err:
            assert data == want, f"{what}: data {data:#x} with err"

    async def expect_owned(built_for: bool, what: str) -> None:
        await FallingEdge(dut.clk)
        want = cir.owned(bench.cycle, command["start"], command["abort"])
        assert want == built_for, f"{what}: the model gives owned {int(want)}, the case is built for {int(built_for)}"
        assert owned(dut) == int(want), f"{what}: owned {owned(dut)}, expected {int(want)}"

    # a read in the start cycle is refused, ownership follows in the next cycle
    await bench.configure(cfg, stream, 0)
    await pulse(start=True, abort=False)
    await expect_owned(False, "start cycle")
    await expect_owned(True, "cycle after start")
    await ClockCycles(dut.clk, 40)
    await bench.abort()
    await bench.configure(cfg, stream, 0)
    await pulse(start=True, abort=False)
    await expect_read(True, "read in the start cycle")
    await expect_read(True, "read while owned")

    # the abort cycle is still owned, the next one is not
    await pulse(start=False, abort=True)
    await expect_owned(True, "abort cycle")
    await expect_owned(False, "cycle after abort")
    await bench.configure(cfg, stream, 0)
    await pulse(start=True, abort=False)
    await ClockCycles(dut.clk, 30)
    await pulse(start=False, abort=True)
    await expect_read(True, "read in the abort cycle")
    await expect_read(False, "read after the abort cycle")

    # start and abort in one cycle: abort wins, but the read in that cycle is refused
    await bench.configure(cfg, stream, 0)
    await pulse(start=True, abort=True)
    await expect_read(True, "read in the cycle of start and abort")
    assert owned(dut) == int(cir.owned(bench.cycle, command["start"], command["abort"])) == 0, (
        "owned after start with abort")
    await expect_read(False, "read after start with abort")

    # so the stream that follows meets an idle engine
    await bench.configure(cfg, stream, 0)
    await bench.play(stream, idle=True)
    status = int(dut.cir_unit_status.value)
    assert status >> 43 == 0, f"acc_done, lock or owned in status {status:#x} after start with abort"
    await bench.abort()
    tl, lock, done, first, counts = read_record("cir_out.txt")
    busy = [cycle for cycle, (_, _, lanes) in tl.items() if any(ef or ea for _, ef, ea in lanes)]
    assert not busy, f"Trigg-Leach state returned after start with abort from cycle {min(busy)}"
    assert (lock, done, first, counts) == (None, None, None, []), (
        f"lock {lock}, acc_done {done}, first path {first}, acc_count steps {counts} after start with abort")


@cocotb.test()
async def start_without_abort(dut):
    """A start that ends a running receive without an abort lets nothing of it out after the start."""
    rng = np.random.default_rng(seed() + 8)
    bench = await start_bench(dut)
    cfg = config(8, acc_symbols=6, lock_symbols=2, rho_shift=2)
    plan = Plan(tl_cycles=60, first_tap=5, symbols=12, slip_rate=0.3, slip_tap=3)
    stream = generate(rng, cfg, plan)
    done_cycle = expect(cfg, stream, 0).accumulation.done_cycle
    assert done_cycle is not None and done_cycle > 60, "the plan must finish its accumulation"

    # the second receive starts 3 cycles after the wait, inside the Trigg-Leach pass and then
    # with the last accumulation writes and acc_done of the first still in the pipeline
    for wait in (40, done_cycle - 8):
        await bench.configure(cfg, stream, int(rng.integers(0, 1 << 40)))
        bench.go ^= 1
        dut.go_request.value = bench.go
        await ClockCycles(dut.clk, wait)
        assert owned(dut) == 1, "the first receive must still run"
        await run_receive(bench, rng, cfg, plan, stream=stream)


@cocotb.test()
async def first_path(dut):
    """Paths before the peak, one wrapping through tap 0, and the clamped block and window."""
    rng = np.random.default_rng(seed() + 5)
    bench = await start_bench(dut)

    cfg = config(8, acc_symbols=16, lock_symbols=4, rho_shift=3,
                 peak_tap=2, noise_mult=0x40, peak_frac=0x30, sb_window=10, noise_log2=4)
    n_taps = cfg.period
    plan = Plan(tl_cycles=40, symbols=22, y_scale=150,
                channel=((2, 3000, 1000), (n_taps - 3, 1200, -800), (9, -2500, 0)))
    await run_receive(bench, rng, cfg, plan)

    cfg = config(127, acc_symbols=4, lock_symbols=2, rho_shift=3,
                 peak_tap=600, noise_mult=0x50, peak_frac=0x20, sb_window=64, noise_log2=15)
    plan = Plan(tl_cycles=40, symbols=8, y_scale=200,
                channel=((600, 3000, 0), (560, 900, 900), (700, 2000, 0)))
    await run_receive(bench, rng, cfg, plan)

    cfg = config(127, acc_symbols=3, lock_symbols=1, rho_shift=3,
                 peak_tap=3, noise_mult=0x80, peak_frac=0x10, sb_window=1023, noise_log2=0)
    n_taps = cfg.period
    plan = Plan(tl_cycles=40, symbols=8, y_scale=100,
                channel=((3, 0, 4000), (n_taps - 6, 700, 700), (n_taps - 40, 2000, 0)))
    await run_receive(bench, rng, cfg, plan)

    cfg = config(31, acc_symbols=5, lock_symbols=5, rho_shift=3,
                 peak_tap=100, noise_mult=0xFF, peak_frac=0xFF, sb_window=247, noise_log2=7)
    plan = Plan(tl_cycles=40, symbols=9, y_scale=3000)
    await run_receive(bench, rng, cfg, plan)


def mark_sequence(stream: Stream, period: int, first_sym: int, switch_tap: int, blocks: int) -> tuple[list, int]:
    """Set sts on the lanes of `blocks` blocks from tap switch_tap of symbol first_sym, as acquisition
    marks them, and return the marked (cycle, lane) pairs and the cycle of the lane that ends them."""
    cycles = stream.cycles
    starts = stream.sym_start.astype(bool)
    later = np.zeros((cycles, LANES), dtype=np.int64)
    later[:, 1:] = np.cumsum(starts[:, 1:], axis=1)
    sym = (stream.sym[:, None] + later) & SYM_MASK
    order = [(c, k) for c in range(cycles) for k in range(LANES)]
    bounds = []
    for block in range(blocks + 1):
        bounds.append(next(i for i, (c, k) in enumerate(order)
                           if stream.framed[c] and sym[c, k] == first_sym + block and stream.tap[c, k] == switch_tap))
    stream.sts = np.zeros((cycles, LANES), dtype=np.int64)
    stream.sts_first = np.zeros((cycles, LANES), dtype=np.int64)
    for index in range(bounds[0], bounds[blocks]):
        c, k = order[index]
        stream.sts[c, k] = 1
        stream.sts_first[c, k] = int(index < bounds[1])
    return [order[i] for i in range(bounds[0], bounds[blocks])], order[bounds[blocks]][0]


@cocotb.test()
async def sequence_bank(dut):
    """Sequence lanes accumulate into bank 1 from a mid-symbol switch tap, with slips, then sts_done."""
    rng = np.random.default_rng(seed() + 7)
    bench = await start_bench(dut)
    for length, acc, blocks, switch_tap in ((16, 4, 3, 40), (31, 6, 1, 0), (127, 3, 2, 1000)):
        cfg = config(length, acc_symbols=acc, lock_symbols=2, rho_shift=2)
        period = cfg.period
        plan = Plan(tl_cycles=120, first_tap=5, symbols=acc + blocks + 8, slip_rate=0.4,
                    slip_tap=(switch_tap + period // 2) % period)
        stream = generate(rng, cfg, plan)
        marked, end_cycle = mark_sequence(stream, period, acc + 4, switch_tap, blocks)
        want_i = [0] * period
        want_q = [0] * period
        for c, k in marked:
            if stream.use_lag[c, k]:
                want_i[stream.tap[c, k]] += int(stream.y_i[c, k])
                want_q[stream.tap[c, k]] += int(stream.y_q[c, k])
        seen = {}

        async def read_bank1():
            await ClockCycles(dut.clk, 20)
            seen["words"] = await bench.read_words(1, length)

        await run_receive(bench, rng, cfg, plan, check_apb=False, stream=stream, before_abort=read_bank1)
        done = read_sts_done("cir_out.txt")
        assert done == [end_cycle + 10], f"sts_done at {done}, expected cycle {end_cycle + 10}"
        errors = 0
        for w, value in enumerate(seen["words"]):
            got = unpack_word(value)
            for k in range(TAPS_PER_WORD):
                tap = TAPS_PER_WORD * w + k
                want = (want_i[tap] & CIR_MASK, want_q[tap] & CIR_MASK)
                if got[k] != want:
                    errors += 1
                    if errors <= 4:
                        dut._log.error("bank 1 tap %d: expected %s, seen %s", tap, want, got[k])
        assert errors == 0, f"{errors} taps of bank 1 differ"
        dut._log.info("L=%d K=%d from tap %d: %d sequence lanes, sts_done at %d", length, blocks, switch_tap,
                      len(marked), done[0])


def slip_rule_bank(cfg: RxConfig, stream: Stream, plan: Plan) -> tuple[np.ndarray, np.ndarray, int, int]:
    """Bank 0 by the slip-tap rule, from the generator's lane table and its list of early slips: every tap sums its
    lanes in the acc_symbols symbols from the first framed, seeded start, and taps p - 2 and p - 1 take the mean of
    the clean lanes on either side, rounded down, for a symbol without one. Returns the bank, the symbol of the last
    lane taken and the number of slip taps owed by the last accumulated symbol."""
    starts = stream.sym_start.astype(bool) & (stream.framed & stream.seeded & ~stream.hold)[:, None].astype(bool)
    first_lane = int(np.flatnonzero(starts.reshape(-1))[0])
    later = np.zeros(stream.sym_start.shape, dtype=np.int64)
    later[:, 1:] = np.cumsum(stream.sym_start[:, 1:], axis=1)
    sym = ((stream.sym[:, None] + later) & SYM_MASK).reshape(-1)
    taps = stream.tap.reshape(-1)
    used = stream.use_lag.reshape(-1).astype(bool) & (np.arange(taps.size) >= first_lane)
    y_i = stream.y_i.reshape(-1)
    y_q = stream.y_q.reshape(-1)
    first = int(sym[first_lane])
    accumulated = range(first, first + cfg.acc_symbols)
    period = cfg.period
    owed_tap = (cfg.peak_tap - 1) % period
    straddle_tap = (cfg.peak_tap - 2) % period
    # the lane of tap p - 2 ahead of the lead sample lies in the symbol before the short one when p = 1
    straddled = {symbol - 1 if cfg.peak_tap == 1 else symbol for symbol in plan.early}

    bank_i = np.zeros(period, dtype=np.int64)
    bank_q = np.zeros(period, dtype=np.int64)
    final = accumulated[-1]
    owed = 0
    for tap in range(period):
        lanes = {int(sym[lane]): lane for lane in np.flatnonzero(used & (taps == tap))}
        if tap not in (owed_tap, straddle_tap):
            for symbol in accumulated:
                bank_i[tap] += y_i[lanes[symbol]]
                bank_q[tap] += y_q[lanes[symbol]]
            continue

        def clean(symbol):
            if symbol not in lanes or (tap == straddle_tap and symbol in straddled):
                return None
            return int(y_i[lanes[symbol]]), int(y_q[lanes[symbol]])

        values = [clean(symbol) for symbol in accumulated]
        if values[-1] is None:
            owed += 1
            after = accumulated[-1] + 1
            while clean(after) is None:
                after += 1
            final = max(final, after)
            values.append(clean(after))
        for index, value in enumerate(values[:cfg.acc_symbols]):
            if value is None:
                earlier = values[index - 1] if index else None
                following = next(v for v in values[index + 1:] if v is not None)
                value = following if earlier is None else tuple((e + f) >> 1 for e, f in zip(earlier, following))
                values[index] = value
            bank_i[tap] += value[0]
            bank_q[tap] += value[1]
    return bank_i, bank_q, final, owed


async def owed_receive(bench: Bench, rng, cfg: RxConfig, plan: Plan, owed: int) -> Expected:
    stream = generate(rng, cfg, plan)
    rule_i, rule_q, final, rule_owed = slip_rule_bank(cfg, stream, plan)
    assert rule_owed == owed, f"{rule_owed} slip taps owed, the case is built for {owed}"
    expected = await run_receive(bench, rng, cfg, plan, stream=stream)
    accumulation = expected.accumulation
    assert accumulation.done_cycle is not None, "the accumulation did not complete"
    assert accumulation.owed == owed, f"the model owes {accumulation.owed} slip taps, the case is built for {owed}"
    wrap = (1 << CIR_BITS) - 1
    for tap in range(cfg.period):
        want = ((int(rule_i[tap]) & wrap), (int(rule_q[tap]) & wrap))
        assert tap_fields(expected, 0, tap) == want, f"tap {tap}: the model differs from the slip-tap rule"
    assert accumulation.final_sym == final, f"final_sym {accumulation.final_sym}, the last lane taken is in {final}"
    bench.dut._log.info("p = %d: %d owed, final_sym %d after last_sym %d, acc_done at %d", cfg.peak_tap, owed,
                        accumulation.final_sym, accumulation.last_sym, accumulation.done_cycle)
    return expected


# symbols 3 to 14 are accumulated: early slips in the first and the last symbol or in the one after, and late slips
# after them; (p as a function of N, early, late, slip taps owed)
OWED_SLIPS = [
    (lambda n: 0, (3,), (15,), 0),
    (lambda n: 0, (3, 8, 14), (16,), 2),
    (lambda n: 1, (3, 14), (15,), 1),
    (lambda n: 1, (3, 8, 15), (17,), 1),
    (lambda n: 2, (3, 8, 14), (15,), 2),
    (lambda n: 9, (3, 6, 10, 14, 16), (15,), 2),
    (lambda n: n // 2, (3, 5, 7, 9, 14, 16), (15, 18), 2),
    (lambda n: n - 2, (4, 14, 16), (15,), 2),
    (lambda n: n - 1, (3, 14), (15,), 2),
]


async def owed_taps(dut, length: int) -> None:
    rng = np.random.default_rng(seed() + 20 + length)
    bench = await start_bench(dut)
    n_taps = 8 * length
    for peak, early, late, owed in OWED_SLIPS:
        cfg = config(length, acc_symbols=12, lock_symbols=12, rho_shift=2, peak_tap=peak(n_taps))
        plan = Plan(tl_cycles=40, symbols=26, early=early, late=late)
        await owed_receive(bench, rng, cfg, plan, owed)


@cocotb.test()
async def owed_taps_l8(dut):
    """N = 64: early slips at p = 0, 1, 2, 9, N/2, N - 2 and N - 1 in the first, the last or the next symbol, whose
    taps p - 2 and p - 1 the neighbouring symbols make up."""
    await owed_taps(dut, 8)


@cocotb.test()
async def owed_taps_l16(dut):
    """N = 128: the same slips with the slip taps in other words."""
    await owed_taps(dut, 16)


@cocotb.test()
async def owed_single_symbol(dut):
    """acc_symbols = 1 with an early slip in that symbol or the next, at p = 1, 0 and 9."""
    rng = np.random.default_rng(seed() + 30)
    bench = await start_bench(dut)
    for peak_tap, early, owed in ((1, (3,), 1), (1, (4,), 1), (0, (3,), 2), (9, (3,), 2)):
        cfg = config(8, acc_symbols=1, lock_symbols=1, rho_shift=2, peak_tap=peak_tap)
        plan = Plan(tl_cycles=40, symbols=8, early=early, late=(6,))
        await owed_receive(bench, rng, cfg, plan, owed)


@cocotb.test()
async def owed_restart(dut):
    """A held cycle while taps p - 2 and p - 1 are owed restarts the accumulation, which then completes exactly."""
    rng = np.random.default_rng(seed() + 31)
    bench = await start_bench(dut)
    cfg = config(8, acc_symbols=4, lock_symbols=2, rho_shift=2, peak_tap=40)
    plan = Plan(tl_cycles=40, symbols=20, early=(3, 6, 8, 10, 12), late=())
    stream = generate(rng, cfg, plan)
    starts = np.flatnonzero(stream.sym_start.any(axis=1))
    framed_starts = [c for c in starts if stream.framed[c]]
    hold_at = int(framed_starts[7]) + 2
    plan.holds = ((hold_at, 1),)
    stream.hold[hold_at] = 1
    acq = model_stream(stream, 0)
    accumulation = ItcCir().accumulate(cfg, acq)
    assert accumulation.restarts == [hold_at], f"restarts {accumulation.restarts}, the hold is at {hold_at}"
    expected = await run_receive(bench, rng, cfg, plan, stream=stream)
    assert expected.accumulation.done_cycle is not None, "the accumulation did not complete after the restart"
    dut._log.info("restart at %d, owed %d, final_sym %d", hold_at, expected.accumulation.owed,
                  expected.accumulation.final_sym)


def marked_sums(stream: Stream, marked, period: int) -> tuple[list, list]:
    want_i = [0] * period
    want_q = [0] * period
    for c, k in marked:
        if stream.use_lag[c, k]:
            want_i[stream.tap[c, k]] += int(stream.y_i[c, k])
            want_q[stream.tap[c, k]] += int(stream.y_q[c, k])
    return want_i, want_q


def compare_words(dut, name: str, words, want_i, want_q) -> int:
    errors = 0
    for w, value in enumerate(words):
        got = unpack_word(value)
        for k in range(TAPS_PER_WORD):
            tap = TAPS_PER_WORD * w + k
            want = (int(want_i[tap]) & CIR_MASK, int(want_q[tap]) & CIR_MASK)
            if got[k] != want:
                errors += 1
                if errors <= 4:
                    dut._log.error("%s tap %d: expected %s, seen %s", name, tap, want, got[k])
    return errors


# (p, early slips, first block symbol and switch tap, gap after the owed lane, owed lanes kept); symbols 3 to 8 are
# accumulated. A switch tap of "split" starts the block on tap p - 1 with tap p - 2 in the cycle before, and "inside"
# starts it on a later lane of the cycle that holds tap p + 2, inside the closing visit of word w_o
OWE_CUTS = [
    (100, (8,), (9, 32), False, 0),
    (100, (8,), (9, "split"), False, 1),
    (100, (8,), (9, "inside"), False, 2),
    (9, (5, 8), (9, "split"), False, 1),
    (100, (8,), None, True, 0),
]


def lane_row(stream: Stream, tap: int, symbol: int) -> int:
    return int(np.flatnonzero(((stream.tap == tap) & (stream.sym[:, None] == symbol)).any(axis=1))[0])


def inside_visit_tap(stream: Stream, cfg: RxConfig, symbol: int) -> int:
    row = lane_row(stream, cfg.peak_tap + 2, symbol)
    word = (cfg.peak_tap - 1) // TAPS_PER_WORD
    return max(int(tap) for tap in stream.tap[row] if tap // TAPS_PER_WORD == word)


@cocotb.test()
async def owed_cut(dut):
    """A sequence cycle or a gap in OWE ends it without acc_done or a first path. Bank 0 keeps the owed lanes
    taken before a sequence cycle, also in the closing visit that it cuts, and drops the visit that runs into a
    gap; the sequence pass still fills bank 1."""
    rng = np.random.default_rng(seed() + 32)
    bench = await start_bench(dut)
    for peak_tap, early, sequence, gap, kept in OWE_CUTS:
        cfg = config(16, acc_symbols=6, lock_symbols=2, rho_shift=2, peak_tap=peak_tap)
        plan = Plan(tl_cycles=40, symbols=14, early=early)
        stream = generate(rng, cfg, plan)
        marked, end_cycle = [], None
        if sequence is not None:
            symbol, switch_tap = sequence
            inside = switch_tap == "inside"
            if inside:
                switch_tap = inside_visit_tap(stream, cfg, symbol)
            elif switch_tap == "split":
                switch_tap = peak_tap - 1
                while lane_row(stream, switch_tap - 1, symbol) == lane_row(stream, switch_tap, symbol):
                    stream = generate(rng, cfg, plan)
            marked, end_cycle = mark_sequence(stream, cfg.period, symbol, switch_tap, 1)
            assert not inside or marked[0][1] > 0, "the block starts on lane 0 of its cycle, outside the visit"
        if gap:
            owed = (peak_tap - 1) % cfg.period
            lanes = np.flatnonzero((stream.tap.reshape(-1) == owed) & (np.repeat(stream.sym, LANES) == 9))
            stream.valid[int(lanes[0]) // LANES + 1] = 0
        accumulation = ItcCir().accumulate(cfg, model_stream(stream, 0))
        assert accumulation.cut == ("gap" if gap else "sequence"), f"OWE ends by {accumulation.cut}"
        assert accumulation.done_cycle is None and len(accumulation.owed_lanes) == kept, (
            f"{len(accumulation.owed_lanes)} owed lanes kept of {accumulation.owed}, the case is built for {kept}")
        seen = {}

        async def read_banks():
            seen["bank0"] = await bench.read_words(0, cfg.code_len)
            seen["bank1"] = await bench.read_words(1, cfg.code_len)

        expected = await run_receive(bench, rng, cfg, plan, check_apb=False, stream=stream, before_abort=read_banks)
        errors = compare_words(dut, "bank 0", seen["bank0"], expected.accumulation.bank_i,
                               expected.accumulation.bank_q)
        assert errors == 0, f"{errors} taps of bank 0 differ after OWE ended by {accumulation.cut}"
        if marked:
            done = read_sts_done("cir_out.txt")
            assert done == [end_cycle + 10], f"sts_done at {done}, expected cycle {end_cycle + 10}"
            errors = compare_words(dut, "bank 1", seen["bank1"], *marked_sums(stream, marked, cfg.period))
            assert errors == 0, f"{errors} taps of bank 1 differ"
        dut._log.info("p = %d: %d owed, %d kept, OWE ended by %s at cycle %d", peak_tap, accumulation.owed, kept,
                      accumulation.cut, accumulation.cut_cycle)


@cocotb.test()
async def sequence_in_run(dut):
    """A block marked inside the accumulation: its lanes go to bank 1 only, and RUN neither counts the symbol start
    nor takes a lane of its cycles, so the symbols on both sides of it make one accumulated symbol."""
    rng = np.random.default_rng(seed() + 33)
    bench = await start_bench(dut)
    cfg = config(16, acc_symbols=6, lock_symbols=2, rho_shift=2, peak_tap=72)
    plan = Plan(tl_cycles=40, symbols=14)
    stream = generate(rng, cfg, plan)
    marked, end_cycle = mark_sequence(stream, cfg.period, 5, 40, 1)
    accumulation = ItcCir().accumulate(cfg, model_stream(stream, 0))
    assert accumulation.symbols == [3, 4, 5, 7, 8, 9], f"accumulated symbols {accumulation.symbols}"
    seen = {}

    async def read_bank1():
        seen["bank1"] = await bench.read_words(1, cfg.code_len)

    await run_receive(bench, rng, cfg, plan, check_apb=False, stream=stream, before_abort=read_bank1)
    done = read_sts_done("cir_out.txt")
    assert done == [end_cycle + 10], f"sts_done at {done}, expected cycle {end_cycle + 10}"
    errors = compare_words(dut, "bank 1", seen["bank1"], *marked_sums(stream, marked, cfg.period))
    assert errors == 0, f"{errors} taps of bank 1 differ"
