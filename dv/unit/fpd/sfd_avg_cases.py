"""cocotb cases of the accumulation averages of itc_sfd against sfd_avg_reference.py."""

from __future__ import annotations

import os

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import sfd_avg_reference as reference

CLOCK_NS = 3
READY_LIMIT = 72
TB_STEP = 192


def seed() -> int:
    return int(os.environ.get("SFD_AVG_SEED", "1"))


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    for name in ("start", "abort", "record_valid", "record_sym", "record_time", "record_mu", "record_phase",
                 "record_freq", "acc_done", "acc_count", "last_sym"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


def frame(rng, period: int, symbols: int, start_time: int, ppm: float, freq0: int, freq_step: int):
    """Records of a tracked receive: symbol lengths of N or N +- 1 samples, mu ramping, frequency moving."""
    records = []
    time = start_time
    phase = int(rng.integers(0, 1 << 32))
    freq = freq0
    mu = 0
    slip_every = int(1 / (abs(ppm) * 1e-6 * period)) if ppm else 0
    for sym in range(symbols):
        records.append((sym, time & reference.TIME_MASK, mu, phase & 0xFFFFFFFF, freq & 0xFFFFFFFF))
        length = period
        if slip_every and sym % slip_every == slip_every - 1:
            length += 1 if ppm < 0 else -1
        mu = int(np.clip(mu + int(rng.integers(-300, 301)), -(1 << 15), (1 << 15) - 1))
        phase += reference.signed(freq, 32) * length + int(rng.integers(-1000, 1000))
        freq += freq_step * int(rng.integers(-1, 2))
        time += 64 * length
    return records


async def play(dut, records, events, gap: int, lag: int, done_after_count: int | None = None):
    """One record every gap cycles; acc_count changes lag cycles after the record of the next symbol.

    acc_done comes 10 cycles after the last item, or done_after_count cycles after the last count change.
    """
    await FallingEdge(dut.clk)
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    dut.acc_count.value = 0
    schedule = {}
    for index in range(len(records)):
        schedule.setdefault(index * gap, []).append(("record", records[index]))
    for index, (count, last) in enumerate(events):
        at = (last + 1) * gap + lag if last is not None else index
        schedule.setdefault(at, []).append(("count", count, last))
    final = max(schedule)
    done_cycle = final + 10
    if done_after_count is not None:
        done_cycle = max(at for at, items in schedule.items() if any(item[0] == "count" for item in items))
        done_cycle += done_after_count
    ready_at = None
    done_at = None
    for cycle in range(final + 200):
        await FallingEdge(dut.clk)
        dut.record_valid.value = 0
        dut.acc_done.value = 0
        for item in schedule.get(cycle, []):
            if item[0] == "record":
                sym, time, mu, phase, freq = item[1]
                dut.record_valid.value = 1
                dut.record_sym.value = sym
                dut.record_time.value = time
                dut.record_mu.value = mu & 0xFFFF
                dut.record_phase.value = phase
                dut.record_freq.value = freq
            else:
                dut.acc_count.value = item[1]
                dut.last_sym.value = item[2]
        if cycle == done_cycle:
            dut.acc_done.value = 1
            done_at = cycle
        await ReadOnly()
        if ready_at is None and dut.avg_ready.value:
            ready_at = cycle
        assert not dut.avg_missing.value, f"a symbol of the accumulation was not kept (cycle {cycle}, last_sym {int(dut.last_sym.value)}, count {int(dut.acc_count.value)})"
    return done_at, ready_at


def compare(dut, expected) -> list[str]:
    seen = dict(first_sym=int(dut.avg_first_sym.value), last_sym=int(dut.avg_last_sym.value),
                mean_x=reference.signed(int(dut.avg_mean_x.value), 48), base_time=int(dut.avg_base_time.value),
                centre_time=int(dut.avg_centre_time.value), centre_phase=int(dut.avg_centre_phase.value),
                centre_freq=int(dut.avg_centre_freq.value))
    return [f"{name} {seen[name]} expected {value}" for name, value in expected.items() if seen[name] != value]


async def run_case(dut, rng, period, symbols, first, count, ppm, start_time, restarts=(), gap=None,
                   done_after_count=None):
    records = frame(rng, period, symbols, start_time, ppm, int(rng.integers(-(1 << 24), 1 << 24)),
                    int(rng.integers(0, 4000)))
    events = [(0, 0)]
    for restart in restarts:
        events += [(k, restart[0] + k - 1) for k in range(1, restart[1] + 1)] + [(0, restart[0] + restart[1])]
    events += [(k, first + k - 1) for k in range(1, count + 1)]
    gap = gap or max(period // 3, 21)
    done_at, ready_at = await play(dut, records, events[1:], gap, lag=int(rng.integers(gap, 2 * gap + 12)),
                                   done_after_count=done_after_count)
    failures = compare(dut, reference.averages(records, events[1:]))
    if ready_at is None or ready_at - done_at > READY_LIMIT:
        failures.append(f"averages ready {ready_at} for acc_done at {done_at}")
    return failures


@cocotb.test()
async def averages_still(dut):
    """No tracking: start times N samples apart, mu 0 is not required, register frequency."""
    await reset(dut)
    rng = np.random.default_rng(seed())
    failures = await run_case(dut, rng, 248, 40, 5, 16, 0.0, 0x00_1234_5600)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def averages_tracked(dut):
    """Clock offsets with slips, moving frequency, a timebase wrap and a restart of the accumulation."""
    await reset(dut)
    rng = np.random.default_rng(seed() + 1)
    failures = []
    for period, symbols, first, count, ppm, restarts in [(1016, 24, 6, 12, 40.0, ()),
                                                         (64, 90, 20, 64, -40.0, ((4, 9),)),
                                                         (248, 60, 30, 17, 25.0, ((3, 2), (10, 12)))]:
        start_time = reference.TIME_MASK - 64 * period * symbols // 2
        failures += await run_case(dut, rng, period, symbols, first, count, ppm, start_time, restarts)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def done_right_after_count(dut):
    """acc_done in the cycle after the last count change, the earliest the averages can take it."""
    await reset(dut)
    rng = np.random.default_rng(seed() + 2)
    failures = []
    for first, count in [(5, 1), (3, 16)]:
        failures += await run_case(dut, rng, 248, 24, first, count, 0.0, 0x00_0040_0000, done_after_count=1)
    assert not failures, "; ".join(failures)
