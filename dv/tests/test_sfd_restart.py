from __future__ import annotations

from dataclasses import dataclass

import cocotb
import numpy as np
import pytest

from itc_env import run
from model.receive import RX_INFO, config_errors
from model.regs import status
from model.sfd import DECISION_DELAY, REFUSAL_DELAY, RUN_MIN, RUN_STOP, Decider, negated_threshold
from test_rx import (
    ANTENNAS,
    BOOT_TIME,
    CODE_8,
    INVARIANT_UNITS,
    PATTERN,
    arrival_error,
    boost,
    boot,
    check_receive,
    configure,
    each,
    make_frame,
    model_receive,
    player_start,
    read_timestamp,
    receive_frame,
    report,
    rx_config,
    single_link,
)
from test_rx_short_preamble import seeded_prompt
from test_rx_track import LEAD_SYMBOLS, position_link, track_config

MINUS_ONLY = (-1,) * 8
NEGATED = (-1, 1, -1, -1, 1, 1, -1, 1)
ZERO_INSIDE = (-1, 1, -1, 0, 1, 1, -1, 1)
ZERO_TAIL = (1, 1, 0, 0)
MINUS_ZERO_TAIL = (1, -1, 0, 0)
POSITIONS = [(1, 20), (2, 5), (0, 40), (1, 50)]
SFD_TIMEOUT = 1200
TAIL_CYCLES = 1200

# the prompt window of the seeded symbol must start on a pattern symbol, not between two
ALIGN_TOLERANCE = 0.05


@dataclass(frozen=True)
class Restart:
    pattern: tuple
    match_min: int
    preamble: int
    seed_symbol: int
    snr_db: float | None = None
    noise_seed: int = 0
    acc_symbols: int = 16


# preamble lengths that put the seed of W = 2 on the named pattern symbol in all four instances
RESTARTS = {
    "minus_only": Restart(MINUS_ONLY, 8, 15, 0),
    "zero_symbol": Restart(ZERO_INSIDE, 7, 12, 3, snr_db=12.0, noise_seed=1),
    "later_minus_symbol": Restart(NEGATED, 8, 12, 3),
    "zero_tail": Restart(ZERO_TAIL, 4, 13, 2, snr_db=12.0, noise_seed=2),
    "minus_zero_tail": Restart(MINUS_ZERO_TAIL, 4, 13, 2, snr_db=12.0, noise_seed=2),
}

# seeds 16 and 17 symbols ahead of the pattern, two instances each
RUN_BOUNDARY = Restart(PATTERN, 8, 31, -16, acc_symbols=8)

# a gain step two symbols after the seed leaves a run of exactly 15 ahead of the pattern
GAIN_PREAMBLE = 27
GAIN_STEP_AFTER_SEED = 2
GAIN_BOOST = 1.6
PROMPT = 4000


def restart_config(restart: Restart):
    """L = 8 with the acquisition settings of its code length (W = 2, V = 1)."""
    return track_config(code=CODE_8, peak_tap=20, preamble=restart.preamble, pattern=restart.pattern,
                        match_min=restart.match_min, acc_symbols=restart.acc_symbols, warmup=2, dwell=1,
                        noise_mult=0x40, peak_frac=0x60, noise_log2=6, sb_window=8, sfd_timeout=SFD_TIMEOUT)


def restart_frame(restart: Restart, player_time: int):
    cfg = restart_config(restart)
    options = {} if restart.snr_db is None else {"snr_db": restart.snr_db, "seed": restart.noise_seed}
    link = position_link(cfg, POSITIONS, **options)
    return make_frame(cfg, link, player_time, lead_symbols=LEAD_SYMBOLS, tail_cycles=TAIL_CYCLES)


def pattern_position(frame, index: int, sym: int) -> float:
    """Position, in pattern symbols with the marker at M, of the arrival that starts the prompt window of sym."""
    cfg = frame.cfg
    record = next(record for record in frame.outcomes[index].units["framing"].records if record.sym == sym)
    prompt_time = record.start_time + 64 * cfg.peak_tap
    ahead = (frame.arrival(index) - prompt_time) % (1 << 40)
    return len(cfg.pattern) - ahead / (64 * cfg.period)


