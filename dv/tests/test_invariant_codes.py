import cocotb
import numpy as np
import pytest

from itc_env import run, time_difference
from model.receive import ReceiveChain, msequence, search_receptions
from model.timebase import LANES, TB_STEP
from test_rx import PLAYER_LEAD_CYCLES, SETTLE_CYCLES, arrival_error, boot, configure, each, make_frame, model_receive, report, require
from test_rx_track import (
    GRID_FRACTIONS,
    INVARIANT_UNITS,
    LEAD_SYMBOLS,
    check_physics,
    position_link,
    position_of,
    run_frame,
    track_config,
    wrap_player_time,
    wraps_inside_accumulation,
)

CODES = {
    8: (1, 0, 0, 1, -1, 0, 0, 1),
    16: msequence(4) + (0,),
    64: tuple(int(chip) for chip in np.random.default_rng(5).choice([-1, 1], 64)),
}
# the grid positions with the largest model errors, one per instance
RTL_POSITIONS = {
    8: [(1, 52), (2, 14), (0, 15), (1, 25)],
    64: [(2, 24), (1, 23), (0, 29), (1, 1)],
}


def code_config(length: int):
    period = 8 * length
    return track_config(code=CODES[length], peak_tap=period // 2 + 3, sb_window=min(16, period // 4))


@pytest.mark.parametrize("length", list(CODES))
def test_invariant_grid_model(length):
    cfg = code_config(length)
    positions = [(lane, fraction) for lane in range(LANES) for fraction in range(GRID_FRACTIONS)]
    player_time = wrap_player_time(cfg, position_link(cfg, [(0, 0)]))
    frames = [make_frame(cfg, position_link(cfg, [position]), player_time, lead_symbols=LEAD_SYMBOLS)
              for position in positions]
    detections = search_receptions(cfg, [frame.ports[0] for frame in frames], frames[0].start)
    failures = []
    errors = []
    for position, frame, detection in zip(positions, frames, detections):
        outcome = ReceiveChain().run(cfg, frame.ports[0], frame.start, settle_cycles=SETTLE_CYCLES,
                                     detection=detection)
        if not outcome.committed or not wraps_inside_accumulation(outcome):
            failures.append(f"{position}: {outcome.events}, no wrap inside the accumulation")
            continue
        error = arrival_error(frame, outcome.timestamp, 0)
        errors.append(error)
        if abs(error) > INVARIANT_UNITS:
            failures.append(f"lane {position[0]} fraction {position[1]}: {error:+.2f} units")
    print(f"\nL = {length}: {len(errors)} positions, error from {min(errors):+.2f} to {max(errors):+.2f} units")
    report(failures)


async def invariant_run(dut, length: int):
    tb = await boot(dut, start_time=(1 << 40) - TB_STEP * 20000)
    cfg = code_config(length)
    positions = RTL_POSITIONS[length]
    link = position_link(cfg, positions)
    await each(tb.antennas, configure, cfg)
    player_time = wrap_player_time(cfg, link)
    await tb.cycles(time_difference(player_time, tb.time) // TB_STEP - PLAYER_LEAD_CYCLES)
    frame = make_frame(cfg, link, player_time, lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    for index, position in enumerate(positions):
        assert position_of(frame, index) == position, f"antenna {index} at {position_of(frame, index)}"
    require(frame, lambda outcome: outcome.committed, "the model frame does not commit")
    require(frame, wraps_inside_accumulation, "the timebase does not wrap inside the accumulation")
    failures = await run_frame(tb, frame)
    failures += await check_physics(dut, tb, frame)
    report(failures)


@cocotb.test()
async def invariant_l8_positions(dut):
    await invariant_run(dut, 8)


@cocotb.test()
async def invariant_l64_positions(dut):
    await invariant_run(dut, 64)


CASES = ["invariant_l8_positions", "invariant_l64_positions"]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in CASES],
)
def test_invariant_codes(case):
    run("test_invariant_codes", testcase=case)
