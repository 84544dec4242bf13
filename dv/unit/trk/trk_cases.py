"""cocotb cases of the itc_trk Farrow filter and CORDIC against the model, and of the delay ramp against doc/trk.rst."""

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


# delay ramp, pending update and slips, against the rules of doc/trk.rst (Delay state)

LANES = 3
RATE_BITS = 32
DELAY_BITS = RATE_BITS + 2
MU_DROP = RATE_BITS - FRACTION_BITS
ONE = 1 << RATE_BITS
RATE_LIMIT = 1 << 20
STEP_LIMIT = (1 << 30) - 1
LONGEST_SYMBOL = 1017


def wrap(value: int, bits: int) -> int:
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class DelayReference:
    """The delay state of one receive, one input cycle at a time."""

    def __init__(self):
        self.delay = 0
        self.rate = 0
        self.step = 0
        self.pending_rate = 0
        self.rate_pending = False

    def cycle(self, update_lane: int | None, load: tuple[int, int] | None) -> dict:
        base = [wrap(self.delay - k * self.rate, DELAY_BITS) for k in range(LANES + 1)]
        theta = list(base[:LANES])
        slip = 0
        update_value = None
        if update_lane is not None:
            update_value = wrap(base[update_lane] + self.step, DELAY_BITS)
            slip = -1 if 2 * update_value >= 3 * ONE else 1 if 2 * update_value < -ONE else 0
            for k in range(update_lane, LANES):
                theta[k] = wrap(base[k] + self.step + slip * ONE, DELAY_BITS)
        seen = {"slip": slip, "mu": [value >> MU_DROP for value in theta], "rate": self.rate,
                "update_mu": None if update_value is None else update_value >> MU_DROP,
                "theta": theta, "update_value": update_value}

        taken_step = self.step if update_lane is not None else 0
        self.delay = wrap(base[LANES] + (taken_step + slip * ONE if update_lane is not None else 0), DELAY_BITS)
        if update_lane is not None and self.rate_pending:
            self.rate = self.pending_rate
        if load is not None:
            rate, step = load
            kept = 0 if update_lane is not None else self.step
            self.step = max(-STEP_LIMIT, min(STEP_LIMIT, kept + step))
            self.pending_rate = rate
            self.rate_pending = True
        elif update_lane is not None:
            self.step = 0
            self.rate_pending = False
        return seen


class DelayStimulus:
    """Update samples one symbol apart, the next placed after the slip; random loads or directed steps."""

    def __init__(self, rng, directed_steps=None, length=None):
        self.rng = rng
        self.length = length or int(rng.integers(24, LONGEST_SYMBOL + 1))
        self.next_update = int(rng.integers(0, self.length))
        self.steps = list(directed_steps) if directed_steps is not None else None

    def update_lane(self, cycle: int) -> int | None:
        lane = self.next_update - LANES * cycle
        return lane if 0 <= lane < LANES else None

    def load(self, update_lane: int | None) -> tuple[int, int] | None:
        if self.steps is not None:
            return (0, self.steps.pop(0)) if update_lane is not None and self.steps else None
        if self.rng.random() >= 0.02:
            return None
        rate = int(self.rng.choice([RATE_LIMIT, -RATE_LIMIT, int(self.rng.integers(-RATE_LIMIT, RATE_LIMIT + 1))]))
        step = int(self.rng.choice([(1 << 31) - 1, -(1 << 31) + 1, int(self.rng.integers(-(1 << 31) + 1, 1 << 31))]))
        return rate, step

    def advance(self, slip: int) -> None:
        self.next_update += self.length - slip
        if self.steps is None and self.rng.random() < 0.05:
            self.length = int(self.rng.integers(24, LONGEST_SYMBOL + 1))


async def delay_run(dut, stimulus: DelayStimulus, cycles: int) -> tuple[list[str], dict]:
    reference = DelayReference()
    failures = []
    counts = {"late": 0, "early": 0, "saturated": 0}
    await FallingEdge(dut.clk)
    dut.delay_advance.value = 1
    dut.delay_restart.value = 1
    dut.delay_clear.value = 1
    dut.delay_update.value = 0
    dut.delay_load.value = 0
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        dut.delay_restart.value = 0
        dut.delay_clear.value = 0
        update_lane = stimulus.update_lane(cycle)
        load = stimulus.load(update_lane)
        dut.delay_update.value = int(update_lane is not None)
        dut.delay_update_lane.value = update_lane if update_lane is not None else 0
        dut.delay_load.value = int(load is not None)
        dut.delay_load_rate.value = load[0] if load is not None else 0
        dut.delay_load_step.value = load[1] if load is not None else 0
        kept = reference.step if update_lane is None else 0
        if load is not None and abs(kept + load[1]) > STEP_LIMIT:
            counts["saturated"] += 1
        expected = reference.cycle(update_lane, load)
        await ReadOnly()
        word = int(dut.delay_lane_mu.value)
        mu = [wrap(word >> (16 * k), 16) for k in range(LANES)]
        got_slip = dut.delay_slip.value.to_signed()
        if got_slip != expected["slip"]:
            failures.append(f"cycle {cycle} lane {update_lane}: slip {got_slip}, expected {expected['slip']}")
        if mu != expected["mu"]:
            failures.append(f"cycle {cycle}: mu {mu}, expected {expected['mu']}")
        if dut.delay_rate.value.to_signed() != expected["rate"]:
            failures.append(f"cycle {cycle}: rate {dut.delay_rate.value.to_signed()}, expected {expected['rate']}")
        if update_lane is not None and dut.delay_update_mu.value.to_signed() != expected["update_mu"]:
            failures.append(f"cycle {cycle}: update mu {dut.delay_update_mu.value.to_signed()}, "
                            f"expected {expected['update_mu']}")
        if any(not -3 * ONE // 4 <= value < 7 * ONE // 4 for value in expected["theta"]):
            failures.append(f"cycle {cycle}: theta {[v / ONE for v in expected['theta']]} outside [-3/4, 7/4)")
        if update_lane is not None:
            if not -ONE < expected["update_value"] < 2 * ONE:
                failures.append(f"cycle {cycle}: v {expected['update_value'] / ONE} outside (-1, 2)")
            counts["late"] += expected["slip"] < 0
            counts["early"] += expected["slip"] > 0
            stimulus.advance(expected["slip"])
        if len(failures) > 5:
            break
    await FallingEdge(dut.clk)
    dut.delay_update.value = 0
    dut.delay_load.value = 0
    return failures, counts


@cocotb.test()
async def delay_random_loads(dut):
    """Rates at and inside the limit and the largest DLL steps: slips both ways and saturated pending steps."""
    await reset(dut)
    rng = np.random.default_rng(seed() + 4)
    failures, counts = await delay_run(dut, DelayStimulus(rng), 40000)
    assert not failures, "; ".join(failures[:5])
    assert counts["late"] and counts["early"] and counts["saturated"], f"stimulus too weak: {counts}"


@cocotb.test()
async def delay_hysteresis_edges(dut):
    """Steps of 1/8 at rate 0 put v exactly on 3/2 and on -1/2, where only the first slips, then past -1/2."""
    await reset(dut)
    rng = np.random.default_rng(seed() + 5)
    eighth = ONE // 8
    steps = [eighth] * 12 + [-eighth] * 8 + [-eighth] * 2
    failures, counts = await delay_run(dut, DelayStimulus(rng, steps, length=64), 64 * 30 // LANES)
    assert not failures, "; ".join(failures[:5])
    assert counts == {"late": 1, "early": 1, "saturated": 0}, f"slips {counts}, expected one late and one early"

