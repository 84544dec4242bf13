"""cocotb cases of the receive pattern checks against the pattern rule of the interface specification, computed
window by window."""

from __future__ import annotations

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 3
SFD_LEN_MIN = 4
SFD_LEN_MAX = 16
MATCH_MAX = 31
MASK = (1 << SFD_LEN_MAX) - 1
RANDOM_CASES = 20_000


def seed() -> int:
    return int(os.environ.get("CTL_PATTERN_SEED", "1"))


def fields(pattern) -> tuple[int, int]:
    pos = sum(1 << m for m, symbol in enumerate(pattern) if symbol > 0)
    neg = sum(1 << m for m, symbol in enumerate(pattern) if symbol < 0)
    return pos, neg


def symbols(pos: int, neg: int, length: int) -> list[int]:
    return [((pos >> m) & 1) - ((neg >> m) & 1) for m in range(length)]


def ahead_windows(pattern) -> list[list[int]]:
    """W_0 to W_(M-1), the preamble running into the pattern."""
    length = len(pattern)
    return [[1] * (length - j) + list(pattern[:j]) for j in range(length)]


def after_windows(pattern) -> list[list[int]]:
    """V_1 to V_M, the pattern running into silence."""
    length = len(pattern)
    return [list(pattern[j:]) + [0] * j for j in range(1, length + 1)]


def agreement(window, pattern) -> int:
    return sum(a == b for a, b in zip(window, pattern))


def one_step(window, pattern, positions: int) -> bool:
    """A 0 against +1 or -1 at one of the first positions."""
    return any(abs(a - b) == 1 for a, b in list(zip(window, pattern))[:positions])


def counts(pattern, silence_steps: bool = False) -> tuple[int, int]:
    """The highest count of a window ahead of the pattern and of one after it, each one more with a position one
    step off. A window after the pattern is one step off only on its pattern symbols, m < M - j, unless
    silence_steps also counts its silence (a wrong rule that the boundary cases tell apart)."""
    length = len(pattern)
    ahead = max(agreement(window, pattern) + one_step(window, pattern, length)
                for window in ahead_windows(pattern))
    after = max(agreement(window, pattern) + one_step(window, pattern, length if silence_steps else length - j)
                for j, window in enumerate(after_windows(pattern), start=1))
    return ahead, after


def accepted(length: int, pos: int, neg: int, match_min: int) -> bool:
    return max(counts(symbols(pos, neg, length))) < match_min


