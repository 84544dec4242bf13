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
# the shortest symbol, N - 1 = 63 samples at L = 8
SYMBOL_CYCLES_MIN = 21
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


async def cordic_stream(dut, vectors, rng) -> list[str]:
    failures = []
    due = []
    seen = []
    gaps = rng.integers(CORDIC_LATENCY, SYMBOL_CYCLES_MIN + 1, len(vectors))
    starts = np.cumsum(gaps) - gaps[0]
    send = {int(start): index for index, start in enumerate(starts)}
    for cycle in range(int(starts[-1]) + CORDIC_LATENCY + 2):
        await FallingEdge(dut.clk)
        if cycle in send:
            x, y = vectors[send[cycle]]
            dut.vector_valid.value = 1
            dut.vector_x.value = int(x) & 0x7FFF
            dut.vector_y.value = int(y) & 0x7FFF
            due.append(cycle + CORDIC_LATENCY)
        else:
            dut.vector_valid.value = 0
        await ReadOnly()
        if dut.angle_valid.value:
            if cycle not in due:
                failures.append(f"angle in cycle {cycle} without a vector {CORDIC_LATENCY} cycles before")
            seen.append(dut.angle.value.to_signed())
    if len(seen) != len(vectors):
        return failures + [f"{len(seen)} angles for {len(vectors)} vectors"]
    for (x, y), got in zip(vectors, seen):
        expected = model.cordic_angle(int(x), int(y))
        if got != expected:
            failures.append(f"({x}, {y}): {got}, model {expected}")
    return failures


@cocotb.test()
async def cordic_random(dut):
    """Random vectors below 2^14 in every quadrant, on the axes and at the corners, 8 to 21 cycles apart."""
    await reset(dut)
    rng = np.random.default_rng(seed() + 2)
    limit = VECTOR_LIMIT - 1
    vectors = [(int(x), int(y)) for x, y in rng.integers(-VECTOR_LIMIT, VECTOR_LIMIT, (3000, 2))]
    vectors += [(limit, 0), (-VECTOR_LIMIT, 0), (0, limit), (0, -VECTOR_LIMIT), (limit, limit),
                (-VECTOR_LIMIT, -VECTOR_LIMIT), (-VECTOR_LIMIT, limit), (1, 0), (0, 1), (-1, 0), (0, -1),
                (1, -1), (-1, 1)]
    failures = await cordic_stream(dut, vectors, rng)
    assert not failures, f"{len(failures)} of {len(vectors)}: " + "; ".join(failures[:5])


@cocotb.test()
async def cordic_accuracy(dut):
    """The angle lies within 8 units of 2^-16 turn (0.05 degree) of atan2 for vectors of at least 2^12."""
    await reset(dut)
    rng = np.random.default_rng(seed() + 3)
    angles = rng.uniform(-np.pi, np.pi, 500)
    radius = rng.uniform(1 << 12, VECTOR_LIMIT - 1, 500)
    vectors = [(int(r * np.cos(a)), int(r * np.sin(a))) for r, a in zip(radius, angles)]
    failures = await cordic_stream(dut, vectors, rng)
    for (x, y) in vectors:
        exact = np.arctan2(y, x) / (2 * np.pi) * 65536
        error = (model.cordic_angle(x, y) - exact + 32768) % 65536 - 32768
        if abs(error) > 8:
            failures.append(f"({x}, {y}): model angle off atan2 by {error:.1f}")
    assert not failures, f"{len(failures)} of {len(vectors)}: " + "; ".join(failures[:5])


