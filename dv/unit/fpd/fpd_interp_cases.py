"""cocotb cases of the itc_fpd interpolation on CIRs of a pulse quantized by the 6-bit ADC."""

from __future__ import annotations

import numpy as np

import cocotb

import fpd_reference as reference
from fpd_cases import Bench, check, model_passes, report, seed
from model.channel import raised_cosine

BOUND_UNITS = 3
ADC_MIN = -32
ADC_MAX = 31

# noiseless pulse 30 units ahead of tap 0 at RX_ACC 3, taps 58 to 4, every other tap zero
SHORT_CODE = (-1, -1, 0, 0, 1, -1, 0, 0)
SHORT_TAPS = {58: (0, -5), 59: (0, -24), 60: (0, 40), 61: (-24, 97), 62: (21, -156), 63: (92, -608),
              0: (120, -648), 1: (24, -192), 2: (-24, 90), 3: (0, 48), 4: (0, -18)}
SHORT_CONFIG = dict(code_len=8, peak_tap=0, noise_mult=0x12, peak_frac=0x6C, sb_window=547, noise_log2=3,
                    chan_window=0)
SHORT_ARRIVAL = -30

# settings the configuration checks accept, at and near the chip minimum
SETTINGS = [
    (SHORT_CODE, 3, SHORT_CONFIG),
    (SHORT_CODE, 2, dict(SHORT_CONFIG, peak_tap=20, noise_mult=0x40, peak_frac=0x60, sb_window=8, noise_log2=6)),
    ((1, 0, 0, 1, 0, 0, -1, 0), 3, dict(SHORT_CONFIG, peak_tap=20, peak_frac=0x60, sb_window=8)),
    ((1, 0, 0, -1, 0, 0, 0, 0), 4, dict(SHORT_CONFIG, peak_tap=5, noise_mult=0x30, peak_frac=0x60, sb_window=8)),
    ((1, 0, 0, 0, 0, 0, 0, 0), 8, dict(SHORT_CONFIG, peak_tap=0, noise_mult=0x12, peak_frac=0x40, sb_window=16)),
    ((1, 0, 0, 0, 0, 0, 0, 0), 1024, dict(SHORT_CONFIG, peak_tap=63, noise_mult=0x30, peak_frac=0x40, sb_window=16,
                                          noise_log2=4)),
]

# (setting, pulse peak in ADC steps, arrival in units from tap p, carrier phase) where a sinc filter on the
# raw taps misses by more than 3 units
HARD_POINTS = [
    (3, 30.527, 24.742, 2.271),
    (4, 29.195, -27.22, 2.333),
    (5, 29.052, -28.375, 3.967),
    (0, 30.562, -30.749, 2.227),
    (1, 30.228, 24.652, 4.018),
    (2, 30.606, 29.06, 2.13),
]


def quantized_cir(code, acc_symbols: int, peak_tap: int, steps: float, arrival: float, phase: float):
    """Preamble CIR of a periodic code through the 6-bit ADC, at 0 ppm and without noise.

    Every sample is rounded and clipped as the ADC does it, and the front end doubles it into half
    steps. The CIR sums code times sample over the chips and the accumulated symbols.
    """
    code = np.asarray(code, dtype=np.int64)
    period = 8 * code.size
    samples = np.arange(period)
    pulse = np.zeros(period, dtype=complex)
    for chip, value in enumerate(code):
        if value:
            for wrap in range(-3, 4):
                pulse += value * raised_cosine(samples - 8 * chip - wrap * period - peak_tap - arrival / 64.0)
    pulse *= steps * np.exp(1j * phase)
    adc_i = 2 * np.clip(np.round(pulse.real), ADC_MIN, ADC_MAX).astype(np.int64)
    adc_q = 2 * np.clip(np.round(pulse.imag), ADC_MIN, ADC_MAX).astype(np.int64)
    taps_i = np.zeros(period, dtype=np.int64)
    taps_q = np.zeros(period, dtype=np.int64)
    for chip, value in enumerate(code):
        taps_i += value * np.roll(adc_i, -8 * chip)
        taps_q += value * np.roll(adc_q, -8 * chip)
    return acc_symbols * taps_i, acc_symbols * taps_q


