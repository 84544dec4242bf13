from __future__ import annotations

import cocotb
import numpy as np
import pytest

from itc_env import run, time_add, time_difference
from model import channel
from model.timebase import TB_STEP
from test_rx import (
    ANTENNAS,
    CODE_8,
    CODE_127,
    IRQ,
    LATENCY_LIMIT_CYCLES,
    boot,
    check_receive,
    configure,
    each,
    level_edges,
    make_frame,
    model_receive,
    player_start,
    receive_frame,
    report,
    require,
    rx_config,
    single_link,
)
from test_rx_track import TRACKING

SNR_DB = 20.0
SEED = 3

# the later path is the stronger one, so acquisition places it at p and the first path lies just under half a
# symbol ahead, at the far end of the widest window
CASES = {
    "latency_l8": dict(cfg=rx_config(code=CODE_8, peak_tap=2, preamble=27, pattern=(1, -1, 1, -1), match_min=4,
                                     sb_window=31, noise_log2=5, noise_mult=0x30, peak_frac=0xC0),
                       later_ns=29.5, delays=(0.0, 23.0, 58.0, 83.0), last_gap=6),
    # at other antenna delays acquisition takes the first path as the peak lag, which gives a short latency
    "latency_l127": dict(cfg=rx_config(code=CODE_127, peak_tap=504, preamble=24, sb_window=507, noise_log2=8,
                                       noise_mult=0x30, peak_frac=0xA0),
                         later_ns=505.5, delays=(0.0, 58.0, 0.0, 58.0), last_gap=10),
    # at +40 ppm the last of the 23 accumulated symbols holds an early slip and owes taps p - 2 and p - 1, and the
    # owed lanes come from the symbol two before the pattern, the latest that commits with the first-path taps
    # wrapped
    "latency_l127_owed": dict(cfg=rx_config(code=CODE_127, peak_tap=504, preamble=36, acc_symbols=23,
                                            sb_window=507, noise_log2=8, noise_mult=0x30, peak_frac=0xA0,
                                            **TRACKING),
                              later_ns=505.5, delays=(58.0, 58.0, 58.0, 58.0), last_gap=None,
                              clock_offset_ppm=40.0, owed_gap=10),
}
LATER_POWER_DB = 2.0


def far_first_path(cfg, last_gap: int | None):
    """The widest window of N/2 - 1 taps in the most words, wrapped through tap 0, a first path found in its
    two oldest taps beyond the wrap, and where given the distance from the last accumulated symbol to the
    marker."""
    window = min(cfg.sb_window, cfg.period // 2 - 1)
    widest = ((7 + window) >> 3) + 1

    def check(outcome) -> bool:
        fpd = outcome.units.get("fpd")
        if not outcome.committed or fpd is None:
            return False
        back = (fpd.peak_tap - fpd.fp_tap) % cfg.period
        gap = outcome.units["sfd"].marker_sym - outcome.units["accumulation"].last_sym
        return (window == cfg.period // 2 - 1 and fpd.searchback_words == widest and fpd.peak_tap == cfg.peak_tap
                and fpd.peak_tap < window and fpd.fp_tap > fpd.peak_tap and window - 2 <= back <= window
                and (last_gap is None or gap == last_gap))
    return check


async def measure(dut, name: str):
    case = CASES[name]
    cfg = case["cfg"]
    tb = await boot(dut)
    await each(tb.antennas, configure, cfg)
    link = single_link(delays=case["delays"], paths=channel.two_path(case["later_ns"], LATER_POWER_DB),
                       snr_db=SNR_DB, seed=SEED, clock_offset_ppm=case.get("clock_offset_ppm", 0.0))
    frame = make_frame(cfg, link, player_start(tb))
    model_receive(frame)
    require(frame, far_first_path(cfg, case["last_gap"]),
            "the searchback does not run the widest window back through tap 0 to a first path at its far end")
    if "owed_gap" in case:
        def owed_late(outcome) -> bool:
            accumulation = outcome.units["accumulation"]
            gap = outcome.units["sfd"].marker_sym - accumulation.final_sym
            owed_last = accumulation.final_sym != accumulation.last_sym
            return accumulation.owed >= 1 and owed_last and gap == case["owed_gap"]

        require(frame, owed_late, f"no owed lane {case['owed_gap']} symbols before the marker")
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS), read_cir_taps=False, end_edges=True)

    worst = 0.0
    for index in range(ANTENNAS):
        times, data = await tb[index].event_recorder.read()
        rises = level_edges(times, data, IRQ, rising=True)
        if not rises:
            failures.append(f"antenna {index}: irq never rose")
            continue

        # the group commits in the cycle before irq is seen
        ready = time_add(rises[0], -TB_STEP)
        pattern_end = int(np.floor(frame.arrival(index)))
        latency = time_difference(ready, pattern_end) / TB_STEP
        modelled = time_difference(frame.time_of(frame.outcomes[index].ready_cycle), pattern_end) / TB_STEP
        fpd = frame.outcomes[index].units["fpd"]
        dut._log.info(f"L = {cfg.code_len} antenna {index}: first path at tap {fpd.fp_tap}, peak at tap "
                      f"{fpd.peak_tap}, timestamp ready {latency:.1f} cycles after the end of the pattern "
                      f"(model {modelled:.1f})")
        worst = max(worst, latency)
        if latency > LATENCY_LIMIT_CYCLES:
            failures.append(f"antenna {index}: timestamp ready {latency:.1f} cycles after the pattern")
    dut._log.info(f"L = {cfg.code_len}: worst timestamp latency {worst:.1f} cycles")
    report(failures)


@cocotb.test()
async def latency_l8(dut):
    """L = 8, p = 2, W = 31: the last accumulated symbol is two before the pattern, the latest that commits with
    the window wrapped, so the first-path result comes after the match and sets the commit."""
    await measure(dut, "latency_l8")


@cocotb.test()
async def latency_l127(dut):
    """L = 127, p = 504, W = 507: the later path sits at p and the first path at tap 1014, just under half a
    symbol earlier, so the end of the pattern is that far ahead of the last prompt."""
    await measure(dut, "latency_l127")


@cocotb.test()
async def latency_l127_owed(dut):
    """The L = 127 case at +40 ppm with the loops on: acc_done follows an owed lane of tap p - 1 taken two symbols
    before the pattern."""
    await measure(dut, "latency_l127_owed")


@pytest.mark.parametrize("case", list(CASES))
def test_ts_latency(case):
    run("test_ts_latency", testcase=case)