# delay ramp, pending update and slips, against the Delay state rules of "Symbol framing and tracking (itc_trk)"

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
    """The delay state of one receive, one input cycle at a time, with the slip decided at the lead sample."""

    def __init__(self, peak_zero: bool = False):
        self.delay = 0
        self.rate = 0
        self.step = 0
        self.pending_rate = 0
        self.rate_pending = False
        self.peak_zero = peak_zero

    def cycle(self, lead_lane: int | None, load: tuple[int, int] | None) -> dict:
        base = [wrap(self.delay - k * self.rate, DELAY_BITS) for k in range(LANES + 1)]
        theta = list(base[:LANES])
        slip = 0
        lead_value = None
        if lead_lane is not None:
            lead_value = wrap(base[lead_lane] + self.step, DELAY_BITS)
            slip = -1 if 2 * lead_value >= 3 * ONE else 1 if 2 * lead_value < -ONE else 0
            for k in range(lead_lane, LANES):
                theta[k] = wrap(base[k] + self.step + (ONE if slip > 0 else 0)
                                - (ONE if slip < 0 and k > lead_lane else 0), DELAY_BITS)
        next_delay = wrap(base[LANES] + (self.step + slip * ONE if lead_lane is not None else 0), DELAY_BITS)

        # record mu from theta of the update sample, which is lane 0 of the next cycle after a lead at lane 2
        removed = 0 if self.peak_zero and slip > 0 else slip
        record_mu = None
        if lead_lane is not None:
            update_theta = theta[lead_lane + 1] if lead_lane + 1 < LANES else next_delay
            record_mu = (update_theta - removed * ONE) >> MU_DROP
        seen = {"slip": slip, "mu": [value >> MU_DROP for value in theta], "rate": self.rate,
                "record_mu": record_mu, "theta": theta, "lead_value": lead_value}

        self.delay = next_delay
        if lead_lane is not None and self.rate_pending:
            self.rate = self.pending_rate
        if load is not None:
            rate, step = load
            kept = 0 if lead_lane is not None else self.step
            self.step = max(-STEP_LIMIT, min(STEP_LIMIT, kept + step))
            self.pending_rate = rate
            self.rate_pending = True
        elif lead_lane is not None:
            self.step = 0
            self.rate_pending = False
        return seen


class DelayStimulus:
    """Lead samples one symbol apart, the next placed after the slip; random loads or directed steps."""

    def __init__(self, rng, directed_steps=None, length=None):
        self.rng = rng
        self.length = length or int(rng.integers(24, LONGEST_SYMBOL + 1))
        self.next_lead = int(rng.integers(0, self.length))
        self.steps = list(directed_steps) if directed_steps is not None else None

    def lead_lane(self, cycle: int) -> int | None:
        lane = self.next_lead - LANES * cycle
        return lane if 0 <= lane < LANES else None

    def load(self, lead_lane: int | None) -> tuple[int, int] | None:
        if self.steps is not None:
            return (0, self.steps.pop(0)) if lead_lane is not None and self.steps else None
        if self.rng.random() >= 0.02:
            return None
        rate = int(self.rng.choice([RATE_LIMIT, -RATE_LIMIT, int(self.rng.integers(-RATE_LIMIT, RATE_LIMIT + 1))]))
        step = int(self.rng.choice([(1 << 31) - 1, -(1 << 31) + 1, int(self.rng.integers(-(1 << 31) + 1, 1 << 31))]))
        return rate, step

    def advance(self, slip: int) -> None:
        self.next_lead += self.length - slip
        if self.steps is None and self.rng.random() < 0.05:
            self.length = int(self.rng.integers(24, LONGEST_SYMBOL + 1))


def theta_failures(theta: list[int], lead_lane: int | None, slip: int) -> list[str]:
    """theta within (-1, 2) on every lane and below 7/4 except on the lead sample of a late slip."""
    failures = []
    for k, value in enumerate(theta):
        if not -ONE < value < 2 * ONE:
            failures.append(f"lane {k} theta {value / ONE:.4f} outside (-1, 2)")
        if value >= 7 * ONE // 4 and not (k == lead_lane and slip < 0):
            failures.append(f"lane {k} theta {value / ONE:.4f} at or above 7/4 off a late lead")
    return failures


