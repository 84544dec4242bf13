import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from itc_env import CYCLE_STEP, run, time_add, time_difference
from model import regs
from model.listen import LedConfig
from model.receive import RX_ACC, msequence
from model.regs import BY_NAME, RegisterFile, command_word, status
from model.timebase import LANES
from model.tx import CHIP_UNITS, TxConfig, encode_code_words, frame_chips, immediate_chip0
from test_regs import (
    Instance,
    Trace,
    bench,
    compare_all,
    keep_adc_valid,
    led_values,
    rx_values,
    tx_config,
    tx_values,
    until_cycle,
)
from test_rx import (
    ANTENNAS,
    BOOT_TIME,
    CODE_8,
    INVARIANT_UNITS,
    PATTERN,
    arrival_error,
    boot,
    check_physics,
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
from test_rx_track import GRID_FRACTIONS, LEAD_SYMBOLS, position_link, position_of, track_config

SEED = 5521
# codes that no cyclic shift maps onto themselves or their negation, so the shift rule passes them
FULL_CODE_8 = (1, 1, 1, -1, 1, 1, -1, 1)
CODE_16 = msequence(4) + (1,)
LONG_LISTEN = {"period": 100, "step": 5, "width": 30, "gain": 10, "de_delay": 8, "dump": 2, "reset": 2}


async def now(tb) -> tuple[int, int]:
    """Cycle number and tb_time at the next falling edge."""
    await FallingEdge(tb.clk)
    return tb.cycle_count, tb.time


def tb_at(reference: tuple[int, int], cycle: int) -> int:
    """tb_time of a cycle on a timebase that runs without steps from the reference."""
    reference_cycle, reference_time = reference
    return time_add(reference_time, (cycle - reference_cycle) * CYCLE_STEP)


async def command_at(tb, instance: Instance, access: int, op: int, when: int = regs.WHEN_NOW,
                     turn: bool = False):
    """Write CMD so that its access cycle (pready high) is exactly `access`."""
    await until_cycle(tb, access - 2)
    response = await instance.command(op, when, turn)
    assert response.cycle == access, f"CMD access in cycle {response.cycle}, planned {access}"
    return response


async def read_at(tb, instance: Instance, access: int, target):
    await until_cycle(tb, access - 2)
    response = await instance.read(target)
    assert response.cycle == access, f"read access in cycle {response.cycle}, planned {access}"
    return response


async def sync_pulses(tb, times) -> None:
    """tb_sync in the cycles that show the given times, without a step."""
    for time in times:
        while tb.timebase.jump_pending:
            await FallingEdge(tb.clk)
        tb.timebase.sync_pulse(time)
    await tb.timebase.wait_jump()


async def wait_status(tb, instance: Instance, mask: int, limit: int = 20_000) -> int:
    """Poll STATUS until every bit of mask is set."""
    start = tb.cycle_count
    while True:
        value = await instance.status()
        if value & mask == mask:
            return value
        if tb.cycle_count - start > limit:
            raise AssertionError(f"antenna {instance.index}: STATUS {regs.status_names(value)} after {limit} cycles,"
                                 f" waiting for {regs.status_names(mask)}")
        await tb.cycles(16)


def expected_pulses(cfg, chip0: int) -> list[tuple[int, int]]:
    chips = frame_chips(cfg)
    return [(time_add(chip0, CHIP_UNITS * index), int(chips[index])) for index in range(len(chips)) if chips[index]]


def tx_timestamp(cfg, chip0: int) -> int:
    return time_add(chip0, CHIP_UNITS * cfg.chips_per_frame + cfg.ant_delay)


def active_transmit(model: RegisterFile) -> TxConfig:
    active = model.active
    return TxConfig.from_registers(active["CODE_CFG"], active["SFD_PATTERN"], active["CODE"], active["TX_ANT_DELAY"])


def immediate_chip0_of(access_tb: int) -> int:
    # the control unit issues the start in cycle a + 3
    return immediate_chip0(time_add(access_tb, 3 * CYCLE_STEP))


def rx_open_cycle(access: int, access_tb: int, start_time: int) -> int:
    """Cycle c in which a receive timed at start_time triggers; it runs from c + 1."""
    remaining = time_difference(start_time, time_add(access_tb, 2 * CYCLE_STEP))
    return access + 2 if remaining < CYCLE_STEP else access + 2 + remaining // CYCLE_STEP


def high_run(trace: Trace, name: str, first: int) -> tuple[int, int]:
    """First and last cycle of the first high stretch of an output from `first` on, within the trace."""
    start = trace.first_high(name, first - 1)
    assert start is not None, f"{name} never rose"
    cycle = start
    while cycle + 1 in trace.rows and trace.value(cycle + 1, name):
        cycle += 1
    return start, cycle


# commands and starts


@cocotb.test()
async def immediate_receive_and_abort(dut):
    tb, instances = await bench(dut)
    instance = instances[0]
    keep_adc_valid(tb, instance)
    trace = Trace(tb, instance.antenna).start()
    await instance.load(rx_values(), tx_config().code_words())
    assert await instance.state() == {"op": 0, "waiting": 0, "phase": 0, "frame": 0, "reserved": 0}

    command = await instance.command(regs.OP_RECEIVE)
    access = command.cycle
    # read in cycle a + 2, while the start waits for its trigger
    state = await instance.state()
    assert state == {"op": 1, "waiting": 1, "phase": 0, "frame": 1, "reserved": 0}, state
    await tb.cycles(10)
    state = await instance.state()
    assert state == {"op": 1, "waiting": 0, "phase": 1, "frame": 1, "reserved": 0}, state
    # both CIR banks belong to the running receive
    for address in (0x4000, 0x4004, 0x5FFC, 0x6000, 0x7FFC):
        await instance.read(address, error=True)
    await tb.cycles(20)
    abort = await instance.abort()
    await tb.cycles(4)
    trace.stop()
    for address in (0x4000, 0x6004):
        await instance.read(address, error=False)

    start, end = high_run(trace, "rf_rx_on", access - 20)
    assert start == access + 3, f"rf_rx_on rose in cycle a + {start - access}, expected a + 3"
    assert end == abort.cycle + 1, f"rf_rx_on fell after cycle {end}, expected abort access + 1 = {abort.cycle + 1}"
    await instance.expect_status("ABORTED", "OP_END")
    state = await instance.state()
    assert state == {"op": 0, "waiting": 0, "phase": 1, "frame": 1, "reserved": 0}, state


@cocotb.test()
async def receive_at_time(dut):
    tb, instances = await bench(dut)
    instance = instances[0]
    keep_adc_valid(tb, instance)
    await instance.load(rx_values(), tx_config().code_words())
    frame = 0

    # offset of START_TIME from tb_time of the access cycle
    offsets = [40 * CYCLE_STEP, 40 * CYCLE_STEP + 1, 40 * CYCLE_STEP + 191, 2 * CYCLE_STEP, CYCLE_STEP,
               -5 * CYCLE_STEP, (1 << 39) + 100 * CYCLE_STEP, 7]
    for offset in offsets:
        trace = Trace(tb, instance.antenna).start()
        reference = await now(tb)
        access = reference[0] + 20
        access_tb = tb_at(reference, access)
        start_time = time_add(access_tb, offset)
        await instance.write_start_time(start_time)
        await command_at(tb, instance, access, regs.OP_RECEIVE, regs.WHEN_TIME)
        frame += 1
        opens = rx_open_cycle(access, access_tb, start_time)

        if opens > access + 10:
            state = await instance.state()
            assert state["op"] == 1 and state["waiting"] == 1 and state["frame"] == frame, state
            # a new START_TIME does not move the pending start
            await instance.write_start_time(time_add(start_time, 10 * CYCLE_STEP))
        await until_cycle(tb, opens + 12)
        abort = await instance.abort()
        await tb.cycles(3)
        trace.stop()

        start, end = high_run(trace, "rf_rx_on", access - 10)
        assert start == opens + 1, (f"START_TIME at a {offset:+d}: rf_rx_on rose in cycle a + {start - access},"
                                    f" expected a + {opens + 1 - access}")
        assert end == abort.cycle + 1
        await instance.expect_status("ABORTED", "OP_END")


@cocotb.test()
async def start_on_sync(dut):
    tb, instances = await bench(dut)
    instance = instances[2]
    keep_adc_valid(tb, instance)
    await instance.load(rx_values(), tx_config().code_words())
    trace = Trace(tb, instance.antenna).start()

    reference = await now(tb)
    access = reference[0] + 12
    # tb_sync in the access cycle and the next one is no trigger
    pulses = cocotb.start_soon(sync_pulses(tb, [tb_at(reference, access + k) for k in (0, 1, 6)]))
    await command_at(tb, instance, access, regs.OP_RECEIVE, regs.WHEN_SYNC)
    await pulses
    await tb.cycles(4)
    assert await instance.status() == 0, "tb_sync while the start waits must mark nothing"

    # a tb_sync while the receive runs marks it
    reference = await now(tb)
    await sync_pulses(tb, [tb_at(reference, reference[0] + 3)])
    await tb.cycles(4)
    await instance.abort()
    await tb.cycles(3)
    trace.stop()

    start, _ = high_run(trace, "rf_rx_on", access - 10)
    assert start == access + 7, f"rf_rx_on rose in cycle a + {start - access}, expected a + 7"
    await instance.expect_status("TS_INVALID", "ABORTED", "OP_END")


@cocotb.test()
async def start_while_busy(dut):
    tb, instances = await bench(dut)
    instance = instances[1]
    keep_adc_valid(tb, instance)
    cfg = tx_config(ant_delay=333)
    await instance.load({**rx_values(cfg), **tx_values(cfg)}, cfg.code_words())
    trace = Trace(tb, instance.antenna).start()

    # a receive waiting for its time refuses every start, with BUSY before any config check
    reference = await now(tb)
    start_time = tb_at(reference, reference[0] + 200)
    await instance.write_start_time(start_time)
    command = await instance.command(regs.OP_RECEIVE, regs.WHEN_TIME)
    await instance.command(regs.OP_TRANSMIT)
    await instance.command(regs.OP_LISTEN)
    await instance.command(regs.OP_RECEIVE, regs.WHEN_SYNC)
    state = await instance.state()
    assert state["op"] == 1 and state["waiting"] == 1 and state["frame"] == 1, state
    await instance.expect_status("BUSY")
    opens = rx_open_cycle(command.cycle, command.tb_time, start_time)
    await until_cycle(tb, opens + 5)
    start, _ = high_run(trace, "rf_rx_on", command.cycle)
    assert start == opens + 1, "the refused starts moved the waiting receive"
    await instance.abort()
    await instance.expect_status("ABORTED", "OP_END")

    # a transmit keeps its frame, configuration and frame number through a refused start
    command = await instance.command(regs.OP_TRANSMIT)
    chip0 = immediate_chip0_of(command.tb_time)
    await tb.cycles(60)
    await instance.command(regs.OP_RECEIVE)
    await instance.command(regs.OP_TRANSMIT)
    state = await instance.state()
    assert state["op"] == 2 and state["frame"] == 2, state
    await wait_status(tb, instance, status("TX_DONE"))
    await tb.cycles(4)
    trace.stop()
    await instance.expect_status("BUSY", "TX_DONE", "OP_END")
    assert trace.pulses(first=command.cycle) == expected_pulses(cfg, chip0)
    assert await instance.read_time("TX_TS_LO") == tx_timestamp(cfg, chip0)
    assert (await instance.read("TX_INFO")).data == (1 << 16 | 2)


@cocotb.test()
async def start_at_operation_end(dut):
    tb, instances = await bench(dut)
    instance = instances[0]
    keep_adc_valid(tb, instance)
    timeout = 40
    await instance.load(rx_values(pre=timeout), tx_config().code_words())

    # judged in the cycle of the timeout: refused; one cycle later: accepted
    for delay, accepted in ((0, False), (1, True)):
        trace = Trace(tb, instance.antenna).start()
        receive = await instance.command(regs.OP_RECEIVE)
        error_cycle = receive.cycle + 3 + timeout
        await command_at(tb, instance, error_cycle - 1 + delay, regs.OP_TRANSMIT)
        state = await instance.state()
        await tb.cycles(3)
        trace.stop()
        start, end = high_run(trace, "rf_rx_on", receive.cycle)
        assert (start, end) == (receive.cycle + 3, error_cycle), f"rf_rx_on high {start}..{end}"
        if accepted:
            assert state["op"] == 2, state
            await instance.abort()
            await instance.expect_status("PRE_TIMEOUT", "OP_END", "ABORTED")
        else:
            assert state["op"] == 0, state
            await instance.expect_status("PRE_TIMEOUT", "OP_END", "BUSY")


@cocotb.test()
async def command_byte_strobes(dut):
    tb, instances = await bench(dut)
    instance = instances[3]
    keep_adc_valid(tb, instance)
    cfg = tx_config()
    await instance.load({**rx_values(cfg), **tx_values(cfg), **led_values()}, cfg.code_words())

    # OP in a byte whose strobe is low: no command
    await instance.command(regs.OP_LISTEN, strobe=0b1110)
    await instance.command(regs.OP_RECEIVE, regs.WHEN_SYNC, strobe=0b0010)
    await tb.cycles(4)
    assert await instance.status() == 0
    assert (await instance.state())["frame"] == 0

    # a start with WHEN 3 starts nothing
    await instance.command(regs.OP_RECEIVE, 3)
    await instance.command(regs.OP_TRANSMIT, 3)
    await tb.cycles(4)
    assert await instance.status() == 0
    assert (await instance.state())["frame"] == 0

    # an OP above 4 does not touch the waiting receive
    reference = await now(tb)
    await instance.write_start_time(tb_at(reference, reference[0] + 120))
    await instance.command(regs.OP_RECEIVE, regs.WHEN_TIME)
    for op in (5, 6, 7):
        await instance.write("CMD", command_word(op, regs.WHEN_TIME))
    state = await instance.state()
    assert state["op"] == 1 and state["waiting"] == 1 and state["frame"] == 1, state
    await instance.abort()
    await instance.expect_status("ABORTED", "OP_END")

    # TURN sits in byte 1: without its strobe the receive checks are skipped and nothing is armed
    values = dict(instance.model.values)
    regs.put_field(values, "ACC", 0)
    await instance.write("RX_ACC", values["RX_ACC"])
    await instance.command(regs.OP_TRANSMIT, turn=True)
    await instance.expect_status("CFG_ERR")
    await instance.command(regs.OP_TRANSMIT, turn=True, strobe=0b0001)
    await wait_status(tb, instance, status("TX_DONE"))
    await tb.cycles(4)
    state = await instance.state()
    assert state["op"] == 0 and state["frame"] == 2, state
    await instance.expect_status("TX_DONE", "OP_END")


@cocotb.test()
async def abort_with_when_3_ignored(dut):
    tb, instances = await bench(dut)
    instance = instances[0]
    await instance.load(rx_values(), tx_config().code_words())

    reference = await now(tb)
    await instance.write_start_time(tb_at(reference, reference[0] + 120))
    await instance.command(regs.OP_RECEIVE, regs.WHEN_TIME)
    await instance.write("CMD", command_word(regs.OP_ABORT, 3))
    state = await instance.state()
    assert state["op"] == 1 and state["waiting"] == 1, f"an abort with WHEN 3 ended the waiting receive: {state}"
    assert await instance.status() == 0
    await instance.abort()
    await instance.expect_status("ABORTED", "OP_END")


@cocotb.test()
async def timed_transmit_and_listen(dut):
    tb, instances = await bench(dut)
    instance = instances[2]
    cfg = tx_config(code=(0, 0, 1, -1, 1, 0, 0, 1), ant_delay=55)
    await instance.load({**tx_values(cfg), **led_values()}, cfg.code_words())
    trace = Trace(tb, instance.antenna).start()
    lead = 16 * CYCLE_STEP

    # first pulse at START_TIME to the unit, and the late limit at both sides
    for margin, fine in ((200 * CYCLE_STEP, 37), (lead, 0), (lead - 1, 0), (-3 * CYCLE_STEP, 0)):
        reference = await now(tb)
        access = reference[0] + 12
        now_time = tb_at(reference, access + 4)
        chip0 = time_add(now_time, margin + fine)
        first_pulse = time_add(chip0, CHIP_UNITS * cfg.first_chip)
        await instance.write_start_time(first_pulse)
        command = await command_at(tb, instance, access, regs.OP_TRANSMIT, regs.WHEN_TIME)
        if margin >= lead:
            await wait_status(tb, instance, status("TX_DONE"))
            await tb.cycles(2)
            sent = trace.pulses(first=command.cycle)
            assert sent[0][0] == first_pulse, f"first pulse 0x{sent[0][0]:010x}, START_TIME 0x{first_pulse:010x}"
            assert sent == expected_pulses(cfg, chip0)
            assert await instance.read_time("TX_TS_LO") == tx_timestamp(cfg, chip0)
            await instance.expect_status("TX_DONE", "OP_END")
        else:
            await tb.cycles(40)
            assert not trace.pulses(first=command.cycle) and trace.first_high("rf_tx_on", command.cycle) is None
            await instance.expect_status("TX_LATE", "OP_END")

    # a transmit at tb_sync starts as an immediate one from the cycle after the pulse
    reference = await now(tb)
    access = reference[0] + 10
    pulses = cocotb.start_soon(sync_pulses(tb, [tb_at(reference, access + 5)]))
    command = await command_at(tb, instance, access, regs.OP_TRANSMIT, regs.WHEN_SYNC)
    await pulses
    await wait_status(tb, instance, status("TX_DONE"))
    await tb.cycles(2)
    chip0 = immediate_chip0(tb_at(reference, access + 6))
    assert trace.pulses(first=command.cycle) == expected_pulses(cfg, chip0)
    await instance.expect_status("TX_DONE", "OP_END")

    # a listen at a time starts its sweep on the next nanosecond of the strobe ports
    reference = await now(tb)
    start_time = time_add(tb_at(reference, reference[0] + 100), 5)
    sweep_start = time_add(start_time, (64 - time_difference(start_time, reference[1]) % 64) % 64)
    await instance.write_start_time(start_time)
    command = await instance.command(regs.OP_LISTEN, regs.WHEN_TIME)
    await wait_status(tb, instance, status("LISTEN_DONE"))
    trace.stop()
    assert await instance.read_time("LED_START_LO") == sweep_start
    rise = trace.first_high("rf_listen_on", command.cycle)
    assert 0 <= time_difference(sweep_start, trace.value(rise, "tb_time")) < CYCLE_STEP
    assert (await instance.read("LED_INFO")).data == (1 << 16 | 6)
    await instance.expect_status("LISTEN_DONE", "OP_END")


# abort


@cocotb.test()
async def abort_in_each_state(dut):
    tb, instances = await bench(dut)
    instance = instances[3]
    keep_adc_valid(tb, instance)
    cfg = tx_config()
    await instance.load({**rx_values(cfg), **tx_values(cfg), **led_values(**LONG_LISTEN)}, cfg.code_words())
    trace = Trace(tb, instance.antenna).start()

    # idle: nothing happens
    await instance.abort()
    assert await instance.status() == 0
    assert await instance.state() == {"op": 0, "waiting": 0, "phase": 0, "frame": 0, "reserved": 0}

    # receive waiting for its time never opens
    reference = await now(tb)
    start_time = tb_at(reference, reference[0] + 60)
    await instance.write_start_time(start_time)
    command = await instance.command(regs.OP_RECEIVE, regs.WHEN_TIME)
    await instance.abort()
    await tb.cycles(80)
    assert trace.first_high("rf_rx_on", command.cycle) is None
    await instance.expect_status("ABORTED", "OP_END")

    # transmit waiting for tb_sync never starts
    command = await instance.command(regs.OP_TRANSMIT, regs.WHEN_SYNC)
    await instance.abort()
    reference = await now(tb)
    await sync_pulses(tb, [tb_at(reference, reference[0] + 4)])
    await tb.cycles(60)
    assert trace.first_high("rf_tx_on", command.cycle) is None and not trace.pulses(first=command.cycle)
    await instance.expect_status("ABORTED", "OP_END")

    # transmit started, aborted before its first pulse
    command = await instance.command(regs.OP_TRANSMIT)
    await instance.abort()
    await tb.cycles(60)
    assert trace.first_high("rf_tx_on", command.cycle) is None and not trace.pulses(first=command.cycle)
    await instance.expect_status("ABORTED", "OP_END")

    # transmit aborted in mid-frame: pulses up to the cycle the transmitter sees the abort
    command = await instance.command(regs.OP_TRANSMIT)
    chip0 = immediate_chip0_of(command.tb_time)
    abort = await command_at(tb, instance, command.cycle + 150, regs.OP_ABORT)
    await tb.cycles(600)
    stop = abort.cycle + 3
    assert trace.value(stop - 1, "rf_tx_on") == 1 and trace.first_high("rf_tx_on", stop - 1) is None
    sent = trace.pulses(first=command.cycle)
    limit = trace.value(stop, "tb_time")
    assert sent == [pulse for pulse in expected_pulses(cfg, chip0) if time_difference(pulse[0], limit) < 0]
    assert len(sent) > 10
    await instance.expect_status("ABORTED", "OP_END")
    assert (await instance.read("TX_INFO")).data == 0

    # listen sweep aborted
    command = await instance.command(regs.OP_LISTEN)
    await tb.cycles(200)
    response = await instance.read(0x1000, error=True)
    abort = await instance.abort()
    await tb.cycles(40)
    stop = abort.cycle + 3
    assert trace.value(abort.cycle + 1, "rf_listen_on") == 1
    assert trace.first_high("rf_listen_on", stop - 1) is None and trace.first_high("strobes", stop - 1) is None
    await instance.expect_status("ABORTED", "OP_END")
    await instance.read(0x1000, error=True)
    assert (await instance.read("LED_INFO")).data == 0

    # turnaround receive armed after the transmit
    await instance.write("TURN_DELAY", 3000 * CYCLE_STEP)
    command = await instance.command(regs.OP_TRANSMIT, turn=True)
    frame = (await instance.state())["frame"]
    await wait_status(tb, instance, status("TX_DONE"))
    state = await instance.state()
    assert state["op"] == 1 and state["waiting"] == 1 and state["frame"] == frame + 1, state
    await instance.abort()
    await tb.cycles(20)
    trace.stop()
    assert trace.first_high("rf_rx_on", command.cycle) is None
    await instance.expect_status("TX_DONE", "ABORTED", "OP_END")
    assert (await instance.read("TX_INFO")).data == (1 << 16 | frame)


@cocotb.test()
async def turnaround_exact_delay(dut):
    tb, instances = await bench(dut, start_time=0x3_1234_5600)
    instance = instances[1]
    keep_adc_valid(tb, instance)
    cfg = tx_config(ant_delay=1000)
    delay = 300 * CYCLE_STEP + 77
    await instance.load({**rx_values(cfg), **tx_values(cfg), "TURN_DELAY": delay}, cfg.code_words())
    trace = Trace(tb, instance.antenna).start()

    command = await instance.command(regs.OP_TRANSMIT, turn=True)
    chip0 = immediate_chip0_of(command.tb_time)
    # copied at the start, so a later write has no effect on this turnaround
    await instance.write("TURN_DELAY", delay + 40 * CYCLE_STEP)
    await wait_status(tb, instance, status("TX_DONE"))
    timestamp = await instance.read_time("TX_TS_LO")
    assert timestamp == tx_timestamp(cfg, chip0)
    start_time = time_add(timestamp - cfg.ant_delay, delay)
    opens = command.cycle + 2 + time_difference(start_time, time_add(command.tb_time, 2 * CYCLE_STEP)) // CYCLE_STEP
    await until_cycle(tb, opens + 20)
    state = await instance.state()
    await instance.abort()
    await tb.cycles(3)
    trace.stop()

    start, _ = high_run(trace, "rf_rx_on", command.cycle)
    assert trace.value(start - 1, "tb_time") <= start_time < trace.value(start - 1, "tb_time") + CYCLE_STEP
    assert start == opens + 1
    assert state["op"] == 1 and state["frame"] == 2, state
    assert (await instance.read("TX_INFO")).data == (1 << 16 | 1)
    await instance.expect_status("TX_DONE", "OP_END", "ABORTED")


# timebase


@cocotb.test()
async def timebase_jump_ends_operations(dut):
    tb, instances = await bench(dut)
    instance = instances[0]
    keep_adc_valid(tb, instance)
    cfg = tx_config()
    await instance.load({**rx_values(cfg), **tx_values(cfg), **led_values(**LONG_LISTEN)}, cfg.code_words())
    await instance.write("IRQ_EN", status("TB_JUMP"))
    trace = Trace(tb, instance.antenna).start()

    async def jump_in(cycles: int, sync: bool = False) -> int:
        reference = await now(tb)
        cycle = reference[0] + cycles
        at = tb_at(reference, cycle)
        tb.timebase.jump(time_add(at, 777 * CYCLE_STEP), at=at, sync=sync)
        await tb.timebase.wait_jump()
        await tb.cycles(3)
        return cycle

    # idle: only TB_JUMP, irq from the next cycle
    jump = await jump_in(4)
    assert trace.value(jump, "irq") == 0 and trace.value(jump + 1, "irq") == 1
    await instance.expect_status("TB_JUMP")

    # receive waiting for its time
    reference = await now(tb)
    await instance.write_start_time(tb_at(reference, reference[0] + 100))
    command = await instance.command(regs.OP_RECEIVE, regs.WHEN_TIME)
    await jump_in(5)
    assert (await instance.state())["op"] == 0
    await tb.cycles(120)
    assert trace.first_high("rf_rx_on", command.cycle) is None
    await instance.expect_status("TB_JUMP", "OP_END")

    # receive running
    command = await instance.command(regs.OP_RECEIVE)
    jump = await jump_in(30)
    start, end = high_run(trace, "rf_rx_on", command.cycle)
    assert end == jump, f"rf_rx_on fell after cycle j + {end - jump}, expected j"
    await instance.expect_status("TB_JUMP", "OP_END")

    # transmit in mid-frame
    command = await instance.command(regs.OP_TRANSMIT)
    jump = await jump_in(120)
    await tb.cycles(500)
    assert trace.value(jump + 1, "rf_tx_on") == 1
    assert trace.first_high("rf_tx_on", jump + 1) is None and not trace.pulses(first=jump + 2)
    await instance.expect_status("TB_JUMP", "OP_END")

    # listen sweep
    command = await instance.command(regs.OP_LISTEN)
    jump = await jump_in(150)
    await tb.cycles(20)
    assert trace.first_high("rf_listen_on", jump + 1) is None and trace.first_high("strobes", jump + 1) is None
    await instance.expect_status("TB_JUMP", "OP_END")

    # a start judged in the cycle of the jump is accepted and keeps running
    reference = await now(tb)
    access = reference[0] + 10
    at = tb_at(reference, access + 1)
    tb.timebase.jump(time_add(at, 99 * CYCLE_STEP), at=at, sync=False)
    command = await command_at(tb, instance, access, regs.OP_RECEIVE)
    await tb.cycles(60)
    state = await instance.state()
    assert state["op"] == 1 and state["waiting"] == 0, state
    await instance.expect_status("TB_JUMP")

    # a step with tb_sync is no error, and it marks the running receive
    jump = await jump_in(5, sync=True)
    await tb.cycles(20)
    assert (await instance.state())["op"] == 1
    await instance.abort()
    await tb.cycles(3)
    trace.stop()
    start, end = high_run(trace, "rf_rx_on", command.cycle)
    assert start == access + 3 and end > jump + 20
    await instance.expect_status("TS_INVALID", "ABORTED", "OP_END")


@cocotb.test()
async def sync_marks_running_operations(dut):
    tb, instances = await bench(dut)
    instance = instances[2]
    keep_adc_valid(tb, instance)
    cfg = tx_config()
    timeout = 300
    await instance.load({**rx_values(cfg, pre=timeout), **tx_values(cfg)}, cfg.code_words())
    trace = Trace(tb, instance.antenna).start()

    # receive: marked, still ends exactly at its preamble timeout
    command = await instance.command(regs.OP_RECEIVE)
    await sync_pulses(tb, [time_add(command.tb_time, 50 * CYCLE_STEP)])
    await until_cycle(tb, command.cycle + timeout + 10)
    start, end = high_run(trace, "rf_rx_on", command.cycle)
    assert (start, end) == (command.cycle + 3, command.cycle + 3 + timeout)
    await instance.expect_status("TS_INVALID", "PRE_TIMEOUT", "OP_END")

    # transmit: a pulse in cycle c is before the run, one in c + 1 is inside it
    for cycle_after, marked in ((2, False), (3, True)):
        reference = await now(tb)
        access = reference[0] + 10
        pulses = cocotb.start_soon(sync_pulses(tb, [tb_at(reference, access + cycle_after)]))
        await command_at(tb, instance, access, regs.OP_TRANSMIT)
        await pulses
        await wait_status(tb, instance, status("TX_DONE"))
        names = ("TS_INVALID",) if marked else ()
        await instance.expect_status("TX_DONE", "OP_END", *names)

    # a receive waiting for its time compares it with the new timebase after a step back
    reference = await now(tb)
    start_time = tb_at(reference, reference[0] + 100)
    await instance.write_start_time(start_time)
    command = await instance.command(regs.OP_RECEIVE, regs.WHEN_TIME)
    jump_at = tb_at(reference, reference[0] + 40)
    tb.timebase.jump(time_add(jump_at, -50 * CYCLE_STEP), at=jump_at, sync=True)
    await tb.timebase.wait_jump()
    await tb.cycles(140)
    await instance.abort()
    await tb.cycles(3)
    trace.stop()
    start, _ = high_run(trace, "rf_rx_on", command.cycle)
    opened = trace.value(start - 1, "tb_time")
    assert opened <= start_time < opened + CYCLE_STEP
    assert start - 1 - command.cycle > 140 - 5
    await instance.expect_status("ABORTED", "OP_END")


# configuration checks


def base_values() -> tuple[dict[str, int], list[int]]:
    cfg = tx_config()
    values = {**rx_values(cfg), **tx_values(cfg), **led_values(), "PAY_CFG1": 0, "FPD_CFG1": 0}
    return values, cfg.code_words()


def payload(symbol: int, burst: int, window: int = 0, gap: int = 0, **others) -> dict[str, int]:
    return {"SYMBOL": symbol, "BURST": burst, "WINDOW": window, "GAP": gap, **others}


def code_with(chips: dict[int, int]) -> list[int]:
    words = [0] * 8
    for index, field in chips.items():
        words[index // 16] |= field << (2 * (index % 16))
    return words


def sidelobe(fraction: int, window: int, **others) -> dict[str, int]:
    return {"ACC": 2, "PEAK": 32, "FRACTION": fraction, "SEARCHBACK": window, **others}


def pattern_fields(pattern, match: int) -> dict[str, int]:
    plus = sum(1 << m for m, symbol in enumerate(pattern) if symbol > 0)
    minus = sum(1 << m for m, symbol in enumerate(pattern) if symbol < 0)
    return {"M": len(pattern), "POS": plus, "NEG": minus, "MATCH": match}


def directed_cases() -> list[tuple[str, int, bool, dict, list[int] | None]]:
    """(label, op, turn, field changes, code words) around every listed check."""
    receive, transmit, listen = regs.OP_RECEIVE, regs.OP_TRANSMIT, regs.OP_LISTEN
    long_code = encode_code_words(msequence(7))
    code_16 = encode_code_words(CODE_16)
    code_8 = code_with({0: 0b01, 3: 0b01, 4: 0b11, 7: 0b01})
    cases = [
        ("L 7", receive, False, {"L": 7, "PEAK": 0}, None),
        ("L 8", receive, False, {"L": 8, "PEAK": 0}, None),
        ("zero code within L", receive, False, {}, code_with({8: 0b01, 20: 0b11})),
        ("only 10 chips", receive, False, {}, code_with({k: 0b10 for k in range(8)})),
        ("last chip only", receive, False, {}, code_with({7: 0b11})),
        ("M 3", receive, False, {"M": 3}, None),
        ("M 4", receive, False, {"M": 4}, None),
        ("M 16", receive, False, pattern_fields((1, -1) * 8, 16), None),
        ("M 17", receive, False, {"M": 17}, None),
        # pattern against silence and against the preamble running into it
        ("match 0", receive, False, {"MATCH": 0}, None),
        ("silence window agreement 5 at match 6", receive, False, pattern_fields((-1, 0, 0, -1, 0, 0, 1, -1), 6),
         None),
        ("silence window agreement 5 at match 5", receive, False, pattern_fields((-1, 0, 0, -1, 0, 0, 1, -1), 5),
         None),
        ("one step off at match 4", receive, False, pattern_fields((1, 1, 0, 0), 4), None),
        ("one step off at match 5", receive, False, pattern_fields((1, 1, 0, 0), 5), None),
        ("sign off only at match 8", receive, False, pattern_fields((-1,) * 8, 8), None),
        ("silence window one step off at match 4", receive, False, pattern_fields((1, -1, 1, 0, 0), 4), None),
        ("silence window one step off at match 5", receive, False, pattern_fields((1, -1, 1, 0, 0), 5), None),
        ("preamble agreement 7 at match 8", receive, False, pattern_fields((1, 1, 1, 1, -1, -1, -1, -1), 8), None),
        ("preamble agreement 7 at match 7", receive, False, pattern_fields((1, 1, 1, 1, -1, -1, -1, -1), 7), None),
        ("preamble agreement 15 at match 15", receive, False, pattern_fields((1, -1) * 8, 15), None),
        ("transmit ignores the pattern checks", transmit, False, pattern_fields((1, 0, 0, 0), 3), None),
        ("turnaround pattern agreement at match", transmit, True, pattern_fields((1, 1, 1, 1, -1, -1, -1, -1), 7),
         None),
        ("accumulate 0", receive, False, {"ACC": 0}, None),
        ("accumulate 1", receive, False, {"ACC": 1}, None),
        ("accumulate 2", receive, False, {"ACC": 2}, None),
        ("lock 14 at accumulate 16", receive, False, {"ACC": 16, "LOCK": 14}, None),
        ("lock 15 at accumulate 16", receive, False, {"ACC": 16, "LOCK": 15}, None),
        ("accumulate 1024", receive, False, {"ACC": 1024}, None),
        ("accumulate 1025", receive, False, {"ACC": 1025}, None),
        # accumulation count against the nonzero chips of the code
        ("8 chips accumulate 1", receive, False, {"ACC": 1}, encode_code_words(FULL_CODE_8)),
        ("5 chips accumulate 1", receive, False, {"ACC": 1}, None),
        ("5 chips accumulate 2", receive, False, {"ACC": 2}, None),
        ("4 chips accumulate 1", receive, False, {"ACC": 1}, code_8),
        ("4 chips accumulate 2", receive, False, {"ACC": 2}, code_8),
        ("1 chip accumulate 7", receive, False, {"ACC": 7}, code_with({3: 0b11})),
        ("1 chip accumulate 8", receive, False, {"ACC": 8}, code_with({3: 0b11})),
        ("2 chips accumulate 3", receive, False, {"ACC": 3}, code_with({0: 0b01, 5: 0b11})),
        ("2 chips accumulate 4", receive, False, {"ACC": 4}, code_with({0: 0b01, 5: 0b11})),
        # peak fraction floor
        ("fraction 0x2F", receive, False, sidelobe(0x2F, 0), None),
        ("fraction 0x30", receive, False, sidelobe(0x30, 0), None),
        ("transmit ignores the fraction", transmit, False, sidelobe(0x2F, 0), None),
        ("turnaround fraction 0x2F", transmit, True, sidelobe(0x2F, 0), None),
        ("turnaround fraction 0x30", transmit, True, sidelobe(0x30, 0), None),
        # code sidelobe against the peak fraction, R(1)/R(0) = -3/5 for the base code
        ("sidelobe 0.6 at fraction 0x40", receive, False, sidelobe(0x40, 16), None),
        ("sidelobe 0.6 at fraction 0x9F", receive, False, sidelobe(0x9F, 16), None),
        ("sidelobe 0.6 at fraction 0xA1", receive, False, sidelobe(0xA1, 16), None),
        ("sidelobe 0.6 at fraction 0xA2", receive, False, sidelobe(0xA2, 16), None),
        ("sidelobe 0.6 at fraction 0xA1 in a window of 1", receive, False, sidelobe(0xA1, 1), None),
        ("sidelobe outside a window of 0", receive, False, sidelobe(0x40, 0), None),
        ("lag 16 sidelobe at window 121", receive, False, sidelobe(0x84, 121, L=127, ACC=4, PEAK=0),
         code_with({0: 0b01, 16: 0b01})),
        ("lag 16 sidelobe at window 120", receive, False, sidelobe(0x84, 120, L=127, ACC=4, PEAK=0),
         code_with({0: 0b01, 16: 0b01})),
        ("lag 16 sidelobe at fraction 0x87", receive, False, sidelobe(0x87, 1023, L=127, ACC=4, PEAK=0),
         code_with({0: 0b01, 16: 0b01})),
        ("lag 16 sidelobe at fraction 0x88", receive, False, sidelobe(0x88, 1023, L=127, ACC=4, PEAK=0),
         code_with({0: 0b01, 16: 0b01})),
        ("3 chips accumulate 2", receive, False, {"ACC": 2}, code_with({0: 0b01, 1: 0b01, 7: 0b11})),
        ("3 chips accumulate 3", receive, False, {"ACC": 3}, code_with({0: 0b01, 1: 0b01, 7: 0b11})),
        ("7 chips and a 10 chip accumulate 1", receive, False, {"ACC": 1},
         code_with({k: 0b10 if k == 4 else 0b11 for k in range(8)})),
        ("7 chips accumulate 2", receive, False, {"ACC": 2}, code_with({k: 0b01 for k in range(1, 8)})),
        ("chips from L on not counted", receive, False, {"ACC": 1},
         code_with({**{k: 0b01 for k in range(8, 24)}, 0: 0b01})),
        ("8 chips of 127 accumulate 1", receive, False, {"L": 127, "PEAK": 0, "ACC": 1},
         code_with({k: 0b11 for k in range(119, 127)})),
        ("7 chips of 127 accumulate 1", receive, False, {"L": 127, "PEAK": 0, "ACC": 1},
         code_with({k: 0b11 for k in range(120, 127)})),
        ("7 chips of 127 accumulate 2", receive, False, {"L": 127, "PEAK": 0, "ACC": 2},
         code_with({k: 0b11 for k in range(120, 127)})),
        ("transmit ignores the chip count", transmit, False, {"ACC": 1}, code_8),
        ("turnaround 4 chips accumulate 1", transmit, True, {"ACC": 1}, code_8),
        ("turnaround 4 chips accumulate 2", transmit, True, {"ACC": 2}, code_8),
        ("peak 63 at L 8", receive, False, {"PEAK": 63}, None),
        ("peak 64 at L 8", receive, False, {"PEAK": 64}, None),
        ("peak 1015 at L 127", receive, False, {"L": 127, "PEAK": 1015}, long_code),
        ("peak 1016 at L 127", receive, False, {"L": 127, "PEAK": 1016}, long_code),
        ("transmit L 7", transmit, False, {"L": 7}, None),
        ("transmit zero code", transmit, False, {}, code_with({})),
        ("transmit M 3", transmit, False, {"M": 3}, None),
        ("transmit M 17", transmit, False, {"M": 17}, None),
        ("preamble 15", transmit, False, {"NPRE": 15}, None),
        ("preamble 16", transmit, False, {"NPRE": 16}, None),
        ("transmit ignores accumulate 0", transmit, False, {"ACC": 0}, None),
        ("turnaround accumulate 0", transmit, True, {"ACC": 0}, None),
        ("turnaround peak 64", transmit, True, {"PEAK": 64}, None),
        ("turnaround valid", transmit, True, {}, None),
        ("Ts 19", listen, False, {"TS": 19}, None),
        ("Ts 20", listen, False, {"TS": 20}, None),
        ("Ts 1000", listen, False, {"TS": 1000, "TW": 100, "TSTEP": 20, "PG": 1}, None),
        ("Ts 1001", listen, False, {"TS": 1001, "TW": 100, "TSTEP": 20}, None),
        ("tstep 0", listen, False, {"TSTEP": 0}, None),
        ("tstep 1", listen, False, {"TSTEP": 1}, None),
        ("tstep 20", listen, False, {"TS": 100, "TSTEP": 20}, None),
        ("tstep 21", listen, False, {"TS": 100, "TSTEP": 21}, None),
        ("tstep equal to Ts", listen, False, {"TS": 20, "TSTEP": 20}, None),
        ("Tw 3", listen, False, {"TW": 3}, None),
        ("Tw 4", listen, False, {"TW": 4}, None),
        ("Tw 100", listen, False, {"TS": 200, "TW": 100}, None),
        ("Tw 101", listen, False, {"TS": 200, "TW": 101}, None),
        ("PG 0", listen, False, {"PG": 0}, None),
        ("PG 63", listen, False, {"PG": 63, "TS": 20}, None),
        # DE sample delay bound
        ("DE delay 4", listen, False, {"DE_DELAY": 4}, None),
        ("DE delay 5", listen, False, {"DE_DELAY": 5}, None),
        # Ts - Tw - 2 tstep against DE delay + reset + 3
        ("downward gap equal", listen, False, {"TS": 50, "TW": 10, "TSTEP": 5, "DE_DELAY": 20, "RESET": 7}, None),
        ("downward gap short", listen, False, {"TS": 50, "TW": 10, "TSTEP": 5, "DE_DELAY": 21, "RESET": 7}, None),
        ("downward gap R7 case", listen, False, {"TS": 44, "TW": 30, "TSTEP": 5, "DE_DELAY": 8, "RESET": 2,
                                                 "DUMP": 2}, None),
        # Ts + tstep - Tw against the dump pulse
        ("dump fits", listen, False, {"TS": 40, "TSTEP": 1, "TW": 10, "DUMP": 31}, None),
        ("dump too long", listen, False, {"TS": 40, "TSTEP": 1, "TW": 11, "DUMP": 31}, None),
        # sequence blocks
        ("K 64 at L 16", receive, False, {"L": 16, "PEAK": 0, "K": 64}, code_16),
        ("K 65 at L 16", receive, False, {"L": 16, "PEAK": 0, "K": 65}, code_16),
        ("K 1 at L 15", receive, False, {"L": 15, "PEAK": 0, "K": 1}, code_16),
        ("K 127 at L 127", receive, False, {"L": 127, "PEAK": 0, "K": 127}, long_code),
        ("transmit K 64 at L 8", transmit, False, {"K": 64}, None),
        ("transmit K 65", transmit, False, {"K": 65}, None),
        ("turnaround K 1 at L 8", transmit, True, {"K": 1}, None),
        # receive payload layout, S >= 3 N + 32 (B + 1), G >= 8 L K + 1200 and G >= 8 L (K + 2) + 8
        ("payload S 256 B 1 W 8", receive, False, payload(256, 1, 8, 1200), None),
        ("payload S 255 B 1 W 8", receive, False, payload(255, 1, 8, 1200), None),
        ("payload S 736 B 16 W 63", receive, False, payload(736, 16, 63, 1200), None),
        ("payload S 735 B 16 W 63", receive, False, payload(735, 16, 63, 1200), None),
        ("payload S 3112 B 1 at L 127", receive, False, payload(3112, 1, 8, 67064, L=127, PEAK=0), long_code),
        ("payload S 3111 B 1 at L 127", receive, False, payload(3111, 1, 8, 67064, L=127, PEAK=0), long_code),
        ("payload B 0", receive, False, payload(800, 0, 8, 1200), None),
        ("payload B 17", receive, False, payload(800, 17, 8, 1200), None),
        ("payload W 0", receive, False, payload(800, 1, 0, 1200), None),
        ("payload gap 1199", receive, False, payload(256, 1, 8, 1199), None),
        ("payload gap 1456 with K 2", receive, False, payload(448, 1, 8, 1456, L=16, PEAK=0, K=2), code_16),
        ("payload gap 1455 with K 2", receive, False, payload(448, 1, 8, 1455, L=16, PEAK=0, K=2), code_16),
        ("no payload with bad layout", receive, False, payload(0, 0, 0, 0), None),
        # the silence rule binds over the first-path budget from L = 75 on
        ("payload gap 67064 with K 64 at L 127", receive, False,
         payload(3112, 1, 8, 67064, L=127, PEAK=0, K=64), long_code),
        ("payload gap 67063 with K 64 at L 127", receive, False,
         payload(3112, 1, 8, 67063, L=127, PEAK=0, K=64), long_code),
        ("payload gap 2040 at L 127", receive, False, payload(3112, 1, 8, 2040, L=127, PEAK=0), long_code),
        ("payload gap 2039 at L 127", receive, False, payload(3112, 1, 8, 2039, L=127, PEAK=0), long_code),
        ("payload gap 1048575", receive, False, payload(256, 1, 8, 1048575), None),
        # transmit payload layout, S >= 3 N + 32 (B + 1) and G >= 8 L (K + 2) + 8
        ("transmit payload S 352 B 4", transmit, False, payload(352, 4, 0, 136), None),
        ("transmit payload S 351 B 4", transmit, False, payload(351, 4, 0, 136), None),
        ("transmit payload B 0", transmit, False, payload(352, 0, 0, 136), None),
        ("transmit payload B 17", transmit, False, payload(800, 17, 0, 136), None),
        ("transmit payload gap 136", transmit, False, payload(352, 4, 0, 136), None),
        ("transmit payload gap 135", transmit, False, payload(352, 4, 0, 135), None),
        ("transmit payload gap 328 K 3", transmit, False, payload(352, 4, 0, 328, K=3), None),
        ("transmit payload gap 327 K 3", transmit, False, payload(352, 4, 0, 327, K=3), None),
        ("transmit payload gap 67064 K 64 L 127", transmit, False, payload(3208, 4, 0, 67064, L=127, K=64), long_code),
        ("transmit payload gap 67063 K 64 L 127", transmit, False, payload(3208, 4, 0, 67063, L=127, K=64), long_code),
        ("transmit payload S 3208 B 4 L 127", transmit, False, payload(3208, 4, 0, 2040, L=127), long_code),
        ("transmit payload S 3207 B 4 L 127", transmit, False, payload(3207, 4, 0, 2040, L=127), long_code),
        ("turnaround payload under the receive rule", transmit, True, payload(255, 1, 8, 1200), None),
        ("turnaround payload valid", transmit, True, payload(256, 1, 8, 1200), None),
    ]
    return cases


# last refused and first accepted setting of the two peak fraction rules, judged on the model
FRACTION_BOUNDARIES = {
    "fraction 0x2F": False,
    "fraction 0x30": True,
    "turnaround fraction 0x2F": False,
    "turnaround fraction 0x30": True,
    "sidelobe 0.6 at fraction 0xA1": False,
    "sidelobe 0.6 at fraction 0xA2": True,
    "sidelobe 0.6 at fraction 0xA1 in a window of 1": False,
    "lag 16 sidelobe at fraction 0x87": False,
    "lag 16 sidelobe at fraction 0x88": True,
}


def test_fraction_boundaries_model():
    base, base_code = base_values()
    cases = {label: (op, turn, changes, code) for label, op, turn, changes, code in directed_cases()}
    failures = []
    for label, accepted in FRACTION_BOUNDARIES.items():
        op, turn, changes, code = cases[label]
        values = dict(base)
        for name, value in changes.items():
            regs.put_field(values, name, value)
        errors = regs.config_errors(op, values, code if code is not None else base_code, turn)
        if accepted == bool(errors):
            failures.append(f"{label}: {'refused' if errors else 'accepted'} {errors}")
    assert not failures, "; ".join(failures)


def random_cases(rng: random.Random, count: int) -> list[tuple[str, int, bool, dict, list[int] | None]]:
    choices = {
        "L": [0, 7, 8, 9, 31, 126, 127],
        "M": [0, 3, 4, 5, 15, 16, 17, 31],
        "ACC": [0, 1, 2, 1023, 1024, 1025, 2047],
        "NPRE": [0, 15, 16, 17, 4095],
        "TS": [19, 20, 21, 44, 100, 999, 1000, 1001, 1023],
        "TSTEP": [0, 1, 2, 5, 19, 20, 21, 31],
        "TW": [0, 3, 4, 5, 30, 99, 100, 101, 127],
        "PG": [0, 1, 2, 63],
        "DE_DELAY": [0, 1, 5, 8, 60, 255],
        "DUMP": [0, 1, 2, 20, 31],
        "RESET": [0, 1, 2, 31],
        "K": [0, 0, 1, 64, 65],
        "SYMBOL": [0, 16, 63, 64, 4095],
        "BURST": [0, 1, 4, 16, 17],
    }
    cases = []
    for number in range(count):
        op = rng.choice([regs.OP_RECEIVE, regs.OP_TRANSMIT, regs.OP_LISTEN])
        turn = op == regs.OP_TRANSMIT and rng.random() < 0.3
        names = ["L", "M", "ACC", "NPRE", "K", "SYMBOL", "BURST"] if op != regs.OP_LISTEN else ["TS", "TSTEP", "TW", "PG", "DE_DELAY",
                                                                          "DUMP", "RESET"]
        changes = {name: rng.choice(choices[name]) for name in rng.sample(names, rng.randint(1, 3))}
        length = changes.get("L", 8)
        if op != regs.OP_LISTEN and rng.random() < 0.5:
            changes["PEAK"] = max(0, min(1023, 8 * length + rng.choice([-1, 0, 1])))
        code = None
        if op != regs.OP_LISTEN and rng.random() < 0.4:
            code = code_with({k: rng.choice([0b00, 0b01, 0b10, 0b11]) for k in range(128) if rng.random() < 0.1})
        cases.append((f"random {number}", op, turn, changes, code))
    return cases


@cocotb.test()
async def config_checks_refuse(dut):
    tb, instances = await bench(dut)
    instance = instances[0]
    keep_adc_valid(tb, instance, cycles=200_000)
    rng = random.Random(SEED + 1)
    base, base_code = base_values()
    await instance.load(base, base_code)
    current_code = list(base_code)

    for label, op, turn, changes, code in directed_cases() + random_cases(rng, 120):
        values = dict(base)
        for name, value in changes.items():
            regs.put_field(values, name, value)
        words = code if code is not None else base_code
        for index, word in enumerate(words):
            if word != current_code[index]:
                await instance.write(regs.WINDOW_BY_NAME["CODE"].first + 4 * index, word)
        current_code = list(words)
        for name, value in values.items():
            if instance.model.values[name] != value:
                await instance.write(name, value)
        # a directed case with blocks starts from a fresh high-water mark
        if "K" in changes and not label.startswith("random"):
            await instance.write(regs.WINDOW_BY_NAME["KEY"].first, 0)

        instance.model.busy = False
        command = regs.Command(op, regs.WHEN_NOW, turn)
        outcome = instance.model.judge(command)
        await instance.command(op, turn=turn)
        state = await instance.state()
        if outcome.kind == "accepted":
            assert state["op"] in (op, 0) and state["frame"] == instance.model.frame, (label, state)
            await instance.abort()
            value = await instance.status()
            assert value & status("CFG_ERR") == 0, f"{label}: refused with CFG_ERR, the model accepts"
            assert value & status("ABORTED", "OP_END") == status("ABORTED", "OP_END"), (
                f"{label}: STATUS {regs.status_names(value)}")
        else:
            value = await instance.status()
            assert value == status("CFG_ERR"), (
                f"{label}: STATUS {regs.status_names(value)}, the model refuses: {', '.join(outcome.errors)}")
            assert state["op"] == 0 and state["frame"] == instance.model.frame, (label, state)
        await instance.clear_status()


# pulse peak in ADC steps at the top of the level range of the invariant, and the model
# positions of largest error there with four nonzero chips and two accumulated symbols
CHIP_MINIMUM_PEAK = 31.0
CHIP_MINIMUM_POSITIONS = [(0, 48), (0, 54), (1, 40), (2, 16)]
# (code, accumulated symbols, lowest pulse peak) at the boundary of the chip rule
CHIP_MINIMUM_CODES = {
    "four chips": (CODE_8, 2, 25.0),
    "three chips": ((1, 0, 0, 1, 0, 0, -1, 0), 3, 27.0),
    "two chips": ((1, 0, 0, -1, 0, 0, 0, 0), 4, 29.0),
}


def chip_minimum_config(acc_symbols: int, code=CODE_8):
    """L = 8, seeded about 30 symbols before the pattern."""
    return track_config(code=code, peak_tap=20, preamble=45, pattern=PATTERN, match_min=len(PATTERN),
                        acc_symbols=acc_symbols, lock_symbols=max(acc_symbols - 2, 0), warmup=2, dwell=1,
                        noise_mult=0x40, peak_frac=0x60, noise_log2=6, sb_window=8, sfd_timeout=1400)


@pytest.mark.parametrize("chips", list(CHIP_MINIMUM_CODES))
@pytest.mark.parametrize("level", ["lowest", "top"])
def test_chip_minimum_levels_model(chips, level):
    code, acc_symbols, lowest = CHIP_MINIMUM_CODES[chips]
    peak = lowest if level == "lowest" else CHIP_MINIMUM_PEAK
    cfg = chip_minimum_config(acc_symbols, code)
    spacing = GRID_FRACTIONS // ANTENNAS
    failures = []
    errors = []
    for lane in range(LANES):
        for first in range(0, spacing, 2):
            positions = [(lane, first + spacing * index) for index in range(ANTENNAS)]
            link = position_link(cfg, positions, adc_gain=peak)
            frame = make_frame(cfg, link, BOOT_TIME, lead_symbols=LEAD_SYMBOLS)
            for index, outcome in enumerate(model_receive(frame)):
                if not outcome.committed:
                    failures.append(f"lane {lane} fraction {positions[index][1]}: {outcome.events}")
                    continue
                error = arrival_error(frame, outcome.timestamp, index)
                errors.append(error)
                if abs(error) > INVARIANT_UNITS:
                    failures.append(f"lane {lane} fraction {positions[index][1]}: {error:+.2f} units")
    print(f"\n{chips}, pulse peak {peak}: {len(errors)} positions, "
          f"error from {min(errors, default=0):+.2f} to {max(errors, default=0):+.2f} units")
    report(failures)


@cocotb.test()
async def accumulation_chip_minimum(dut):
    tb = await boot(dut)
    short = chip_minimum_config(1)
    enough = chip_minimum_config(2)

    # one accumulated symbol of four nonzero chips is refused
    model = RegisterFile()
    for address, value in short.registers().items():
        model.write(address, value)
    outcome = model.judge(regs.Command(regs.OP_RECEIVE, regs.WHEN_NOW, False))
    assert outcome.kind == "config", f"the model gives {outcome.kind} for RX_ACC 1"
    await each(tb.antennas, configure, short)
    await each(tb.antennas, lambda antenna: antenna.command("RECEIVE"))
    failures = []
    for index, antenna in enumerate(tb.antennas):
        value = await antenna.read("STATUS")
        if value != model.status:
            failures.append(f"antenna {index}: STATUS {regs.status_names(value)}, "
                            f"model {regs.status_names(model.status)}")
        await antenna.clear_status()
    report(failures)

    # two are accepted and hold the invariant
    model.reset()
    for address, value in enough.registers().items():
        model.write(address, value)
    assert model.judge(regs.Command(regs.OP_RECEIVE, regs.WHEN_NOW, False)).kind == "accepted"
    await each(tb.antennas, lambda antenna: antenna.write_address(RX_ACC, enough.registers()[RX_ACC]))
    link = position_link(enough, CHIP_MINIMUM_POSITIONS, adc_gain=CHIP_MINIMUM_PEAK)
    frame = make_frame(enough, link, player_start(tb), lead_symbols=LEAD_SYMBOLS)
    model_receive(frame)
    for index, position in enumerate(CHIP_MINIMUM_POSITIONS):
        assert position_of(frame, index) == position, f"antenna {index} at {position_of(frame, index)}"
    require(frame, lambda outcome: outcome.committed, "the model frame does not commit")
    await receive_frame(tb, frame, configure_first=False)
    failures = await check_receive(tb, frame, range(ANTENNAS))
    failures += await check_physics(dut, tb, frame, link, limit=INVARIANT_UNITS)
    report(failures)


KEY_BASE = regs.WINDOW_BY_NAME["KEY"].first
TX_COUNTER = KEY_BASE + 0x10
RX_COUNTER = KEY_BASE + 0x20


async def write_counter(instance: Instance, address: int, value: int) -> None:
    for word in range(4):
        await instance.write(address + 4 * word, (value >> (32 * word)) & 0xFFFFFFFF)


@cocotb.test()
async def key_window_marks(dut):
    tb, instances = await bench(dut)
    instance = instances[1]
    keep_adc_valid(tb, instance, cycles=100_000)
    base, _ = base_values()
    values = dict(base)
    regs.put_field(values, "L", 16)
    regs.put_field(values, "PEAK", 0)
    regs.put_field(values, "K", 4)
    await instance.load(values, encode_code_words(CODE_16))
    top = 1 << 128

    async def start(label: str, op: int, wanted: str, turn: bool = False, tx: int | None = None,
                    rx: int | None = None) -> None:
        if tx is not None:
            await write_counter(instance, TX_COUNTER, tx)
        if rx is not None:
            await write_counter(instance, RX_COUNTER, rx)
        instance.model.busy = False
        outcome = instance.model.judge(regs.Command(op, regs.WHEN_NOW, turn))
        assert outcome.kind == wanted, f"{label}: the model gives {outcome.kind} {outcome.errors}, the spec {wanted}"
        await instance.command(op, turn=turn)
        value = await instance.status()
        if wanted == "accepted":
            assert value & status("CFG_ERR") == 0, f"{label}: refused with CFG_ERR, mark {instance.model.mark:#x}"
            await instance.abort()
            value = await instance.status()
            assert value & status("ABORTED", "OP_END") == status("ABORTED", "OP_END"), (
                f"{label}: STATUS {regs.status_names(value)}")
        else:
            assert value == status("CFG_ERR"), f"{label}: STATUS {regs.status_names(value)}, expected CFG_ERR"
        await instance.clear_status()

    # ranges above the mark, for receive and transmit
    await instance.write(KEY_BASE, 0x1234_5678)
    await start("receive at 10", regs.OP_RECEIVE, "accepted", rx=10)
    await start("receive at 13 below 14", regs.OP_RECEIVE, "config", rx=13)
    await start("receive at 14", regs.OP_RECEIVE, "accepted", rx=14)
    await start("transmit at 17 below 18", regs.OP_TRANSMIT, "config", tx=17)
    await start("transmit at 18", regs.OP_TRANSMIT, "accepted", tx=18)
    await start("counter write keeps the mark", regs.OP_RECEIVE, "config", rx=21)

    # any key word, even with every strobe low, clears the mark
    await instance.write(KEY_BASE + 12, 0xFFFF_FFFF, strobe=0)
    await start("receive at 0 after a key write", regs.OP_RECEIVE, "accepted", rx=0)

    # the range may end at 2^128 but not beyond, and a mark of 2^128 refuses every range
    await instance.write(KEY_BASE + 4, 0)
    await start("receive range past 2^128", regs.OP_RECEIVE, "config", rx=top - 3)
    await start("receive range up to 2^128", regs.OP_RECEIVE, "accepted", rx=top - 4)
    await start("receive below a mark of 2^128", regs.OP_RECEIVE, "config", rx=top - 1)
    await start("transmit below a mark of 2^128", regs.OP_TRANSMIT, "config", tx=top - 1)
    regs.put_field(values, "K", 0)
    await instance.write("STS_CFG", values["STS_CFG"])
    await start("K 0 ignores the mark", regs.OP_RECEIVE, "accepted")
    regs.put_field(values, "K", 4)
    await instance.write("STS_CFG", values["STS_CFG"])

    # a turnaround receive range must start at or after the end of the transmit range
    await instance.write(KEY_BASE + 8, 0)
    await start("turnaround receive below the transmit end", regs.OP_TRANSMIT, "config", turn=True, tx=100, rx=103)
    await start("turnaround receive range past 2^128", regs.OP_TRANSMIT, "config", turn=True, rx=top - 3)
    await start("turnaround receive at the transmit end", regs.OP_TRANSMIT, "accepted", turn=True, rx=104)
    await start("transmit below the turnaround mark", regs.OP_TRANSMIT, "config", tx=107)
    await start("transmit at the turnaround mark", regs.OP_TRANSMIT, "accepted", tx=108)

    # reset clears the mark
    await reset_pulse(tb, instance)
    await instance.load(values, encode_code_words(CODE_16))
    await write_counter(instance, TX_COUNTER, 0)
    await start("transmit at 0 after reset", regs.OP_TRANSMIT, "accepted", tx=0)


# results, frame numbers and shadowing


@cocotb.test()
async def shadow_and_captures(dut):
    tb, instances = await bench(dut, start_time=(1 << 40) - 800 * CYCLE_STEP)
    instance = instances[3]
    model = instance.model
    first = tx_config(ant_delay=100)
    second = tx_config(code=(0, 0, 1, 1, -1, 0, 1, 0, 0, -1), preamble=18, pattern=(-1, 1, 0, 1, -1), ant_delay=300)
    await instance.load(tx_values(first), first.code_words())
    trace = Trace(tb, instance.antenna).start()

    async def start_transmit():
        outcome = model.judge(regs.Command(regs.OP_TRANSMIT, regs.WHEN_NOW, False))
        response = await instance.command(regs.OP_TRANSMIT)
        return outcome, response

    outcome, command = await start_transmit()
    assert outcome.kind == "accepted"
    first_chip0 = immediate_chip0_of(command.tb_time)
    await tb.cycles(50)
    # the staging copy reads back, the running frame keeps the active copy
    await instance.load(tx_values(second), second.code_words())
    await compare_all(instance, hardware=False)
    outcome, _ = await start_transmit()
    assert outcome.kind == "busy"
    active = active_transmit(model)
    assert active == first
    await wait_status(tb, instance, status("TX_DONE"))
    model.busy = False
    await instance.expect_status("BUSY", "TX_DONE", "OP_END")
    assert trace.pulses(first=command.cycle) == expected_pulses(active, first_chip0)

    first_timestamp = tx_timestamp(active, first_chip0)
    await instance.check("TX_TS_HI", 0)
    await instance.check("TX_TS_LO", first_timestamp & 0xFFFFFFFF)
    await instance.check("TX_TS_HI", first_timestamp >> 32)

    await instance.write("IRQ_EN", status("TX_DONE"))
    outcome, command = await start_transmit()
    active = active_transmit(model)
    assert outcome.kind == "accepted" and active == second
    second_chip0 = immediate_chip0_of(command.tb_time)
    second_timestamp = tx_timestamp(active, second_chip0)
    assert second_timestamp >> 32 != first_timestamp >> 32
    # the marker lies in cycle x, the group commits at the end of x + 1
    marker_cycle = command.cycle + 20 + CHIP_UNITS * active.chips_per_frame // CYCLE_STEP
    response = await read_at(tb, instance, marker_cycle + 1, "TX_TS_LO")
    await instance.check("TX_TS_HI", first_timestamp >> 32)
    await tb.cycles(2)
    trace.stop()
    assert response.data == first_timestamp & 0xFFFFFFFF, "a read in the commit cycle must return the old low word"
    assert trace.value(marker_cycle + 1, "irq") == 0 and trace.value(marker_cycle + 2, "irq") == 1
    await instance.expect_status("TX_DONE", "OP_END")
    assert trace.pulses(first=command.cycle) == expected_pulses(active, second_chip0)
    # the high word stays as captured until the low word is read again
    await instance.check("TX_TS_HI", first_timestamp >> 32)
    await instance.check("TX_TS_LO", second_timestamp & 0xFFFFFFFF)
    await instance.check("TX_TS_HI", second_timestamp >> 32)
    assert (await instance.read("TX_INFO")).data == (1 << 16 | model.frame)


@cocotb.test()
async def frame_numbers_and_listen(dut):
    tb, instances = await bench(dut)
    instance = instances[2]
    keep_adc_valid(tb, instance)
    cfg = tx_config()
    sweep = led_values(gain=2)
    await instance.load({**rx_values(cfg), **tx_values(cfg), **sweep,
                             "TURN_DELAY": 2000 * CYCLE_STEP}, cfg.code_words())
    trace = Trace(tb, instance.antenna).start()

    await instance.command(regs.OP_TRANSMIT)
    await wait_status(tb, instance, status("TX_DONE"))
    await instance.expect_status("TX_DONE", "OP_END")
    assert (await instance.read("TX_INFO")).data == (1 << 16 | 1)

    # a refused start takes no number
    await instance.write("CODE_CFG", 0)
    await instance.command(regs.OP_RECEIVE)
    await instance.expect_status("CFG_ERR")
    assert (await instance.state())["frame"] == 1
    await instance.write("CODE_CFG", cfg.code_cfg())

    # listen: ADE fails during the sweep and reads back afterwards
    await instance.check("LED_START_HI", 0)
    command = await instance.command(regs.OP_LISTEN)
    await instance.read(0x1000, error=True)
    assert (await instance.state())["op"] == 3
    await wait_status(tb, instance, status("LISTEN_DONE"))
    await instance.expect_status("LISTEN_DONE", "OP_END")
    assert (await instance.read("LED_INFO")).data == (1 << 16 | 2)
    positions = LedConfig.from_registers(sweep["LED_CFG0"], sweep["LED_CFG1"], sweep["LED_CFG2"]).positions
    # through the end of the last word, whose counts above N read as zero
    locations = -(-(positions + 1) // 8) * 8
    counts = [(await instance.read(0x1000 + 4 * index)).data for index in range(locations)]
    assert all(count <= 2 for count in counts[:positions]), counts
    assert counts[positions:] == [0] * (locations - positions), counts
    await instance.check(0x1FFC, 0)
    result = (await instance.read("LED_RESULT")).data
    maximum = max(counts)
    assert result >> 26 == maximum and (result >> 16) & 0x3FF == counts.index(maximum), hex(result)
    assert result & 0x3FF <= counts.index(maximum)
    sweep_start = await instance.read_time("LED_START_LO")
    rise = trace.first_high("rf_listen_on", command.cycle)
    assert 0 <= time_difference(sweep_start, trace.value(rise, "tb_time")) < CYCLE_STEP

    # turnaround: the armed receive takes the next number
    await instance.command(regs.OP_TRANSMIT, turn=True)
    await instance.command(regs.OP_LISTEN)
    assert (await instance.state())["frame"] == 3
    await wait_status(tb, instance, status("TX_DONE"))
    assert (await instance.state())["frame"] == 4
    assert (await instance.read("TX_INFO")).data == (1 << 16 | 3)
    await instance.abort()
    trace.stop()
    await instance.expect_status("BUSY", "TX_DONE", "ABORTED", "OP_END")

    # every group and the ADE memory are gone after a reset
    await reset_pulse(tb, instance)
    await tb.cycles(2)
    await compare_all(instance)
    await instance.read(0x1000, error=True)


@cocotb.test()
async def receive_errors_end_exactly(dut):
    tb, instances = await bench(dut)
    instance = instances[1]
    keep_adc_valid(tb, instance)
    cfg = tx_config()
    await instance.load(rx_values(cfg), cfg.code_words())
    trace = Trace(tb, instance.antenna).start()

    # (preamble timeout, frame timeout, errors expected)
    for pre, frame, names in ((37, 0, ("PRE_TIMEOUT",)), (0, 45, ("FRAME_TIMEOUT",)),
                              (50, 50, ("PRE_TIMEOUT", "FRAME_TIMEOUT")), (60, 80, ("PRE_TIMEOUT",))):
        await instance.write("RX_PRE_TIMEOUT", pre)
        await instance.write("RX_FRAME_TIMEOUT", frame)
        command = await instance.command(regs.OP_RECEIVE)
        end = command.cycle + 3 + min(value for value in (pre, frame) if value)
        await until_cycle(tb, end + 8)
        start, last = high_run(trace, "rf_rx_on", command.cycle)
        assert (start, last) == (command.cycle + 3, end), (
            f"timeouts {pre}/{frame}: rf_rx_on high a + {start - command.cycle} to a + {last - command.cycle}")
        await instance.expect_status("OP_END", *names)
        state = await instance.state()
        assert state["op"] == 0 and state["phase"] == 1, state

    # timeouts written while the receive runs take effect only at the next start
    await instance.write("RX_PRE_TIMEOUT", 90)
    await instance.write("RX_FRAME_TIMEOUT", 0)
    command = await instance.command(regs.OP_RECEIVE)
    await instance.write("RX_PRE_TIMEOUT", 20)
    await instance.write("RX_FRAME_TIMEOUT", 30)
    await instance.check("RX_PRE_TIMEOUT", 20)
    await until_cycle(tb, command.cycle + 100)
    assert high_run(trace, "rf_rx_on", command.cycle) == (command.cycle + 3, command.cycle + 93)
    await instance.expect_status("OP_END", "PRE_TIMEOUT")

    # a receive without samples ends with ADC_GAP
    gap = instances[0]
    await gap.load(rx_values(cfg), cfg.code_words())
    gap_trace = Trace(tb, gap.antenna).start()
    command = await gap.command(regs.OP_RECEIVE)
    await tb.cycles(20)
    gap_trace.stop()
    trace.stop()
    await gap.expect_status("ADC_GAP", "OP_END")
    start, last = high_run(gap_trace, "rf_rx_on", command.cycle)
    assert start == command.cycle + 3 and last < start + 8


# reset


async def reset_pulse(tb, instance: Instance, cycles: int = 4) -> int:
    """Assert rst_n in the middle of a cycle and release it in the middle of a later one.

    Returns the release cycle X. The logic leaves reset at the second edge after, so cycle X + 2
    is the first cycle out of reset.
    """
    await FallingEdge(tb.clk)
    instance.antenna.handle.rst_n.value = 0
    await Timer(100, unit="ps")
    for name in ("apb_pready", "irq", "rf_rx_on", "rf_tx_on", "rf_listen_on", "tx_pulse_pos", "tx_pulse_neg",
                 "tx_fine_delay", "led_int_plus", "led_int_minus", "led_dump", "led_reset", "agc_gain",
                 "agc_gain_update"):
        assert int(getattr(instance.ports, name).value) == 0, f"{name} is not cleared at once by rst_n"
    for _ in range(cycles):
        await FallingEdge(tb.clk)
        assert int(instance.ports.apb_pready.value) == 0, "pready high in reset"
    instance.antenna.handle.rst_n.value = 1
    instance.model.reset()
    return tb.cycle_count


async def busy_instance(tb, instance: Instance, rng: random.Random) -> None:
    """Non-reset values everywhere, STATUS bits, irq high and a receive running."""
    keep_adc_valid(tb, instance)
    for register in regs.REGISTERS:
        if register.access == "RW":
            await instance.write(register.name, rng.getrandbits(32))
    for name in ("TX_BUF", "KEY"):
        window = regs.WINDOW_BY_NAME[name]
        for index in range(window.words):
            await instance.write(window.first + 4 * index, rng.getrandbits(32))
    cfg = tx_config()
    # rx_values clears STS_CFG and PAY_CFG0, so the random K and layout cannot refuse the start
    await instance.load(rx_values(cfg), cfg.code_words())
    # no searchback window, so the code's sidelobes cannot refuse the start
    await instance.write("FPD_CFG1", 0)
    # loop off, so the random shifts cannot refuse the start
    await instance.write("TRK_CFG0", 0)
    await instance.write("IRQ_EN", regs.STATUS_MASK)
    await instance.command(regs.OP_RECEIVE)
    await instance.command(regs.OP_RECEIVE)
    await instance.read("TB_LO")
    await tb.cycles(10)
    assert int(instance.ports.irq.value) == 1 and int(instance.ports.rf_rx_on.value) == 1


@cocotb.test()
async def reset_in_mid_transfer(dut):
    tb, instances = await bench(dut)
    rng = random.Random(SEED + 2)
    instance = instances[0]

    for write in (False, True):
        await busy_instance(tb, instance, rng)
        trace = Trace(tb, instance.antenna).start()
        port = instance.port
        value = 0x01234567 & regs.STATUS_MASK
        # reset in the middle of the setup phase, so the access phase waits through it
        await RisingEdge(tb.clk)
        port.drive_setup(BY_NAME["IRQ_EN"].address, write, value, 0xF, 0)
        reset = cocotb.start_soon(reset_pulse(tb, instance, cycles=5))
        await RisingEdge(tb.clk)
        port.penable.value = 1
        release = await reset
        response = await port.finish()
        assert response.cycle == release + 3, (
            f"pready in cycle X + {response.cycle - release}, expected X + 3 after the release in cycle X")
        assert not response.error
        if write:
            instance.model.write(BY_NAME["IRQ_EN"].address, value)
        else:
            assert response.data == 0, f"a read answered after the reset returned 0x{response.data:08x}"
        await tb.cycles(100)
        trace.stop()
        assert not trace.cycles_where("pready", release - 4, release + 2)
        assert not trace.cycles_where("rf_rx_on", release - 4) and not trace.cycles_where("irq", release - 4)
        await compare_all(instance)

    # the other instances ran on
    for other in instances[1:]:
        assert await other.status() == 0
        await compare_all(other)


@cocotb.test()
async def access_right_after_reset(dut):
    tb, instances = await bench(dut)
    instance = instances[3]
    port = instance.port

    # setup phase in the first cycle out of reset: no wait state
    release = await reset_pulse(tb, instance)
    await RisingEdge(tb.clk)
    await RisingEdge(tb.clk)
    port.drive_setup(BY_NAME["IRQ_EN"].address, True, 0x00800020, 0xF, 0)
    await RisingEdge(tb.clk)
    response = await port.finish()
    assert (response.cycle, response.wait_states, response.error) == (release + 3, 0, False), response
    instance.model.write(BY_NAME["IRQ_EN"].address, 0x00800020)
    await instance.check("IRQ_EN")

    # setup phase in the last cycle of reset: answered in the same cycle, one wait state
    release = await reset_pulse(tb, instance)
    await RisingEdge(tb.clk)
    port.drive_setup(BY_NAME["ID"].address, False, 0, 0, 0)
    await RisingEdge(tb.clk)
    response = await port.finish()
    assert (response.cycle, response.wait_states, response.data) == (release + 3, 1, regs.ID_VALUE), response
    await compare_all(instance)


@cocotb.test()
async def reset_during_operations(dut):
    tb, instances = await bench(dut)
    cfg = tx_config()
    transmit, listen, receive, control = instances
    for instance in instances:
        keep_adc_valid(tb, instance)
        await instance.load({**rx_values(cfg), **tx_values(cfg), **led_values(**LONG_LISTEN)},
                      cfg.code_words())
    traces = [Trace(tb, instance.antenna).start() for instance in instances]

    control_command = await control.command(regs.OP_TRANSMIT)
    await transmit.command(regs.OP_TRANSMIT)
    await listen.command(regs.OP_LISTEN)
    await receive.command(regs.OP_RECEIVE)
    await tb.cycles(150)
    assert int(transmit.ports.rf_tx_on.value) and int(listen.ports.rf_listen_on.value) and int(receive.ports.rf_rx_on.value)

    # each instance alone, while its operation runs
    releases = []
    for instance in (transmit, listen, receive):
        releases.append(await reset_pulse(tb, instance))
        await tb.cycles(30)
    await wait_status(tb, control, status("TX_DONE"))
    await tb.cycles(100)
    for trace in traces:
        trace.stop()

    for instance, release, output in zip((transmit, listen, receive), releases,
                                         ("rf_tx_on", "rf_listen_on", "rf_rx_on")):
        trace = traces[instance.index]
        assert not trace.cycles_where(output, release - 3), f"antenna {instance.index}: {output} after the reset"
        assert not trace.pulses(first=release - 3) and not trace.cycles_where("strobes", release - 3)
        assert await instance.status() == 0
        assert await instance.state() == {"op": 0, "waiting": 0, "phase": 0, "frame": 0, "reserved": 0}
        await compare_all(instance)
    await listen.read(0x1000, error=True)
    assert (await transmit.read("TX_INFO")).data == 0

    # the instance that was not reset finished its frame untouched
    chip0 = immediate_chip0_of(control_command.tb_time)
    assert traces[control.index].pulses() == expected_pulses(cfg, chip0)
    await control.expect_status("TX_DONE", "OP_END")
    assert await control.read_time("TX_TS_LO") == tx_timestamp(cfg, chip0)

    # a reset clears the committed group and the frame counter too
    await reset_pulse(tb, control)
    await tb.cycles(2)
    await compare_all(control)


@cocotb.test()
async def timebase_check_after_reset(dut):
    tb, instances = await bench(dut)
    instance = instances[1]

    # a step in the first cycle out of reset is not checked, one in the second is
    for cycle_after, flagged in ((2, False), (3, True)):
        await tb.cycles(10)
        await instance.clear_status()
        reference = await now(tb)
        # the release comes at the falling edge of cycle X = reference + 5
        release = reference[0] + 5
        jumps = cocotb.start_soon(_jumps(tb, [tb_at(reference, release + 1), tb_at(reference, release + cycle_after)]))
        await FallingEdge(tb.clk)
        instance.antenna.handle.rst_n.value = 0
        instance.model.reset()
        await until_cycle(tb, release)
        instance.antenna.handle.rst_n.value = 1
        await jumps
        await tb.cycles(4)
        expected = status("TB_JUMP") if flagged else 0
        value = await instance.status()
        assert value == expected, (f"step in cycle X + {cycle_after}: STATUS {regs.status_names(value)}")
        # the other instances saw both steps
        assert await instances[0].status() & status("TB_JUMP")
        await instances[0].clear_status()


async def _jumps(tb, times) -> None:
    """Forward steps without tb_sync in the cycles that would show the given times."""
    shift = 0
    for time in times:
        while tb.timebase.jump_pending:
            await FallingEdge(tb.clk)
        at = time_add(time, shift)
        tb.timebase.jump(time_add(at, 64 * CYCLE_STEP), at=at, sync=False)
        shift += 64 * CYCLE_STEP
    await tb.timebase.wait_jump()


CONTROL_TESTS = [
    "immediate_receive_and_abort",
    "receive_at_time",
    "start_on_sync",
    "start_while_busy",
    "start_at_operation_end",
    "command_byte_strobes",
    "abort_with_when_3_ignored",
    "timed_transmit_and_listen",
    "abort_in_each_state",
    "turnaround_exact_delay",
    "timebase_jump_ends_operations",
    "sync_marks_running_operations",
    "config_checks_refuse",
    "accumulation_chip_minimum",
    "key_window_marks",
    "shadow_and_captures",
    "frame_numbers_and_listen",
    "receive_errors_end_exactly",
    "reset_in_mid_transfer",
    "access_right_after_reset",
    "reset_during_operations",
    "timebase_check_after_reset",
]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in CONTROL_TESTS],
)
def test_control(case):
    run("test_control", testcase=case)