def seed_position(frame, index: int) -> tuple[int, int]:
    """(pattern symbol of the seeded restart, framing symbol of the true marker)."""
    sym = seeded_prompt(frame.outcomes[index])
    position = pattern_position(frame, index, sym)
    symbol = round(position)
    assert abs(position - symbol) < ALIGN_TOLERANCE, f"antenna {index}: seeded prompt at pattern symbol {position:.3f}"
    return symbol, sym + len(frame.cfg.pattern) - symbol


def decisions_from_seed(outcome) -> list[int]:
    sfd = outcome.units["sfd"]
    decisions = sfd.decisions + sfd.after_match
    sym = seeded_prompt(outcome)
    first = next(number for number, decision in enumerate(decisions) if decision.sym == sym)
    return [decision.value for decision in decisions[first:]]


def best_negated_window(outcome, pattern) -> int:
    """Highest negated count over the windows that start at the seeded restart or later."""
    values = decisions_from_seed(outcome)
    length = len(pattern)
    counts = [sum(1 for m in range(length) if values[start + m] == -pattern[m])
              for start in range(len(values) - length + 1)]
    return max(counts)


def timeout_end(outcome) -> bool:
    sfd = outcome.units["sfd"]
    return (outcome.events == ["SFD_TIMEOUT", "OP_END"] and sfd.match_cycle is None and sfd.refused_cycle is None
            and outcome.end == outcome.detect_cycle + SFD_TIMEOUT and not outcome.committed)


def refused_end(outcome) -> bool:
    sfd = outcome.units["sfd"]
    return (outcome.events == ["CIR_SHORT", "OP_END"] and sfd.match_cycle is None and sfd.refused_cycle is not None
            and outcome.end == sfd.refused_cycle + REFUSAL_DELAY and not outcome.committed)


def best_straddling_window(outcome, pattern) -> int:
    """Highest agreement with the pattern over the windows that hold decisions from before the seeded restart
    and from it on."""
    sfd = outcome.units["sfd"]
    values = [decision.value for decision in sfd.decisions + sfd.after_match]
    seed = next(number for number, decision in enumerate(sfd.decisions + sfd.after_match)
                if decision.sym == seeded_prompt(outcome))
    length = len(pattern)
    counts = [sum(1 for m in range(length) if values[start + m] == pattern[m])
              for start in range(max(seed - length + 1, 0), seed)]
    return max(counts, default=0)


def run_start(outcome, last_sym: int) -> int:
    """Symbol of the decision that opens the last run up to last_sym: the seeded prompt, or the first decision
    after a held cycle."""
    acq = outcome.units["acq"]
    sfd = outcome.units["sfd"]
    decisions = sfd.decisions + sfd.after_match
    held = acq.offset + np.flatnonzero(acq.valid & acq.framed & acq.hold) + DECISION_DELAY
    start = seeded_prompt(outcome)
    for previous, decision in zip(decisions, decisions[1:]):
        if decision.sym > last_sym:
            break
        if decision.sym > start and np.any((held >= previous.cycle) & (held < decision.cycle)):
            start = decision.sym
    return start


def run_length(frame, index: int) -> int:
    """Decisions between the one that opens the last run and the first pattern symbol."""
    _, marker = seed_position(frame, index)
    first_pattern = marker - len(frame.cfg.pattern)
    return first_pattern - run_start(frame.outcomes[index], first_pattern) - 1


def check_boundary(frame, runs) -> list[str]:
    """A run of RUN_MIN - 1 decisions ends as CIR short on the window of the true pattern, one of RUN_MIN
    commits the true marker within the invariant."""
    failures = []
    seen = []
    for index, outcome in enumerate(frame.outcomes):
        _, marker = seed_position(frame, index)
        run = run_length(frame, index)
        seen.append(run)
        sfd = outcome.units["sfd"]
        if run == RUN_MIN - 1:
            if not refused_end(outcome) or sfd.refused_sym != marker - 1:
                failures.append(f"antenna {index}: run {run}, {outcome.events}, refused on {sfd.refused_sym}, "
                                f"pattern ends on {marker - 1}")
        elif run >= RUN_MIN:
            error = arrival_error(frame, outcome.timestamp, index) if outcome.committed else None
            if sfd.marker_sym != marker or error is None or abs(error) > INVARIANT_UNITS:
                failures.append(f"antenna {index}: run {run}, {outcome.events}, marker {sfd.marker_sym} of true "
                                f"{marker}, timestamp error {error}")
        else:
            failures.append(f"antenna {index}: run {run}")
    if not set(runs) <= set(seen):
        failures.append(f"runs {seen}, the case needs {runs}")
    return failures