async def delay_run(dut, stimulus: DelayStimulus, cycles: int) -> tuple[list[str], dict]:
    reference = DelayReference()
    failures = []
    counts = {"late": 0, "early": 0, "saturated": 0}
    await FallingEdge(dut.clk)
    dut.delay_advance.value = 1
    dut.delay_restart.value = 1
    dut.delay_clear.value = 1
    dut.delay_peak_zero.value = 0
    dut.delay_lead.value = 0
    dut.delay_load.value = 0
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        dut.delay_restart.value = 0
        dut.delay_clear.value = 0
        lead_lane = stimulus.lead_lane(cycle)
        load = stimulus.load(lead_lane)
        dut.delay_lead.value = int(lead_lane is not None)
        dut.delay_lead_lane.value = lead_lane if lead_lane is not None else 0
        dut.delay_load.value = int(load is not None)
        dut.delay_load_rate.value = load[0] if load is not None else 0
        dut.delay_load_step.value = load[1] if load is not None else 0
        kept = reference.step if lead_lane is None else 0
        if load is not None and abs(kept + load[1]) > STEP_LIMIT:
            counts["saturated"] += 1
        expected = reference.cycle(lead_lane, load)
        await ReadOnly()
        word = int(dut.delay_lane_mu.value)
        mu = [wrap(word >> (16 * k), 16) for k in range(LANES)]
        got_slip = dut.delay_slip.value.to_signed()
        if got_slip != expected["slip"]:
            failures.append(f"cycle {cycle} lane {lead_lane}: slip {got_slip}, expected {expected['slip']}")
        if mu != expected["mu"]:
            failures.append(f"cycle {cycle}: mu {mu}, expected {expected['mu']}")
        if dut.delay_rate.value.to_signed() != expected["rate"]:
            failures.append(f"cycle {cycle}: rate {dut.delay_rate.value.to_signed()}, expected {expected['rate']}")
        if lead_lane is not None and dut.delay_update_mu.value.to_signed() != expected["record_mu"]:
            failures.append(f"cycle {cycle}: record mu {dut.delay_update_mu.value.to_signed()}, "
                            f"expected {expected['record_mu']}")
        failures += [f"cycle {cycle}: {text}" for text in theta_failures(expected["theta"], lead_lane,
                                                                         expected["slip"])]
        if lead_lane is not None:
            if not -ONE < expected["lead_value"] < 2 * ONE:
                failures.append(f"cycle {cycle}: v {expected['lead_value'] / ONE} outside (-1, 2)")
            counts["late"] += expected["slip"] < 0
            counts["early"] += expected["slip"] > 0
            stimulus.advance(expected["slip"])
        if len(failures) > 5:
            break
    await FallingEdge(dut.clk)
    dut.delay_lead.value = 0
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



# symbol framing with slips, against a sample-by-sample labelling of the transmitter's lags

ALIGN_CYCLES = 14
ALIGN_LEAD = 42
TAG_STEP = 192
UNIT = 64
TB_BITS = 40


class FrameReference:
    """Labels every sample with the lag it holds, counted from lag 0 of symbol 0, and derives the framing.

    An early slip makes the lead sample jump one lag ahead. A late slip repeats the lead's lag on the update
    sample, which is dropped and carries the label of the lag after it.
    """

    def __init__(self, length: int, peak: int, first_start: int):
        self.length = length
        self.peak = peak
        self.first_start = first_start
        self.label = -first_start - 1
        self.repeat_next = False
        self.drop_next = False
        self.lead_symbol = 0
        self.starts = {}
        self.updates = []

    def target(self) -> int:
        return self.lead_symbol * self.length + self.peak - 2

    def find_lead(self) -> int | None:
        label, drop, repeat = self.label, self.drop_next, self.repeat_next
        for lane in range(LANES):
            if label == self.target():
                return lane
            if drop:
                label, drop, repeat = label + 1, False, True
            elif repeat:
                repeat = False
            else:
                label += 1
        return None

    def cycle(self, cycle: int, lead_lane: int | None, slip: int) -> list[dict]:
        lanes = []
        for lane in range(LANES):
            sample = LANES * cycle + lane
            previous = self.label
            dropped = self.drop_next
            lead = lane == lead_lane
            if dropped:
                label = previous + 1
                self.repeat_next = True
            elif self.repeat_next:
                label = previous
                self.repeat_next = False
            elif lead and slip > 0:
                label = previous + 2
            else:
                label = previous + 1
            self.drop_next = lead and slip < 0
            start = label >= 0 and label // self.length > previous // self.length
            symbol = label // self.length
            if start:
                self.starts[symbol] = sample
            skip = lead and slip > 0 and label % self.length != 0
            if lead:
                self.updates.append((sample + 1, self.lead_symbol, slip))
                self.lead_symbol += 1
            self.label = label
            lanes.append({"sample": sample, "label": label, "start": start, "drop": dropped, "skip": skip,
                          "lead": lead})
        return lanes

    def update_in(self, cycle: int):
        for sample, symbol, slip in self.updates:
            if sample // LANES == cycle:
                return sample % LANES, symbol, slip
        return None


def acq_taps(length: int, flags: list[tuple[bool, bool, bool]], state: dict) -> list[int | None]:
    """Taps that the correlator gives to lanes with (start, use_lag, skip) from the first start on."""
    taps = []
    for start, use_lag, skip in flags:
        if start:
            state["tap"] = 1 if skip else 0
            state["seen"] = True
        elif state.get("seen"):
            state["tap"] = (state["tap"] + state["use_lag"] + skip) % length
        taps.append(state["tap"] if state.get("seen") else None)
        state["use_lag"] = int(use_lag)
    return taps


