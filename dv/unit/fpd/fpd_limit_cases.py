"""cocotb cases of itc_fpd with the noise threshold at its limit."""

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
