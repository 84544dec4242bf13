from __future__ import annotations

import math

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from model.trk import GEAR_COUNT_STOP, GEAR_PRODUCTS, GEAR_SHIFT, SEED_PRODUCTS, cordic_angle, reciprocal

CLOCK_NS = 3
MARKER_SYM = 100
SEQUENCE_LIMIT = 1 << 15
PAST_LIMIT = 64
TURN_STEP = 256
CARRIER_SHIFT = 4
SYMBOL_CYCLES = 64 / 3
POLL_CYCLES = 50_000
STREAM_LATENCY = 8
RESTART_AFTER = 60
CODE_LEN = 8
PROMPT_AMPLITUDE = 4000
NO_ZERO = (0xFFFF, 0)
WORD_MASK = (1 << 32) - 1


async def reset(dut):
    # rst_n is low before the first edge, so that the bound checker never sees the random initial state
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    dut.run.value = 0
    dut.restart.value = 0
    dut.marker_sym.value = MARKER_SYM
    dut.stop_sym.value = MARKER_SYM + SEQUENCE_LIMIT + PAST_LIMIT
    dut.carrier_shift.value = CARRIER_SHIFT
    dut.turn_step.value = TURN_STEP
    dut.zero_first.value, dut.zero_last.value = NO_ZERO
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


@cocotb.test()
async def sequence_end_holds_past_the_limit(dut):
    """L = 8, K = 0 and a prompt that turns by 1/256 turn per symbol, so that every carrier update moves the
    NCO word. The match comes with symbol 99, and the run goes on to 64 symbols past marker + 2^15, where the
    16-bit distance to the marker reads as negative again. The word and CLOCK_OFFSET must not move after the
    update of the last symbol before the marker."""
    await reset(dut)
    dut.run.value = 1
    limit = int((MARKER_SYM + SEQUENCE_LIMIT + PAST_LIMIT + 8) * SYMBOL_CYCLES) + 1000
    waited = 0
    while not int(dut.done.value):
        assert waited < limit, f"the run did not reach symbol {MARKER_SYM + SEQUENCE_LIMIT + PAST_LIMIT} " \
                               f"in {waited} cycles, last record {int(dut.last_record_sym.value)}"
        await Timer(POLL_CYCLES * CLOCK_NS, unit="ns")
        waited += POLL_CYCLES
    await ClockCycles(dut.clk, 40)
    await RisingEdge(dut.clk)

    before = int(dut.freq_changes_before.value)
    after = int(dut.freq_changes_after.value)
    offset_after = int(dut.offset_changes_after.value)
    past = int(dut.decisions_past_limit.value)
    dut._log.info(f"NCO word changes before the marker {before}, after {after}; CLOCK_OFFSET changes after "
                  f"{offset_after}; decisions past marker + 2^15 {past}; last record "
                  f"{int(dut.last_record_sym.value)}")
    assert before >= MARKER_SYM // 2, f"the carrier loop moved the word only {before} times before the marker"
    assert past >= PAST_LIMIT, f"only {past} decisions past marker + 2^15"
    assert after == 0 and offset_after == 0, \
        f"the loops moved after the sequence end: word {after} times, CLOCK_OFFSET {offset_after} times"


@cocotb.test()
async def restart_without_abort(dut):
    """A start while a receive runs, with the stream from the front end valid in the start cycle. Those samples
    belong to the earlier receive, so trk_acq_stream must stay invalid for exactly STREAM_LATENCY cycles after
    the start, and the bound checker must find no output of the earlier receive."""
    await reset(dut)
    dut.run.value = 1
    await ClockCycles(dut.clk, RESTART_AFTER)
    await RisingEdge(dut.clk)
    dut.restart.value = 1
    await RisingEdge(dut.clk)
    dut.restart.value = 0
    seen = []
    for _ in range(2 * STREAM_LATENCY):
        await RisingEdge(dut.clk)
        seen.append(int(dut.stream_valid.value))
    first_zero = seen.index(0)
    back = seen.index(1, first_zero)
    assert back - first_zero == STREAM_LATENCY, \
        f"trk_acq_stream is invalid for {back - first_zero} cycles after the start, not {STREAM_LATENCY}: {seen}"


