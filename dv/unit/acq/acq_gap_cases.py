from __future__ import annotations

import numpy as np

import cocotb

from acq_cases import (CHIP_SAMPLES, TIME_MASK, UNITS, Config, compare, latency, line_delay, m_sequence,
                       model_expected, multipath_stream, outcome, peak_distance, run_stream, seed_of, start_clock)


@cocotb.test()
async def scan_without_valid(dut):
    """Input cycles without valid in the scanned symbol and in the first dwell symbol, against the model."""
    await start_clock(dut)
    rng = np.random.default_rng(seed_of("scan_without_valid"))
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
    hit_lag = ((plain.found.first_hit_time - cfg.tag_start) & TIME_MASK) // UNITS

    # the same place as the hold of scan_dropped, then one symbol later
    for name, gap, length in (("scan", hit_lag // 3 + delay + taps // 9, 1),
                              ("scan", hit_lag // 3 + delay + taps // 9, 3),
                              ("dwell", hit_lag // 3 + delay + taps // 9 + taps // 3, 2)):
        stream.valid[gap:gap + length] = 0
        expected = model_expected(cfg, stream, slots)
        lanes, detections = await run_stream(dut, cfg, stream, slots)
        stream.valid[:] = 1
        compare(dut, expected, lanes, detections, slots)
        dut._log.info("%d cycles without valid in the %s: %s", length, name, outcome(expected))
        assert len(expected.detections) == 1, f"no detection with a gap in the {name}"
        assert peak_distance(cfg, expected.detections[0][1], first_lag) <= 1
        assert outcome(expected) != outcome(plain), f"a gap in the {name} changes nothing, so it missed the search"
