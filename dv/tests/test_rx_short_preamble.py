from __future__ import annotations

import cocotb
import pytest

from itc_env import run
from model.receive import ReceiveChain
from model.sfd import Decider, negated_threshold
from test_rx import (
    BOOT_TIME,
    CODE_127,
    SETTLE_CYCLES,
    boot,
    check_receive,
    configure,
    each,
    make_frame,
    model_receive,
    player_start,
    receive_frame,
    report,
    require,
)
from test_rx_track import LEAD_SYMBOLS, position_link, track_config

NEGATED = (-1, 1, -1, -1, 1, 1, -1, 1)
PLUS_FIRST = (1, 1, -1, -1, 1, 1, -1, 1)
HALVES = (-1, -1, -1, -1, 1, 1, 1, 1)
SHORT_PREAMBLE = 16
LONG_PREAMBLE = 64
TAIL_CYCLES = 3000
SFD_TIMEOUT = 8000
POSITIONS = [(1, 20), (2, 5), (0, 40), (1, 50)]

# a warm-up of 7 symbols seeds the loops on the first pattern symbol of the 16-symbol preamble
WARMUP = 7


def short_config(pattern=NEGATED, match_min: int = 8, preamble: int = SHORT_PREAMBLE, **changes):
    # a carrier gain of 2^-3 has no gear products, which would turn the word on the pattern symbols after the seed
    values = {"sfd_timeout": SFD_TIMEOUT, "carrier_shift": 3, **changes}
    return track_config(code=CODE_127, peak_tap=300, preamble=preamble, pattern=pattern, match_min=match_min,
                        acc_symbols=16, warmup=WARMUP, noise_mult=0x40, peak_frac=0x60, noise_log2=6,
                        sb_window=32, **values)


def short_frame(cfg, player_time: int, positions=POSITIONS):
    return make_frame(cfg, position_link(cfg, positions), player_time, lead_symbols=LEAD_SYMBOLS,
                      tail_cycles=TAIL_CYCLES)


def seeded_prompt(outcome) -> int:
    """Symbol of the first prompt decided in a seeded cycle."""
    acq = outcome.units["acq"]
    decisions = outcome.units["sfd"].decisions + outcome.units["sfd"].after_match
    return next(decision.sym for decision in decisions
                if acq.seeded[decision.cycle - acq.offset - 3])


def negated_end(outcome) -> bool:
    sfd = outcome.units["sfd"]
    return (outcome.events == ["CIR_SHORT", "OP_END"] and sfd.match_cycle is None
            and sfd.refused_cycle is not None and outcome.end == sfd.refused_cycle + 8 and not outcome.committed)


def decide(pattern, match_min: int, prompts, seeded_at: int | None = None):
    cfg = short_config(pattern=pattern, match_min=match_min)
    decider = Decider(cfg)
    for number, prompt in enumerate(prompts):
        decider.prompt(int(prompt.real), int(prompt.imag), False, number, 10 * number, number == seeded_at)
    return decider


# model

def test_gear_products_on_pattern_model():
    """With gear products a seed on the first pattern symbol turns the carrier word, and no marker commits."""
    cfg = short_config(carrier_shift=4)
    frame = short_frame(cfg, BOOT_TIME)
    for index, port in enumerate(frame.ports):
        outcome = ReceiveChain().run(cfg, port, frame.start, settle_cycles=SETTLE_CYCLES)
        assert not outcome.committed, f"antenna {index}: committed a marker"
        assert outcome.units["sfd"].match_cycle is None, f"antenna {index}: pattern matched"
        assert outcome.events in (["CIR_SHORT", "OP_END"], ["SFD_TIMEOUT", "OP_END"]), f"antenna {index}: {outcome.events}"


def test_negated_threshold():
    """T_neg of the pattern and match_min, above every noiseless window of preamble running into the pattern."""
    assert negated_threshold(NEGATED, 8) == 8
    assert negated_threshold(HALVES, 7) == 9
    assert negated_threshold((-1,) * 8, 6) == 9
    assert negated_threshold((-1,) * 7 + (0,), 6) == 8
    assert negated_threshold((0, 1, 0, -1, 1, 0, 0, -1), 6) == 6


def test_negated_needs_a_fresh_window():
    """Prompts turning a quarter turn per symbol before a seeded restart on symbol 8: the windows over the
    earlier decisions reach the negated threshold but are not counted."""
    pattern = (0, 1, 0, -1, 1, 0, 0, -1)
    prompts = [4000 * 1j ** number for number in range(8)] + [4000] * 12
    decider = decide(pattern, 6, prompts, seeded_at=8)
    values = [decision.value for decision in decider.decisions]
    assert values[:9] == [1, 0, -1, 0, 1, 0, -1, 0, 1], values
    window = values[1:9]
    assert sum(1 for m in range(8) if window[m] == -pattern[m]) >= negated_threshold(pattern, 6)
    assert decider.refused_sym is None and decider.match_sym is None


def test_negated_after_restart_on_pattern():
    """A reference seeded on pattern symbol 0 of a pattern that starts with -1 finds the negated pattern."""
    prompts = [4000 * value for value in NEGATED]
    decider = decide(NEGATED, 8, [4000] * 6 + prompts, seeded_at=6)
    assert decider.match_sym is None
    assert decider.refused_sym == 13


