from __future__ import annotations

import dataclasses

import cocotb
import numpy as np
import pytest

import test_ranging_target as target
from itc_env import run, time_add
from model.receive import ReceiveChain
from model.sfd import pattern_symbols
from model.timebase import TB_STEP
from test_rx import (
    SETTLE_CYCLES,
    boot,
    check_receive,
    configure,
    make_frame,
    model_receive,
    receive_frame,
    report,
)

# packet numbers in the later-path run of test_ranging_target.py
MISSING = (178, 233, 987)
SFD_TIMEOUT = 6000
BOOT_LEAD_CYCLES = 3000
CONFIG = target.CONFIG.replace(sfd_timeout=SFD_TIMEOUT)


def replay(number: int):
    """Link and player time of one packet, drawn exactly as the later-path run draws them."""
    rng = np.random.default_rng(target.SEED + 1)
    for _ in range(number + 1):
        link = target.packet_link(rng, target.later_path(rng))
        start = int(rng.integers(1 << 40)) & ~63
    return link, start


def packet(number: int, cfg=target.CONFIG, player_time: int | None = None, **changes):
    link, start = replay(number)
    if changes:
        link = dataclasses.replace(link, **changes)
    return make_frame(cfg, link, start if player_time is None else player_time, lead_symbols=target.LEAD_SYMBOLS)


def receive(frame, cfg=target.CONFIG):
    return ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES)


def pattern_misses(outcome, cfg) -> list[tuple[int, int, int, float]]:
    """(symbol, decision, sent, prompt over the median prompt) of the pattern symbols decided wrong.

    The pattern is placed on the decisions at the position with the most agreements.
    """
    pattern = pattern_symbols(cfg.sfd_pos, cfg.sfd_neg, cfg.sfd_len)
    decisions = outcome.units["sfd"].decisions
    best = max(range(len(decisions) - len(pattern) + 1),
               key=lambda first: sum(decisions[first + m].value == pattern[m] for m in range(len(pattern))))
    typical = float(np.median([abs(complex(d.y_i, d.y_q)) for d in decisions[:best + len(pattern)]]))
    misses = []
    for m, sent in enumerate(pattern):
        decision = decisions[best + m]
        if decision.value != sent:
            misses.append((decision.sym, decision.value, sent, abs(complex(decision.y_i, decision.y_q)) / typical))
    return misses


def early_slip_symbols(outcome) -> set[int]:
    framing = outcome.units["framing"]
    starts = framing.starts_list
    return {int(np.searchsorted(starts, sample, side="right")) - 1 for sample, slip in framing.slips if slip == 1}


@pytest.mark.parametrize("number", MISSING)
def test_packet_gives_timestamp(number):
    """Model only: the packet commits a timestamp within half a nanosecond of the first path."""
    frame = packet(number)
    outcome = receive(frame)
    assert outcome.committed, f"no timestamp {outcome.events}, pattern symbols decided wrong " \
                              f"{pattern_misses(outcome, target.CONFIG)}"
    error = target.arrival_error(frame, outcome.timestamp, 0)
    assert abs(error) < 32, f"timestamp {error:+.1f} units from the first path"


@pytest.mark.parametrize("number", MISSING)
def test_pattern_misses_lie_on_early_slips(number):
    """Model only: every pattern symbol decided wrong is a symbol of N - 1 samples, and the packet commits
    with the pattern decided as sent without noise or with another noise draw."""
    outcome = receive(packet(number))
    misses = pattern_misses(outcome, target.CONFIG)
    slipped = early_slip_symbols(outcome)
    print(f"\npacket {number}: pattern symbols decided wrong (symbol, decision, sent, prompt over the median "
          f"prompt) {[(sym, value, sent, round(ratio, 2)) for sym, value, sent, ratio in misses]}, early slips "
          f"in symbols {sorted(slipped)}")
    assert all(sym in slipped for sym, _, _, _ in misses), misses

    frame = packet(number)
    quiet = receive(packet(number, snr_db=None, adc_gain=frame.reception.adc_gain))
    assert quiet.committed and not pattern_misses(quiet, target.CONFIG), quiet.events
    other = receive(packet(number, seed=replay(number)[0].seed + 1))
    assert other.committed, other.events


async def through_rtl(dut, number: int):
    """The packet at its own timebase values on instance 0. A packet without a match ends by the start-of-frame
    timeout, which lies inside the stimulus."""
    _, start = replay(number)
    tb = await boot(dut, start_time=time_add(start, -TB_STEP * BOOT_LEAD_CYCLES))
    frame = packet(number, cfg=CONFIG)
    model_receive(frame)
    await configure(tb[0], CONFIG)
    await receive_frame(tb, frame, antennas=[0], configure_first=False)
    report(await check_receive(tb, frame, [0]))


@cocotb.test()
async def packet_178(dut):
    await through_rtl(dut, 178)


@cocotb.test()
async def packet_233(dut):
    await through_rtl(dut, 233)


@cocotb.test()
async def packet_987(dut):
    await through_rtl(dut, 987)


@pytest.mark.parametrize("number", MISSING)
def test_missing_packet_rtl(number):
    run("test_rx_twopath", testcase=f"packet_{number}")