async def frame_run(dut, code_len: int, peak: int, rng, symbols: int, abort: bool,
                    continuing: bool) -> tuple[list[str], dict]:
    """One receive from its start cycle. Without abort it runs on to a cycle with a lead sample and stops before
    driving it, so that the next receive starts there while this one still frames."""
    length = 8 * code_len
    failures = []
    counts = {"early": 0, "late": 0, "late_lane2": 0, "early_lanes": set(), "late_lanes": set()}
    detect_cycle = int(rng.integers(2, 8))
    delta = int(rng.integers(60, 3000))
    tag0 = int(rng.integers(0, 1 << TB_BITS))

    def tag(cycle: int) -> int:
        return (tag0 + TAG_STEP * cycle) % (1 << TB_BITS)

    peak_time = (tag(detect_cycle + 1) + UNIT * (delta + peak) + int(rng.integers(0, UNIT))) % (1 << TB_BITS)
    offset = (delta - ALIGN_LEAD) % length if peak else (delta - ALIGN_LEAD - 1) % length + 1
    first_start = LANES * (detect_cycle + 1 + ALIGN_CYCLES) + offset

    reference = FrameReference(length, peak, first_start)
    delay = DelayReference(peak_zero=peak == 0)
    tap_state = {}
    symbol_seen = -1
    last_offset = None
    cycles = (first_start + symbols * length) // LANES
    load_at = detect_cycle + 20

    if not continuing:
        await FallingEdge(dut.clk)
    dut.frame_code_len.value = code_len
    dut.frame_peak_tap.value = peak
    dut.frame_cmd_abort.value = 0
    dut.frame_detect_valid.value = 0
    dut.frame_load.value = 0
    for cycle in range(cycles + 4 * length):
        if cycle >= cycles and (abort or reference.find_lead() is not None):
            break
        dut.frame_cmd_start.value = int(cycle == 0)
        dut.frame_tag.value = tag(cycle)
        dut.frame_detect_valid.value = int(cycle == detect_cycle)
        dut.frame_peak_time.value = peak_time
        load = None
        if cycle == load_at:
            sign = 1 if (LANES * cycle // (10 * length)) % 2 else -1
            step = sign * int(rng.integers(1 << 29, 1 << 30))
            load = (int(rng.integers(-RATE_LIMIT, RATE_LIMIT + 1)), step)
            load_at += int(rng.integers(length // 6, length // 2))
        dut.frame_load.value = int(load is not None)
        dut.frame_load_rate.value = load[0] if load else 0
        dut.frame_load_step.value = load[1] if load else 0

        lead_lane = reference.find_lead()
        expected = delay.cycle(lead_lane, load)
        slip = expected["slip"]
        lanes = reference.cycle(cycle, lead_lane, slip)
        await ReadOnly()

        def where(name: str, lane_name: str):
            return int(getattr(dut, lane_name).value) if int(getattr(dut, name).value) else None

        got_start = where("frame_start", "frame_lane")
        got_lead = where("frame_lead", "frame_lead_lane")
        got_drop = where("frame_drop", "frame_drop_lane")
        got_skip = got_lead if int(dut.frame_skip.value) else None
        want_start = next((k for k, lane in enumerate(lanes) if lane["start"]), None)
        want_drop = next((k for k, lane in enumerate(lanes) if lane["drop"]), None)
        want_skip = next((k for k, lane in enumerate(lanes) if lane["skip"]), None)
        got_slip = dut.frame_slip.value.to_signed()
        for name, got, want in (("start", got_start, want_start), ("lead", got_lead, lead_lane),
                                ("slip", got_slip, slip), ("drop", got_drop, want_drop),
                                ("skip", got_skip, want_skip)):
            if got != want:
                failures.append(f"cycle {cycle}: {name} {got}, expected {want}")

        word = int(dut.frame_lane_mu.value)
        mu = [wrap(word >> (16 * k), 16) for k in range(LANES)]
        if mu != expected["mu"]:
            failures.append(f"cycle {cycle}: mu {mu}, expected {expected['mu']}")
        failures += [f"cycle {cycle}: {text}" for text in theta_failures(expected["theta"], lead_lane, slip)]
        if lead_lane is not None:
            if dut.frame_record_mu.value.to_signed() != expected["record_mu"]:
                failures.append(f"cycle {cycle}: record mu {dut.frame_record_mu.value.to_signed()}, "
                                f"expected {expected['record_mu']}")
            if slip > 0:
                counts["early"] += 1
                counts["early_lanes"].add(lead_lane)
            if slip < 0:
                counts["late"] += 1
                counts["late_lanes"].add(lead_lane)
                counts["late_lane2"] += lead_lane == LANES - 1

        # the record of a symbol sits on its update sample and names the start of its own symbol
        update = reference.update_in(cycle)
        got_update = bool(int(dut.frame_update.value))
        if got_update != (update is not None):
            failures.append(f"cycle {cycle}: update {got_update}, expected {update is not None}")
        elif update is not None:
            _, symbol, _ = update
            start = reference.starts.get(symbol)
            if start is None or start > LANES * cycle + update[0]:
                failures.append(f"cycle {cycle}: symbol {symbol} has no start at or before its update sample")
            else:
                own_cycle = start // LANES == cycle
                got_sym = int(dut.frame_update_sym.value)
                got_new = bool(int(dut.frame_update_new.value))
                if got_sym != symbol % (1 << 16) or got_new != own_cycle:
                    failures.append(f"cycle {cycle}: record symbol {got_sym} new {got_new}, "
                                    f"expected {symbol} new {own_cycle}")

        # every used lane's label and delay give one smooth sampling time for lag 0 of symbol 0
        flags = [(got_start == k, got_drop != k, got_skip == k) for k in range(LANES)]
        taps = acq_taps(length, flags, tap_state)
        for k, lane in enumerate(lanes):
            if taps[k] is None:
                continue
            if got_start == k:
                symbol_seen += 1
            if taps[k] != lane["label"] % length:
                failures.append(f"cycle {cycle} lane {k}: tap {taps[k]}, reference lag {lane['label'] % length}")
            if got_drop == k:
                continue
            lag = symbol_seen * length + taps[k]
            sampled = LANES * cycle + k + mu[k] / (1 << FRACTION_BITS) - lag
            if last_offset is not None and abs(sampled - last_offset) >= 0.5:
                failures.append(f"cycle {cycle} lane {k}: lag {lag} sampled {sampled - last_offset:+.3f} "
                                "samples off the lag before it")
            last_offset = sampled
        await FallingEdge(dut.clk)
        if len(failures) > 5:
            break
    dut.frame_cmd_start.value = 0
    dut.frame_load.value = 0
    if abort:
        dut.frame_cmd_abort.value = 1
        await FallingEdge(dut.clk)
        dut.frame_cmd_abort.value = 0
    return failures, counts


async def frame_reset(dut):
    for name in ("frame_cmd_start", "frame_cmd_abort", "frame_detect_valid", "frame_load", "frame_code_len",
                 "frame_peak_tap", "frame_peak_time", "frame_tag", "frame_load_rate", "frame_load_step",
                 "delay_restart", "delay_clear", "delay_advance", "delay_peak_zero", "delay_lead",
                 "delay_lead_lane", "delay_load", "delay_load_rate", "delay_load_step"):
        getattr(dut, name).value = 0
    await reset(dut)


async def frame_slips(dut, code_len: int, peaks: list[int], offset: int):
    await frame_reset(dut)
    rng = np.random.default_rng(seed() + offset)
    failures = []
    totals = {"early": 0, "late": 0, "late_lane2": 0}
    # every second run is started, without an abort, in a cycle where the one before has a lead sample
    for index, peak in enumerate(peaks):
        found, counts = await frame_run(dut, code_len, peak, rng, 130, abort=index % 2 == 1,
                                        continuing=index % 2 == 1)
        failures += [f"p = {peak}: {text}" for text in found[:5]]
        if counts["early"] < 3 or counts["late"] < 3:
            failures.append(f"p = {peak}: stimulus too weak, {counts}")
        for name in totals:
            totals[name] += counts[name]
    assert not failures, "; ".join(failures[:8])
    return totals


@cocotb.test()
async def frame_slips_l8(dut):
    """Forced early and late slips at p = 0, 1, N/2, N - 2 and N - 1 with L = 8, including late slips at lane 2."""
    totals = await frame_slips(dut, 8, [0, 1, 32, 62, 63], 6)
    assert totals["late_lane2"] > 0, f"no late slip decided at lane 2: {totals}"


@cocotb.test()
async def frame_slips_l31(dut):
    """The same at L = 31, whose symbol of 248 samples moves the lead lane by one every symbol."""
    totals = await frame_slips(dut, 31, [0, 1, 124, 246, 247], 7)
    assert totals["late_lane2"] > 0, f"no late slip decided at lane 2: {totals}"