def check_model(name: str, frame) -> list[str]:
    """The stimulus does what its case names, and the model ends each instance as the specification allows."""
    restart = RESTARTS[name]
    pattern = restart.pattern
    threshold = negated_threshold(pattern, restart.match_min)
    failures = []
    for index, outcome in enumerate(frame.outcomes):
        symbol, marker = seed_position(frame, index)
        if symbol != restart.seed_symbol:
            failures.append(f"antenna {index}: seeded on pattern symbol {symbol}, not {restart.seed_symbol}")
            continue
        sfd = outcome.units["sfd"]
        if name == "minus_only":
            # the inverted pattern is decided as preamble, which T_neg = M + 1 never counts
            decided = decisions_from_seed(outcome)[:len(pattern)]
            if threshold != len(pattern) + 1 or decided != [1] * len(pattern) or not timeout_end(outcome):
                failures.append(f"antenna {index}: T_neg {threshold}, pattern decided {decided}, {outcome.events}")
        elif name == "later_minus_symbol":
            best = best_negated_window(outcome, pattern)
            if pattern[symbol] != -1 or best >= threshold or not timeout_end(outcome):
                failures.append(f"antenna {index}: seeded on a {pattern[symbol]:+d} symbol, best negated window "
                                f"{best} of T_neg {threshold}, {outcome.events}")
        else:
            # a reference started from noise ends the search by the timeout or by a refusal, never by a match
            zeros = pattern[symbol:] if name.endswith("zero_tail") else pattern[symbol:symbol + 1]
            if any(zeros) or not (timeout_end(outcome) or refused_end(outcome)):
                failures.append(f"antenna {index}: seeded on a {pattern[symbol]:+d} symbol, {outcome.events}, "
                                f"marker {sfd.marker_sym} of true {marker}")
    if name == "zero_symbol":
        # the window that straddles the seed of instance 0 reaches match_min but does not count
        best = best_straddling_window(frame.outcomes[0], pattern)
        if best < restart.match_min:
            failures.append(f"antenna 0: best window across the seed agrees in {best} of {restart.match_min}")
    return failures


def timestamp_failures(frame, timestamps) -> list[str]:
    """Committed timestamps (None where no group committed) further than the invariant from the arrival."""
    failures = []
    for index, timestamp in enumerate(timestamps):
        if timestamp is None:
            continue
        error = arrival_error(frame, timestamp, index)
        if abs(error) > INVARIANT_UNITS:
            symbols = error / (64 * frame.cfg.period)
            failures.append(f"antenna {index}: timestamp {error:+.1f} units ({symbols:+.2f} symbols) from the arrival")
    return failures


def gain_config():
    return rx_config(preamble=GAIN_PREAMBLE, acc_symbols=8, lock_symbols=6, agc_enable=True, gain_init=1,
                     window_log2=6, power_high=600, power_low=0)


def gain_step_frames(player_time: int):
    """The frame with a gain step soon after the seed, and the same frame without it."""
    cfg = gain_config()
    plain = make_frame(cfg, single_link(), player_time)
    model_receive(plain)
    outcome = plain.outcomes[0]
    records = outcome.units["framing"].records
    step_sym = seeded_prompt(outcome) + GAIN_STEP_AFTER_SEED
    row = next(record.r for record in records if record.sym == step_sym) + plain.start
    frame = make_frame(cfg, single_link(), player_time)
    boost(frame, row, GAIN_BOOST)
    model_receive(frame)
    return frame, plain


def check_gain_step(frame, plain) -> list[str]:
    """Without the step every instance commits the true marker. With it the accumulation restarts and ends in
    the preamble, and the run after the step is one decision short, so the frame is refused as CIR short."""
    failures = check_boundary(plain, [])
    for index, outcome in enumerate(frame.outcomes):
        _, marker = seed_position(frame, index)
        accumulation = outcome.units["accumulation"]
        if len(accumulation.restarts) != 1 or accumulation.done_cycle is None:
            failures.append(f"antenna {index}: restarts {accumulation.restarts}, done {accumulation.done_cycle}")
        elif (accumulation.final_sym - (marker - len(frame.cfg.pattern))) & 0xFFFF < 1 << 15:
            failures.append(f"antenna {index}: accumulation ends on {accumulation.final_sym}, pattern at "
                            f"{marker - len(frame.cfg.pattern)}")
    failures += check_boundary(frame, [RUN_MIN - 1])
    return failures