def first_path_error(cfg: dict, seen, arrival: float) -> float:
    """Reported first path less the pulse peak, in units, with p + d taken as a signed tap."""
    return 64 * seen.fp_offset + seen.fp_frac - arrival


async def run_points(bench: Bench, points) -> list[str]:
    failures = []
    worst = 0.0
    for label, cfg, bank, arrival in points:
        done, _ = await bench.receive(cfg, bank)
        expected = reference.run(cfg, *bank)
        if len(bench.unit) != 1:
            failures.append(f"{label}: {len(bench.unit)} results")
            continue
        seen = bench.unit[0]
        check(failures, label, seen, expected, done + expected.cycles)
        model_passes(failures, label, cfg, bank, seen)
        error = first_path_error(cfg, seen, arrival)
        worst = max(worst, abs(error))
        if abs(error) > BOUND_UNITS:
            failures.append(f"{label}: first path {error:+.2f} units from the pulse")
    bench.dut._log.info(f"worst first-path error over {len(points)} CIRs: {worst:.2f} units")
    return failures


def short_bank():
    period = 8 * len(SHORT_CODE)
    taps_i = np.zeros(period, dtype=np.int64)
    taps_q = np.zeros(period, dtype=np.int64)
    for tap, (value_i, value_q) in SHORT_TAPS.items():
        taps_i[tap] = value_i
        taps_q[tap] = value_q
    return taps_i, taps_q


@cocotb.test()
async def short_accumulation(dut):
    """The quantized pulse of 12 accumulated chips, 30 units ahead of tap 0: within 3 units, bit-exact."""
    bench = Bench(dut)
    await bench.start()
    failures = await run_points(bench, [("short", SHORT_CONFIG, short_bank(), SHORT_ARRIVAL)])
    report(failures)


@cocotb.test()
async def quantized_pulse_levels(dut):
    """Pulse peaks of 29 to 31 ADC steps at the chip minimum and beyond: within 3 units, bit-exact."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 40)
    draws = list(HARD_POINTS)
    for _ in range(36):
        draws.append((int(rng.integers(len(SETTINGS))), float(rng.uniform(29, 31)), float(rng.uniform(-32, 32)),
                      float(rng.uniform(0, 2 * np.pi))))
    points = []
    for number, (setting, steps, arrival, phase) in enumerate(draws):
        code, acc_symbols, cfg = SETTINGS[setting]
        bank = quantized_cir(code, acc_symbols, cfg["peak_tap"], steps, arrival, phase)
        label = f"point {number} (setting {setting}, {steps:.3f} steps, {arrival:+.3f} units, {phase:.3f} rad)"
        points.append((label, cfg, bank, arrival))
    report(await run_points(bench, points))


@cocotb.test()
async def window_scaling(dut):
    """Windows whose largest component sets each end of the tap scaling, bit-exact with the reference."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 41)
    cfg = dict(SHORT_CONFIG, peak_tap=20, peak_frac=0x40, sb_window=16)
    period = 8 * cfg["code_len"]
    failures = []
    banks = [("zero bank", np.zeros(period, dtype=np.int64), np.zeros(period, dtype=np.int64))]
    for largest in (1, 2, -1, -2, 1023, 1024, -1024, -1025, (1 << 23) - 1, -(1 << 23)):
        taps_i, taps_q = quantized_cir((1, 0, 0, 0, 0, 0, 0, 0), 1, 20, 30.0, float(rng.uniform(-32, 32)),
                                       float(rng.uniform(0, 2 * np.pi)))
        widest = int(np.max(np.abs(np.concatenate([taps_i, taps_q]))))
        # keep every other component narrower than the one under test
        low, high = (largest, -largest - 1) if largest < 0 else (-largest, largest)
        taps_i = np.clip(np.round(taps_i * abs(largest) / widest), low, high).astype(np.int64)
        taps_q = np.clip(np.round(taps_q * abs(largest) / widest), low, high).astype(np.int64)
        taps_i[20] = largest
        banks.append((f"largest component {largest}", taps_i, taps_q))
    for label, taps_i, taps_q in banks:
        done, _ = await bench.receive(cfg, (taps_i, taps_q))
        expected = reference.run(cfg, taps_i, taps_q)
        if len(bench.unit) != 1:
            failures.append(f"{label}: {len(bench.unit)} results")
            continue
        check(failures, label, bench.unit[0], expected, done + expected.cycles)
    report(failures)
