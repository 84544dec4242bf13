import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

from itc_env import run
from model import sts, tx
from test_agreement import STS_DEFAULT, shortest_layout
from test_rx import check_receive, each, launch, level_edges, make_frame, model_receive, receive_frame, single_link
from test_rx import configure as configure_receive
from test_rx import rx_config as receive_config
from test_sts import (
    ANTENNAS,
    CODE_31,
    KEY,
    PATTERN,
    boot,
    check_all,
    check_instance,
    configure,
    expect,
    link_of,
    model_air,
    player_start,
    receive_frame_of,
    report,
    run_receive,
    rx_config,
    wait_for_cycle,
)

BLOCKS = 4
BYTES = 12
BURST = 4
RESET_CYCLES = 3
RF_RX_ON = 1
IRQ = 8
CLEARED = ("STATUS", "STATE", "RX_INFO", "STS_INFO", "PAY_INFO")


def frame_setup(seed: int, counter: int):
    rng = np.random.default_rng(seed)
    cfg = rx_config(code=CODE_31, peak_tap=200, preamble=40, acc_symbols=16, lock_symbols=14, chan_window=8)
    symbol, gap = shortest_layout(cfg.code_len, BLOCKS, BURST)
    symbol += 4
    gap += 20
    pay = tx.PayConfig(sym_ns=symbol, burst=BURST, bytes=BYTES, burst_code=0b0110, gap_ns=gap)
    data = bytes(rng.integers(0, 256, BYTES, dtype=np.uint8).tolist())
    sts_cfg = sts.StsConfig(BLOCKS, **STS_DEFAULT)
    config = tx.TxConfig(code=CODE_31, preamble_symbols=40, pattern=PATTERN, sts=sts_cfg, key=KEY, counter=counter,
                         pay=pay, payload=data)
    link = link_of(delay=1000.0 + float(rng.uniform(0, 64)), snr_db=20.0, seed=seed)
    return cfg, sts_cfg, pay, config, link


async def reset_at(tb, frame, antenna, cycle: int) -> int:
    await wait_for_cycle(tb, frame, cycle)
    await FallingEdge(tb.clk)
    antenna.handle.rst_n.value = 0
    await ClockCycles(tb.clk, RESET_CYCLES)
    await FallingEdge(tb.clk)
    antenna.handle.rst_n.value = 1
    return tb.time


async def cleared_after(tb, index: int, release: int) -> list[str]:
    failures = []
    antenna = tb[index]
    for name in CLEARED:
        value = await antenna.read(name)
        if value:
            failures.append(f"antenna {index}: {name} 0x{value:08x} after the reset")
    times, data = await antenna.event_recorder.read()
    rises = level_edges(times, data, RF_RX_ON, rising=True) + level_edges(times, data, IRQ, rising=True)
    if any((time - release) % (1 << 40) < 1 << 39 for time in rises):
        failures.append(f"antenna {index}: rf_rx_on or irq rose after the reset")
    return failures


@cocotb.test()
async def reset_in_sequence_and_payload(dut):
    tb = await boot(dut)
    counter = 0x5A << 64
    cfg, sts_cfg, pay, config, link = frame_setup(4100, counter)
    await each(tb.antennas, lambda antenna: configure(antenna, cfg, sts_cfg, KEY, 0, counter, pay))
    frame = receive_frame_of(cfg, model_air(config, 0), link, player_start(tb))
    expectations = expect(frame, [sts_cfg] * ANTENNAS, [KEY] * ANTENNAS, [counter] * ANTENNAS, [pay] * ANTENNAS)
    for expected in expectations:
        assert expected.payload.crc_ok and expected.sequence.consistent, expected.events

    # bank 1 accumulating, the first-path comparison of the sequence, the decoder halfway
    cycles = []
    for phase, expected in enumerate(expectations[:3]):
        sequence = expected.sequence
        halves = expected.payload.halves.complete
        pipe = expected.payload.last_half_cycle - int(halves[-1]) // 3
        bounds = [expected.outcome.end, (sequence.first_lane + sequence.end_lane) // 6, sequence.end_lane // 3,
                  (sequence.done_cycle + sequence.result_cycle) // 2, sequence.result_cycle,
                  (int(halves[0]) + int(halves[-1])) // 6 + pipe, expected.payload.result_cycle]
        assert bounds == sorted(bounds) and len(set(bounds)) == len(bounds), bounds
        cycles.append(bounds[1 + 2 * phase])

    resets = [cocotb.start_soon(reset_at(tb, frame, tb[index], cycle)) for index, cycle in enumerate(cycles)]
    await run_receive(tb, frame, expectations)
    releases = [await task for task in resets]

    failures = await check_instance(tb, frame, 3, expectations[3], full=True)
    for index, release in enumerate(releases):
        failures += await cleared_after(tb, index, release)
    report(failures)

    # the next frame, the first after reset on three instances
    counter = 0x3C << 64
    cfg, sts_cfg, pay, config, link = frame_setup(4101, counter)
    await each(tb.antennas, lambda antenna: configure(antenna, cfg, sts_cfg, KEY, 0, counter, pay))
    frame = receive_frame_of(cfg, model_air(config, 0), link, player_start(tb))
    expectations = expect(frame, [sts_cfg] * ANTENNAS, [KEY] * ANTENNAS, [counter] * ANTENNAS, [pay] * ANTENNAS,
                          frame_number=[1, 1, 1, 2])
    await run_receive(tb, frame, expectations)
    report(await check_all(tb, frame, expectations, full=True))


@cocotb.test()
async def reset_in_receive_phases(dut):
    """Search, seed, first-path search and start-of-frame wait, one instance each."""
    tb = await boot(dut)
    cfg = receive_config()
    await each(tb.antennas, configure_receive, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb))
    model_receive(frame)
    cycles = []
    for outcome in frame.outcomes:
        units = outcome.units
        bounds = [outcome.start, units["detection"].cycle, units["accumulation"].count_events[0][0],
                  units["accumulation"].done_cycle, units["fpd"].cycle, units["sfd"].match_cycle]
        assert outcome.committed and bounds == sorted(bounds) and len(set(bounds)) == len(bounds), bounds
        cycles.append(bounds)
    cycles = [(cycles[phase][step] + cycles[phase][step + 1]) // 2 for phase, step in enumerate((0, 1, 3, 4))]

    resets = [cocotb.start_soon(reset_at(tb, frame, tb[index], cycle)) for index, cycle in enumerate(cycles)]
    await launch(tb, frame, range(ANTENNAS))
    releases = [await task for task in resets]
    await wait_for_cycle(tb, frame, max(outcome.end for outcome in frame.outcomes) + 4)
    failures = []
    for index, release in enumerate(releases):
        failures += await cleared_after(tb, index, release)
    report(failures)

    for antenna in tb.antennas:
        for recorder in antenna.recorders:
            await recorder.clear()
    second = make_frame(cfg, single_link(delay=1234.0), player_start(tb))
    model_receive(second)
    await receive_frame(tb, second)
    report(await check_receive(tb, second, range(ANTENNAS)))


CASES = ["reset_in_receive_phases", "reset_in_sequence_and_payload"]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in CASES],
)
def test_reset_phases(case):
    run("test_reset_phases", testcase=case)