# model

@pytest.mark.parametrize("name", list(RESTARTS))
def test_restart_model(name):
    frame = restart_frame(RESTARTS[name], BOOT_TIME)
    model_receive(frame)
    failures = check_model(name, frame)
    assert not failures, "; ".join(failures)


def test_zero_symbol_outcomes_model():
    """The noise of the zero-symbol case gives instance 0 a window across the seeded restart that agrees with
    the pattern in match_min symbols. Windows never reach back before the seed, so every instance ends on the
    SFD timeout."""
    restart = RESTARTS["zero_symbol"]
    frame = restart_frame(restart, BOOT_TIME)
    model_receive(frame)
    assert best_straddling_window(frame.outcomes[0], restart.pattern) >= restart.match_min
    assert all(timeout_end(outcome) for outcome in frame.outcomes), [o.events for o in frame.outcomes]


def test_run_boundary_model():
    frame = restart_frame(RUN_BOUNDARY, BOOT_TIME)
    model_receive(frame)
    failures = check_boundary(frame, [RUN_MIN - 1, RUN_MIN])
    assert not failures, "; ".join(failures)


def test_gain_step_run_model():
    frame, plain = gain_step_frames(BOOT_TIME)
    failures = check_gain_step(frame, plain)
    assert not failures, "; ".join(failures)


def decide_run(run: int, others=(), pattern=PATTERN):
    """Seeded restart on a preamble prompt, a run of `run` prompts with a 0 prompt at each position of
    `others` (numbered from 1), then the pattern."""
    decider = Decider(restart_config(RUN_BOUNDARY))
    prompts = [0 if number in others else PROMPT for number in range(run + 1)]
    prompts += [PROMPT * symbol for symbol in pattern]
    for number, prompt in enumerate(prompts):
        decider.prompt(prompt, 0, False, number, 10 * number, number == 0)
    return decider


@pytest.mark.parametrize("run,others,found", [
    (RUN_MIN - 1, (), False),
    (RUN_MIN, (), True),
    (RUN_MIN, (3,), True),
    (2 * RUN_MIN - 1, (3, 20), False),
    (2 * RUN_MIN, (3, 20), True),
    (2 * RUN_MIN, (3, 10), True),
    (2 * RUN_MIN, (5, 10), False),
])
def test_run_tolerance_model(run, others, found):
    """The run holds at least 16 decisions, at most one of decisions 5 to 16 and at most one in every 16 of all of
    them other than +1."""
    decider = decide_run(run, others)
    last = run + len(PATTERN)
    if found:
        assert decider.match_sym == last and decider.refused_sym is None
    else:
        assert decider.match_sym is None and decider.refused_sym == last and decider.refusal == "run"


@pytest.mark.parametrize("run,found", [(RUN_STOP - 1, True), (RUN_STOP, False)])
def test_run_stop_model(run, found):
    """R stops at 2^16 - 1, and a run that has stopped is not qualified."""
    decider = decide_run(run)
    assert (decider.match_sym is not None) == found, (decider.match_sym, decider.refusal)


def test_zero_tail_timestamp_model():
    """A receive seeded on a 0 pattern symbol with only 0 symbols after it commits no timestamp outside the
    invariant."""
    frame = restart_frame(RESTARTS["zero_tail"], BOOT_TIME)
    model_receive(frame)
    failures = timestamp_failures(frame, [outcome.timestamp for outcome in frame.outcomes])
    assert not failures, "; ".join(failures)


# through itc_top

async def restart_run(dut, name: str):
    tb = await boot(dut)
    restart = RESTARTS[name]
    await each(tb.antennas, configure, restart_config(restart))
    frame = restart_frame(restart, player_start(tb))
    model_receive(frame)
    failures = check_model(name, frame)
    assert not failures, "; ".join(failures)
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(len(frame.outcomes)), end_edges=True))


@cocotb.test()
async def minus_only_restart_on_first_symbol(dut):
    """Pattern of eight -1 symbols, seeded on pattern symbol 0: the inverted pattern is decided +1 like the
    preamble, T_neg = 9 is never reached, and the SFD timeout ends the receive with no group."""
    await restart_run(dut, "minus_only")


@cocotb.test()
async def restart_on_zero_symbol(dut):
    """Seeded on a 0 pattern symbol at 12 dB: the reference starts from noise, and each instance ends as the model
    does, by the SFD timeout or as CIR short, with no group. A window of instance 0 that straddles the seed
    agrees with the pattern in match_min symbols and is not taken."""
    await restart_run(dut, "zero_symbol")


