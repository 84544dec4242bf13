"""cocotb cases of itc_fpd against fpd_reference.py and, for the integer passes, the receive model."""

from __future__ import annotations

import os
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, ReadOnly

import fpd_reference as reference
from model.channel import raised_cosine
from model.fpd import ItcFpd
from model.receive import RxConfig

CLOCK_NS = 3
CIR_TAPS = 1024
CIR_BITS = 24
BIAS_LIMIT = 3
FPD_LIMIT = 400
CONFIG = dict(code_len=31, peak_tap=40, noise_mult=0x30, peak_frac=0x40, sb_window=32, noise_log2=6,
              chan_window=0, sts_blocks=0)


def seed() -> int:
    return int(os.environ.get("FPD_SEED", "1"))


def signed(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class Seen:
    cycle: int
    peak_tap: int
    peak_mag: int
    noise: int
    threshold: int
    fp_tap: int
    fp_offset: int
    fp_frac: int
    fp_val: list


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.unit: list[Seen] = []
        self.sts: list[Seen] = []
        self.chan: list[tuple] = []
        self.seen_high: dict[str, int] = {}
        self.held_offset = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        for name in ("start", "abort", "acc_done", "sts_done", "mem_write", "mem_bank", "mem_tap", "mem_i",
                     "mem_q"):
            getattr(self.dut, name).value = 0
        self.configure(CONFIG)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 3)
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 2)
        cocotb.start_soon(self.watch())

    def configure(self, cfg: dict):
        for name, value in cfg.items():
            getattr(self.dut, name).value = value

    async def watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            # an input driven after one edge is high in the cycle before the edge that shows it here
            for name in ("acc_done", "sts_done"):
                if getattr(dut, name).value:
                    self.seen_high[name] = self.cycle - 1
            if dut.unit_valid.value:
                fp_val = int(dut.unit_fp_val.value)
                values = [(signed(fp_val >> (48 * m + 24), 24), signed(fp_val >> (48 * m), 24)) for m in range(3)]
                self.unit.append(Seen(self.cycle, int(dut.unit_peak_tap.value), int(dut.unit_peak_mag.value),
                                      int(dut.unit_noise.value), int(dut.unit_threshold.value),
                                      int(dut.unit_fp_tap.value), signed(int(dut.unit_fp_offset.value), 11),
                                      signed(int(dut.unit_fp_frac.value), 7), values))
            if dut.sts_valid.value:
                self.sts.append(Seen(self.cycle, int(dut.sts_peak_tap.value), int(dut.sts_peak_mag.value),
                                     int(dut.sts_noise.value), 0, int(dut.sts_fp_tap.value),
                                     signed(int(dut.sts_fp_offset.value), 11),
                                     signed(int(dut.sts_fp_frac.value), 7), []))
                self.held_offset = signed(int(dut.unit_fp_offset.value), 11)
            if dut.chan_valid.value:
                self.chan.append((self.cycle, signed(int(dut.chan_i.value), 24), signed(int(dut.chan_q.value), 24),
                                  int(dut.chan_last.value)))

    async def load(self, bank: int, taps_i, taps_q):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.mem_write.value = 1
        dut.mem_bank.value = bank
        for tap in range(len(taps_i)):
            dut.mem_tap.value = tap
            dut.mem_i.value = int(taps_i[tap]) & ((1 << CIR_BITS) - 1)
            dut.mem_q.value = int(taps_q[tap]) & ((1 << CIR_BITS) - 1)
            await FallingEdge(dut.clk)
        dut.mem_write.value = 0

    async def pulse(self, name: str) -> int:
        """Raise a one-cycle input and return the cycle number in which it is high."""
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 1
        await FallingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0
        return self.seen_high.get(name)

    async def receive(self, cfg: dict, bank0, sts_bank=None, sts_delay=None):
        """Start, load, end accumulation, optionally raise sts_done after sts_delay cycles."""
        self.configure(cfg)
        await self.pulse("start")
        await self.load(0, *bank0)
        if sts_bank is not None:
            await self.load(1, *sts_bank)
        self.unit.clear()
        self.sts.clear()
        self.chan.clear()
        done = await self.pulse("acc_done")
        sts_at = None
        if sts_delay is not None:
            await ClockCycles(self.dut.clk, sts_delay)
            sts_at = await self.pulse("sts_done")
        await ClockCycles(self.dut.clk, 2 * FPD_LIMIT)
        return done, sts_at