def highest_count(pattern) -> int:
    """The largest match_min that the rule refuses."""
    return max(counts(pattern))


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    for name in ("sfd_len", "sfd_pos", "sfd_neg", "sfd_match_min"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


async def judge(dut, length: int, pos: int, neg: int, match_min: int) -> bool:
    """Drive one configuration and read the result one clock edge later."""
    dut.sfd_len.value = length
    dut.sfd_pos.value = pos
    dut.sfd_neg.value = neg
    dut.sfd_match_min.value = match_min
    await RisingEdge(dut.clk)
    await ReadOnly()
    result = bool(dut.pattern_ok.value)
    await FallingEdge(dut.clk)
    return result


async def expect(dut, failures: list[str], length: int, pos: int, neg: int, match_min: int) -> None:
    want = accepted(length, pos, neg, match_min)
    seen = await judge(dut, length, pos, neg, match_min)
    if seen != want:
        failures.append(f"M {length} pos {pos:#06x} neg {neg:#06x} match_min {match_min}: "
                        f"{'accepted' if seen else 'refused'}, the rule {'accepts' if want else 'refuses'}")


def report(failures: list[str], count: int) -> None:
    assert not failures, f"{len(failures)} of {count} differ, first: " + "; ".join(failures[:5])


# examples of the interface specification, and -1 -1 0 0 worked by hand, where V_1 = -1 0 0 0 agrees in 3 and is
# one step off at m = 1: (pattern, match_min, accepted)
EXAMPLES = [
    ((1, 1, 0, 0), 4, False),
    ((-1, -1, 0, 0), 4, False),
    ((-1, -1, 0, 0), 5, True),
    ((-1,) * 8, 8, True),
    ((-1,) * 8, 7, False),
    ((1, 1, 1, 1, -1, -1, -1, -1), 7, False),
    ((1, 1, 1, 1, -1, -1, -1, -1), 8, True),
]


@cocotb.test()
async def specification_examples(dut):
    await reset(dut)
    for pattern, match_min, want in EXAMPLES:
        pos, neg = fields(pattern)
        seen = await judge(dut, len(pattern), pos, neg, match_min)
        assert seen == want, f"{pattern} with match_min {match_min}: {'accepted' if seen else 'refused'}"


@cocotb.test()
async def boundary_every_length(dut):
    """Every length with match_min at the highest count (refused) and one above it (accepted)."""
    await reset(dut)
    rng = random.Random(seed())
    examples = [
        (1, 1, 1, 1, -1, -1, -1, -1),
        (-1, -1, -1, -1, 1, 1, 1, 1),
        (1, 1, 0, 0),
        (1, -1, 0, 1),
        (0, 1, 0, -1, 1, 0, 0, -1),
        (1, -1, 1, 1, -1, -1, 1, -1),
        (1, 0, -1, -1, 1, 1, 0, -1, 1, -1, -1, 0, 1, 1, -1, 1),
        (-1,) * 16,
        (1,) * 16,
        (0,) * 16,
    ]
    for length in range(SFD_LEN_MIN, SFD_LEN_MAX + 1):
        for _ in range(12):
            examples.append(tuple(rng.choice((1, -1, 0)) for _ in range(length)))
    failures = []
    count = 0
    for pattern in examples:
        pos, neg = fields(pattern)
        limit = highest_count(pattern)
        for match_min in (limit, limit + 1):
            if match_min <= MATCH_MAX:
                await expect(dut, failures, len(pattern), pos, neg, match_min)
                count += 1
    report(failures, count)


def step_into_silence(rng: random.Random, length: int) -> tuple[tuple[int, ...], tuple[int, ...]]:
    """Two patterns of one length: one that only the step of a window into silence refuses at the highest count,
    and one whose highest count would be one more if the silence of such a window counted for the step."""
    deciding = silent = None
    for _ in range(100_000):
        pattern = tuple(rng.choice((1, -1, 0)) for _ in range(length))
        ahead, after = counts(pattern)
        plain = max(agreement(window, pattern) for window in after_windows(pattern))
        if deciding is None and after > max(ahead, plain):
            deciding = pattern
        if silent is None and max(counts(pattern, silence_steps=True)) > max(ahead, after):
            silent = pattern
        if deciding is not None and silent is not None:
            return deciding, silent
    raise AssertionError(f"M {length}: no pattern found for the step into silence")


@cocotb.test()
async def boundary_step_into_silence(dut):
    """Every length with a pattern decided by the step of a window into silence, and one whose step would lie
    in silence, each with match_min at the highest count (refused) and one above it (accepted)."""
    await reset(dut)
    rng = random.Random(seed() + 3)
    failures = []
    count = 0
    for length in range(SFD_LEN_MIN, SFD_LEN_MAX + 1):
        for pattern in step_into_silence(rng, length):
            pos, neg = fields(pattern)
            limit = highest_count(pattern)
            for match_min in (limit, limit + 1):
                await expect(dut, failures, length, pos, neg, match_min)
                count += 1
    report(failures, count)


@cocotb.test()
async def unused_and_double_bits(dut):
    """Bits from M on never count, and a symbol with both bits set is 0."""
    await reset(dut)
    rng = random.Random(seed() + 1)
    failures = []
    count = 0
    for _ in range(2_000):
        length = rng.randint(SFD_LEN_MIN, SFD_LEN_MAX)
        pos, neg = rng.getrandbits(SFD_LEN_MAX), rng.getrandbits(SFD_LEN_MAX)
        pattern = symbols(pos, neg, length)
        limit = highest_count(pattern)
        for match_min in (limit, limit + 1):
            await expect(dut, failures, length, pos, neg, min(match_min, MATCH_MAX))
            count += 1
    report(failures, count)


@cocotb.test()
async def random_configurations(dut):
    await reset(dut)
    rng = random.Random(seed() + 2)
    failures = []
    for _ in range(RANDOM_CASES):
        length = rng.randint(SFD_LEN_MIN, SFD_LEN_MAX)
        pattern = [rng.choice((1, -1, 0)) for _ in range(SFD_LEN_MAX)]
        pos, neg = fields(pattern)
        await expect(dut, failures, length, pos & MASK, neg & MASK, rng.randint(0, MATCH_MAX))
    report(failures, RANDOM_CASES)


@cocotb.test()
async def one_stage_and_reset(dut):
    """The result is refused out of reset and follows a new configuration after exactly one clock edge."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    good_pos, good_neg = fields((1, -1, 1, -1))
    dut.sfd_len.value = 4
    dut.sfd_pos.value = good_pos
    dut.sfd_neg.value = good_neg
    dut.sfd_match_min.value = 4
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await ReadOnly()
    assert not dut.pattern_ok.value, "accepted in reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert dut.pattern_ok.value, "(1, -1, 1, -1) with match_min 4 refused one edge after the release"

    await FallingEdge(dut.clk)
    dut.sfd_match_min.value = 3
    await ReadOnly()
    assert dut.pattern_ok.value, "the result changed before a clock edge"
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert not dut.pattern_ok.value, "(1, -1, 1, -1) with match_min 3 accepted one edge after the write"