def test_halves_pattern_not_negated():
    """A clean preamble running into the pattern of two halves never reaches the negated threshold."""
    prompts = [4000] * 30 + [4000 * value for value in HALVES]
    decider = decide(HALVES, 7, prompts, seeded_at=2)
    assert decider.refused_sym is None
    assert decider.match_sym is not None


def test_short_preamble_model():
    """The top-level stimulus on the model: the seed falls on pattern symbol 0 and the receive ends as CIR short
    8 cycles after the decision that completed the negated pattern."""
    frame = short_frame(short_config(), BOOT_TIME)
    model_receive(frame)
    for index, outcome in enumerate(frame.outcomes):
        assert seeded_prompt(outcome) == outcome.units["sfd"].refused_sym - 7, f"antenna {index}: seed off the pattern"
        assert negated_end(outcome), f"antenna {index}: {outcome.events}"


@pytest.mark.parametrize("delay,expected", [(-1, "SFD_TIMEOUT"), (0, "CIR_SHORT"), (1, "CIR_SHORT")])
def test_timeout_around_negated_result_model(delay, expected):
    """An SFD timeout raised before the cycle of the negated result wins, one raised in that cycle loses, and
    exactly one of the two is set."""
    cfg = short_config()
    frame = short_frame(cfg, BOOT_TIME, POSITIONS[:1])
    outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)
    result = outcome.units["sfd"].refused_cycle + 8
    timeout = result + delay - outcome.detect_cycle
    outcome = ReceiveChain().run(cfg.replace(sfd_timeout=timeout), frame.ports[0], frame.start,
                                 settle_cycles=SETTLE_CYCLES)
    assert outcome.events == [expected, "OP_END"], outcome.events
    assert outcome.end == result + min(delay, 0)


# through itc_top

async def short_run(dut, cfg, condition, message: str, first_events=None):
    tb = await boot(dut)
    await each(tb.antennas, configure, cfg)
    frame = short_frame(cfg, player_start(tb))
    model_receive(frame)
    require(frame, condition, message)
    if first_events is not None:
        assert frame.outcomes[0].events == first_events, f"antenna 0 ends {frame.outcomes[0].events} in the model"
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(len(frame.outcomes)), end_edges=True))


@cocotb.test()
async def short_preamble_negated_pattern(dut):
    """16-symbol preamble at L = 127 and 0 ppm, seeded on the first pattern symbol, which is -1: STATUS holds
    CIR_SHORT and OP_END without SFD_TIMEOUT, no group commits, and the receive ends 8 cycles after the
    decision that completed the negated pattern."""
    await short_run(dut, short_config(), negated_end, "the model does not end on the negated pattern")


def refused_on_pattern(outcome) -> bool:
    """The window of the true pattern reaches match_min with no run ahead of it, so the search refuses it."""
    sfd = outcome.units["sfd"]
    return (outcome.events == ["CIR_SHORT", "OP_END"] and sfd.match_cycle is None and sfd.refusal == "run"
            and seeded_prompt(outcome) == sfd.refused_sym - 7 and outcome.end == sfd.refused_cycle + 8
            and not outcome.committed)


@cocotb.test()
async def short_preamble_plus_first(dut):
    """The same preamble with a pattern that starts with +1: the window of the pattern agrees in all 8 symbols
    but starts at the seed, so no run lies ahead of it. The receive ends as CIR short 8 cycles after the
    decision of the last pattern symbol, with no group."""
    cfg = short_config(pattern=PLUS_FIRST)
    await short_run(dut, cfg, refused_on_pattern, "the model does not refuse the pattern window")


@cocotb.test()
async def halves_pattern_long_preamble(dut):
    """Pattern of four -1 then four +1 with match_min 7 after a 64-symbol preamble: a noiseless frame commits."""
    cfg = short_config(pattern=HALVES, match_min=7, preamble=LONG_PREAMBLE, sfd_timeout=0)
    await short_run(dut, cfg, lambda outcome: outcome.committed, "the model frame does not commit")


def one_bit(outcome) -> bool:
    return outcome.events in (["SFD_TIMEOUT", "OP_END"], ["CIR_SHORT", "OP_END"])


def timeout_config(delay: int):
    """The negated stimulus with the SFD timeout raised `delay` cycles after the negated result of instance 0."""
    cfg = short_config()
    pilot = short_frame(cfg, BOOT_TIME)
    model_receive(pilot)
    outcome = pilot.outcomes[0]
    return cfg.replace(sfd_timeout=outcome.units["sfd"].refused_cycle + 8 + delay - outcome.detect_cycle)


@cocotb.test()
async def short_preamble_timeout_before_result(dut):
    """The SFD timeout in the cycle before the negated result of instance 0: SFD_TIMEOUT alone there."""
    await short_run(dut, timeout_config(-1), one_bit, "both bits in the model", ["SFD_TIMEOUT", "OP_END"])


@cocotb.test()
async def short_preamble_timeout_on_result(dut):
    """The SFD timeout in the cycle of the negated result of instance 0: CIR_SHORT alone there."""
    await short_run(dut, timeout_config(0), one_bit, "both bits in the model", ["CIR_SHORT", "OP_END"])


SHORT_TESTS = [
    "short_preamble_negated_pattern",
    "short_preamble_plus_first",
    "halves_pattern_long_preamble",
    "short_preamble_timeout_before_result",
    "short_preamble_timeout_on_result",
]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in SHORT_TESTS],
)
def test_rx_short_preamble(case):
    run("test_rx_short_preamble", testcase=case)