def check(failures: list, label: str, seen: Seen, expected: reference.Result, cycle: int | None = None,
          values: bool = True):
    fields = ["peak_tap", "peak_mag", "noise", "fp_tap", "fp_offset", "fp_frac"]
    if values:
        fields += ["threshold", "fp_val"]
    for name in fields:
        if getattr(seen, name) != getattr(expected, name):
            failures.append(f"{label}: {name} {getattr(seen, name)} expected {getattr(expected, name)}")
    if cycle is not None and seen.cycle != cycle:
        failures.append(f"{label}: result in cycle {seen.cycle} expected {cycle}")


def model_passes(failures: list, label: str, cfg: dict, bank, seen: Seen):
    """The integer passes against the receive model, which keeps the searchback tap."""
    rx = RxConfig(code=tuple([1] * cfg["code_len"]), peak_tap=cfg["peak_tap"], noise_mult=cfg["noise_mult"],
                  peak_frac=cfg["peak_frac"], sb_window=cfg["sb_window"], noise_log2=cfg["noise_log2"])
    result = ItcFpd().run(rx, bank[0], bank[1], None)
    for name in ("peak_tap", "peak_mag", "noise", "threshold"):
        if getattr(result, name) != getattr(seen, name):
            failures.append(f"{label}: model {name} {getattr(result, name)}, RTL {getattr(seen, name)}")


def pulse_cir(rng, period: int, position: float, amplitude: float, noise: float = 0.0, paths=()):
    taps = np.arange(period)
    value = np.zeros(period, dtype=complex)
    for delay, gain in ((0.0, 1.0),) + tuple(paths):
        offset = (taps - position - delay + period / 2) % period - period / 2
        value += gain * raised_cosine(offset)
    value *= amplitude * np.exp(1j * rng.uniform(0, 2 * np.pi))
    value += noise * (rng.standard_normal(period) + 1j * rng.standard_normal(period))
    return np.round(value.real).astype(np.int64), np.round(value.imag).astype(np.int64)


def report(failures):
    assert not failures, "; ".join(failures[:8]) + (f" (+{len(failures) - 8} more)" if len(failures) > 8 else "")


@cocotb.test()
async def interpolation_bias(dut):
    """Noiseless pulse at all 64 sub-nanosecond positions: first path within 3 units, bit-exact."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed())
    failures = []
    worst = 0.0
    for position in range(64):
        cfg = dict(CONFIG, peak_frac=int(rng.choice([0x40, 0xC0, 0xF0])))
        true = 40 + position / 64
        bank = pulse_cir(rng, 8 * cfg["code_len"], true, float(rng.uniform(2e3, 4e6)))
        done, _ = await bench.receive(cfg, bank)
        expected = reference.run(cfg, *bank)
        if len(bench.unit) != 1:
            failures.append(f"position {position}: {len(bench.unit)} results")
            continue
        seen = bench.unit[0]
        check(failures, f"position {position}", seen, expected, done + expected.cycles)
        model_passes(failures, f"position {position}", cfg, bank, seen)
        error = 64 * (cfg["peak_tap"] + seen.fp_offset) + seen.fp_frac - 64 * true
        worst = max(worst, abs(error))
        if abs(error) > BIAS_LIMIT:
            failures.append(f"position {position}: first path {error:+.1f} units from the pulse")
    dut._log.info(f"worst first-path error over 64 positions: {worst:.1f} units")
    report(failures)


@cocotb.test()
async def random_channels(dut):
    """Noisy multipath CIRs, every code length class, wrap through tap 0, bit-exact with the reference."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 1)
    failures = []
    for run in range(24):
        length = int(rng.choice([8, 13, 31, 64, 127]))
        period = 8 * length
        cfg = dict(code_len=length, peak_tap=int(rng.integers(0, period)), noise_mult=int(rng.integers(0x10, 0x80)),
                   peak_frac=int(rng.integers(0x10, 0xF8)), sb_window=int(rng.integers(0, 1024)),
                   noise_log2=int(rng.integers(0, 10)), chan_window=0)
        position = float(rng.uniform(0, period)) if run % 3 else float(rng.uniform(0, 3))
        paths = tuple((float(rng.uniform(0.5, 12)), float(rng.uniform(0.2, 3.2)) * np.exp(1j * rng.uniform(0, 6.3)))
                      for _ in range(int(rng.integers(0, 4))))
        bank = pulse_cir(rng, period, position, float(rng.uniform(1e3, 2e6)), float(rng.uniform(0, 2e4)), paths)
        done, _ = await bench.receive(cfg, bank)
        expected = reference.run(cfg, *bank)
        if len(bench.unit) != 1:
            failures.append(f"run {run}: {len(bench.unit)} results")
            continue
        check(failures, f"run {run}", bench.unit[0], expected, done + expected.cycles)
        model_passes(failures, f"run {run}", cfg, bank, bench.unit[0])
        if expected.cycles > FPD_LIMIT:
            failures.append(f"run {run}: {expected.cycles} cycles")
    report(failures)


