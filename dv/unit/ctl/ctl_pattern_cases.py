"""cocotb cases of the receive pattern checks against the configuration checks of the model."""

from __future__ import annotations

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from model.sfd import pattern_errors, pattern_symbols, preamble_window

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


def accepted(length: int, pos: int, neg: int, match_min: int) -> bool:
    return not pattern_errors(pattern_symbols(pos, neg, length), match_min)


def highest_count(pattern) -> int:
    """The larger of the 0 symbols and the best agreement of a preamble window, the match_min that is refused last."""
    length = len(pattern)
    agreement = max(sum(1 for m in range(length) if preamble_window(pattern, j)[m] == pattern[m])
                    for j in range(length))
    return max(agreement, sum(1 for symbol in pattern if symbol == 0))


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
                        f"{'accepted' if seen else 'refused'}, the model {'accepts' if want else 'refuses'}")


def report(failures: list[str], count: int) -> None:
    assert not failures, f"{len(failures)} of {count} differ, first: " + "; ".join(failures[:5])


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
        pattern = pattern_symbols(pos, neg, length)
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
