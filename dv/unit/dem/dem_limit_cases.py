"""Cocotb cases of the itc_dem unit testbench at the limits of the window, the burst and the first path."""

from __future__ import annotations

import numpy as np

import cocotb

from dem_cases import SEED, Scenario, check, run
from model.tx import PayConfig

NOISE = 1.0


def channel_of(rng, taps: int) -> tuple:
    values = rng.normal(0.0, 0.3, taps) + 1j * rng.normal(0.0, 0.3, taps)
    values[0] = 1.0
    return tuple(complex(value) for value in values)


@cocotb.test()
async def extreme_layouts(dut):
    """W = 63 with B = 16 and B = 1 at the narrowest half-symbol, W = 1 with d at both ends of its range,
    p = 0 with a negative d, L = 127 with d = -508 and a large positive d, a marker at symbol 500 and an empty
    payload, one receive after the other, each bit-exact with the model."""
    rng = np.random.default_rng(SEED + 20)
    # code length, peak tap, first-path offset, window, burst, extra ns, bytes, marker symbol
    layouts = [(8, 40, -3, 63, 16, 0, 3, 30), (8, 40, -3, 63, 16, 1, 2, 30), (8, 40, 5, 63, 1, 0, 6, 30),
               (8, 40, -32, 1, 1, 0, 4, 30), (8, 40, 31, 1, 1, 1, 4, 30), (8, 0, -1, 2, 3, 0, 4, 30),
               (127, 700, -508, 9, 2, 0, 2, 4), (127, 3, 250, 63, 16, 0, 1, 4), (8, 63, -32, 63, 16, 3, 0, 500)]
    for number, (length, peak, offset, width, burst, extra, count, marker) in enumerate(layouts):
        data = bytes(rng.integers(0, 256, count, dtype=np.uint8))
        half = 8 * (burst - 1) + width + 24
        pay = PayConfig(sym_ns=2 * half + extra, burst=burst, bytes=count,
                        burst_code=int(rng.integers(0, 1 << burst)), gap_ns=900)
        sc = Scenario(data, pay, code_len=length, peak_tap=peak, fp_offset=offset, chan_window=width,
                      marker_sym=marker, amplitude=3.0 if burst > 4 else 10.0, noise=NOISE,
                      channel=channel_of(rng, width))
        seen = await run(dut, sc, rng, fresh=number == 0)
        check(sc, seen, expect_clean=False)
