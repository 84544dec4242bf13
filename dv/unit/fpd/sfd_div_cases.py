"""cocotb cases of the rounded-mean divider of itc_sfd against Python's floor division."""

from __future__ import annotations

import os

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_NS = 3
COUNT_MAX = (1 << 11) - 1
WIDTHS = {"wide": 64, "narrow": 43}
DONE_LIMIT = 100


def seed() -> int:
    return int(os.environ.get("SFD_DIV_SEED", "1"))


def rounded_mean(total: int, count: int) -> int:
    return (2 * total + count) // (2 * count)


def wrap(value: int, bits: int) -> int:
    return value & ((1 << bits) - 1)


def signed(value: int, bits: int) -> int:
    return value - (1 << bits) if value >> (bits - 1) else value


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    for name in ("flush", "start", "wide_sum", "narrow_sum", "count"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def divide(dut, wide_sum: int, narrow_sum: int, count: int) -> list[str]:
    """One start with both sums, then the two means against floor((2S + A) / 2A)."""
    dut.wide_sum.value = wrap(wide_sum, WIDTHS["wide"])
    dut.narrow_sum.value = wrap(narrow_sum, WIDTHS["narrow"])
    dut.count.value = count
    dut.start.value = 1
    await FallingEdge(dut.clk)
    dut.start.value = 0
    seen = {}
    for _ in range(DONE_LIMIT):
        await ReadOnly()
        for name in WIDTHS:
            if getattr(dut, f"{name}_done").value:
                assert name not in seen, f"{name} done twice"
                seen[name] = signed(int(getattr(dut, f"{name}_mean").value), WIDTHS[name])
        if len(seen) == len(WIDTHS):
            break
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    failures = []
    for name, total in (("wide", wide_sum), ("narrow", narrow_sum)):
        expected = rounded_mean(total, count)
        if seen.get(name) != expected:
            failures.append(f"{name} sum {total} count {count}: mean {seen.get(name)} expected {expected}")
    return failures


def edge_pairs(count: int) -> list[tuple[int, int]]:
    """Sums at the ends of each range and on both sides of every rounding boundary near zero."""
    wide_min, wide_max = -(1 << 63), (1 << 63) - 1
    narrow_min, narrow_max = -(1 << 42), (1 << 42) - 1
    pairs = [(0, 0), (1, 1), (-1, -1), (wide_max, narrow_max), (wide_min, narrow_min)]
    for k in (-3, -1, 0, 1, 2):
        # 2S + A at k * 2A and one either side
        for bias in (-1, 0, 1):
            twice = k * 2 * count - count + bias
            if twice % 2 == 0:
                pairs.append((twice // 2, twice // 2))
    return pairs


@cocotb.test()
async def means_at_edges(dut):
    """Zero, plus and minus one, the range ends and the rounding boundaries, for small and large counts."""
    await reset(dut)
    failures = []
    for count in (1, 2, 3, 16, 64, 1000, COUNT_MAX):
        for wide_sum, narrow_sum in edge_pairs(count):
            failures += await divide(dut, wide_sum, narrow_sum, count)
    assert not failures, "; ".join(failures[:8])


@cocotb.test()
async def means_random(dut):
    """Random sums over the whole range of each width, and sums that are a random mean times the count."""
    await reset(dut)
    rng = np.random.default_rng(seed())
    failures = []
    for index in range(300):
        count = int(rng.integers(1, COUNT_MAX + 1))
        if index % 2:
            wide_sum = int(rng.integers(-(1 << 62), 1 << 62)) * 2 + int(rng.integers(0, 2))
            narrow_sum = int(rng.integers(-(1 << 42), 1 << 42))
        else:
            wide_sum = int(rng.integers(-(1 << 40), 1 << 40)) * count + int(rng.integers(-count, count + 1))
            narrow_sum = int(rng.integers(-(1 << 31), 1 << 31)) * count + int(rng.integers(-count, count + 1))
        failures += await divide(dut, wide_sum, narrow_sum, count)
    assert not failures, "; ".join(failures[:8])
