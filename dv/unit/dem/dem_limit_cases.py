from __future__ import annotations

import numpy as np

import cocotb

from dem_cases import BLOCK_STEPS, SEED, SOFT_LATENCY, TRACE_LEAD, Scenario, build, check, expected, run
from model.tx import PayConfig

NOISE = 1.0
ACS_ROUNDS = 4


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


def result_cycle_with_waits(soft_cycles: list, steps: int, byte_count: int) -> int:
    """dem_ctl_result by the timing table of the specification, where the final traceback can wait for the
    last regular one."""
    free = 0
    low = 0
    while low + TRACE_LEAD < steps - 1:
        taken = max(soft_cycles[low + TRACE_LEAD] + ACS_ROUNDS + 1, free)
        free = taken + TRACE_LEAD + 1 + BLOCK_STEPS // 8 + 2
        low += BLOCK_STEPS
    taken = max(soft_cycles[steps - 1] + ACS_ROUNDS + 1, free)
    return taken + steps - low + byte_count + 4 - low // 8 + 4


@cocotb.test()
async def final_traceback_waits(dut):
    """Even byte counts at the narrowest layout for W = 4, B = 1: the final traceback is due six steps after
    the last regular one, while that one still runs, and dem_ctl_result follows the waiting rule."""
    rng = np.random.default_rng(SEED + 21)
    for number, count in enumerate((10, 12, 26)):
        data = bytes(rng.integers(0, 256, count, dtype=np.uint8))
        pay = PayConfig(sym_ns=2 * (4 + 24), burst=1, bytes=count, burst_code=1, gap_ns=900)
        sc = Scenario(data, pay, amplitude=10.0, noise=NOISE, chan_window=4)
        seen = await run(dut, sc, rng, fresh=number == 0)
        halves, soft, model_data, _, crc_ok = expected(sc, seen["stimulus"])
        cycles = [item[0] for item in seen["soft"]]
        assert len(cycles) == pay.symbols, f"{len(cycles)} soft pairs for {pay.symbols} symbols"
        for n, (cycle, s133, s171) in enumerate(seen["soft"]):
            assert cycle == int(halves.complete[2 * n + 1]) // 3 + SOFT_LATENCY, f"soft pair {n} in cycle {cycle}"
            assert (s133, s171) == (int(soft[n, 0]), int(soft[n, 1])), f"soft pair {n}"
        assert bytes(item[2] for item in seen["bytes"]) == model_data == data, f"bytes of the {count}-byte payload"
        assert seen["result"] == (int(crc_ok), count) and crc_ok, f"result {seen['result']}"
        want = result_cycle_with_waits(cycles, pay.symbols, count)
        assert seen["result_row"] == want, f"dem_ctl_result in cycle {seen['result_row']}, expected {want}"


@cocotb.test()
async def restart_sweep(dut):
    """A start without an abort at 83 points spread over a receive and in 22 cycles in a row, one of which
    meets a symbol start of the old stream, each followed by a whole payload bit-exact with the model."""
    rng = np.random.default_rng(SEED + 22)
    layout = PayConfig(sym_ns=90, burst=2, bytes=4, burst_code=2, gap_ns=900)
    rows = build(Scenario(b"", layout), np.random.default_rng(0)).rows
    middle = rows // 2
    stops = list(np.linspace(0.02, 1.03, 83)) + [(middle + cycle + 0.5) / rows for cycle in range(22)]
    for number, stop_at in enumerate(stops):
        first = bytes(rng.integers(0, 256, layout.bytes, dtype=np.uint8))
        sc = Scenario(first, layout, amplitude=8.0, noise=NOISE)
        await run(dut, sc, rng, fresh=number == 0, stop_at=float(stop_at))
        second = bytes(rng.integers(0, 256, layout.bytes, dtype=np.uint8))
        sc = Scenario(second, layout, amplitude=9.0, noise=NOISE, phase=0.1)
        seen = await run(dut, sc, rng, fresh=False)
        check(sc, seen, expect_clean=True)
