"""cocotb cases of the receive code check against the sidelobe rule and the shift rule of the interface
specification, computed lag by lag."""

from __future__ import annotations

import itertools
import math
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 3
CODE_LEN_MIN = 8
CODE_LEN_MAX = 127
WINDOW_MAX = 1023
RANDOM_CASES = 400
# cycles from the first cycle with a changed field to the first with its result current (control interface,
# Register port)
PASS_CYCLES = 10

# the configuration driven last, None when the next one counts as a change
DRIVEN: dict[str, tuple | None] = {"configuration": None}

# the code sidelobe example: R(0) = 5, R(1) = -3
SIDELOBE_CODE = (1, 0, -1, 1, 0, 0, 1, -1)
# R(0) = 8, R(1) = 0
ZERO_SIDELOBE_CODE = (1, 1, 1, 1, 1, -1, 1, -1)

# the shift rule examples
NEGATED_SHIFT_CODE = (1, 0, 0, 0, -1, 0, 0, 0)
SHIFT_CODE = (1, 0, 0, 0, 1, 0, 0, 0)
THIRD_SHIFT_CODE = (1, 0, 0, 1, 0, 0, 1, 0, 0)
BLOCK_SHIFT_CODE = (1, 0, -1, 1, 0, 0, 1, 0) * 2
# R(0) = 3, R(4) = -2
NEAR_SHIFT_CODE = (1, 0, 0, 0, -1, 0, 1, 0)
# L = 126 negated at lag 63, the last lag of the pass, and the same with chip 5 cleared
LAST_SHIFT_CODE = tuple(chip * sign for sign in (1, -1) for chip in ((1, 1, 0, -1, 0, 1, 1) * 9))
LAST_NEAR_SHIFT_CODE = LAST_SHIFT_CODE[:5] + (0,) + LAST_SHIFT_CODE[6:]


def seed() -> int:
    return int(os.environ.get("CTL_CODE_SEED", "1"))


def fields(code) -> tuple[int, int]:
    pos = sum(1 << k for k, chip in enumerate(code) if chip > 0)
    neg = sum(1 << k for k, chip in enumerate(code) if chip < 0)
    return pos, neg


def correlation(code, lag: int) -> int:
    length = len(code)
    return sum(code[k] * code[(k + lag) % length] for k in range(length))


