from __future__ import annotations

from dataclasses import dataclass

import cocotb
import pytest

from itc_env import run
from model.receive import RX_INFO
from model.sfd import negated_threshold
from test_rx import (
    ANTENNAS,
    BOOT_TIME,
    CODE_8,
    INVARIANT_UNITS,
    arrival_error,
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
)
from test_rx_short_preamble import seeded_prompt
from test_rx_track import LEAD_SYMBOLS, position_link, track_config

MINUS_ONLY = (-1,) * 8
NEGATED = (-1, 1, -1, -1, 1, 1, -1, 1)
ZERO_INSIDE = (-1, 1, -1, 0, 1, 1, -1, 1)
ZERO_TAIL = (1, 1, 0, 0)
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


# preamble lengths that put the seed of W = 2 on the named pattern symbol in all four instances
RESTARTS = {
    "minus_only": Restart(MINUS_ONLY, 8, 15, 0),
    "zero_symbol": Restart(ZERO_INSIDE, 7, 12, 3, snr_db=12.0, noise_seed=1),
    "later_minus_symbol": Restart(NEGATED, 8, 12, 3),
    "zero_tail": Restart(ZERO_TAIL, 4, 13, 2, snr_db=12.0, noise_seed=2),
}

ZERO_TAIL_REASON = ("known issue: a seeded restart on a 0 pattern symbol followed only by 0 symbols starts the "
                    "reference from noise, and a chance match in the noise after the frame commits a timestamp "
                    "whose marker lies whole symbols after the true one")


def restart_config(restart: Restart):
    """L = 8 with the acquisition settings of its code length (W = 2, V = 1)."""
    return track_config(code=CODE_8, peak_tap=20, preamble=restart.preamble, pattern=restart.pattern,
                        match_min=restart.match_min, acc_symbols=16, warmup=2, dwell=1, noise_mult=0x40,
                        peak_frac=0x60, noise_log2=6, sb_window=8, sfd_timeout=SFD_TIMEOUT)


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
    return (outcome.events == ["SFD_TIMEOUT", "OP_END"] and sfd.match_cycle is None and sfd.negated_cycle is None
            and outcome.end == outcome.detect_cycle + SFD_TIMEOUT and not outcome.committed)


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
            zeros = pattern[symbol:] if name == "zero_tail" else pattern[symbol:symbol + 1]
            wrong_marker = outcome.committed and sfd.marker_sym != marker
            allowed = timeout_end(outcome) or outcome.events == ["CIR_SHORT", "OP_END"] or wrong_marker
            if any(zeros) or not allowed or (outcome.committed and not wrong_marker):
                failures.append(f"antenna {index}: seeded on a {pattern[symbol]:+d} symbol, {outcome.events}, "
                                f"marker {sfd.marker_sym} of true {marker}")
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


# model

@pytest.mark.parametrize("name", list(RESTARTS))
def test_restart_model(name):
    frame = restart_frame(RESTARTS[name], BOOT_TIME)
    model_receive(frame)
    failures = check_model(name, frame)
    assert not failures, "; ".join(failures)


def test_zero_symbol_outcomes_model():
    """The noise of the zero-symbol case leaves instance 0 on a match of a straddling window, CIR short before
    the accumulation ends, and the others on the SFD timeout."""
    frame = restart_frame(RESTARTS["zero_symbol"], BOOT_TIME)
    model_receive(frame)
    first = frame.outcomes[0]
    match = first.units["sfd"].match_cycle
    done = first.units["accumulation"].done_cycle
    assert first.events == ["CIR_SHORT", "OP_END"] and match is not None, first.events
    assert done is None or done >= match, f"accumulation done in cycle {done}, match in {match}"
    assert all(timeout_end(outcome) for outcome in frame.outcomes[1:]), [o.events for o in frame.outcomes]


@pytest.mark.xfail(reason=ZERO_TAIL_REASON, strict=True)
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
    does, by the SFD timeout or as CIR short, with no group."""
    await restart_run(dut, "zero_symbol")


@cocotb.test()
async def restart_on_later_minus_symbol(dut):
    """Seeded on pattern symbol 3 (-1) of a pattern with T_neg = M: the windows from the seed stay below T_neg
    and the SFD timeout ends the receive with no group."""
    await restart_run(dut, "later_minus_symbol")


@cocotb.test()
async def restart_on_zero_tail(dut):
    """Pattern +1 +1 0 0 at 12 dB, seeded on pattern symbol 2: the reference starts from noise, and each
    instance ends as the model does, by the SFD timeout, as CIR short or with a group whose marker is wrong."""
    await restart_run(dut, "zero_tail")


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


RESTART_TESTS = [
    "minus_only_restart_on_first_symbol",
    "restart_on_zero_symbol",
    "restart_on_later_minus_symbol",
    "restart_on_zero_tail",
    "zero_tail_timestamp",
]
EXPECTED_FAILURES: dict[str, str] = {"zero_tail_timestamp": ZERO_TAIL_REASON}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in RESTART_TESTS],
)
def test_sfd_restart(case):
    run("test_sfd_restart", testcase=case)