def bench_prompt(symbol: int) -> tuple[int, int]:
    """The prompt of the bench's correlator stand-in, which truncates towards 0 as $rtoi does."""
    angle = math.tau * float((symbol * TURN_STEP) & 0xFFFF) / 65536.0
    return int(PROMPT_AMPLITUDE * math.cos(angle)), int(PROMPT_AMPLITUDE * math.sin(angle))


def gain_schedule(carrier_shift: int, first: int, zeros: tuple[int, int], count: int) -> list[int]:
    """Word steps of the carrier loop after its seed, from the pair of symbols first - 1 and first on, with the
    gain steps and gear products of the tracking specification. Decisions are +1 outside zeros."""
    steps = []
    number = SEED_PRODUCTS + 1
    symbol = first
    while len(steps) < count:
        shift = min(carrier_shift, max(GEAR_SHIFT, min(number, GEAR_COUNT_STOP).bit_length() - 1))
        gear = number < GEAR_PRODUCTS and shift < carrier_shift
        weighted_zero = any(zeros[0] <= s <= zeros[1] for s in (symbol - 1, symbol))
        if gear or not weighted_zero:
            y_0, y_1 = bench_prompt(symbol - 1), bench_prompt(symbol)
            angle = cordic_angle(y_1[0] * y_0[0] + y_1[1] * y_0[1], y_1[1] * y_0[0] - y_1[0] * y_0[1])
            steps.append(((angle * reciprocal(CODE_LEN)) >> 7) >> shift)
            number += 1
        symbol += 1
    return steps


async def word_steps(dut, carrier_shift: int, zeros: tuple[int, int]) -> list[int]:
    """Every change of the NCO word up to the marker, as steps after the seed word."""
    await reset(dut)
    dut.carrier_shift.value = carrier_shift
    dut.zero_first.value, dut.zero_last.value = zeros
    dut.stop_sym.value = MARKER_SYM + 4
    dut.run.value = 1
    words = []
    limit = int((MARKER_SYM + 8) * SYMBOL_CYCLES) + 200
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if int(dut.nco_valid.value):
            word = int(dut.nco_word.value)
            if not words or word != words[-1]:
                words.append(word)
        if int(dut.done.value):
            break
    assert int(dut.done.value), f"the run did not reach symbol {MARKER_SYM + 4}"
    return [(b - a + (1 << 31)) % (1 << 32) - (1 << 31) for a, b in zip(words, words[1:])]


async def check_schedule(dut, carrier_shift: int, zeros: tuple[int, int]):
    seen = await word_steps(dut, carrier_shift, zeros)
    assert len(seen) > 2 * GEAR_PRODUCTS, f"only {len(seen)} carrier updates after the seed"
    # the first pair after the seed depends on when the seeded flag rises, so it is searched
    for first in range(SEED_PRODUCTS + 1, 24):
        if gain_schedule(carrier_shift, first, zeros, len(seen)) == seen:
            dut._log.info(f"carrier_shift {carrier_shift}: {len(seen)} steps from the pair ending on symbol "
                          f"{first}, first steps {seen[:14]}, last {seen[-3:]}")
            return
    expected = gain_schedule(carrier_shift, SEED_PRODUCTS + 4, zeros, len(seen))
    raise AssertionError(f"carrier_shift {carrier_shift}: word steps {seen} match no start of the schedule, "
                         f"for instance {expected}")


@cocotb.test()
async def gain_steps_down(dut):
    """carrier_shift 4: products 5 to 15 step the word by an eighth of df and take 0 decisions on symbols 11 and
    12 as +1. Later products step by a sixteenth, and 0 decisions on symbols 40 and 41 skip the three products
    that use them."""
    await check_schedule(dut, 4, (11, 12))
    await check_schedule(dut, 4, (40, 41))


@cocotb.test()
async def gain_steps_to_six(dut):
    """carrier_shift 6: an eighth up to product 15 (gear), then a sixteenth, a thirty-second and from product
    64 on 2^-6, all weighted."""
    await check_schedule(dut, 6, (11, 12))
    await check_schedule(dut, 6, (40, 41))


@cocotb.test()
async def gain_without_gear(dut):
    """carrier_shift 3: no gear product, so 0 decisions right after the seed skip their products."""
    await check_schedule(dut, 3, (11, 12))