def sidelobe_accepted(code, fraction: int, window: int) -> bool:
    """No lag up to ceil(W/8), W = min(window, 4L - 1), with 256·|R(k)| + 8·R(0) > b·R(0)."""
    length = len(code)
    clamped = min(window, 4 * length - 1)
    peak = correlation(code, 0)
    for lag in range(1, -(-clamped // 8) + 1):
        side = abs(correlation(code, lag))
        if 256 * side + 8 * peak > fraction * peak:
            return False
    return True


def shift_lag(code) -> int | None:
    """The smallest lag from 1 to floor(L/2) with |R(k)| = R(0), None if there is none."""
    peak = correlation(code, 0)
    for lag in range(1, len(code) // 2 + 1):
        if abs(correlation(code, lag)) == peak:
            return lag
    return None


def accepted(code, fraction: int, window: int) -> bool:
    return sidelobe_accepted(code, fraction, window) and shift_lag(code) is None


def highest_refused(code, window: int) -> int | None:
    """The largest peak fraction that the sidelobe rule refuses, None if it refuses none."""
    refused = [fraction for fraction in range(256) if not sidelobe_accepted(code, fraction, window)]
    return max(refused) if refused else None


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    for name in ("code_len", "code_pos", "code_neg", "peak_frac", "sb_window"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    # the first cycle out of reset starts a pass, like a change
    DRIVEN["configuration"] = None


async def drive(dut, code, fraction: int, window: int) -> None:
    pos, neg = fields(code)
    dut.code_len.value = len(code)
    dut.code_pos.value = pos
    dut.code_neg.value = neg
    dut.peak_frac.value = fraction
    dut.sb_window.value = window


async def pass_result(dut, changed: bool) -> bool:
    """Wait for the result of the pass over the fields driven in this cycle. After a change it is current from
    the PASS_CYCLES-th clock edge on and not before, without one it stays current."""
    for edge in range(1, PASS_CYCLES + 1):
        await RisingEdge(dut.clk)
        await ReadOnly()
        current = bool(dut.code_current.value)
        if not changed:
            assert current, f"result not current {edge} cycles after a cycle without a change"
            break
        if edge < PASS_CYCLES:
            assert not current, f"result current {edge} cycles after a change"
        else:
            assert current, f"result not current {edge} cycles after a change"
    result = bool(dut.code_ok.value)
    await FallingEdge(dut.clk)
    return result


async def judge(dut, code, fraction: int, window: int) -> bool:
    """Drive one configuration and read the result once its pass has ended."""
    key = (tuple(code), fraction, window)
    changed = DRIVEN["configuration"] != key
    DRIVEN["configuration"] = key
    await drive(dut, code, fraction, window)
    return await pass_result(dut, changed)


async def expect(dut, failures: list[str], code, fraction: int, window: int) -> None:
    want = accepted(code, fraction, window)
    seen = await judge(dut, code, fraction, window)
    if seen != want:
        failures.append(f"L {len(code)} code {code} fraction {fraction:#04x} window {window}: "
                        f"{'accepted' if seen else 'refused'}, the rule {'accepts' if want else 'refuses'}")


def report(failures: list[str], count: int) -> None:
    assert not failures, f"{len(failures)} of {count} differ, first: " + "; ".join(failures[:5])


@cocotb.test()
async def sidelobe_example(dut):
    """The example code with a 16-tap window: refused at 0x40, 0x9F and 0xA1, accepted at 0xA2 and 0xA3.
    A window of 1 reaches lag 1 and a window of 0 examines no lag. A code with R(1) = 0 is refused below b = 8 and
    accepted from 8, and the all-ones code, whose sidelobe equals its peak, is refused at every b."""
    await reset(dut)
    cases = [
        (SIDELOBE_CODE, 0x40, 16, False),
        (SIDELOBE_CODE, 0x9F, 16, False),
        (SIDELOBE_CODE, 0xA1, 16, False),
        (SIDELOBE_CODE, 0xA2, 16, True),
        (SIDELOBE_CODE, 0xA3, 16, True),
        (SIDELOBE_CODE, 0xA1, 1, False),
        (SIDELOBE_CODE, 0xA2, 1, True),
        (SIDELOBE_CODE, 0x40, 0, True),
        (SIDELOBE_CODE, 0x00, 0, True),
        (SIDELOBE_CODE, 0x00, 16, False),
        (ZERO_SIDELOBE_CODE, 0x07, 1, False),
        (ZERO_SIDELOBE_CODE, 0x08, 1, True),
        ((1,) * 8, 0xFF, 16, False),
    ]
    for code, fraction, window, want in cases:
        seen = await judge(dut, code, fraction, window)
        assert seen == want, (f"fraction {fraction:#04x} window {window}: "
                              f"{'accepted' if seen else 'refused'}, expected {'accepted' if want else 'refused'}")


def random_code(rng: random.Random, length: int, weight: float) -> tuple[int, ...]:
    code = [rng.choice((1, -1)) if rng.random() < weight else 0 for _ in range(length)]
    if not any(code):
        code[rng.randrange(length)] = 1
    return tuple(code)


@cocotb.test()
async def boundary_fraction(dut):
    """Codes of every length class with the peak fraction at the largest value refused and one above it."""
    await reset(dut)
    rng = random.Random(seed())
    codes = [
        SIDELOBE_CODE,
        (1,) * 8,
        (1, 0, 0, 0, 0, 0, 0, 0),
        (-1, 1, 1, 1, -1, 1, -1, 0),
        (1,) * CODE_LEN_MAX,
        (-1,) + (1,) * (CODE_LEN_MAX - 1),
    ]
    for length in (8, 9, 15, 16, 17, 31, 32, 33, 63, 64, 65, 100, 126, 127):
        for weight in (0.3, 0.7, 1.0):
            codes.append(random_code(rng, length, weight))
    failures = []
    count = 0
    for code in codes:
        for window in (8, 9, 16, 4 * len(code) - 1, WINDOW_MAX):
            limit = highest_refused(code, window)
            for fraction in ({0, 255} if limit is None else {limit, min(limit + 1, 255)}):
                await expect(dut, failures, code, fraction, window)
                count += 1
    report(failures, count)


@cocotb.test()
async def boundary_window(dut):
    """Codes with their largest sidelobe at one lag k, each with the window at 8k - 8 (accepted) and 8k - 7
    (refused) at a fraction that refuses it, and the clamp to 4L - 1 for the lag at L/2. At even L the pair of
    chips L/2 apart is also a shift by L/2, refused at every window, so a third chip keeps R(L/2) = 2 below
    R(0) = 3 there."""
    await reset(dut)
    failures = []
    count = 0
    for length in (8, 9, 16, 33, 127):
        for lag in (1, 2, 3, length // 2):
            code = [0] * length
            code[0] = 1
            code[lag] = 1
            codes = [tuple(code)]
            if 2 * lag == length:
                code[1] = 1
                codes.append(tuple(code))
            for code in codes:
                for window in (8 * lag - 8, 8 * lag - 7, 8 * lag, 4 * length - 1, 4 * length, WINDOW_MAX):
                    for fraction in (0x40, 0x80, 0x87, 0x88):
                        await expect(dut, failures, code, fraction, min(window, WINDOW_MAX))
                        count += 1
    report(failures, count)


def divisor_periods(length: int) -> list[int]:
    return [period for period in range(1, length // 2 + 1) if length % period == 0]


def repeated(block, length: int, negated: bool) -> tuple[int, ...]:
    period = len(block)
    return tuple(block[k % period] * (-1 if negated and (k // period) % 2 else 1) for k in range(length))


def periodic_code(rng: random.Random, length: int, period: int, negated: bool) -> tuple[int, ...]:
    """A code equal to its shift by the period (negated if asked) and to no shift by a smaller lag."""
    for _ in range(1000):
        code = repeated(random_code(rng, period, rng.choice((0.3, 0.6, 1.0))), length, negated)
        if shift_lag(code) == period:
            return code
    raise AssertionError(f"no code of {length} chips with period {period}")


def near_code(rng: random.Random, code, lag: int) -> tuple[int, ...]:
    """The code with one chip changed so that |R(lag)| = R(0) - 1 and no lag meets the shift rule."""
    changes = [(index, chip) for index in range(len(code)) for chip in (-1, 0, 1) if chip != code[index]]
    rng.shuffle(changes)
    for index, chip in changes:
        near = code[:index] + (chip,) + code[index + 1:]
        if any(near) and abs(correlation(near, lag)) == correlation(near, 0) - 1 and shift_lag(near) is None:
            return near
    raise AssertionError(f"no chip of {code} brings |R({lag})| to R(0) - 1")


@cocotb.test()
async def random_configurations(dut):
    """Random codes, and one draw in three a code that repeats with a period dividing L, negated or not, with one
    chip changed in a third of them. The window of most of those draws stops short of the period, where the shift
    rule alone refuses."""
    await reset(dut)
    rng = random.Random(seed() + 1)
    failures = []
    shift_alone = 0
    for _ in range(RANDOM_CASES):
        length = rng.randint(CODE_LEN_MIN, CODE_LEN_MAX)
        fraction = rng.randrange(256)
        window = rng.randrange(WINDOW_MAX + 1)
        if rng.random() >= 1 / 3:
            code = random_code(rng, length, rng.choice((0.2, 0.5, 0.8, 1.0)))
        else:
            period = rng.choice(divisor_periods(length))
            code = periodic_code(rng, length, period, (length // period) % 2 == 0 and rng.random() < 0.5)
            if rng.random() < 1 / 3:
                index = rng.randrange(length)
                chip = rng.choice([value for value in (-1, 0, 1) if value != code[index]])
                code = code[:index] + (chip,) + code[index + 1:]
            if rng.random() < 0.75:
                window = rng.randrange(8 * period - 7)
        if sidelobe_accepted(code, fraction, window) and shift_lag(code) is not None:
            shift_alone += 1
        await expect(dut, failures, code, fraction, window)
    assert shift_alone >= RANDOM_CASES // 20, f"only {shift_alone} draws refused by the shift rule alone"
    report(failures, RANDOM_CASES)


@cocotb.test()
async def pass_end(dut):
    """Results that flip between refused and accepted, each read in the first cycle of its pass in which it is
    current, and held current while the fields stay."""
    await reset(dut)
    cases = [
        (SIDELOBE_CODE, 0xA1, 16),
        (SIDELOBE_CODE, 0xA2, 16),
        ((1,) * CODE_LEN_MAX, 0xFF, WINDOW_MAX),
        ((-1,) + (1,) * (CODE_LEN_MAX - 1), 0xFF, WINDOW_MAX),
        (ZERO_SIDELOBE_CODE, 0x07, 1),
        (ZERO_SIDELOBE_CODE, 0x08, 1),
        (NEGATED_SHIFT_CODE, 0xFF, 0),
        (NEAR_SHIFT_CODE, 0xFF, 0),
        (LAST_SHIFT_CODE, 0xFF, 0),
        (LAST_NEAR_SHIFT_CODE, 0xFF, 0),
        (SHIFT_CODE, 0xFF, 0),
    ]
    for code, fraction, window in cases:
        want = accepted(code, fraction, window)
        seen = await judge(dut, code, fraction, window)
        assert seen == want, f"{code} {fraction:#04x} {window}: {'accepted' if seen else 'refused'}"
        for _ in range(3):
            again = await pass_result(dut, changed=False)
            assert again == want, f"{code} {fraction:#04x} {window}: result changed without a change"


@cocotb.test()
async def restart_mid_pass(dut):
    """A second configuration that differs in one field (L, one chip, b or W) from the first, driven 1 to 9 cycles
    into the pass of the first: the result becomes current only PASS_CYCLES cycles after the second change and is
    that of the second configuration."""
    await reset(dut)
    longer = SIDELOBE_CODE + (0,)
    flipped = (1, 0, -1, 1, 0, 0, 1, 1)
    pairs = [
        ((SIDELOBE_CODE, 0xA1, 16), (SIDELOBE_CODE, 0xA2, 16)),
        ((SIDELOBE_CODE, 0xA2, 16), (SIDELOBE_CODE, 0xA1, 16)),
        ((SIDELOBE_CODE, 0xA1, 16), (SIDELOBE_CODE, 0xA1, 0)),
        ((SIDELOBE_CODE, 0xA1, 0), (SIDELOBE_CODE, 0xA1, 16)),
        ((SIDELOBE_CODE, 0xA1, 16), (flipped, 0xA1, 16)),
        ((flipped, 0xA1, 16), (SIDELOBE_CODE, 0xA1, 16)),
        ((SIDELOBE_CODE, 0xA1, 16), (longer, 0xA1, 16)),
        ((longer, 0xA1, 16), (SIDELOBE_CODE, 0xA1, 16)),
        ((NEGATED_SHIFT_CODE, 0xFF, 0), (NEAR_SHIFT_CODE, 0xFF, 0)),
        ((NEAR_SHIFT_CODE, 0xFF, 0), (NEGATED_SHIFT_CODE, 0xFF, 0)),
        ((SHIFT_CODE, 0xFF, 0), (SHIFT_CODE + (0,), 0xFF, 0)),
        ((SHIFT_CODE + (0,), 0xFF, 0), (SHIFT_CODE, 0xFF, 0)),
        ((LAST_SHIFT_CODE, 0xFF, 0), (LAST_NEAR_SHIFT_CODE, 0xFF, 0)),
        ((LAST_NEAR_SHIFT_CODE, 0xFF, 0), (LAST_SHIFT_CODE, 0xFF, 0)),
    ]
    failures = []
    count = 0
    for first, second in pairs:
        assert accepted(*first) != accepted(*second), f"{first} and {second} do not differ in the rule"
        for delay in range(1, PASS_CYCLES):
            # settle on an unrelated configuration so that the first one is a change
            await judge(dut, (1,) * 8, 0xFF, 8)
            await drive(dut, *first)
            for edge in range(delay):
                await RisingEdge(dut.clk)
                await ReadOnly()
                assert not dut.code_current.value, f"{first}: current {edge + 1} cycles after a change"
            await FallingEdge(dut.clk)
            DRIVEN["configuration"] = None
            seen = await judge(dut, *second)
            count += 1
            if seen != accepted(*second):
                failures.append(f"{second} after {first} restarted at cycle {delay}: "
                                f"{'accepted' if seen else 'refused'}")
    report(failures, count)


@cocotb.test()
async def shift_example(dut):
    """The shift rule examples, refused at the largest fraction with no lag in the window, and with the fractions
    and windows of the receives that they spoil, which the sidelobe rule alone accepts. The accepted example also
    at the largest window, where the sidelobe rule refuses its R(4) = -2 up to b = 0xB2."""
    await reset(dut)
    cases = [
        (NEGATED_SHIFT_CODE, 0xFF, 0, False),
        (NEGATED_SHIFT_CODE, 0x40, 16, False),
        (NEGATED_SHIFT_CODE, 0xFF, 24, False),
        (SHIFT_CODE, 0xFF, 0, False),
        (SHIFT_CODE, 0x40, 16, False),
        (THIRD_SHIFT_CODE, 0xFF, 0, False),
        (THIRD_SHIFT_CODE, 0x40, 16, False),
        (BLOCK_SHIFT_CODE, 0xFF, 0, False),
        (BLOCK_SHIFT_CODE, 0xFF, 8, False),
        (NEAR_SHIFT_CODE, 0xFF, 0, True),
        (NEAR_SHIFT_CODE, 0x40, 16, True),
        (NEAR_SHIFT_CODE, 0xFF, 24, True),
        (NEAR_SHIFT_CODE, 0xB2, 31, False),
        (NEAR_SHIFT_CODE, 0xB3, 31, True),
        (NEAR_SHIFT_CODE, 0xFF, WINDOW_MAX, True),
    ]
    for code, fraction, window, want in cases:
        seen = await judge(dut, code, fraction, window)
        assert seen == want, (f"{code} fraction {fraction:#04x} window {window}: "
                              f"{'accepted' if seen else 'refused'}, expected {'accepted' if want else 'refused'}")


@cocotb.test()
async def shift_boundary(dut):
    """For every L from 8 to 127 and every period k that divides L up to L/2, a code that repeats with period k
    and, where L/k is even, one that repeats negated, each beside the same code with one chip changed so that
    |R(k)| = R(0) - 1. All at the largest fraction, with no lag in the window and with the window at 8k - 8, which
    stops one lag short of k. Then, at the lags k just below L/2, codes whose chips step by k around the cycle and
    stop one chip short of closing it, which gives |R(k)| = R(0) - 1."""
    await reset(dut)
    rng = random.Random(seed() + 2)
    failures = []
    count = 0
    for length in range(CODE_LEN_MIN, CODE_LEN_MAX + 1):
        for period in divisor_periods(length):
            for negated in (False, True) if (length // period) % 2 == 0 else (False,):
                code = periodic_code(rng, length, period, negated)
                near = near_code(rng, code, period)
                for window in sorted({0, 8 * period - 8}):
                    await expect(dut, failures, code, 0xFF, window)
                    await expect(dut, failures, near, 0xFF, window)
                    count += 2

        for lag in sorted({length // 2 - 1, (length - 1) // 2}):
            chips = length // math.gcd(lag, length) - 1
            for negated in (False, True):
                code = [0] * length
                for step in range(chips):
                    code[step * lag % length] = -1 if negated and step % 2 else 1
                code = tuple(code)
                assert abs(correlation(code, lag)) == chips - 1 and shift_lag(code) is None, code
                for window in (0, 8 * lag - 8, 8 * lag - 7):
                    await expect(dut, failures, code, 0xFF, window)
                    count += 1
    report(failures, count)


@cocotb.test()
async def short_codes(dut):
    """Every code of 8 and of 9 chips with a nonzero chip, at the largest fraction with no lag in the window, so
    the shift rule alone decides."""
    await reset(dut)
    failures = []
    count = 0
    for length in (8, 9):
        for code in itertools.product((0, 1, -1), repeat=length):
            if any(code):
                await expect(dut, failures, code, 0xFF, 0)
                count += 1
    report(failures, count)
