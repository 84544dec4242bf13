import cocotb
import pytest
from cocotb.triggers import RisingEdge

from itc_env import CYCLE_STEP, run, time_add
from model import regs
from model.regs import BY_NAME, status
from test_control import (
    expected_pulses,
    immediate_chip0_of,
    now,
    reset_pulse,
    sync_pulses,
    tb_at,
    tx_timestamp,
    wait_status,
)
from test_regs import Trace, bench, compare_all, keep_adc_valid, led_values, rx_values, tx_config, tx_values

TARGET_CYCLES = 3000
TURN_CYCLES = 2500
RESET_SPACING = 200


async def first_access(tb, instance, release: int) -> None:
    """STATE read with its setup phase in the first cycle out of reset, so PREADY comes in X + 3."""
    port = instance.port
    await RisingEdge(tb.clk)
    await RisingEdge(tb.clk)
    port.drive_setup(BY_NAME["STATE"].address, False, 0, 0, 0)
    await RisingEdge(tb.clk)
    response = await port.finish()
    assert (response.cycle, response.wait_states, response.error, response.data) == (release + 3, 0, False, 0), (
        f"antenna {instance.index}: first access after the reset {response}")


@cocotb.test()
async def reset_while_starts_wait(dut):
    tb, instances = await bench(dut)
    timed_receive, timed_transmit, sync_listen, turnaround = instances
    cfg = tx_config()
    for instance in instances:
        keep_adc_valid(tb, instance, cycles=20_000)
        await instance.load({**rx_values(cfg), **tx_values(cfg), **led_values(),
                             "TURN_DELAY": TURN_CYCLES * CYCLE_STEP}, cfg.code_words())
    traces = [Trace(tb, instance.antenna).start() for instance in instances]

    # every start waiting
    reference = await now(tb)
    target = tb_at(reference, reference[0] + TARGET_CYCLES)
    for instance in (timed_receive, timed_transmit):
        await instance.write_start_time(target)
    await timed_receive.command(regs.OP_RECEIVE, regs.WHEN_TIME)
    await timed_transmit.command(regs.OP_TRANSMIT, regs.WHEN_TIME)
    await sync_listen.command(regs.OP_LISTEN, regs.WHEN_SYNC)
    await turnaround.command(regs.OP_TRANSMIT, turn=True)
    await wait_status(tb, turnaround, status("TX_DONE"))
    # a timed transmit triggers at once and waits inside the transmitter
    for instance, op, waiting in ((timed_receive, 1, 1), (timed_transmit, 2, 0), (sync_listen, 3, 1),
                                  (turnaround, 1, 1)):
        state = await instance.state()
        assert (state["op"], state["waiting"]) == (op, waiting), f"antenna {instance.index}: STATE {state}"

    # each instance alone, with an access in its first cycle out of reset
    releases = []
    for instance in instances:
        releases.append(await reset_pulse(tb, instance))
        await first_access(tb, instance, releases[-1])
        await tb.cycles(RESET_SPACING)

    # the times the starts waited for pass
    reference = await now(tb)
    await sync_pulses(tb, [tb_at(reference, reference[0] + 10)])
    turn_end = releases[3] + TURN_CYCLES
    await tb.cycles(max(time_add(target, -reference[1]) // CYCLE_STEP, turn_end - reference[0]) + 200)
    for instance, release, trace in zip(instances, releases, traces):
        trace.stop()
        for output in ("rf_rx_on", "rf_tx_on", "rf_listen_on", "strobes", "irq"):
            assert not trace.cycles_where(output, release - 3), f"antenna {instance.index}: {output} after the reset"
        # no start fired before its reset either, so every reset met a waiting start
        assert not trace.cycles_where("rf_rx_on") and not trace.cycles_where("rf_listen_on")
        assert not trace.pulses(first=release - 3), f"antenna {instance.index}: pulses after the reset"
        assert await instance.status() == 0
        await compare_all(instance)

    # a fresh transmit on every instance
    traces = [Trace(tb, instance.antenna).start() for instance in instances]
    chips = []
    for instance in instances:
        await instance.load(tx_values(cfg), cfg.code_words())
        command = await instance.command(regs.OP_TRANSMIT)
        chips.append(immediate_chip0_of(command.tb_time))
    for instance, chip0, trace in zip(instances, chips, traces):
        await wait_status(tb, instance, status("TX_DONE"))
        await tb.cycles(4)
        trace.stop()
        assert trace.pulses() == expected_pulses(cfg, chip0), f"antenna {instance.index}: pulses after the reset"
        assert await instance.read_time("TX_TS_LO") == tx_timestamp(cfg, chip0)
        assert (await instance.read("TX_INFO")).data == (1 << 16 | 1), "the first frame after reset is not 1"


CASES = ["reset_while_starts_wait"]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in CASES],
)
def test_reset_waiting(case):
    run("test_reset_waiting", testcase=case)
