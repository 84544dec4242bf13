"""cocotb cases of itc_fpd on the near taps of the sequence search and on first paths more than half a symbol
ahead of p."""

from __future__ import annotations

import numpy as np

import cocotb

import fpd_reference as reference
from fpd_cases import CONFIG, Bench, check, report, seed
from model.channel import raised_cosine

# one accumulated block of 127 chips at a pulse peak of about 12 steps
BLOCK_SCALE = 12.0 * 127
PREAMBLE_SCALE = 32 * BLOCK_SCALE
SEQUENCE = dict(CONFIG, code_len=127, peak_tap=40, noise_mult=0x30, peak_frac=0x40, sb_window=32, noise_log2=6,
                sts_blocks=1)
TOLERANCE = 3
TIMESTAMP_LIMIT = 3


def paths_cir(rng, period: int, paths, amplitude: float, length: int | None = None):
    """CIR of (position, gain) paths at one carrier phase. With length, the taps also hold the chip sidelobes of
    one random block of that many chips between random neighbours, as one block of the sequence gives."""
    sidelobes = {0: 1.0}
    if length is not None:
        block = rng.choice([-1, 1], length)
        stream = np.concatenate([rng.choice([-1, 1], length), block, rng.choice([-1, 1], length)])
        sidelobes = {m: float(np.dot(block, stream[length + m:2 * length + m])) / length
                     for m in range(-(length // 2), length // 2 + 1)}
    taps = np.arange(period)
    value = np.zeros(period, dtype=complex)
    for position, gain in paths:
        for lag, weight in sidelobes.items():
            offset = (taps - position + 8 * lag + period / 2) % period - period / 2
            value += gain * weight * raised_cosine(offset)
    value *= amplitude * np.exp(1j * rng.uniform(0, 2 * np.pi))
    return np.round(value.real).astype(np.int64), np.round(value.imag).astype(np.int64)


def timestamp_error(cfg: dict, seen, position: float) -> float:
    """First path of a result against a true position, in 1/64 ns."""
    return 64 * (cfg["peak_tap"] + seen.fp_offset) + seen.fp_frac - 64 * position


async def both_banks(bench: Bench, failures: list, label: str, cfg: dict, bank0, bank1):
    """One receive with a sequence bank; both results against the reference. Returns them or None."""
    done, sts_at = await bench.receive(cfg, bank0, bank1, 0)
    expected = reference.run(cfg, *bank0)
    expected_sts = reference.run(cfg, *bank1, sequence=True)
    if len(bench.unit) != 1 or len(bench.sts) != 1:
        failures.append(f"{label}: {len(bench.unit)} preamble and {len(bench.sts)} sequence results")
        return None
    check(failures, f"{label} preamble", bench.unit[0], expected, done + expected.cycles)
    begin = max(sts_at, done + expected.cycles + cfg["chan_window"])
    check(failures, f"{label} sequence", bench.sts[0], expected_sts, begin + expected_sts.cycles, values=False)
    return bench.unit[0], bench.sts[0]


@cocotb.test()
async def sequence_near_first_path(dut):
    """L = 127, K = 1, noiseless: a first path 3 or 4 ns ahead of a later path 6 to 10 dB stronger, where the
    preamble search takes it, is taken in the sequence CIR too, and d1 stays within the tolerance of 3 of d0. The
    last four receives put the later path 10 dB up, 4 ns behind, half a tap after the peak tap and in phase with
    the first path, where the first path's oldest tap above b lies five taps ahead of the peak."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 31)
    failures = []
    period = 8 * SEQUENCE["code_len"]
    on_first = 0
    runs = [(power_db, delay, 40.0 + float(rng.uniform(-0.5, 0.5)), float(rng.uniform(0, 6.3)))
            for power_db in (6.0, 8.0, 10.0) for delay in (3.0, 4.0) for _ in range(3)]
    runs += [(10.0, 4.0, 40.45 + float(rng.uniform(0, 0.05)), float(rng.uniform(-0.1, 0.1))) for _ in range(4)]
    for run, (power_db, delay, later, phase) in enumerate(runs):
        paths = ((later - delay, 1.0), (later, 10 ** (power_db / 20) * np.exp(1j * phase)))
        bank0 = paths_cir(rng, period, paths, PREAMBLE_SCALE)
        bank1 = paths_cir(rng, period, paths, BLOCK_SCALE, SEQUENCE["code_len"])
        label = f"later path {power_db:.0f} dB, {delay:.0f} ns, run {run}"
        seen = await both_banks(bench, failures, label, SEQUENCE, bank0, bank1)
        if seen is None:
            continue
        unit, sts = seen
        on_first += abs(timestamp_error(SEQUENCE, unit, later - delay)) < 64
        if abs(sts.fp_offset - unit.fp_offset) > TOLERANCE:
            failures.append(f"{label}: d0 {unit.fp_offset}, d1 {sts.fp_offset}")
    dut._log.info(f"the preamble search took the first path in {on_first} of {len(runs)} receives")
    if on_first < 16:
        failures.append(f"the preamble search took the first path in {on_first} of {len(runs)} receives only")
    report(failures)


@cocotb.test()
async def sequence_near_taps(dut):
    """A weak path five taps ahead of the sequence peak is taken with b, one six taps ahead and a chip sidelobe
    eight or sixteen taps ahead with bs only, the whole window is near at W <= 5, and at K*L >= 532 the floor no
    longer rises above b."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 32)
    failures = []
    period = 8 * SEQUENCE["code_len"]
    # (label, blocks, window, ahead, gain, taken): a single path at p and a second one `ahead` taps before it
    runs = [("path 5 ahead", 1, 32, 5.0, 0.3, True),
            ("path 6 ahead", 1, 32, 6.0, 0.35, False),
            ("sidelobe 8 ahead", 1, 32, 8.0, 0.4, False),
            ("sidelobe 16 ahead", 1, 32, 16.0, 0.5, False),
            ("path 3 ahead, W 5", 1, 5, 3.0, 0.45, True),
            ("sidelobe 8 ahead, K 5", 5, 32, 8.0, 0.4, True)]
    for label, blocks, window, ahead, gain, taken in runs:
        cfg = dict(SEQUENCE, sts_blocks=blocks, sb_window=window)
        paths = ((40.0 - ahead, gain), (40.0, 1.0))
        bank0 = paths_cir(rng, period, ((40.0, 1.0),), PREAMBLE_SCALE)
        bank1 = paths_cir(rng, period, paths, BLOCK_SCALE * blocks)
        seen = await both_banks(bench, failures, label, cfg, bank0, bank1)
        if seen is None:
            continue
        unit, sts = seen
        moved = sts.fp_offset != unit.fp_offset
        if moved != taken or (taken and abs(timestamp_error(cfg, sts, 40.0 - ahead)) > 32):
            failures.append(f"{label}: d0 {unit.fp_offset}, d1 {sts.fp_offset}, fraction {sts.fp_frac}")
    report(failures)


@cocotb.test()
async def first_path_beyond_half_symbol(dut):
    """The peak ahead of p and the first path far ahead of the peak: d counts from the peak and places the first
    path at its own arrival, in both banks (L = 8 with paths at p - 40, p - 24 and p; L = 127 with paths at
    p - 510, p - 4 and p)."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 33)
    failures = []
    runs = [(dict(CONFIG, code_len=8, peak_tap=40, noise_mult=0x10, peak_frac=0x40, sb_window=31, noise_log2=2),
             ((0.0, 15.0), (16.0, 30.0), (40.0, 16.5))),
            (dict(CONFIG, code_len=127, peak_tap=600, noise_mult=0x10, peak_frac=0x40, sb_window=1023,
                  noise_log2=4), ((90.0, 0.5), (596.0, 1.0), (600.0, 0.8)))]
    for run, (cfg, paths) in enumerate(runs):
        period = 8 * cfg["code_len"]
        first = paths[0][0] + float(rng.uniform(-0.3, 0.3))
        moved = tuple((position - paths[0][0] + first, gain) for position, gain in paths)
        bank = paths_cir(rng, period, moved, 2e4)
        seen = await both_banks(bench, failures, f"run {run}", cfg, bank, bank)
        if seen is None:
            continue
        for name, result in zip(("preamble", "sequence"), seen):
            error = timestamp_error(cfg, result, first)
            if abs(error) > TIMESTAMP_LIMIT:
                failures.append(f"run {run} {name}: d {result.fp_offset}, first path {error:+.1f} units off")
    report(failures)


def offset_ends(rng, wanted: int) -> list:
    """Channels at L = 8 whose reference d is -N, or N/2 and above, found on the reference."""
    found = {"low": [], "high": []}
    period = 64
    for attempt in range(40000):
        peak = float(rng.uniform(10, 50))
        cfg = dict(CONFIG, code_len=8, noise_mult=0x10, peak_frac=int(rng.integers(0x20, 0xC0)), sb_window=31,
                   noise_log2=2)
        if attempt % 2 == 0:
            cfg["peak_tap"] = (int(round(peak)) + 32) % period
            paths = ((peak, 1.0), (peak - 31 - float(rng.uniform(0.3, 0.8)), float(rng.uniform(0.3, 0.9))))
        else:
            cfg["peak_tap"] = (int(round(peak)) - 31) % period
            paths = ((peak, 1.0), (peak + float(rng.uniform(0.6, 1.6)), float(rng.uniform(0.6, 1.2))))
        bank = paths_cir(rng, period, paths, 1e5)
        offset = reference.run(cfg, *bank).fp_offset
        kind = "low" if offset == -period else "high" if offset >= period // 2 else None
        if kind and len(found[kind]) < wanted:
            found[kind].append((cfg, bank))
        if all(len(cases) == wanted for cases in found.values()):
            break
    return found["low"] + found["high"]


@cocotb.test()
async def offset_range_ends(dut):
    """d at -N and at N/2 and above, outside the range of a d counted from p alone, in both banks."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(seed() + 34)
    cases = offset_ends(rng, 2)
    assert len(cases) == 4, f"{len(cases)} of 4 channels found at the ends of d"
    failures = []
    for run, (cfg, bank) in enumerate(cases):
        await both_banks(bench, failures, f"run {run}", cfg, bank, bank)
    report(failures)