@cocotb.test()
async def restart_on_later_minus_symbol(dut):
    """Seeded on pattern symbol 3 (-1) of a pattern with T_neg = M: the windows from the seed stay below T_neg
    and the SFD timeout ends the receive with no group."""
    await restart_run(dut, "later_minus_symbol")


@cocotb.test()
async def restart_on_zero_tail(dut):
    """Pattern +1 +1 0 0 with SFD_MATCH 4: the preamble window +1 +1 +1 0 agrees in 3 symbols and is one step off
    in the fourth, so every instance refuses the receive with CFG_ERR and commits no group."""
    tb = await boot(dut)
    restart = RESTARTS["zero_tail"]
    cfg = restart_config(restart)
    assert config_errors(cfg), "the model accepts the pattern"
    await each(tb.antennas, configure, cfg)
    frame = restart_frame(restart, player_start(tb))
    model_receive(frame)
    await receive_frame(tb, frame, configure_first=False)
    failures = []
    for index in range(ANTENNAS):
        value = await tb[index].read("STATUS")
        if value != status("CFG_ERR"):
            failures.append(f"antenna {index}: STATUS 0x{value:08x}, expected CFG_ERR alone")
        if await tb[index].read_address(RX_INFO) & (1 << 16):
            failures.append(f"antenna {index}: a group committed")
    report(failures)


@cocotb.test()
async def restart_on_minus_zero_tail(dut):
    """Pattern +1 -1 0 0, which the checks accept, at 12 dB and seeded on pattern symbol 2: the reference starts
    from noise, and each instance ends as the model does, by the SFD timeout or as CIR short, with no group."""
    await restart_run(dut, "minus_zero_tail")


@cocotb.test()
async def zero_tail_timestamp(dut):
    """The zero-tail stimulus through itc_top: every group that commits holds a timestamp within 3 units of the
    arrival."""
    tb = await boot(dut)
    restart = RESTARTS["zero_tail"]
    await each(tb.antennas, configure, restart_config(restart))
    frame = restart_frame(restart, player_start(tb))
    model_receive(frame)
    await receive_frame(tb, frame, configure_first=False)
    timestamps = []
    for index in range(ANTENNAS):
        info = await tb[index].read_address(RX_INFO)
        committed = info & (1 << 16) and (info & 0xFFFF) == 1
        timestamps.append(await read_timestamp(tb[index]) if committed else None)
    report(timestamp_failures(frame, timestamps))


@cocotb.test()
async def run_boundary(dut):
    """Seeds 16 and 17 symbols ahead of the pattern leave runs of 15 and 16 decisions. A run of 15 ends as
    CIR short in the cycle of the model, 8 cycles after the decision of the true pattern, and a run of 16
    commits the true marker within 3 units."""
    tb = await boot(dut)
    await each(tb.antennas, configure, restart_config(RUN_BOUNDARY))
    frame = restart_frame(RUN_BOUNDARY, player_start(tb))
    model_receive(frame)
    failures = check_boundary(frame, [RUN_MIN - 1, RUN_MIN])
    assert not failures, "; ".join(failures)
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(len(frame.outcomes)), end_edges=True))


@cocotb.test()
async def gain_step_restarts_run(dut):
    """A gain step two symbols after the seed restarts the accumulation and the run. The accumulation still
    ends in the preamble, but the 15 decisions after the step are one short, so every instance ends as CIR
    short where the same frame without the step commits."""
    tb = await boot(dut)
    await each(tb.antennas, configure, gain_config())
    frame, plain = gain_step_frames(player_start(tb))
    failures = check_gain_step(frame, plain)
    assert not failures, "; ".join(failures)
    await receive_frame(tb, frame, configure_first=False)
    report(await check_receive(tb, frame, range(len(frame.outcomes)), end_edges=True))


RESTART_TESTS = [
    "minus_only_restart_on_first_symbol",
    "restart_on_zero_symbol",
    "restart_on_later_minus_symbol",
    "restart_on_zero_tail",
    "restart_on_minus_zero_tail",
    "zero_tail_timestamp",
    "run_boundary",
    "gain_step_restarts_run",
]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in RESTART_TESTS],
)
def test_sfd_restart(case):
    run("test_sfd_restart", testcase=case)
