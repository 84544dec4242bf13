from __future__ import annotations

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

import fpd_reference as reference
from fpd_cases import FPD_LIMIT, Bench, check, pulse_cir, report, restart, seed

CIR_MIN = -(1 << 23)
CIR_MAX = (1 << 23) - 1
BANK_KINDS = 5


def extreme_bank(rng, period: int, kind: int):
    """A pulse, an all-zero bank, full-scale taps of both signs, uniform full-range taps, or a strong pulse at
    tap 0 or N - 1 clipped to the word range."""
    if kind == 0:
        return pulse_cir(rng, period, float(rng.uniform(0, period)), float(rng.uniform(1e3, 8e6)),
                         float(rng.uniform(0, 1e5)))
    if kind == 1:
        return np.zeros(period, dtype=np.int64), np.zeros(period, dtype=np.int64)
    if kind == 2:
        return tuple(rng.choice([CIR_MIN, CIR_MAX], size=period).astype(np.int64) for _ in range(2))
    if kind == 3:
        return tuple(rng.integers(CIR_MIN, CIR_MAX + 1, size=period).astype(np.int64) for _ in range(2))
    position = float(rng.choice([0.0, 0.3, period - 0.4, period - 1.0, 1.6]))
    bank = pulse_cir(rng, period, position, 7e6, float(rng.uniform(0, 3e5)))
    return tuple(np.clip(part, CIR_MIN, CIR_MAX) for part in bank)


@cocotb.test()
async def extreme_configurations(dut):
    """p and the searchback window at 0, 1 and N - 1 and beyond, both factors and the noise block at their
    ends, W of 0, 1, 62 and 63, over zero, full-scale and clipped banks: result, cycle and channel window
    bit-exact with the reference."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 21)
    failures = []
    for run in range(60):
        length = int(rng.choice([8, 9, 15, 16, 17, 63, 64, 126, 127]))
        period = 8 * length
        cfg = dict(code_len=length,
                   peak_tap=int(rng.choice([0, 1, 7, 8, period - 1, period - 2, period - 8, rng.integers(0, period)])),
                   noise_mult=int(rng.choice([0, 1, 0xFF, rng.integers(0, 256)])),
                   peak_frac=int(rng.choice([0, 1, 0xFF, rng.integers(0, 256)])),
                   sb_window=int(rng.choice([0, 1, 3, period - 2, period - 1, period, 1023, rng.integers(0, 1024)])),
                   noise_log2=int(rng.choice([0, 1, 15, rng.integers(0, 16)])),
                   chan_window=int(rng.choice([0, 1, 62, 63])))
        bank = extreme_bank(rng, period, run % BANK_KINDS)
        done, _ = await bench.receive(cfg, bank)
        expected = reference.run(cfg, *bank)
        label = f"run {run} ({cfg}, bank kind {run % BANK_KINDS})"
        if len(bench.unit) != 1:
            failures.append(f"{label}: {len(bench.unit)} results")
            continue
        check(failures, label, bench.unit[0], expected, done + expected.cycles)
        first = bench.unit[0].cycle
        width = cfg["chan_window"]
        want = [(first + 3 + w, int(bank[0][(expected.fp_tap - 1 + w) % period]),
                 int(bank[1][(expected.fp_tap - 1 + w) % period]), int(w == width - 1)) for w in range(width)]
        if bench.chan != want:
            failures.append(f"{label}: window {bench.chan[:2]}... expected {want[:2]}...")
        await bench.pulse("abort")
    report(failures)


@cocotb.test()
async def start_in_every_cycle(dut):
    """A start without abort in every cycle from acc_done to after the sequence result, with a channel window
    and an early sts_done, then a receive whose preamble and sequence results and window are exact and on time.
    p, b, L and W are the same for both receives."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 22)
    failures = []
    cfg_old = dict(code_len=8, peak_tap=36, noise_mult=0x30, peak_frac=0x20, sb_window=30, noise_log2=3,
                   chan_window=9)
    cfg_new = dict(cfg_old, noise_mult=0x20, sb_window=2, noise_log2=4)
    bank = pulse_cir(rng, 64, 30.3, 2e5, 100.0, paths=((6.0, 1.8),))
    bank1 = pulse_cir(rng, 64, 29.1, 2e5, 100.0)
    expected = reference.run(cfg_new, *bank)
    expected_sts = reference.run(cfg_new, *bank1, sequence=True)
    old = reference.run(cfg_old, *bank)
    assert (old.fp_tap, old.fp_frac) != (expected.fp_tap, expected.fp_frac), "both receives give one first path"
    for offset in range(2 * old.cycles + 40):
        bench.configure(cfg_old)
        await bench.pulse("start")
        await bench.load(0, *bank)
        await bench.load(1, *bank1)
        await bench.pulse("acc_done")
        await bench.pulse("sts_done")
        await ClockCycles(dut.clk, offset)
        done = await restart(bench, cfg_new, None, "start", 0)
        sts_at = await bench.pulse("sts_done")
        await ClockCycles(dut.clk, 2 * FPD_LIMIT)
        label = f"start {offset} cycles after sts_done"
        if len(bench.unit) != 1 or len(bench.sts) != 1 or len(bench.chan) != cfg_new["chan_window"]:
            failures.append(f"{label}: {len(bench.unit)} results, {len(bench.sts)} sequence results, "
                            f"{len(bench.chan)} window taps")
            continue
        check(failures, label, bench.unit[0], expected, done + expected.cycles)
        begin = max(sts_at, done + expected.cycles + cfg_new["chan_window"])
        check(failures, f"{label}, sequence", bench.sts[0], expected_sts, begin + expected_sts.cycles, values=False)
        await bench.pulse("abort")
    report(failures)
