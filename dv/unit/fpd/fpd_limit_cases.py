"""cocotb cases of itc_fpd at the limit of the noise threshold and below tap 0."""

from __future__ import annotations

import numpy as np

import cocotb

import fpd_reference as reference
from fpd_cases import Bench, check, model_passes, pulse_cir, report, seed

# the CIR words are 24 bits signed
CIR_LIMIT = (1 << 23) - 1


@cocotb.test()
async def threshold_limit(dut):
    """Noise taps of about 2^21 at the largest noise_mult: thr_a stops at 2^25 - 1, above every tap."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 11)
    failures = []
    limited = 0
    for run in range(4):
        length = (31, 64, 127, 31)[run]
        period = 8 * length
        cfg = dict(code_len=length, peak_tap=int(rng.integers(0, period)), noise_mult=0xFF, peak_frac=0x40,
                   sb_window=int(rng.integers(8, 64)), noise_log2=0, chan_window=0)
        bank = tuple(np.clip(part, -CIR_LIMIT, CIR_LIMIT)
                     for part in pulse_cir(rng, period, float(rng.uniform(0, period)), 2e6, 4e6))
        done, _ = await bench.receive(cfg, bank)
        expected = reference.run(cfg, *bank)
        limited += expected.threshold == reference.MAG_MAX
        if len(bench.unit) != 1:
            failures.append(f"run {run}: {len(bench.unit)} results")
            continue
        check(failures, f"run {run}", bench.unit[0], expected, done + expected.cycles)
        model_passes(failures, f"run {run}", cfg, bank, bench.unit[0])
    report(failures)
    assert limited, "no run reached the threshold limit"


def wrap_below_zero(rng, wanted: int) -> list:
    """Channels whose searchback tap is 0 and whose refined first path is tap N - 1, found on the reference."""
    found = []
    for _ in range(20000):
        length = int(rng.choice([8, 31]))
        period = 8 * length
        cfg = dict(code_len=length, peak_tap=0, noise_mult=0x10, peak_frac=int(rng.integers(0x40, 0xF8)),
                   sb_window=int(rng.integers(0, 4)), noise_log2=3, chan_window=0)
        paths = tuple((float(rng.uniform(0.3, 3)), float(rng.uniform(0.2, 1.5)) * np.exp(1j * rng.uniform(0, 6.3)))
                      for _ in range(int(rng.integers(0, 3))))
        bank = pulse_cir(rng, period, float(rng.uniform(-1.5, 0.5)) % period, 1e6, float(rng.uniform(0, 3e4)), paths)
        expected = reference.run(cfg, *bank)
        if expected.searchback == 0 and expected.fp_tap == period - 1:
            found.append((cfg, bank, expected))
            if len(found) == wanted:
                break
    return found


@cocotb.test()
async def first_path_before_tap_zero(dut):
    """The refinement moves the first path from searchback tap 0 to tap N - 1."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 12)
    cases = wrap_below_zero(rng, 3)
    assert cases, "no channel moves the first path below tap 0"
    failures = []
    for run, (cfg, bank, expected) in enumerate(cases):
        done, _ = await bench.receive(cfg, bank)
        if len(bench.unit) != 1:
            failures.append(f"run {run}: {len(bench.unit)} results")
            continue
        check(failures, f"run {run}", bench.unit[0], expected, done + expected.cycles)
        model_passes(failures, f"run {run}", cfg, bank, bench.unit[0])
    report(failures)
