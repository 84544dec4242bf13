"""cocotb cases of the itc_trk Farrow filter and CORDIC against the functions of the model."""

from __future__ import annotations

import os

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from model import trk as model

CLOCK_NS = 3
FARROW_LATENCY = 6
CORDIC_LATENCY = 8
SAMPLE_BITS = 8
FRACTION_BITS = 14
VECTOR_LIMIT = 1 << 14


def seed() -> int:
    return int(os.environ.get("TRK_SEED", "1"))


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    for name in ("pipe_en", "window_i", "window_q", "frac", "vector_valid", "vector_x", "vector_y"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


def pack(values) -> int:
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & 0xFF) << (SAMPLE_BITS * index)
    return word


def expected_farrow(window_i, window_q, frac: int) -> tuple[int, int]:
    """The model's filter on one window placed in a padded raw stream at whole delay 0."""
    raw = np.zeros((2, 2 * model.FARROW_PAD + 4), dtype=np.int64)
    raw[0, model.FARROW_PAD:model.FARROW_PAD + 4] = window_i
    raw[1, model.FARROW_PAD:model.FARROW_PAD + 4] = window_q
    theta = np.array([frac << model.MU_SHIFT], dtype=np.int64)
    out = model.farrow(raw, np.array([1]), theta)
    return int(out[0][0]), int(out[1][0])


async def farrow_stream(dut, windows, fracs) -> list[str]:
    """One window per cycle through the pipeline; each output is compared FARROW_LATENCY cycles later."""
    failures = []
    seen = []
    dut.pipe_en.value = 1
    for cycle in range(len(windows) + FARROW_LATENCY):
        await FallingEdge(dut.clk)
        if cycle < len(windows):
            window_i, window_q = windows[cycle]
            dut.window_i.value = pack(window_i)
            dut.window_q.value = pack(window_q)
            dut.frac.value = int(fracs[cycle])
        await ReadOnly()
        seen.append((dut.smp_i.value.to_signed(), dut.smp_q.value.to_signed()))
    for index, (window, frac) in enumerate(zip(windows, fracs)):
        expected = expected_farrow(window[0], window[1], int(frac))
        got = seen[index + FARROW_LATENCY]
        if got != expected:
            failures.append(f"window {window} f {frac}: {got}, model {expected}")
    return failures


@cocotb.test()
async def farrow_random(dut):
    """Random full-scale windows and fractions, including the ends of the fraction range."""
    await reset(dut)
    rng = np.random.default_rng(seed())
    count = 3000
    windows = [(rng.integers(-128, 128, 4), rng.integers(-128, 128, 4)) for _ in range(count)]
    fracs = rng.integers(0, 1 << FRACTION_BITS, count)
    fracs[:8] = [0, 1, 2, (1 << FRACTION_BITS) - 1, 1 << 13, 1 << 12, 3 << 12, 0]
    failures = await farrow_stream(dut, windows, fracs)
    assert not failures, f"{len(failures)} of {count}: " + "; ".join(failures[:5])


@cocotb.test()
async def farrow_extremes(dut):
    """Alternating full-scale windows, which drive every intermediate to its widest value."""
    await reset(dut)
    corners = [-128, 127]
    windows = []
    fracs = []
    for code in range(16):
        values = [corners[(code >> bit) & 1] for bit in range(4)]
        for frac in (0, 1, 1 << 13, 11000, (1 << FRACTION_BITS) - 1):
            windows.append((values, values[::-1]))
            fracs.append(frac)
    failures = await farrow_stream(dut, windows, np.array(fracs))
    assert not failures, f"{len(failures)} of {len(windows)}: " + "; ".join(failures[:5])


@cocotb.test()
async def farrow_zero_fraction(dut):
    """At f = 0 the output is the saturated centre sample, the filter being transparent."""
    await reset(dut)
    rng = np.random.default_rng(seed() + 1)
    windows = [(rng.integers(-128, 128, 4), rng.integers(-128, 128, 4)) for _ in range(200)]
    failures = await farrow_stream(dut, windows, np.zeros(200, dtype=np.int64))
    for index, (window_i, window_q) in enumerate(windows):
        expected = (int(np.clip(window_i[1], -64, 63)), int(np.clip(window_q[1], -64, 63)))
        if expected_farrow(window_i, window_q, 0) != expected:
            failures.append(f"window {index}: the model is not transparent at f = 0")
    assert not failures, "; ".join(failures[:5])


async def cordic_stream(dut, vectors) -> list[str]:
    failures = []
    seen = []
    for cycle in range(len(vectors) + CORDIC_LATENCY + 1):
        await FallingEdge(dut.clk)
        if cycle < len(vectors):
            dut.vector_valid.value = 1
            dut.vector_x.value = int(vectors[cycle][0]) & 0x7FFF
            dut.vector_y.value = int(vectors[cycle][1]) & 0x7FFF
        else:
            dut.vector_valid.value = 0
        await ReadOnly()
        if dut.angle_valid.value:
            seen.append(dut.angle.value.to_signed())
    if len(seen) != len(vectors):
        return [f"{len(seen)} angles for {len(vectors)} vectors"]
    for (x, y), got in zip(vectors, seen):
        expected = model.cordic_angle(int(x), int(y))
        if got != expected:
            failures.append(f"({x}, {y}): {got}, model {expected}")
    return failures


@cocotb.test()
async def cordic_random(dut):
    """Random vectors below 2^14 in every quadrant, on the axes and at the corners."""
    await reset(dut)
    rng = np.random.default_rng(seed() + 2)
    limit = VECTOR_LIMIT - 1
    vectors = [(int(x), int(y)) for x, y in rng.integers(-VECTOR_LIMIT, VECTOR_LIMIT, (3000, 2))]
    vectors += [(limit, 0), (-VECTOR_LIMIT, 0), (0, limit), (0, -VECTOR_LIMIT), (limit, limit),
                (-VECTOR_LIMIT, -VECTOR_LIMIT), (-VECTOR_LIMIT, limit), (1, 0), (0, 1), (-1, 0), (0, -1),
                (1, -1), (-1, 1)]
    failures = await cordic_stream(dut, vectors)
    assert not failures, f"{len(failures)} of {len(vectors)}: " + "; ".join(failures[:5])


@cocotb.test()
async def cordic_accuracy(dut):
    """The angle lies within 8 units of 2^-16 turn (0.05 degree) of atan2 for vectors of at least 2^12."""
    await reset(dut)
    rng = np.random.default_rng(seed() + 3)
    angles = rng.uniform(-np.pi, np.pi, 500)
    radius = rng.uniform(1 << 12, VECTOR_LIMIT - 1, 500)
    vectors = [(int(r * np.cos(a)), int(r * np.sin(a))) for r, a in zip(radius, angles)]
    failures = await cordic_stream(dut, vectors)
    for (x, y) in vectors:
        exact = np.arctan2(y, x) / (2 * np.pi) * 65536
        error = (model.cordic_angle(x, y) - exact + 32768) % 65536 - 32768
        if abs(error) > 8:
            failures.append(f"({x}, {y}): model angle off atan2 by {error:.1f}")
    assert not failures, f"{len(failures)} of {len(vectors)}: " + "; ".join(failures[:5])