@cocotb.test()
async def longest_search(dut):
    """L = 127 with the largest noise block and searchback window and three neighbourhood words: 334 cycles."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 7)
    failures = []
    period = 8 * 127
    cfg = dict(CONFIG, code_len=127, peak_tap=298, sb_window=1023, noise_log2=9, peak_frac=0xC0)
    # the pulse position is picked by the reference so that the neighbourhood needs three words
    for attempt in range(64):
        position = cfg["peak_tap"] + float(rng.uniform(-0.5, 0.5))
        bank = pulse_cir(rng, period, position, float(rng.uniform(1e4, 1e6)), 20.0)
        expected = reference.run(cfg, *bank)
        if expected.cycles == 334:
            break
    else:
        failures.append("no pulse position gives the longest search")
        report(failures)
    done, _ = await bench.receive(cfg, bank)
    if len(bench.unit) != 1:
        failures.append(f"{len(bench.unit)} results")
    else:
        check(failures, "longest", bench.unit[0], expected, done + expected.cycles)
        model_passes(failures, "longest", cfg, bank, bench.unit[0])
    if expected.cycles > FPD_LIMIT:
        failures.append(f"{expected.cycles} cycles")
    report(failures)


@cocotb.test()
async def window_limit(dut):
    """Windows of N - 1 taps and more over a single pulse: the search stops at N/2 - 1, so it never
    takes the falling side of the peak pulse at tap p + 1."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 17)
    failures = []
    period = 8 * 16
    for window in (period // 2 - 1, period // 2, period - 1, 1023):
        for fraction in (0.1, 0.3, 0.45):
            cfg = dict(CONFIG, code_len=16, peak_tap=64, peak_frac=0x50, sb_window=window)
            bank = pulse_cir(rng, period, 64 + fraction, float(rng.uniform(1e4, 1e5)))
            expected = reference.run(cfg, *bank)
            label = f"W {window}, pulse at p + {fraction}"
            done, _ = await bench.receive(cfg, bank)
            if len(bench.unit) != 1:
                failures.append(f"{label}: {len(bench.unit)} results")
                continue
            seen = bench.unit[0]
            check(failures, label, seen, expected, done + expected.cycles)
            error = 64 * seen.fp_offset + seen.fp_frac - 64 * fraction
            if seen.fp_offset != 0 or abs(error) > 3:
                failures.append(f"{label}: d {seen.fp_offset}, fraction {seen.fp_frac}")
    report(failures)


@cocotb.test()
async def rising_window(dut):
    """A broad lobe whose peak lies beyond the upsampled window: the lobe search falls back to j = 19."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 5)
    failures = []
    fallback = 0
    for run in range(8):
        length = 31
        period = 8 * length
        centre = float(rng.uniform(20, period - 20))
        width = float(rng.uniform(2.5, 4.0))
        taps = np.arange(period)
        bump = float(rng.uniform(1e4, 1e6)) * np.exp(-0.5 * ((taps - centre) / width) ** 2)
        rotation = np.exp(1j * rng.uniform(0, 2 * np.pi))
        bank = (np.round(bump * rotation.real).astype(np.int64), np.round(bump * rotation.imag).astype(np.int64))
        cfg = dict(CONFIG, code_len=length, peak_tap=int(rng.integers(0, period)), peak_frac=0x80, sb_window=32)
        done, _ = await bench.receive(cfg, bank)
        expected = reference.run(cfg, *bank)
        fallback += expected.fp_tap == (expected.searchback + 3) % period
        if len(bench.unit) != 1:
            failures.append(f"run {run}: no result")
            continue
        check(failures, f"run {run}", bench.unit[0], expected, done + expected.cycles)
    dut._log.info(f"{fallback} of 8 runs moved the first path three taps")
    if not fallback:
        failures.append("no run reached the fallback peak")
    report(failures)


@cocotb.test()
async def channel_window(dut):
    """W taps of bank 0 from one tap before the first path, one per cycle from T + 3."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 2)
    failures = []
    for run, (length, window) in enumerate([(8, 63), (31, 1), (31, 0), (127, 40), (13, 17)]):
        period = 8 * length
        cfg = dict(CONFIG, code_len=length, peak_tap=int(rng.integers(0, period)), chan_window=window,
                   sb_window=16)
        bank = pulse_cir(rng, period, float(rng.uniform(0, 2)), 1e5, 500.0)
        done, _ = await bench.receive(cfg, bank)
        expected = reference.run(cfg, *bank)
        if len(bench.unit) != 1:
            failures.append(f"run {run}: no result")
            continue
        start = bench.unit[0].cycle
        want = [(start + 3 + w, int(bank[0][(expected.fp_tap - 1 + w) % period]),
                 int(bank[1][(expected.fp_tap - 1 + w) % period]), int(w == window - 1)) for w in range(window)]
        if bench.chan != want:
            failures.append(f"run {run}: window {bench.chan[:3]}... expected {want[:3]}...")
    report(failures)


@cocotb.test()
async def sequence_bank(dut):
    """Passes on bank 1 after sts_done, early (remembered) and late, with a ghost only in bank 1."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 3)
    failures = []
    for run, (length, delay, window) in enumerate([(31, 5, 8), (31, 900, 0), (127, 100, 20), (8, 0, 63)]):
        period = 8 * length
        cfg = dict(CONFIG, code_len=length, peak_tap=4, chan_window=window, sb_window=min(period // 2, 100),
                   noise_log2=3)
        ghost = -12.0 if length > 8 else -6.0
        bank0 = pulse_cir(rng, period, 4.3, 2e5, 100.0)
        bank1 = pulse_cir(rng, period, 4.3, 1e5, 100.0, paths=((ghost, 0.6),))
        done, sts_at = await bench.receive(cfg, bank0, bank1, delay)
        expected = reference.run(cfg, *bank0)
        expected_sts = reference.run(cfg, *bank1, sequence=True)
        if len(bench.unit) != 1 or len(bench.sts) != 1:
            failures.append(f"run {run}: {len(bench.unit)} preamble and {len(bench.sts)} sequence results")
            continue
        check(failures, f"run {run} preamble", bench.unit[0], expected, done + expected.cycles)
        begin = max(sts_at, done + expected.cycles + window)
        check(failures, f"run {run} sequence", bench.sts[0], expected_sts, begin + expected_sts.cycles,
              values=False)
        if expected_sts.fp_offset == expected.fp_offset:
            failures.append(f"run {run}: the ghost did not move the sequence first path")
        if bench.held_offset != expected.fp_offset:
            failures.append(f"run {run}: preamble offset {bench.held_offset} at the sequence result, "
                            f"expected {expected.fp_offset} held")
    report(failures)


@cocotb.test()
async def abort_mid_pass(dut):
    """Abort during the interpolation leaves no result, and the next receive runs normally."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 4)
    bank = pulse_cir(rng, 8 * CONFIG["code_len"], 50.2, 1e5)
    bench.configure(CONFIG)
    await bench.pulse("start")
    await bench.load(0, *bank)
    bench.unit.clear()
    await bench.pulse("acc_done")
    expected = reference.run(CONFIG, *bank)
    await ClockCycles(dut.clk, expected.cycles - 20)
    await bench.pulse("abort")
    await ClockCycles(dut.clk, FPD_LIMIT)
    assert not bench.unit, "a result after abort"
    done, _ = await bench.receive(CONFIG, bank)
    failures = []
    assert len(bench.unit) == 1, "no result after the abort"
    check(failures, "after abort", bench.unit[0], expected, done + expected.cycles)
    report(failures)


async def restart(bench: Bench, cfg: dict, bank, command: str, gap: int):
    """End the running receive with command ("abort", or "start" alone), start the next one gap
    cycles later, load its bank and end its accumulation; returns the cycle of acc_done."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    if command == "abort":
        dut.abort.value = 1
        for _ in range(gap):
            await FallingEdge(dut.clk)
            dut.abort.value = 0
    bench.configure(cfg)
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    dut.abort.value = 0
    if bank is not None:
        await bench.load(0, *bank)
    bench.unit.clear()
    bench.sts.clear()
    bench.chan.clear()
    return await bench.pulse("acc_done")


@cocotb.test()
async def abort_every_phase(dut):
    """Abort in every phase of a receive with a sequence bank and a channel window, the next start
    1 to 3 cycles later: nothing of the aborted receive leaves, and the next one is exact."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 5)
    failures = []
    cfg_old = dict(CONFIG, code_len=8, peak_tap=12, chan_window=9, sb_window=20, noise_log2=4)
    cfg_new = dict(CONFIG, code_len=13, peak_tap=70, chan_window=5, sb_window=24, noise_log2=5)
    bank_old = pulse_cir(rng, 64, 12.4, 3e5, 200.0, paths=((3.0, 0.7),))
    bank1_old = pulse_cir(rng, 64, 12.6, 2e5, 200.0)
    bank_new = pulse_cir(rng, 104, 70.7, 1e5, 300.0)
    expected = reference.run(cfg_new, *bank_new)
    length = reference.run(cfg_old, *bank_old).cycles
    for run, offset in enumerate(range(-2, 2 * length + 30, 7)):
        gap = 1 + run % 3
        bench.configure(cfg_old)
        await bench.pulse("start")
        await bench.load(0, *bank_old)
        await bench.load(1, *bank1_old)
        bench.unit.clear()
        bench.sts.clear()
        bench.chan.clear()
        await bench.pulse("acc_done")
        await bench.pulse("sts_done")
        await ClockCycles(dut.clk, max(offset, 0))
        done = await restart(bench, cfg_new, bank_new, "abort", gap)
        await ClockCycles(dut.clk, 2 * FPD_LIMIT)
        label = f"abort {offset} cycles into the passes, start {gap} later"
        if len(bench.unit) != 1 or bench.sts or len(bench.chan) != cfg_new["chan_window"]:
            failures.append(f"{label}: {len(bench.unit)} results, {len(bench.sts)} sequence results, "
                            f"{len(bench.chan)} window taps")
            continue
        check(failures, label, bench.unit[0], expected, done + expected.cycles)
    report(failures)


@cocotb.test()
async def start_while_running(dut):
    """A start without abort in every phase, with acc_done of the new receive right after it: the
    new result is exact and on time, whatever the old passes and interpolation left in flight. The
    window length is the same for both receives."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 6)
    failures = []
    cfg_old = dict(CONFIG, code_len=8, peak_tap=20, peak_frac=0xF0, sb_window=30, noise_log2=3, chan_window=6)
    cfg_new = dict(CONFIG, code_len=8, peak_tap=36, peak_frac=0x20, sb_window=12, noise_log2=4, chan_window=6)
    bank = pulse_cir(rng, 64, 30.3, 2e5, 100.0, paths=((6.0, 1.8),))
    expected = reference.run(cfg_new, *bank)
    old = reference.run(cfg_old, *bank)
    if (old.fp_tap, old.fp_frac) == (expected.fp_tap, expected.fp_frac):
        failures.append("the two configurations give the same first path")
    for offset in range(0, old.cycles + 12, 3):
        bench.configure(cfg_old)
        await bench.pulse("start")
        await bench.load(0, *bank)
        await bench.pulse("acc_done")
        await ClockCycles(dut.clk, offset)
        done = await restart(bench, cfg_new, None, "start", 0)
        await ClockCycles(dut.clk, 2 * FPD_LIMIT)
        label = f"start {offset} cycles into the passes"
        if len(bench.unit) != 1 or len(bench.chan) != cfg_new["chan_window"]:
            failures.append(f"{label}: {len(bench.unit)} results, {len(bench.chan)} window taps")
            continue
        check(failures, label, bench.unit[0], expected, done + expected.cycles)
        await bench.pulse("abort")
    report(failures)
