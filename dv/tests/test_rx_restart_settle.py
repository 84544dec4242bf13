from __future__ import annotations

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

from itc_env import REGISTERS, drive_write_setup, release_write, run, status_mask, time_add
from model.receive import ReceiveChain
from test_rx import (
    ANTENNAS,
    SETTLE_CYCLES,
    boot,
    configure,
    each,
    expected_status,
    launch,
    make_frame,
    player_start,
    report,
    rx_config,
    single_link,
    wait_for_cycle,
)
from model.timebase import TB_STEP
from test_rx_b2b import command_word, compare_cir, compare_group

OP_RECEIVE = 1
OP_ABORT = 4
COMMAND_TO_START = 3
# APB accesses of one instance lie at least this many cycles apart
COMMAND_SPACING = 3
# samples of the second receive watched on rxin_trk_stream, past the end of its settle
WATCH_CYCLES = 48
STREAM_LATENCY = 6

# cycles from the first start to the second, per instance. The settle level of the first start rises in
# first start + SETTLE_CYCLES + 2, which is the second start at 10 and the cycle after it at 9. At 12 it rises
# two cycles before the second start, and at 6 it is still low when the second update pulse comes.
RESTART_AFTER = (10, 9, 12, 6)


async def write_in_cycle(tb, antenna, address: int, value: int, access_time: int) -> None:
    """A write whose access phase is the cycle with tb_time == access_time, driven on the pins between clock
    edges so that tb_time reads the same cycle in every context."""
    handle = antenna.handle
    assert antenna.apb.idle, f"antenna {antenna.index}: the APB master is busy"
    setup_time = time_add(access_time, -TB_STEP)
    await FallingEdge(tb.clk)
    while int(tb.dut.tb_time.value) != setup_time:
        await FallingEdge(tb.clk)
    drive_write_setup(handle, address, value)
    await FallingEdge(tb.clk)
    handle.apb_penable.value = 1
    await FallingEdge(tb.clk)
    release_write(handle)


class StreamWatch:
    """tb_time, valid and hold of rxin_trk_stream in every cycle (rxin_stream_t from its most significant bit:
    valid, hold)."""

    def __init__(self, tb, antenna):
        self.tb = tb
        self.stream = antenna.handle.u_dut.rxin_trk_stream
        self.seen: dict[int, tuple[int, int]] = {}
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await RisingEdge(self.tb.clk)
            value = self.stream.value
            width = len(value)
            word = int(value) if value.is_resolvable else 0
            self.seen[int(self.tb.dut.tb_time.value)] = ((word >> (width - 1)) & 1, (word >> (width - 2)) & 1)

    def stop(self):
        self.task.cancel()


def stream_failures(watch: StreamWatch, frame, outcome, index: int) -> list[str]:
    rxin = outcome.units["rxin"]
    failures = []
    for row in range(min(WATCH_CYCLES, rxin.cycles)):
        time = frame.time_of(outcome.start + row + STREAM_LATENCY)
        expected = (int(rxin.valid[row]), int(rxin.valid[row] and rxin.hold[row]))
        seen = watch.seen.get(time)
        if seen != expected:
            failures.append(f"antenna {index}: rxin_trk_stream (valid, hold) of receive cycle {row} is {seen}, "
                            f"model {expected}")
            break
    return failures


async def pulse_failures(antenna, frame, outcome) -> list[str]:
    times, codes = await antenna.gain_recorder.read()
    after = frame.time_of(outcome.start)
    recorded = [(int(t), int(c)) for t, c in zip(times, codes) if int(t) - after >= 0]
    modelled = [(frame.time_of(event.cycle), event.code) for event in outcome.gain_events]
    if recorded != modelled:
        return [f"antenna {antenna.index}: gain pulses {[(hex(t), c) for t, c in recorded]}, model "
                f"{[(hex(t), c) for t, c in modelled]}"]
    return []


@cocotb.test()
async def abort_in_start_settle(dut):
    """Receive 1 starts in cycle s1 and is aborted four cycles before receive 2 starts in s1 + k. Its settle
    level is still low at the first cycles that receive 2 watches, and must not count as the low of the update
    pulse of receive 2. The stream, the gain pulses, the group and CIR0 of receive 2 must equal a receive of the
    model started in s1 + k."""
    tb = await boot(dut)
    cfg = rx_config()
    await each(tb.antennas, configure, cfg)
    frame = make_frame(cfg, single_link(), player_start(tb), lead_symbols=4.0)
    first = frame.start
    seconds = [ReceiveChain().run(cfg, frame.ports[index], first + RESTART_AFTER[index], frame=2,
                                  settle_cycles=SETTLE_CYCLES) for index in range(ANTENNAS)]
    for index, outcome in enumerate(seconds):
        assert outcome.committed, f"antenna {index}: receive 2 does not commit on the model {outcome.events}"

    watches = [StreamWatch(tb, antenna) for antenna in tb.antennas]

    await launch(tb, frame, range(ANTENNAS))

    async def commands(index: int):
        second = first + RESTART_AFTER[index]
        abort = second - COMMAND_TO_START - COMMAND_SPACING
        for operation, cycle in ((OP_ABORT, abort), (OP_RECEIVE, second - COMMAND_TO_START)):
            await write_in_cycle(tb, tb[index], REGISTERS["CMD"].address, command_word(operation),
                                 frame.time_of(cycle))

    tasks = [cocotb.start_soon(commands(index)) for index in range(ANTENNAS)]
    for task in tasks:
        await task
    await wait_for_cycle(tb, frame, max(outcome.end for outcome in seconds) + 4)
    for watch in watches:
        watch.stop()

    failures = []
    for index in range(ANTENNAS):
        antenna = tb[index]
        outcome = seconds[index]
        failures += stream_failures(watches[index], frame, outcome, index)
        failures += await pulse_failures(antenna, frame, outcome)
        status = await antenna.read("STATUS")
        expected = expected_status(outcome) | status_mask("ABORTED", "OP_END")
        if status != expected:
            failures.append(f"antenna {index}: STATUS 0x{status:08x}, expected 0x{expected:08x}")
        failures += await compare_group(antenna, outcome, "receive 2")
        failures += await compare_cir(antenna, outcome, cfg.period, "receive 2")
    report(failures)


RESTART_TESTS = ["abort_in_start_settle"]
# cases that the RTL fails, each with its reason
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in RESTART_TESTS],
)
def test_rx_restart_settle(case):
    run("test_rx_restart_settle", testcase=case)
