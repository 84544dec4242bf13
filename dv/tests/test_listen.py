from collections import Counter

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from itc_env import (REGISTERS, Testbench, drive_write_setup, field_value, release_write, run, status_mask, time_add,
                     time_difference)
from itc_env.regmap import OPERATIONS
from model import channel, de_gen, listen
from model.receive import ListenPhase, ReceiveChain, RxConfig, msequence, port_stream_from_reception
from model.itc_model import ADE_WINDOW, ItcTop, status_bits
from model.timebase import LANES, TB_STEP, TIME_MASK, UNITS_PER_NS

CMD = REGISTERS["CMD"].address
OP_LISTEN = 3
OP_ABORT = 4
START_LATENCY_CYCLES = 2
ABORT_QUIET_CYCLES = 3
WRAP_START = (1 << 40) - 4_000 * TB_STEP
IRQ_EVENTS = status_mask("LISTEN_DONE", "LISTEN_LATE", "ABORTED", "CFG_ERR", "TB_JUMP")
# a timed listen triggers in c = a + 2, so LISTEN_LATE is set at the end of a + 6 and irq follows in a + 7
LATE_IRQ_CYCLES = 7
STATUS_ALL = 0xFFFFFFFF
# irq follows the commit of the listen group by one cycle
RESULT_SLACK_CYCLES = 1
# comparator models of the DE player and the smallest DE sample delay of each
CHANGE_LAST_MINUS = 0
CHANGE_SEEN_END = 1
CHANGE_FIRST_CLEAR = 2
SHORTEST_DE_DELAY = {CHANGE_LAST_MINUS: 2, CHANGE_SEEN_END: 3, CHANGE_FIRST_CLEAR: 5}


def cfg(ts, tstep, tw, pg, de_delay=5, dump=2, reset=2, window=6, handoff=False):
    return listen.LedConfig(ts, tstep, tw, pg, de_delay_ns=de_delay, dump_ns=dump, reset_ns=reset,
                            sb_window=window, handoff=handoff)


class Access:
    """tb_time of the cycle in which a write to one address has PREADY high."""

    def __init__(self, tb, antenna, address):
        self.tb = tb
        self.antenna = antenna
        self.address = address
        self.time = None
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        handle = self.antenna.handle
        while True:
            await FallingEdge(self.tb.clk)
            await ReadOnly()
            if (int(handle.apb_psel.value) and int(handle.apb_penable.value) and int(handle.apb_pwrite.value)
                    and int(handle.apb_pready.value) and int(handle.apb_paddr.value) == self.address):
                self.time = int(self.tb.dut.tb_time.value)
                return


class Listener:
    """One instance with its own model."""

    def __init__(self, tb, antenna):
        self.tb = tb
        self.antenna = antenna
        self.model = ItcTop()

    @property
    def name(self):
        return f"antenna {self.antenna.index}"

    async def write(self, address, value):
        await self.antenna.write_address(address, value)
        self.model.write(address, value)

    def set_comparator(self, mode):
        self.antenna.de.change_mode.value = mode

    async def configure(self, config, start_time=None):
        self.model.write_listen_config(config)
        self.antenna.de.de_delay_ns.value = config.de_delay_ns
        await self.antenna.write_address(REGISTERS["LED_CFG0"].address, config.cfg0())
        await self.antenna.write_address(REGISTERS["LED_CFG1"].address, config.cfg1())
        await self.antenna.write_address(REGISTERS["LED_CFG2"].address, config.cfg2())
        if start_time is not None:
            await self.write(REGISTERS["START_TIME_LO"].address, start_time & 0xFFFFFFFF)
            await self.write(REGISTERS["START_TIME_HI"].address, (start_time >> 32) & 0xFF)
        await self.write(REGISTERS["IRQ_EN"].address, IRQ_EVENTS)
        await self.write(REGISTERS["STATUS"].address, STATUS_ALL)

    async def command(self, op, when=0):
        access = Access(self.tb, self.antenna, CMD)
        await self.antenna.write("CMD", OP=op, WHEN=when)
        await access.task
        return access.time

    async def prepare(self, bits):
        for recorder in (self.antenna.strobe_recorder, self.antenna.event_recorder):
            await recorder.clear()
        await self.antenna.play_de(bits)

    async def wait_irq(self, cycles):
        waited = 0
        while not int(self.antenna.handle.irq.value):
            if waited > cycles:
                raise AssertionError(f"{self.name}: no interrupt within {cycles} cycles")
            await ClockCycles(self.tb.clk, 16)
            waited += 16

    async def read(self, name, error_expected=False):
        return await self.antenna.read(name, error_expected=error_expected)

    async def ade(self, count):
        values = []
        for index in range(count):
            values.append(await self.antenna.read_address(ADE_WINDOW[0] + 4 * index))
        return values


def start_timing(when, command_time, start_time=None, sync_time=None):
    """Sweep start from the spec: the listen unit sees the start 3 cycles after the CMD access."""
    unit_tb = time_add(command_time, START_LATENCY_CYCLES * TB_STEP)
    if when == 1:
        return listen.nominal_timed_start(unit_tb, start_time)
    if when == 2:
        return listen.immediate_start(sync_time)
    return listen.immediate_start(unit_tb)


def de_shown(config, start_lane, mode):
    """Per pair, whether the player shows the bit by its capture edge.

    A pair whose int_minus ends in lane e of cycle c is captured at the edge that ends
    cycle c + (e + Dde) // 3, and the player shows its bit from cycle c + wait.
    """
    shown = []
    for edges in listen.schedule(config, start_lane):
        lane = (edges.int_minus + config.tw_ns + start_lane) % LANES
        if mode == CHANGE_SEEN_END:
            wait = 1
        elif mode == CHANGE_FIRST_CLEAR:
            wait = 1 if lane == 0 else 2
        else:
            wait = 0 if lane == 0 else 1
        shown.append(wait <= (lane + config.de_delay_ns) // LANES)
    return shown


def de_captured(bits, shown):
    """The value at each capture edge, the bit of the pair or else the inverse of the previous bit."""
    captured = []
    for pair, visible in enumerate(shown):
        bit = int(bits[pair]) if pair < len(bits) else 0
        previous = int(bits[pair - 1]) if 0 < pair <= len(bits) else 0
        captured.append(bit if visible else (1 - previous if pair else 0))
    return np.array(captured, dtype=int)


def sweep_cycles(config):
    return config.sweep_ns // LANES + 200


def event_edges(times, data, bit):
    """(rise times, fall times) of one bit of the event recorder."""
    rises, falls = [], []
    previous = 0
    for time, value in zip(times, data):
        level = (int(value) >> bit) & 1
        if level and not previous:
            rises.append(int(time))
        if previous and not level:
            falls.append(int(time))
        previous = level
    return rises, falls


def unstep(times, step):
    """Recorded tb_time back on the timebase of the sweep start.

    step is (tb_time that the step cycle would have shown, forward step in units) or None.
    """
    if step is None:
        return times
    at, delta = step
    after = time_add(at, delta)
    return np.array([time_add(int(time), -delta) if time_difference(int(time), after) >= 0 else int(time)
                     for time in times], dtype=np.int64)


def after_step(time, step):
    """tb_time that a cycle of the old timebase shows after a forward step."""
    if step is None or time_difference(time, step[0]) < 0:
        return time
    return time_add(time, step[1])


def check_strobes(name, config, timing, record, step=None):
    """Every recorded mask against the model, then each pair once and no strobe overlap."""
    record = dict(record, tb_time=unstep(record["tb_time"], step))
    expected = listen.expected_masks(config, timing.start_time, timing.start_lane)
    seen = {}
    for index, time in enumerate(record["tb_time"]):
        masks = {key: int(record[key][index]) for key in ("int_plus", "int_minus", "dump", "reset")}
        seen[int(time)] = masks
        overlap = 0
        for key, mask in masks.items():
            assert not overlap & mask, f"{name}: two strobes share a nanosecond in the cycle at {int(time):#x}"
            overlap |= mask
    missing = sorted(set(expected) - set(seen))
    extra = sorted(set(seen) - set(expected))
    assert not missing, (f"{name}: {len(missing)} strobe cycles missing, first at "
                         f"{time_difference(missing[0], timing.start_time) / UNITS_PER_NS:.0f} ns from T0")
    assert not extra, (f"{name}: {len(extra)} unexpected strobe cycles, first at "
                       f"{time_difference(extra[0], timing.start_time) / UNITS_PER_NS:.0f} ns from T0")
    for time, masks in expected.items():
        assert seen[time] == masks, (f"{name}: masks {seen[time]} at "
                                     f"{time_difference(time, timing.start_time) / UNITS_PER_NS:.0f} ns, "
                                     f"expected {masks}")

    # every edge inside T0 to T0 + 2 PG N Ts
    times = record["tb_time"]
    for key in ("int_plus", "int_minus", "dump", "reset"):
        pulses = listen.edges_from_masks(times, record[key], timing.start_time)
        if pulses:
            assert pulses[0][0] >= 0 and pulses[-1][1] <= config.sweep_ns, (
                f"{name}: {key} spans {pulses[0][0]} to {pulses[-1][1]} ns, sweep {config.sweep_ns} ns")

    # every integration pair (i, pass) once, at its own nanoseconds
    for key, offset in (("int_plus", 0), ("int_minus", config.ts_ns + config.tstep_ns)):
        pulses = listen.edges_from_masks(times, record[key], timing.start_time)
        counts = Counter()
        for rise, fall in pulses:
            assert fall - rise == config.tw_ns, f"{name}: {key} pulse of {fall - rise} ns at {rise} ns"
            pair, remainder = divmod(rise - offset, 2 * config.ts_ns)
            position, off_grid = divmod(remainder, config.tstep_ns)
            assert not off_grid and position < config.positions, f"{name}: {key} at {rise} ns is off the sweep grid"
            assert listen.position_of_pair(pair, config.positions, config.pg) == position, (
                f"{name}: {key} of pair {pair} measures position {position}")
            counts[(position, pair // config.positions)] += 1
        wanted = Counter({(i, j): 1 for i in range(config.positions) for j in range(config.pg)})
        assert counts == wanted, f"{name}: {key} pairs are not each present once"


async def check_listen_on(listener, config, timing, step=None):
    times, data = await listener.antenna.event_recorder.read()
    times = unstep(times, step)
    rises, falls = event_edges(times, data, 2)
    first, last = listen.listen_on_cycles(config, timing.start_lane)
    cycle_zero = time_add(timing.start_time, -UNITS_PER_NS * timing.start_lane)
    assert rises == [time_add(cycle_zero, TB_STEP * first)], f"{listener.name}: rf_listen_on rose at {rises}"
    assert falls == [time_add(cycle_zero, TB_STEP * (last + 1))], f"{listener.name}: rf_listen_on fell at {falls}"
    return times, data


async def check_result(listener, config, timing):
    name = listener.name
    model = listener.model
    for register in ("STATUS", "LED_INFO", "LED_RESULT", "STATE"):
        value = await listener.read(register)
        expected, _ = model.read(REGISTERS[register].address)
        if register == "STATE":
            expected &= 0xFFFF0007
            value &= 0xFFFF0007
        assert value == expected, f"{name}: {register} {value:#010x}, model {expected:#010x}"
    start = await listener.antenna.read_time("LED_START_LO")
    assert start == timing.start_time, f"{name}: LED_START {start:#x}, expected T0 {timing.start_time:#x}"
    count = min(config.positions + 8, 1024)
    ade = await listener.ade(count)
    expected = [model.read(ADE_WINDOW[0] + 4 * index)[0] for index in range(count)]
    assert ade == expected, f"{name}: ADE {ade}, model {expected}"


async def run_sweep(listener, config, bits, when=0, start_time=None, check_time=True, mode=CHANGE_LAST_MINUS):
    """One sweep from command to result, checked against the model; returns (timing, outcome, irq time).

    Below the smallest DE delay of the comparator model some bits are not shown by their
    capture edge, and the model is given the values that the player drives at those edges.
    """
    listener.set_comparator(mode)
    if callable(start_time):
        await listener.configure(config)
        await listener.prepare(bits)
        command_time, start_time = await timed_command(listener, start_time)
    else:
        await listener.configure(config, start_time)
        await listener.prepare(bits)
        command_time = await listener.command(OP_LISTEN, when)
    timing = start_timing(when, command_time, start_time)
    assert not timing.late, f"{listener.name}: the model judges the start late"
    wait = sweep_cycles(config)
    if when == 1:
        wait += max(0, time_difference(timing.start_time, command_time)) // TB_STEP
    await listener.wait_irq(wait)

    shown = de_shown(config, timing.start_lane, mode)
    late = shown.count(False)
    assert int(listener.antenna.de.late_count.value) == late, (
        f"{listener.name}: the DE player missed {int(listener.antenna.de.late_count.value)} capture edges, "
        f"expected {late}")
    assert not late or config.de_delay_ns < SHORTEST_DE_DELAY[mode], (
        f"{listener.name}: {late} bits late at DE delay {config.de_delay_ns} ns")
    captured = de_captured(bits, shown) if late else bits
    outcome = listener.model.listen(captured, timing)
    assert outcome.accepted, f"{listener.name}: the model refused {config}"
    record = await listener.antenna.strobes()
    check_strobes(listener.name, config, timing, record)
    times, data = await check_listen_on(listener, config, timing)
    await check_result(listener, config, timing)

    irq_rises, _ = event_edges(times, data, 3)
    assert len(irq_rises) == 1, f"{listener.name}: irq rose {len(irq_rises)} times"
    if check_time:
        last = listen.schedule(config, timing.start_lane)[-1]
        capture = listen.capture_cycle(last.sample, timing.start_lane)
        cycle_zero = time_add(timing.start_time, -UNITS_PER_NS * timing.start_lane)
        irq_cycle = time_difference(irq_rises[0], cycle_zero) // TB_STEP
        bound = listen.ItcLed.result_cycle_bound(config, outcome.result.max_index) + RESULT_SLACK_CYCLES
        assert 0 < irq_cycle - capture <= bound, (
            f"{listener.name}: result {irq_cycle - capture} cycles after the last DE capture, at most {bound}")
    return timing, outcome, irq_rises[0]


async def refused(listener, config):
    """A start that the control unit must refuse with CFG_ERR; nothing may be driven."""
    await listener.configure(config)
    await listener.prepare(np.zeros(4, dtype=int))
    frame_before = (await listener.read("STATE")) >> 16
    await listener.command(OP_LISTEN)
    await ClockCycles(listener.tb.clk, 40)
    assert not listener.model.start_listen(), f"the model accepts {config}"
    status = await listener.read("STATUS")
    assert status & status_bits("CFG_ERR"), f"{listener.name}: {config} not refused, STATUS {status:#x}"
    assert not status & status_bits("LISTEN_DONE"), f"{listener.name}: {config} refused yet completed"
    state = await listener.read("STATE")
    assert state & 0xF == 0 and state >> 16 == frame_before, f"{listener.name}: STATE {state:#x} after a refusal"
    assert listener.antenna.strobe_recorder.count == 0, f"{listener.name}: strobes driven for a refused start"
    times, data = await listener.antenna.event_recorder.read()
    assert not event_edges(times, data, 2)[0], f"{listener.name}: rf_listen_on rose for a refused start"


def model_late(model):
    model.led.late()
    model._end("LISTEN_LATE")


async def timed_command(listener, start_at):
    """Listen start at START_TIME = start_at(t), where t is the tb_time of the CMD access.

    A dry run of the same three writes, with a CMD that starts nothing, gives their duration,
    so START_TIME can be written before the command that it belongs to.
    """
    await RisingEdge(listener.tb.clk)
    begin = listener.tb.time
    await listener.write(REGISTERS["START_TIME_LO"].address, 0)
    await listener.write(REGISTERS["START_TIME_HI"].address, 0)
    duration = time_difference(await listener.command(0, when=1), begin)

    await RisingEdge(listener.tb.clk)
    begin = listener.tb.time
    predicted = time_add(begin, duration)
    start_time = start_at(predicted)
    await listener.write(REGISTERS["START_TIME_LO"].address, start_time & 0xFFFFFFFF)
    await listener.write(REGISTERS["START_TIME_HI"].address, (start_time >> 32) & 0xFF)
    command_time = await listener.command(OP_LISTEN, when=1)
    assert command_time == predicted, (f"{listener.name}: CMD access at {command_time:#x}, "
                                       f"predicted {predicted:#x}, so the start time cannot be placed")
    return command_time, start_time


async def late_start(listener, config, start_at):
    """A timed start that must be judged late: no sweep, and the previous result stays."""
    name = listener.name
    info_before = await listener.read("LED_INFO")
    result_before = await listener.read("LED_RESULT")
    start_before = await listener.antenna.read_time("LED_START_LO")

    await listener.configure(config)
    await listener.prepare(np.zeros(4, dtype=int))
    command_time, start_time = await timed_command(listener, start_at)
    timing = start_timing(1, command_time, start_time)
    assert timing.late, f"{name}: the model does not judge START_TIME {start_time:#x} late"
    await ClockCycles(listener.tb.clk, 40)

    assert listener.model.start_listen(), f"{name}: the model refused {config}"
    model_late(listener.model)
    status = await listener.read("STATUS")
    expected, _ = listener.model.read(REGISTERS["STATUS"].address)
    assert status == expected, f"{name}: STATUS {status:#x} after a late start, model {expected:#x}"
    assert status & status_bits("LISTEN_LATE", "OP_END") == status_bits("LISTEN_LATE", "OP_END")
    state = await listener.read("STATE")
    assert state & 0xF == 0, f"{name}: STATE {state:#x} after a late start"
    assert listener.antenna.strobe_recorder.count == 0, f"{name}: strobes driven for a late start"
    times, data = await listener.antenna.event_recorder.read()
    assert not event_edges(times, data, 2)[0], f"{name}: rf_listen_on rose for a late start"
    irq_rises, _ = event_edges(times, data, 3)
    wanted = time_add(command_time, LATE_IRQ_CYCLES * TB_STEP)
    assert irq_rises == [wanted], (f"{name}: irq rose at {[time_difference(time, command_time) // TB_STEP for time in irq_rises]} "
                                   f"cycles after the command, expected {LATE_IRQ_CYCLES}")
    for index in range(min(config.positions + 8, 1024)):
        address = ADE_WINDOW[0] + 4 * index
        expected, error = listener.model.read(address)
        data = await listener.antenna.read_address(address, error_expected=error)
        assert data == expected, f"{name}: ADE position {index} reads {data} after a late start, model {expected}"
    assert await listener.read("LED_INFO") == info_before, f"{name}: LED_INFO changed by a late start"
    assert await listener.read("LED_RESULT") == result_before, f"{name}: LED_RESULT changed by a late start"
    assert await listener.antenna.read_time("LED_START_LO") == start_before, f"{name}: LED_START moved"
    return timing


async def setup(dut, start_time=0):
    tb = Testbench(dut)
    await tb.start(start_time=start_time)
    return tb, [Listener(tb, antenna) for antenna in tb.antennas]


async def all_of(*coroutines):
    tasks = [cocotb.start_soon(coroutine) for coroutine in coroutines]
    return [await task for task in tasks]


@cocotb.test()
async def target_one_decision_time(dut):
    tb, listeners = await setup(dut)
    config = cfg(100, 5, 30, 10, de_delay=5, dump=2, reset=2, window=6)
    generator = de_gen.ImpulseDeGenerator(100, 5, 30, 10, 2.0, 47.5, seed=11)
    timing, outcome, irq_time = await run_sweep(listeners[0], config, generator.sweep())
    decision = time_add(irq_time, -TB_STEP)
    elapsed_ns = time_difference(decision, timing.start_time) / UNITS_PER_NS

    # the decision is due at the sweep end, 2 PG N Ts after T0, and at most 64 cycles later
    sweep_end_ns = config.sweep_ns
    limit_ns = sweep_end_ns + 64 * LANES
    assert sweep_end_ns == 40_000, f"sweep of {sweep_end_ns} ns, the target names 40 us"
    dut._log.info(f"target 1: result committed {elapsed_ns:.0f} ns after the sweep start "
                  f"({elapsed_ns - sweep_end_ns:+.0f} ns against the sweep end, limit +{64 * LANES} ns)")
    assert sweep_end_ns <= elapsed_ns <= limit_ns, (
        f"decision {elapsed_ns:.0f} ns after the sweep start, due from {sweep_end_ns} to {limit_ns} ns")


@cocotb.test()
async def twenty_sweeps_bit_exact(dut):
    tb, listeners = await setup(dut, start_time=WRAP_START)
    rng = np.random.default_rng(20)
    rounds = [
        [cfg(100, 5, 30, 10), cfg(60, 4, 20, 3, window=0), cfg(50, 3, 12, 4, dump=0, reset=0, window=2),
         cfg(80, 7, 16, 5, de_delay=9, window=3)],
        [cfg(200, 5, 80, 2), cfg(33, 2, 8, 6, window=1), cfg(47, 6, 9, 3, de_delay=6, reset=5, window=4),
         cfg(64, 8, 20, 7)],
        [cfg(96, 3, 30, 2, window=10), cfg(25, 1, 5, 3, de_delay=5, reset=1, dump=1), cfg(90, 9, 40, 4),
         cfg(120, 20, 50, 6, window=1)],
        [cfg(70, 5, 25, 3, window=5), cfg(45, 4, 10, 5, window=0), cfg(52, 2, 14, 2, window=8),
         cfg(150, 10, 60, 4, window=2)],
        [cfg(100, 5, 30, 1), cfg(38, 3, 9, 8, window=1), cfg(88, 11, 22, 3, window=3),
         cfg(59, 1, 20, 1, window=12)],
    ]
    for round_index, configs in enumerate(rounds):
        jobs = []
        for index, (listener, config) in enumerate(zip(listeners, configs)):
            seed = 1000 * round_index + index
            if (round_index + index) % 2:
                arrival = float(rng.uniform(0, config.ts_ns))
                x = float(rng.choice([0.5, 1.0, 2.0, 3.0]))
                bits = de_gen.ImpulseDeGenerator(config.ts_ns, config.tstep_ns, config.tw_ns, config.pg, x,
                                                 arrival, seed=seed).sweep()
            else:
                bits = de_gen.random_bits(config.pairs, seed=seed, one_probability=float(rng.uniform(0.2, 0.8)))
            # vary the start lane with timed starts a little ahead
            if index == 3 or round_index == 2:
                start_time = time_add(tb.time, 600 * TB_STEP + int(rng.integers(0, 192)))
                jobs.append(run_sweep(listener, config, bits, when=1, start_time=start_time))
            else:
                jobs.append(run_sweep(listener, config, bits))
        await all_of(*jobs)


@cocotb.test()
async def range_ends(dut):
    tb, listeners = await setup(dut)
    accepted = [
        cfg(20, 1, 4, 2, de_delay=5, dump=1, reset=1, window=2),
        cfg(1000, 20, 100, 1, window=3),
        cfg(40, 10, 4, 63, window=1),
        cfg(120, 1, 100, 1, de_delay=5, reset=1, window=4),
    ]
    jobs = []
    for index, (listener, config) in enumerate(zip(listeners, accepted)):
        bits = de_gen.random_bits(config.pairs, seed=300 + index, one_probability=0.7)
        jobs.append(run_sweep(listener, config, bits))
    await all_of(*jobs)

    refusals = [
        cfg(19, 1, 4, 1),
        cfg(1001, 20, 100, 1),
        cfg(100, 0, 30, 1),
        cfg(100, 21, 30, 1),
        cfg(20, 20, 4, 1),
        cfg(100, 5, 3, 1),
        cfg(200, 5, 101, 1),
        cfg(100, 5, 30, 0),
    ]
    for offset in range(0, len(refusals), 4):
        await all_of(*[refused(listener, config)
                       for listener, config in zip(listeners, refusals[offset:offset + 4])])


@cocotb.test()
async def gap_rule_boundaries(dut):
    tb, listeners = await setup(dut)
    # Ts - Tw - 2 tstep = 10 = DE delay 5 + reset 2 + 3
    downward = cfg(44, 2, 30, 3, de_delay=5, dump=2, reset=2, window=2)
    # Ts + tstep - Tw = 14 = dump
    upward = cfg(40, 1, 27, 2, de_delay=5, dump=14, reset=1, window=2)
    assert not listen.config_errors(downward) and not listen.config_errors(upward)
    await all_of(
        run_sweep(listeners[0], downward, de_gen.random_bits(downward.pairs, seed=401)),
        run_sweep(listeners[1], upward, de_gen.random_bits(upward.pairs, seed=402)),
        refused(listeners[2], cfg(44, 2, 30, 3, de_delay=5, dump=2, reset=3, window=2)),
        refused(listeners[3], cfg(40, 1, 27, 2, de_delay=5, dump=15, reset=1, window=2)),
    )
    # the failing case of the design review, and the DE delay one past the first boundary
    await all_of(
        refused(listeners[0], cfg(44, 5, 30, 3, de_delay=8, dump=2, reset=2)),
        refused(listeners[1], cfg(44, 2, 30, 3, de_delay=6, dump=2, reset=2)),
    )


def end_lanes(config, start_lane):
    """Lanes of the last int_minus nanosecond, over every pair of the sweep."""
    return {(edges.int_minus + config.tw_ns - 1 + start_lane) % LANES
            for edges in listen.schedule(config, start_lane)}


@cocotb.test()
async def shortest_de_delay(dut):
    """The smallest DE sample delay that a start may have, with every comparator model and int_minus ending in every
    lane. The first config of each round meets the downward gap rule with equality."""
    tb, listeners = await setup(dut)
    shortest = listen.DE_DELAY_MIN
    assert shortest == max(SHORTEST_DE_DELAY.values())
    rounds = [
        # Ts - Tw - 2 tstep = 10 = DE delay 5 + reset 2 + 3
        [(cfg(44, 2, 30, 3, de_delay=shortest, dump=2, reset=2, window=2), CHANGE_FIRST_CLEAR),
         (cfg(31, 1, 9, 2, de_delay=shortest, window=2), CHANGE_FIRST_CLEAR),
         (cfg(40, 1, 12, 3, de_delay=shortest, window=3), CHANGE_SEEN_END),
         (cfg(30, 1, 10, 2, de_delay=shortest, window=2), CHANGE_FIRST_CLEAR)],
        # Ts - Tw - 2 tstep = 13 = DE delay 5 + reset 5 + 3
        [(cfg(47, 1, 32, 2, de_delay=shortest, reset=5, window=1), CHANGE_FIRST_CLEAR),
         (cfg(100, 5, 30, 10, de_delay=shortest, window=6), CHANGE_LAST_MINUS),
         (cfg(35, 2, 11, 4, de_delay=shortest, reset=3, window=2), CHANGE_FIRST_CLEAR),
         (cfg(50, 1, 25, 2, de_delay=shortest, reset=1, dump=1, window=4), CHANGE_FIRST_CLEAR)],
    ]
    assert all(config.ts_ns - config.tw_ns - 2 * config.tstep_ns == config.de_delay_ns + config.reset_ns + 3
               for config in (rounds[0][0][0], rounds[1][0][0]))
    rng = np.random.default_rng(44)
    lanes = set()
    for round_index, configs in enumerate(rounds):
        jobs = []
        for index, (listener, (config, mode)) in enumerate(zip(listeners, configs)):
            seed = 800 + 10 * round_index + index
            if round_index and index == 1:
                bits = de_gen.ImpulseDeGenerator(100, 5, 30, 10, 2.0, 47.5, seed=seed).sweep()
            else:
                bits = de_gen.random_bits(config.pairs, seed=seed)
            if index % 2:
                start_time = time_add(tb.time, 600 * TB_STEP + int(rng.integers(0, 192)))
                jobs.append(run_sweep(listener, config, bits, when=1, start_time=start_time, mode=mode))
            else:
                jobs.append(run_sweep(listener, config, bits, mode=mode))
        results = await all_of(*jobs)
        for listener, (config, mode), (timing, _, _) in zip(listeners, configs, results):
            assert de_shown(config, timing.start_lane, mode).count(False) == 0
            if mode == CHANGE_FIRST_CLEAR:
                lanes |= end_lanes(config, timing.start_lane)
    # the slowest model needs all of the 5 ns only when the last int_minus nanosecond is in lane 0
    assert lanes == {0, 1, 2}, f"the last int_minus nanosecond fell in lanes {sorted(lanes)} only"


@cocotb.test()
async def de_delay_below_comparator_limit(dut):
    """Every DE sample delay below the bound is refused with CFG_ERR, also those that a faster comparator model would
    allow, and the same configurations at the bound run exactly."""
    tb, listeners = await setup(dut)
    shortest = listen.DE_DELAY_MIN
    shapes = [dict(ts=30, tstep=1, tw=10, pg=2, window=2), dict(ts=31, tstep=1, tw=9, pg=2, window=2),
              dict(ts=40, tstep=1, tw=12, pg=3, window=3), dict(ts=44, tstep=2, tw=30, pg=3, window=2)]
    below = [(shape, delay) for shape, delay in zip(shapes, (shortest - 1, 1, 0, shortest - 2))] + [(shapes[0], 2)]
    for shape, delay in below:
        config = cfg(shape["ts"], shape["tstep"], shape["tw"], shape["pg"], de_delay=delay, window=shape["window"])
        errors = listen.config_errors(config)
        assert len(errors) == 1 and "DE delay" in errors[0], f"{config}: the model gives {errors}"
    await all_of(*[refused(listener, cfg(shape["ts"], shape["tstep"], shape["tw"], shape["pg"], de_delay=delay,
                                         window=shape["window"]))
                   for listener, (shape, delay) in zip(listeners, below[:4])])

    # the last delay below the bound beside the same shapes at the bound
    shape, delay = below[4]
    jobs = [refused(listeners[0], cfg(shape["ts"], shape["tstep"], shape["tw"], shape["pg"], de_delay=delay,
                                      window=shape["window"]))]
    for index, (listener, shape) in enumerate(zip(listeners[1:], shapes[1:])):
        config = cfg(shape["ts"], shape["tstep"], shape["tw"], shape["pg"], de_delay=shortest, window=shape["window"])
        jobs.append(run_sweep(listener, config, de_gen.random_bits(config.pairs, seed=900 + index),
                              mode=CHANGE_FIRST_CLEAR))
    await all_of(*jobs)


@cocotb.test()
async def abort_mid_sweep(dut):
    tb, listeners = await setup(dut)
    config = cfg(100, 5, 30, 4)
    bits = de_gen.random_bits(config.pairs, seed=501)
    first = listeners[0]

    # a completed sweep, so the abort must leave its group in place
    await run_sweep(first, config, bits)
    info_before = await first.read("LED_INFO")
    result_before = await first.read("LED_RESULT")

    await first.configure(config)
    await first.prepare(bits)
    command_time = await first.command(OP_LISTEN)
    assert first.model.start_listen()
    timing = start_timing(0, command_time)
    await ClockCycles(tb.clk, 1500)
    state = await first.read("STATE")
    assert state & 0xF == OP_LISTEN, f"STATE {state:#x} during a sweep"
    data = await first.antenna.read_address(ADE_WINDOW[0], error_expected=True)
    assert data == 0, "an ADE read during a sweep returned data"
    abort_time = await first.command(OP_ABORT)
    await ClockCycles(tb.clk, 50)

    first.model.abort()
    quiet = time_add(abort_time, ABORT_QUIET_CYCLES * TB_STEP)
    record = await first.antenna.strobes()
    expected = listen.expected_masks(config, timing.start_time, timing.start_lane)
    for index, time in enumerate(record["tb_time"]):
        time = int(time)
        assert time_difference(time, quiet) < 0, (
            f"strobe {time_difference(time, abort_time) // TB_STEP} cycles after the abort command")
        masks = {key: int(record[key][index]) for key in ("int_plus", "int_minus", "dump", "reset")}
        assert masks == expected.get(time), f"strobes before the abort differ from the model at {time:#x}"
    prefix = [time for time in expected if time_difference(time, quiet) < 0]
    assert len(prefix) == len(record["tb_time"]), "strobe cycles before the abort are missing"

    times, data = await first.antenna.event_recorder.read()
    _, falls = event_edges(times, data, 2)
    assert falls and time_difference(falls[-1], quiet) <= 0, "rf_listen_on did not fall after the abort"

    status = await first.read("STATUS")
    assert status & status_bits("ABORTED", "OP_END") == status_bits("ABORTED", "OP_END"), f"STATUS {status:#x}"
    assert not status & status_bits("LISTEN_DONE"), "LISTEN_DONE after an abort"
    assert await first.read("LED_INFO") == info_before, "LED_INFO changed by an aborted sweep"
    assert await first.read("LED_RESULT") == result_before, "LED_RESULT changed by an aborted sweep"
    assert await first.antenna.read_address(ADE_WINDOW[0], error_expected=True) == 0

    # abort while the start waits for its time
    await first.configure(config, start_time=time_add(tb.time, 5000 * TB_STEP))
    await first.prepare(bits)
    await first.command(OP_LISTEN, when=1)
    assert first.model.start_listen()
    await ClockCycles(tb.clk, 30)
    state = await first.read("STATE")
    assert state & 0xF == OP_LISTEN, f"STATE {state:#x} while the unit waits for its start time"
    await first.command(OP_ABORT)
    await ClockCycles(tb.clk, 5100)
    first.model.abort()
    assert first.antenna.strobe_recorder.count == 0, "strobes after an abort while waiting"
    status = await first.read("STATUS")
    assert status & status_bits("ABORTED"), f"STATUS {status:#x} after aborting a waiting start"

    # the next sweep runs normally, and an abort while idle changes nothing
    await run_sweep(first, config, de_gen.random_bits(config.pairs, seed=502))
    status = await first.read("STATUS")
    await first.command(OP_ABORT)
    await ClockCycles(tb.clk, 10)
    assert await first.read("STATUS") == status, "an abort while idle set a status bit"


@cocotb.test()
async def reset_mid_sweep(dut):
    tb, listeners = await setup(dut)
    config = cfg(100, 5, 30, 4)
    victim = listeners[1]
    others = [listener for listener in listeners if listener is not victim]

    async def interrupted():
        await victim.configure(config)
        await victim.prepare(de_gen.random_bits(config.pairs, seed=601))
        await victim.command(OP_LISTEN)
        await ClockCycles(tb.clk, 2000)
        # the reset falls mid-cycle, so nothing of this cycle may reach the ports
        await FallingEdge(tb.clk)
        victim.antenna.handle.rst_n.value = 0
        reset_time = tb.time
        await ClockCycles(tb.clk, 3)
        victim.antenna.handle.rst_n.value = 1
        await RisingEdge(tb.clk)
        victim.model.reset()

        # first access right after the release
        await victim.write(REGISTERS["LED_CFG0"].address, config.cfg0())
        record = await victim.antenna.strobes()
        late = [int(time) for time in record["tb_time"] if time_difference(int(time), reset_time) >= 0]
        assert not late, f"strobes {len(late)} cycles on after the reset"
        assert int(victim.antenna.handle.rf_listen_on.value) == 0
        for register in ("STATUS", "LED_INFO", "LED_RESULT", "STATE"):
            value = await victim.read(register)
            assert value == 0, f"{register} {value:#x} after reset"
        assert await victim.antenna.read_address(ADE_WINDOW[0], error_expected=True) == 0

        await run_sweep(victim, config, de_gen.random_bits(config.pairs, seed=602))
        assert (await victim.read("LED_INFO")) & 0xFFFF == 1, "the first sweep after reset is not frame 1"

    jobs = [interrupted()]
    for index, listener in enumerate(others):
        jobs.append(run_sweep(listener, config, de_gen.random_bits(config.pairs, seed=610 + index)))
    await all_of(*jobs)


@cocotb.test()
async def timed_and_sync_starts(dut):
    tb, listeners = await setup(dut, start_time=WRAP_START)
    config = cfg(60, 4, 20, 2, window=2)

    # START_TIME at every lane and sub-nanosecond phase, and one already past
    offsets = [700 * TB_STEP + 1, 700 * TB_STEP + 64, 700 * TB_STEP + 130]
    jobs = []
    for index, (listener, offset) in enumerate(zip(listeners, offsets)):
        bits = de_gen.random_bits(config.pairs, seed=700 + index)
        jobs.append(run_sweep(listener, config, bits, when=1, start_time=time_add(tb.time, offset)))
    jobs.append(late_start(listeners[3], config, lambda command_time: time_add(command_time, -40 * TB_STEP)))
    await all_of(*jobs)

    # start on tb_sync with a reload of the timebase
    bits = [de_gen.random_bits(config.pairs, seed=710 + index) for index in range(len(listeners))]
    for listener, sweep_bits in zip(listeners, bits):
        await listener.configure(config)
        await listener.prepare(sweep_bits)
    commands = await all_of(*[listener.command(OP_LISTEN, when=2) for listener in listeners])
    await ClockCycles(tb.clk, 20)
    for listener in listeners:
        state = await listener.read("STATE")
        assert state & 0xF == OP_LISTEN | 8, f"{listener.name}: STATE {state:#x} before tb_sync"
    new_time = 0x12_3456_7800
    tb.timebase.jump(new_time, at=time_add(tb.time, 40 * TB_STEP), sync=True)
    await tb.timebase.wait_jump()
    for listener, sweep_bits in zip(listeners, bits):
        await listener.wait_irq(sweep_cycles(config))
        timing = listen.immediate_start(new_time)
        listener.model.listen(sweep_bits, timing)
        check_strobes(listener.name, config, timing, await listener.antenna.strobes())
        await check_result(listener, config, timing)
        status = await listener.read("STATUS")
        assert not status & status_bits("TS_INVALID", "TB_JUMP"), f"{listener.name}: STATUS {status:#x}"


@cocotb.test()
async def odd_and_full_gain_sweeps(dut):
    tb, listeners = await setup(dut)
    configs = [cfg(100, 7, 30, 1, window=2), cfg(61, 4, 20, 7, window=3), cfg(30, 2, 10, 63, window=2),
               cfg(50, 3, 12, 2, window=1)]
    for config in configs:
        first = listen.position_of_pair(0, config.positions, config.pg)
        last = listen.position_of_pair(config.pairs - 1, config.positions, config.pg)
        assert last == 0 and first == (config.positions - 1 if config.pg % 2 else 0), (
            f"PG {config.pg}: the model sweeps from {first} to {last}")
    jobs = []
    for index, (listener, config) in enumerate(zip(listeners, configs)):
        bits = de_gen.random_bits(config.pairs, seed=800 + index, one_probability=0.6)
        jobs.append(run_sweep(listener, config, bits))
    await all_of(*jobs)


# the unit sees the start 2 cycles after the CMD access and leads by 8 cycles
START_BASE = (START_LATENCY_CYCLES + listen.START_LEAD_CYCLES) * TB_STEP


@cocotb.test()
async def late_timed_starts(dut):
    tb, listeners = await setup(dut, start_time=WRAP_START)
    config = cfg(60, 4, 20, 2, window=2)
    await all_of(*[run_sweep(listener, config, de_gen.random_bits(config.pairs, seed=900 + index))
                   for index, listener in enumerate(listeners)])

    # one nanosecond before b(s) is late, less than that starts at b(s)
    await all_of(
        late_start(listeners[0], config, lambda time: time_add(time, START_BASE - UNITS_PER_NS)),
        run_sweep(listeners[1], config, de_gen.random_bits(config.pairs, seed=911), when=1,
                  start_time=lambda time: time_add(time, START_BASE - UNITS_PER_NS + 1)),
        late_start(listeners[2], config, lambda time: time_add(time, START_BASE + (1 << 39))),
        late_start(listeners[3], config, lambda time: time_add(time, -3 * TB_STEP)),
    )

    # a start right after a late one runs normally
    await all_of(*[run_sweep(listener, config, de_gen.random_bits(config.pairs, seed=920 + index), when=1,
                             start_time=lambda time: time_add(time, START_BASE + 65))
                   for index, listener in enumerate(listeners)])

    # a tb_sync step over the start time while the start waits
    first = listeners[0]
    await first.configure(config, start_time=time_add(tb.time, 2000 * TB_STEP))
    await first.prepare(np.zeros(4, dtype=int))
    await first.command(OP_LISTEN, when=1)
    await ClockCycles(tb.clk, 20)
    state = await first.read("STATE")
    assert state & 0xF == OP_LISTEN, f"STATE {state:#x} while the listen unit waits"
    tb.timebase.jump(time_add(tb.time, 10_000 * TB_STEP), at=time_add(tb.time, 40 * TB_STEP), sync=True)
    await tb.timebase.wait_jump()
    await ClockCycles(tb.clk, 20)
    assert first.model.start_listen()
    model_late(first.model)
    status = await first.read("STATUS")
    # the listen runs from c + 1 while its unit waits, so the tb_sync also marks it
    expected = first.model.read(REGISTERS["STATUS"].address)[0] | status_bits("TS_INVALID")
    assert status == expected, f"STATUS {status:#x} after a step over the start time, expected {expected:#x}"
    assert first.antenna.strobe_recorder.count == 0, "strobes driven after a step over the start time"


HANDOFF_CODE = msequence(5)
HANDOFF_PATTERN = (1, -1, 1, 1, -1, -1, 1, -1)
HANDOFF_PERIOD_NS = 8 * len(HANDOFF_CODE)
HANDOFF_TSTEP_NS = 16
HANDOFF_WINDOW_NS = 8
HANDOFF_OFFSET = 100
RECEIVE_LEAD_CYCLES = 16
PRE_TIMEOUT_CYCLES = 3000
RECEIVE_FRAME = 2
CIR0 = 0x4000
REFLECTION_NS = 48
REFLECTION_DB = 6.0


def handoff_bits(config, found):
    """Comparator bits that put the maximum, alone, at one position."""
    positions = [listen.position_of_pair(pair, config.positions, config.pg) for pair in range(config.pairs)]
    return np.array([int(position == found) for position in positions])


async def hand_phases(tb, listeners, found, handoff, configs=None):
    """One sweep per instance, started by tb_sync, whose found position is found[i]; returns the phases."""
    if configs is None:
        configs = [cfg(HANDOFF_PERIOD_NS, HANDOFF_TSTEP_NS, 30, 2, window=0, handoff=flag) for flag in handoff]
    bits = [handoff_bits(config, index) for config, index in zip(configs, found)]
    for listener, config, sweep_bits in zip(listeners, configs, bits):
        await listener.configure(config)
        await listener.prepare(sweep_bits)
    await all_of(*[listener.command(OP_LISTEN, when=2) for listener in listeners])
    await ClockCycles(tb.clk, 20)
    sync_time = time_add(tb.time, 40 * TB_STEP)
    tb.timebase.sync_pulse(sync_time)
    await tb.timebase.wait_jump()
    timing = listen.immediate_start(sync_time)
    phases = []
    for listener, config, sweep_bits, index in zip(listeners, configs, bits, found):
        await listener.wait_irq(sweep_cycles(config))
        outcome = listener.model.listen(sweep_bits, timing)
        assert outcome.result.found_index == index
        check_strobes(listener.name, config, timing, await listener.antenna.strobes())
        await check_result(listener, config, timing)
        phases.append(outcome.result.phase_time)
    return phases


class Preamble:
    """Preamble and pattern whose first path arrives HANDOFF_OFFSET units after a handed phase."""

    def __init__(self, tb, phase, link, player_time=None, code=HANDOFF_CODE):
        period = UNITS_PER_NS * 8 * len(code)
        self.period = period
        self.player_time = time_add(tb.time, 200 * TB_STEP) if player_time is None else player_time
        self.start_time = time_add(self.player_time, RECEIVE_LEAD_CYCLES * TB_STEP)
        arrival = time_add(self.start_time, 4 * period)
        self.arrival = time_add(arrival, (time_difference(phase, arrival) + HANDOFF_OFFSET) % period)
        first_chip = time_add(self.arrival, -int(link.delay))
        code = np.asarray(code)
        chips = np.concatenate([np.tile(code, 48), *[code * sign for sign in HANDOFF_PATTERN]])
        chip_times = first_chip + 512 * np.arange(chips.size, dtype=np.int64)
        self.cycles = time_difference(int(chip_times[-1]) & TIME_MASK, self.player_time) // TB_STEP + 1500
        self.reception = link.generate(chips, chip_times, self.player_time, self.cycles)

    def lag_offset(self, time: int) -> int:
        """Time after the first-path arrival, folded into one symbol, in units."""
        return (time_difference(time, self.arrival) + self.period // 2) % self.period - self.period // 2


def handoff_config(window_enable: bool, code=HANDOFF_CODE, pre_timeout=PRE_TIMEOUT_CYCLES) -> RxConfig:
    return RxConfig(code=code, preamble=48, pattern=HANDOFF_PATTERN, match_min=len(HANDOFF_PATTERN),
                    acc_symbols=16, lock_symbols=4, peak_tap=40, noise_mult=0x30, peak_frac=0xF0, noise_log2=4,
                    sb_window=16, agc_enable=False, gain_init=12, window_ns=HANDOFF_WINDOW_NS,
                    window_enable=window_enable, pre_timeout=pre_timeout)


async def receive_after_listen(tb, listeners, receive_configs, preamble: Preamble):
    async def receive(listener, receive_config):
        antenna = listener.antenna
        for address, value in receive_config.registers().items():
            await antenna.write_address(address, value)
        await antenna.write("IRQ_EN", 0)
        await antenna.write("STATUS", 0xFFFFFFFF)
        await antenna.write_start_time(preamble.start_time)
        await antenna.command("RECEIVE", when="AT_TIME")

    reception = preamble.reception
    for listener in listeners:
        index = listener.antenna.index
        listener.antenna.arm_adc(reception.i[index], reception.q[index], preamble.player_time, reception.valid)
    await all_of(*[receive(listener, receive_config) for listener, receive_config in zip(listeners, receive_configs)])
    assert time_difference(preamble.start_time, tb.time) > 0, "the receive start passed before the commands"
    await ClockCycles(tb.clk, time_difference(preamble.player_time, tb.time) // TB_STEP + preamble.cycles + 100)


def handoff_model(receive_config, preamble: Preamble, index, phase, flag, period_ns=HANDOFF_PERIOD_NS):
    handed = ListenPhase(valid=flag, phase_time=phase, period_ns=period_ns)
    ports = port_stream_from_reception(preamble.reception, index)
    return ReceiveChain().run(receive_config, ports, RECEIVE_LEAD_CYCLES + 1, frame=RECEIVE_FRAME, settle_cycles=8,
                              listen=handed)


async def compare_receive(listener, model, full: bool = False, taps: int = HANDOFF_PERIOD_NS) -> list[str]:
    """STATUS and the timestamp against the model, and with full the whole group and CIR0."""
    failures = []
    status = await listener.read("STATUS")
    expected = status_mask(*model.events)
    if status != expected:
        return [f"{listener.name}: STATUS {status:#x}, model {expected:#x} {model.events}"]
    if model.group is None:
        return failures
    if not full:
        timestamp = await listener.antenna.read_time("RX_TS_LO")
        if timestamp != model.timestamp:
            failures.append(f"{listener.name}: RX_TS {timestamp:#x}, model {model.timestamp:#x}")
        return failures
    for address, value in model.group.items():
        seen = await listener.antenna.read_address(address)
        if seen != value:
            failures.append(f"{listener.name}: 0x{address:04x} reads {seen:#010x}, model {value:#010x}")
    for tap in range(taps):
        seen = (await listener.antenna.read_address(CIR0 + 8 * tap),
                await listener.antenna.read_address(CIR0 + 8 * tap + 4))
        wanted = (int(model.cir_i[tap]) & 0xFFFFFFFF, int(model.cir_q[tap]) & 0xFFFFFFFF)
        if seen != wanted:
            failures.append(f"{listener.name}: CIR0 tap {tap} reads {seen}, model {wanted}")
            break
    return failures


@cocotb.test()
async def handoff_to_acquisition(dut):
    """Listen then receive: the found phase limits acquisition to a window around it."""
    tb, listeners = await setup(dut)
    # antenna 0 hands the phase of the arrivals, antenna 1 the same without hand-off, antenna 2 a phase
    # 112 ns away, antenna 3 hands a phase but leaves the acquisition window off
    found = [3, 3, 10, 11]
    handoff = [True, False, True, True]
    window = [True, True, True, False]
    phases = await hand_phases(tb, listeners, found, handoff)

    # one preamble whose symbols arrive just after the phase handed by antenna 0
    link = channel.Channel(delay=1000.0, antenna_delays=(0.0, 0.0, 0.0, 0.0), snr_db=30.0, seed=43)
    preamble = Preamble(tb, phases[0], link)
    receive_configs = [handoff_config(flag) for flag in window]
    await receive_after_listen(tb, listeners, receive_configs, preamble)

    failures = []
    for listener, receive_config, phase, flag in zip(listeners, receive_configs, phases, handoff):
        index = listener.antenna.index
        model = handoff_model(receive_config, preamble, index, phase, flag)
        period = UNITS_PER_NS * HANDOFF_PERIOD_NS
        dut._log.info(f"{listener.name}: handed phase {time_difference(preamble.arrival, phase) % period} units "
                      f"before the arrivals, model {model.events}")
        failures += await compare_receive(listener, model)
    # the spec alone already fixes which instances acquire
    outcomes = [await listener.read("STATUS") for listener in listeners]
    wanted = ["RX_TS", "RX_TS", "PRE_TIMEOUT", "RX_TS"]
    for listener, status, name in zip(listeners, outcomes, wanted):
        if not status & status_mask(name):
            failures.append(f"{listener.name}: expected {name}, STATUS {status:#x}")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def window_against_reflection(dut):
    """A weak first path and a reflection 6 dB stronger 48 ns later. Windowed on the first path, acquisition hands
    off the first path although the scan passes the reflection. Without the window, or windowed on the reflection,
    it hands off the reflection, and a window on neither path acquires nothing. Bit-exact with the model in the
    timestamp group and CIR0."""
    tb, listeners = await setup(dut)
    reflection_steps = REFLECTION_NS // HANDOFF_TSTEP_NS
    found = [3, 3, 3 + reflection_steps, 3 + 8]
    handoff = [True, True, True, True]
    window = [True, False, True, True]
    phases = await hand_phases(tb, listeners, found, handoff)

    link = channel.Channel(paths=channel.two_path(float(REFLECTION_NS), REFLECTION_DB), delay=1000.0,
                           antenna_delays=(0.0, 0.0, 0.0, 0.0), snr_db=30.0, seed=44)
    preamble = Preamble(tb, phases[0], link)
    receive_configs = [handoff_config(flag) for flag in window]

    # the path each instance must hand off, in units after the first path, or None for no acquisition
    reflection = UNITS_PER_NS * REFLECTION_NS
    wanted = [0, reflection, reflection, None]
    models = []
    for listener, receive_config, phase, flag, target in zip(listeners, receive_configs, phases, handoff, wanted):
        model = handoff_model(receive_config, preamble, listener.antenna.index, phase, flag)
        detection = model.units.get("detection")
        if target is None:
            assert detection is None and "PRE_TIMEOUT" in model.events, (
                f"{listener.name}: the model acquires with a window on neither path ({model.events})")
        else:
            assert detection is not None and "RX_TS" in model.events, f"{listener.name}: model {model.events}"
            offset = preamble.lag_offset(detection.peak_time) - target
            assert abs(offset) <= 2 * UNITS_PER_NS, (
                f"{listener.name}: the model hands off {offset} units from the wanted path")
        models.append(model)

    await receive_after_listen(tb, listeners, receive_configs, preamble)
    failures = []
    for listener, model in zip(listeners, models):
        failures += await compare_receive(listener, model, full=True)
    assert not failures, "; ".join(failures)


LONG_CODE = msequence(7)
LONG_SYMBOL_NS = 8 * len(LONG_CODE)
LONG_FOUND = 3
LONG_PRE_TIMEOUT_CYCLES = 36 * LONG_SYMBOL_NS // LANES


def longer_symbol_models(preamble, phases, periods, receive_config):
    return [handoff_model(receive_config, preamble, index, phase, True, period_ns=period)
            for index, (phase, period) in enumerate(zip(phases, periods))]


@cocotb.test()
async def handoff_longer_symbol(dut):
    """L = 127, whose 1,016 ns symbol is longer than the longest Ts. A Ts of 508 or 254 ns divides the symbol, so the
    window admits the arrivals one and two periods after the found phase in every symbol, and a phase 128 ns away
    keeps acquisition off them. A Ts of 500 ns moves the window by 16 ns per symbol, so acquisition comes later or
    not at all, as the model gives."""
    tb, listeners = await setup(dut)
    periods = [508, 254, 508, 500]
    found = [LONG_FOUND, LONG_FOUND, LONG_FOUND + 8, LONG_FOUND]
    configs = [cfg(period, HANDOFF_TSTEP_NS, 30, 2, window=0, handoff=True) for period in periods]
    phases = await hand_phases(tb, listeners, found, [True] * len(listeners), configs)

    # the arrivals lie half a symbol after the phase handed by antenna 0
    link = channel.Channel(delay=1000.0, antenna_delays=(0.0, 0.0, 0.0, 0.0), snr_db=30.0, seed=46)
    preamble = Preamble(tb, time_add(phases[0], UNITS_PER_NS * LONG_SYMBOL_NS // 2), link, code=LONG_CODE)
    receive_config = handoff_config(True, code=LONG_CODE, pre_timeout=LONG_PRE_TIMEOUT_CYCLES)
    models = longer_symbol_models(preamble, phases, periods, receive_config)
    wanted = ["RX_TS", "RX_TS", "PRE_TIMEOUT", None]
    for listener, model, name in zip(listeners, models, wanted):
        dut._log.info(f"{listener.name}: model {model.events}, detection in port cycle {model.detect_cycle}")
        assert name is None or name in model.events, f"{listener.name}: the model gives {model.events}, the spec {name}"
    moving = models[3].detect_cycle
    assert moving is None or moving > models[0].detect_cycle, (
        f"the model detects through the moving window in cycle {moving}, before the aligned one")

    await receive_after_listen(tb, listeners, [receive_config] * len(listeners), preamble)
    failures = []
    for listener, model in zip(listeners, models):
        failures += await compare_receive(listener, model, full=True, taps=LONG_SYMBOL_NS)
    assert not failures, "; ".join(failures)


ABORT_WORD = field_value(REGISTERS["CMD"], OP=OP_ABORT)
RECEIVE_WORD = field_value(REGISTERS["CMD"], OP=OPERATIONS["RECEIVE"])
# a window read that nobody answers completes after 64 wait states
WINDOW_TIMEOUT_WAITS = 64
# start time offsets within a cycle that give start lanes 0, 1 and 2
LANE_OFFSETS = (0, 1, 65)
# the search adds at most 16 cycles to the sweep end when N <= 64
SEARCH_LIMIT_CYCLES = 16
SWEEP_END_LIMIT_CYCLES = 64


def cycle_time(timing, cycle):
    """tb_time of an output cycle counted from the one holding T0."""
    return time_add(timing.start_time, TB_STEP * cycle - UNITS_PER_NS * timing.start_lane)


def sweep_end_cycle(config, timing):
    return -(-(config.sweep_ns + timing.start_lane) // LANES)


def wait_cycles(config, timing, max_index):
    """(search end, result) output cycles of one sweep."""
    last = listen.pair_edges(config, config.pairs - 1, timing.start_lane)
    searched = (listen.capture_cycle(last.sample, timing.start_lane) + listen.SEARCH_CYCLES
                + max_index // listen.ADE_WORD_COUNTS)
    return searched, listen.result_cycle(config, max_index, timing.start_lane)


def max_index_of(config, bits):
    return listen.maximum(listen.accumulate(config, bits))[1]


def check_result_cycle(listener, config, timing, outcome, irq_time):
    """The commit cycle against the model, the sweep end and the bounds for N <= 64."""
    name = listener.name
    wanted = listen.result_cycle(config, outcome.result.max_index, timing.start_lane)
    seen = time_difference(irq_time, cycle_time(timing, 0)) // TB_STEP - RESULT_SLACK_CYCLES
    assert seen == wanted, f"{name}: result in output cycle {seen} at lane {timing.start_lane}, model {wanted}"
    sweep_end = time_add(timing.start_time, UNITS_PER_NS * config.sweep_ns)
    after_end = time_difference(cycle_time(timing, seen), sweep_end)
    assert after_end >= 0, f"{name}: result cycle begins {-after_end} units before the sweep end"
    if config.positions <= 64:
        assert seen - sweep_end_cycle(config, timing) <= SEARCH_LIMIT_CYCLES, (
            f"{name}: result {seen - sweep_end_cycle(config, timing)} cycles after the first cycle past the sweep end")
        assert after_end < SWEEP_END_LIMIT_CYCLES * TB_STEP, f"{name}: result {after_end} units after the sweep end"
    return seen


async def reach(tb, time):
    """Return in the middle of the cycle with tb_time == time."""
    ahead = time_difference(time, tb.time) // TB_STEP
    assert ahead >= 1, f"the cycle at {time:#x} has passed"
    if ahead > 8:
        await tb.cycles(ahead - 4)
    while tb.time != time:
        await FallingEdge(tb.clk)
        assert time_difference(time, tb.time) >= 0, f"the cycle at {time:#x} was skipped"


async def pin_access(listener, address, setup_time, value=None):
    """One transfer on the pins with its setup phase in the cycle at setup_time; a write when value is given.

    Returns (tb_time of the cycle with PREADY, wait states, read data, PSLVERR).
    """
    tb = listener.tb
    handle = listener.antenna.handle
    await reach(tb, setup_time)
    assert listener.antenna.apb.idle, f"{listener.name}: the APB master is busy"
    drive_write_setup(handle, address, 0 if value is None else value)
    handle.apb_pwrite.value = int(value is not None)
    await FallingEdge(tb.clk)
    handle.apb_penable.value = 1
    for waits in range(WINDOW_TIMEOUT_WAITS + 8):
        await RisingEdge(tb.clk)
        if int(handle.apb_pready.value):
            answer = (tb.time, waits, int(handle.apb_prdata.value), int(handle.apb_pslverr.value))
            release_write(handle)
            return answer
    release_write(handle)
    raise AssertionError(f"{listener.name}: no PREADY for the access at {address:#06x}")


async def start_now(listener, config, bits, irq_events=IRQ_EVENTS):
    """An immediate listen start with IRQ_EN set to irq_events; returns its timing."""
    listener.set_comparator(CHANGE_LAST_MINUS)
    await listener.configure(config)
    await listener.write(REGISTERS["IRQ_EN"].address, irq_events)
    await listener.prepare(bits)
    command_time = await listener.command(OP_LISTEN)
    assert listener.model.start_listen(), f"{listener.name}: the model refused {config}"
    return start_timing(0, command_time)


async def check_no_result(listener, config, before):
    """No group, a PSLVERR on every ADE location and the strobes of the full schedule."""
    name = listener.name
    for register, value in before.items():
        assert await listener.read(register) == value, f"{name}: {register} changed without a result"
    assert await listener.antenna.read_time("LED_START_LO") == before["LED_START_LO"], f"{name}: LED_START moved"
    for index in range(config.positions + 8):
        expected, error = listener.model.read(ADE_WINDOW[0] + 4 * index)
        assert error, f"{name}: the model reads ADE position {index} without an error"
        data = await listener.antenna.read_address(ADE_WINDOW[0] + 4 * index, error_expected=True)
        assert data == expected, f"{name}: ADE position {index} reads {data} with PSLVERR"


async def group_before(listener):
    values = {register: await listener.read(register) for register in ("LED_INFO", "LED_RESULT")}
    values["LED_START_LO"] = await listener.antenna.read_time("LED_START_LO")
    return values


WAIT_CONFIG = cfg(100, 5, 10, 2, window=2, handoff=True)


@cocotb.test()
async def result_cycle_exact(dut):
    """The commit cycle against the model at every start lane, set by the sweep end or by the search."""
    tb, listeners = await setup(dut)
    # the sweep end sets the result of short_search, the search that of long_search and widest (N = 64, m = 63)
    short_search = cfg(60, 4, 10, 2, window=2)
    long_search = cfg(40, 2, 20, 2, de_delay=10, window=2)
    widest = cfg(64, 1, 20, 2, de_delay=38, reset=1, window=3)
    rounds = [
        [(short_search, 0, de_gen.random_bits(short_search.pairs, seed=1200)),
         (short_search, 1, de_gen.random_bits(short_search.pairs, seed=1201)),
         (short_search, 2, handoff_bits(short_search, 14)),
         (long_search, None, handoff_bits(long_search, 17))],
        [(widest, 0, handoff_bits(widest, 63)),
         (widest, 1, handoff_bits(widest, 63)),
         (widest, 2, handoff_bits(widest, 63)),
         (long_search, 2, de_gen.random_bits(long_search.pairs, seed=1210))],
    ]
    for configs in rounds:
        jobs = []
        for listener, (config, lane, bits) in zip(listeners, configs):
            if lane is None:
                jobs.append(run_sweep(listener, config, bits))
            else:
                start_time = time_add(tb.time, 600 * TB_STEP + LANE_OFFSETS[lane])
                jobs.append(run_sweep(listener, config, bits, when=1, start_time=start_time))
        outcomes = await all_of(*jobs)
        for listener, (config, lane, bits), (timing, outcome, irq_time) in zip(listeners, configs, outcomes):
            assert lane is None or timing.start_lane == lane, f"{listener.name}: start lane {timing.start_lane}"
            searched, result = wait_cycles(config, timing, outcome.result.max_index)
            swept = sweep_end_cycle(config, timing)
            if config is short_search:
                assert searched < swept == result, f"{listener.name}: the search does not end before the sweep"
            else:
                assert searched == result > swept, f"{listener.name}: the search does not end after the sweep"
            seen = check_result_cycle(listener, config, timing, outcome, irq_time)
            dut._log.info(f"{listener.name}: lane {timing.start_lane}, N {config.positions}, m "
                          f"{outcome.result.max_index}: result in cycle {seen}, {seen - swept} after the sweep end")


@cocotb.test()
async def abort_in_result_wait(dut):
    """Aborts after the search and before the result commit nothing, then a normal sweep is exact."""
    tb, listeners = await setup(dut)
    config = WAIT_CONFIG
    # CMD access cycle a from the search end and the result cycle. The control unit ends the listen in a + 1
    # and the listen unit takes the abort in a + 2. The last one ends the listen in the result cycle itself,
    # so the group commits and ABORTED is set as well.
    placements = [
        lambda searched, result: searched - 1,
        lambda searched, result: (searched + result) // 2 - 2,
        lambda searched, result: result - 3,
        lambda searched, result: result - 1,
    ]

    async def aborted(listener, index, place):
        name = listener.name
        await run_sweep(listener, config, de_gen.random_bits(config.pairs, seed=1300 + index))
        before = await group_before(listener)
        bits = de_gen.random_bits(config.pairs, seed=1310 + index)
        timing = await start_now(listener, config, bits, irq_events=status_mask("LISTEN_DONE"))
        searched, result = wait_cycles(config, timing, max_index_of(config, bits))
        assert result - searched >= 12, f"{name}: a wait of {result - searched} cycles is too short"
        abort_cycle = place(searched, result)
        ready, _, _, error = await pin_access(listener, CMD, cycle_time(timing, abort_cycle - 1), ABORT_WORD)
        assert ready == cycle_time(timing, abort_cycle) and not error, f"{name}: abort not written in its cycle"
        await tb.cycles(result - abort_cycle + 40)

        collided = abort_cycle + 1 == result
        if collided:
            listener.model.finish_listen(bits, timing)
            listener.model.ctl.set_status("ABORTED")
        else:
            listener.model.abort()
        check_strobes(name, config, timing, await listener.antenna.strobes())
        times, data = await check_listen_on(listener, config, timing)
        irq_rises, _ = event_edges(times, data, 3)
        if collided:
            assert irq_rises == [cycle_time(timing, result + RESULT_SLACK_CYCLES)], (
                f"{name}: irq rose at {irq_rises} for an abort in the result cycle")
            await check_result(listener, config, timing)
        else:
            assert not irq_rises, f"{name}: irq rose for a sweep aborted in cycle {abort_cycle - result} of the result"
            status = await listener.read("STATUS")
            expected, _ = listener.model.read(REGISTERS["STATUS"].address)
            assert status == expected, f"{name}: STATUS {status:#x} after the abort, model {expected:#x}"
            await check_no_result(listener, config, before)
        dut._log.info(f"{name}: abort taken by the listen unit {abort_cycle + 2 - searched} cycles after the "
                      f"search end, listen ended {result - abort_cycle - 1} cycles before the result")

        timing, outcome, irq_time = await run_sweep(listener, config,
                                                    de_gen.random_bits(config.pairs, seed=1320 + index))
        check_result_cycle(listener, config, timing, outcome, irq_time)

    await all_of(*[aborted(listener, index, place)
                   for index, (listener, place) in enumerate(zip(listeners, placements))])


@cocotb.test()
async def ade_read_in_result_wait(dut):
    """ADE window reads between the search end and the result complete with PSLVERR and zero data."""
    tb, listeners = await setup(dut)
    config = WAIT_CONFIG
    # setup cycle of the read from the search end and the result cycle; the last one reads above N
    placements = [
        (lambda searched, result: searched, 0),
        (lambda searched, result: (searched + result) // 2, 7),
        (lambda searched, result: result - 6, 19),
        (lambda searched, result: (searched + result) // 2, config.positions + 2),
    ]

    async def read_in_wait(listener, index, place, position):
        name = listener.name
        await run_sweep(listener, config, de_gen.random_bits(config.pairs, seed=1400 + index))
        bits = de_gen.random_bits(config.pairs, seed=1410 + index)
        access = Access(tb, listener.antenna, CMD)
        sweep = cocotb.start_soon(run_sweep(listener, config, bits))
        await access.task
        timing = start_timing(0, access.time)
        searched, result = wait_cycles(config, timing, max_index_of(config, bits))
        setup_cycle = place(searched, result)
        ready, waits, data, error = await pin_access(listener, ADE_WINDOW[0] + 4 * position,
                                                     cycle_time(timing, setup_cycle))
        assert error and data == 0, f"{name}: ADE read in the wait returned {data:#x}, PSLVERR {error}"
        assert waits < WINDOW_TIMEOUT_WAITS, f"{name}: the listen unit did not answer the ADE read"
        dut._log.info(f"{name}: ADE read set up {setup_cycle - searched} cycles after the search end, "
                      f"answered after {waits} wait states, {result - setup_cycle} cycles before the result")
        timing, outcome, irq_time = await sweep
        check_result_cycle(listener, config, timing, outcome, irq_time)

    await all_of(*[read_in_wait(listener, index, place, position)
                   for index, (listener, (place, position)) in enumerate(zip(listeners, placements))])


@cocotb.test()
async def reset_in_result_wait(dut):
    """A reset between the search end and the result leaves no result, and the first access after it is normal."""
    tb, listeners = await setup(dut)
    config = WAIT_CONFIG

    async def interrupted(listener, index, first_register):
        name = listener.name
        handle = listener.antenna.handle
        bits = de_gen.random_bits(config.pairs, seed=1500 + index)
        timing = await start_now(listener, config, bits)
        searched, result = wait_cycles(config, timing, max_index_of(config, bits))
        reset_cycle = (searched + result) // 2 if first_register else searched + 1
        await reach(tb, cycle_time(timing, reset_cycle))
        handle.rst_n.value = 0
        await ClockCycles(tb.clk, 3)
        await FallingEdge(tb.clk)
        handle.rst_n.value = 1
        release = tb.time
        listener.model.reset()

        # the logic leaves reset at the second edge after the release, so the setup phase is in its first cycle
        if first_register:
            address = REGISTERS["STATUS"].address
            ready, waits, data, error = await pin_access(listener, address, time_add(release, 2 * TB_STEP))
            assert (ready, waits, data, error) == (time_add(release, 3 * TB_STEP), 0, 0, 0), (
                f"{name}: STATUS read after reset gave PREADY {time_difference(ready, release) // TB_STEP} cycles "
                f"after the release, {waits} wait states, data {data:#x}, PSLVERR {error}")
        else:
            ready, waits, data, error = await pin_access(listener, ADE_WINDOW[0], time_add(release, 2 * TB_STEP))
            assert error and data == 0, f"{name}: ADE read after reset returned {data:#x}, PSLVERR {error}"
            assert waits < WINDOW_TIMEOUT_WAITS, f"{name}: the listen unit did not answer the ADE read after reset"
        await listener.write(REGISTERS["IRQ_EN"].address, IRQ_EVENTS)
        await tb.cycles(max(1, time_difference(cycle_time(timing, result + 40), tb.time) // TB_STEP))

        check_strobes(name, config, timing, await listener.antenna.strobes())
        times, data = await check_listen_on(listener, config, timing)
        assert not event_edges(times, data, 3)[0], f"{name}: irq rose after a reset in the result wait"
        for register in ("STATUS", "LED_INFO", "LED_RESULT", "STATE"):
            value = await listener.read(register)
            expected, _ = listener.model.read(REGISTERS[register].address)
            assert value == expected, f"{name}: {register} {value:#x} after the reset, model {expected:#x}"
        await check_no_result(listener, config, {"LED_INFO": 0, "LED_RESULT": 0, "LED_START_LO": 0})
        dut._log.info(f"{name}: reset {reset_cycle - searched} cycles after the search end, "
                      f"{result - reset_cycle} before the result")

        timing, outcome, irq_time = await run_sweep(listener, config,
                                                    de_gen.random_bits(config.pairs, seed=1510 + index))
        check_result_cycle(listener, config, timing, outcome, irq_time)
        assert (await listener.read("LED_INFO")) & 0xFFFF == 1, f"{name}: the first sweep after reset is not frame 1"

    async def undisturbed(listener, index):
        timing, outcome, irq_time = await run_sweep(listener, config,
                                                    de_gen.random_bits(config.pairs, seed=1520 + index))
        check_result_cycle(listener, config, timing, outcome, irq_time)

    await all_of(undisturbed(listeners[0], 0), interrupted(listeners[1], 1, True),
                 interrupted(listeners[2], 2, False), undisturbed(listeners[3], 3))


@cocotb.test()
async def receive_right_after_result(dut):
    """A receive written in the result cycle of a hand-off sweep uses the phase, and one after an abort in the
    wait does not; a receive written one cycle earlier is refused."""
    tb, listeners = await setup(dut)
    # antennas 0 and 3 find the phase of the arrivals, antennas 1 and 2 one 112 ns away. Antenna 1 aborts
    # its sweep in the wait, and antenna 3 writes its receive one cycle before the result.
    found = [3, 10, 10, 3]
    configs = [cfg(HANDOFF_PERIOD_NS, HANDOFF_TSTEP_NS, 30, 2, window=0, handoff=True) for _ in found]
    bits = [handoff_bits(config, index) for config, index in zip(configs, found)]
    for listener, config, sweep_bits in zip(listeners, configs, bits):
        listener.set_comparator(CHANGE_LAST_MINUS)
        await listener.configure(config)
        await listener.prepare(sweep_bits)
    await all_of(*[listener.command(OP_LISTEN, when=2) for listener in listeners])
    for listener in listeners:
        assert listener.model.start_listen()
    await ClockCycles(tb.clk, 20)
    sync_time = time_add(tb.time, 40 * TB_STEP)
    tb.timebase.sync_pulse(sync_time)
    await tb.timebase.wait_jump()
    timing = listen.immediate_start(sync_time)

    waits = [wait_cycles(config, timing, max_index_of(config, sweep_bits))
             for config, sweep_bits in zip(configs, bits)]
    result = waits[0][1]
    assert all(cycles[1] == result for cycles in waits), f"result cycles {waits} differ"
    phases = [time_add(timing.start_time, UNITS_PER_NS * index * HANDOFF_TSTEP_NS) for index in found]

    # the receive takes the samples of cycle a + 2 first, which the model calls row 16
    link = channel.Channel(delay=1000.0, antenna_delays=(0.0, 0.0, 0.0, 0.0), snr_db=30.0, seed=45)
    preamble = Preamble(tb, phases[0], link, player_time=cycle_time(timing, result - RECEIVE_LEAD_CYCLES + 2))
    receive_config = handoff_config(True)
    for listener in listeners:
        index = listener.antenna.index
        listener.antenna.arm_adc(preamble.reception.i[index], preamble.reception.q[index], preamble.player_time,
                                 preamble.reception.valid)

    async def receive(listener, write_cycle, abort_cycle=None):
        antenna = listener.antenna
        for address, value in receive_config.registers().items():
            await antenna.write_address(address, value)
        await antenna.write("IRQ_EN", 0)
        await antenna.write("STATUS", 0xFFFFFFFF)
        if abort_cycle is not None:
            ready, _, _, error = await pin_access(listener, CMD, cycle_time(timing, abort_cycle - 1), ABORT_WORD)
            assert ready == cycle_time(timing, abort_cycle) and not error
        ready, _, _, error = await pin_access(listener, CMD, cycle_time(timing, write_cycle - 1), RECEIVE_WORD)
        assert ready == cycle_time(timing, write_cycle) and not error, f"{listener.name}: receive not written in time"

    searched = waits[1][0]
    await all_of(receive(listeners[0], result), receive(listeners[1], result, (searched + result) // 2),
                 receive(listeners[2], result), receive(listeners[3], result - 1))
    await ClockCycles(tb.clk, time_difference(preamble.player_time, tb.time) // TB_STEP + preamble.cycles + 100)

    failures = []
    handed = [True, False, True, None]
    wanted = ["RX_TS", "RX_TS", "PRE_TIMEOUT", None]
    for listener, sweep_bits, phase, flag, name in zip(listeners, bits, phases, handed, wanted):
        index = listener.antenna.index
        status = await listener.read("STATUS")
        if flag is None:
            listener.model.finish_listen(sweep_bits, timing)
            expected = status_mask("LISTEN_DONE", "OP_END", "BUSY")
            times, data = await listener.antenna.event_recorder.read()
            if event_edges(times, data, 0)[0]:
                failures.append(f"{listener.name}: rf_rx_on rose for a receive written before the result")
        else:
            model = handoff_model(receive_config, preamble, index, phase, flag)
            ending = ("LISTEN_DONE", "OP_END") if flag else ("ABORTED", "OP_END")
            expected = status_mask(*sorted(set(model.events) | set(ending)))
            if name not in model.events:
                failures.append(f"{listener.name}: the model gives {model.events}, the spec {name}")
            if model.group is not None:
                timestamp = await listener.antenna.read_time("RX_TS_LO")
                if timestamp != model.timestamp:
                    failures.append(f"{listener.name}: RX_TS {timestamp:#x}, model {model.timestamp:#x}")
            if flag:
                listener.model.finish_listen(sweep_bits, timing)
        if status != expected:
            failures.append(f"{listener.name}: STATUS {status:#x}, expected {expected:#x}")
        if flag is not False:
            for register in ("LED_INFO", "LED_RESULT"):
                value = await listener.read(register)
                model_value, _ = listener.model.read(REGISTERS[register].address)
                if value != model_value:
                    failures.append(f"{listener.name}: {register} {value:#x}, model {model_value:#x}")
    assert not failures, "; ".join(failures)


LISTEN_WORD = field_value(REGISTERS["CMD"], OP=OP_LISTEN)
NEAR_CONFIG = cfg(HANDOFF_PERIOD_NS, HANDOFF_TSTEP_NS, 30, 2, window=0, handoff=True)
# every instance finds position 10, and the arrivals come just after position 3
NEAR_FOUND = 10
NEAR_ARRIVAL_INDEX = 3
NEAR_RECEIVE_CYCLES = 16
STATUS_READ_CYCLES = 10
JUMP_UNITS = 1000 * TB_STEP


def end_near_result(model, bits, timing, seen, result, event):
    """The model after an abort or TB_JUMP that the control unit sees in cycle seen; True when the group commits.

    The control unit passes the end to the listen unit in the next cycle, which cancels the result up to
    its report cycle. An end seen in the result cycle itself leaves the result and sets its own bit.
    """
    if listen.result_cancelled(seen + 1, result):
        if seen + 1 == result:
            model.led.cancel()
        else:
            model.led.abort()
        model._end(event)
        if event == "TB_JUMP":
            model.led.step()
        return False
    model.finish_listen(bits, timing)
    if event == "TB_JUMP":
        model.tb_jump()
    elif seen == result:
        model.ctl.set_status(event)
    return True


async def check_ade_window(listener, config):
    """Every ADE location up to N + 8 against the model, data and PSLVERR."""
    for index in range(config.positions + 8):
        expected, error = listener.model.read(ADE_WINDOW[0] + 4 * index)
        data = await listener.antenna.read_address(ADE_WINDOW[0] + 4 * index, error_expected=error)
        assert data == expected, f"{listener.name}: ADE position {index} reads {data}, model {expected}"


async def compare_group(listener, timing, before, committed):
    """LED_INFO, LED_RESULT and LED_START against the model, or unchanged without a commit."""
    failures = []
    for register in ("LED_INFO", "LED_RESULT"):
        value = await listener.read(register)
        expected = listener.model.read(REGISTERS[register].address)[0] if committed else before[register]
        if value != expected:
            failures.append(f"{listener.name}: {register} {value:#x}, expected {expected:#x}")
    start = await listener.antenna.read_time("LED_START_LO")
    expected = timing.start_time if committed else before["LED_START_LO"]
    if start != expected:
        failures.append(f"{listener.name}: LED_START {start:#x}, expected {expected:#x}")
    return failures


@cocotb.test()
async def abort_near_result(dut):
    """CMD aborts with PREADY in r - 3, r - 2, r - 1 and r, each followed by an ADE read, a receive with the
    listen window and a normal sweep. Up to r - 2 the result is cancelled, in r - 1 it commits with ABORTED,
    and in r the abort has no effect."""
    tb, listeners = await setup(dut)
    config = NEAR_CONFIG
    offsets = [-3, -2, -1, 0]
    await all_of(*[run_sweep(listener, config, de_gen.random_bits(config.pairs, seed=1600 + index))
                   for index, listener in enumerate(listeners)])
    befores = [await group_before(listener) for listener in listeners]

    bits = handoff_bits(config, NEAR_FOUND)
    receive_config = handoff_config(True)
    for listener in listeners:
        listener.set_comparator(CHANGE_LAST_MINUS)
        await listener.configure(config)
        for address, value in receive_config.registers().items():
            await listener.antenna.write_address(address, value)
        await listener.write(REGISTERS["IRQ_EN"].address, status_mask("LISTEN_DONE"))
        await listener.prepare(bits)
    await all_of(*[listener.command(OP_LISTEN, when=2) for listener in listeners])
    for listener in listeners:
        assert listener.model.start_listen(), f"{listener.name}: the model refused {config}"
    await ClockCycles(tb.clk, 20)
    sync_time = time_add(tb.time, 40 * TB_STEP)
    tb.timebase.sync_pulse(sync_time)
    await tb.timebase.wait_jump()
    timing = listen.immediate_start(sync_time)
    searched, result = wait_cycles(config, timing, max_index_of(config, bits))
    receive_cycle = result + NEAR_RECEIVE_CYCLES

    # the receive takes the samples of cycle a + 2 first, which the model calls row 16
    link = channel.Channel(delay=1000.0, antenna_delays=(0.0, 0.0, 0.0, 0.0), snr_db=30.0, seed=46)
    arrival_phase = time_add(timing.start_time, UNITS_PER_NS * NEAR_ARRIVAL_INDEX * HANDOFF_TSTEP_NS)
    preamble = Preamble(tb, arrival_phase, link,
                        player_time=cycle_time(timing, receive_cycle - RECEIVE_LEAD_CYCLES + 2))
    for listener in listeners:
        index = listener.antenna.index
        listener.antenna.arm_adc(preamble.reception.i[index], preamble.reception.q[index], preamble.player_time,
                                 preamble.reception.valid)

    async def abort_then_receive(listener, offset):
        name = listener.name
        abort_cycle = result + offset
        ready, _, _, error = await pin_access(listener, CMD, cycle_time(timing, abort_cycle - 1), ABORT_WORD)
        assert ready == cycle_time(timing, abort_cycle) and not error, f"{name}: abort not written in its cycle"
        read = await pin_access(listener, ADE_WINDOW[0] + 4 * NEAR_FOUND, cycle_time(timing, result + 1))
        status_setup = cycle_time(timing, result + STATUS_READ_CYCLES)
        status = await pin_access(listener, REGISTERS["STATUS"].address, status_setup)
        assert time_difference(status[0], cycle_time(timing, receive_cycle - 1)) < 0, f"{name}: reads too slow"
        ready, _, _, error = await pin_access(listener, CMD, cycle_time(timing, receive_cycle - 1), RECEIVE_WORD)
        assert ready == cycle_time(timing, receive_cycle) and not error, f"{name}: receive not written in its cycle"
        return read, status[2]

    reads = await all_of(*[abort_then_receive(listener, offset) for listener, offset in zip(listeners, offsets)])
    await ClockCycles(tb.clk, time_difference(preamble.player_time, tb.time) // TB_STEP + preamble.cycles + 100)

    failures = []
    committed_flags = []
    phase = time_add(timing.start_time, UNITS_PER_NS * NEAR_FOUND * HANDOFF_TSTEP_NS)
    for listener, offset, before, (read, listen_seen) in zip(listeners, offsets, befores, reads):
        name = listener.name
        index = listener.antenna.index
        seen = result + offset + 1
        committed = end_near_result(listener.model, bits, timing, seen, result, "ABORTED")
        assert committed == (seen >= result), (
            f"{name}: the model commits {committed} for an end seen in r{offset + 1:+d}")
        committed_flags.append(committed)
        listen_status = listener.model.read(REGISTERS["STATUS"].address)[0]
        if listen_seen != listen_status:
            failures.append(f"{name}: STATUS {listen_seen:#x} before the receive, model {listen_status:#x}")

        check_strobes(name, config, timing, await listener.antenna.strobes())
        times, data = await check_listen_on(listener, config, timing)
        irq_rises, _ = event_edges(times, data, 3)
        wanted_irq = [cycle_time(timing, result + RESULT_SLACK_CYCLES)] if committed else []
        if irq_rises != wanted_irq:
            rises = [time_difference(time, cycle_time(timing, result)) // TB_STEP for time in irq_rises]
            wanted_rises = [RESULT_SLACK_CYCLES] if committed else []
            failures.append(f"{name}: irq rose {rises} cycles from r, expected {wanted_rises}")

        _, waits, value, error = read
        expected, expected_error = listener.model.read(ADE_WINDOW[0] + 4 * NEAR_FOUND)
        if (value, bool(error)) != (expected, expected_error):
            failures.append(f"{name}: ADE read set up in r + 1 gave {value} PSLVERR {error}, "
                            f"expected {expected} PSLVERR {int(expected_error)}")

        # a hand-off of position 10 keeps acquisition away from the arrivals
        model = handoff_model(receive_config, preamble, index, phase, committed)
        wanted = "PRE_TIMEOUT" if committed else "RX_TS"
        if wanted not in model.events:
            failures.append(f"{name}: the model gives {model.events}, the spec {wanted}")
        status = await listener.read("STATUS")
        dut._log.info(f"{name}: abort with PREADY in r{offset:+d}, seen in r{offset + 1:+d}, "
                      f"{'commit' if committed else 'no result'} expected, STATUS {listen_seen:#x} before the "
                      f"receive and {status:#x} after it, receive model {model.events}")
        expected = listen_status | status_mask(*model.events)
        if status != expected:
            failures.append(f"{name}: STATUS {status:#x} after the receive, expected {expected:#x}")
        if model.group is not None:
            timestamp = await listener.antenna.read_time("RX_TS_LO")
            if timestamp != model.timestamp:
                failures.append(f"{name}: RX_TS {timestamp:#x}, model {model.timestamp:#x}")
        failures += await compare_group(listener, timing, before, committed)
    assert not failures, "; ".join(failures)

    for listener, before, committed in zip(listeners, befores, committed_flags):
        if committed:
            await check_ade_window(listener, config)
        else:
            await check_no_result(listener, config, before)

    # the receive took a frame number, then a normal sweep
    async def next_sweep(listener, index):
        listener.model.ctl.frame = (listener.model.ctl.frame + 1) & 0xFFFF
        timing, outcome, irq_time = await run_sweep(listener, config,
                                                    de_gen.random_bits(config.pairs, seed=1620 + index))
        check_result_cycle(listener, config, timing, outcome, irq_time)

    await all_of(*[next_sweep(listener, index) for index, listener in enumerate(listeners)])


@cocotb.test()
async def tb_jump_near_result(dut):
    """One timebase step without tb_sync, in r + 1, r, r - 1 and r - 2 of the four instances. In r - 1 or
    earlier it cancels the result, in r the group commits with TB_JUMP, and later it only sets TB_JUMP."""
    tb, listeners = await setup(dut)
    config = WAIT_CONFIG
    # step cycle j - r of each instance
    offsets = [1, -1, 0, -2]
    await all_of(*[run_sweep(listener, config, de_gen.random_bits(config.pairs, seed=1700 + index))
                   for index, listener in enumerate(listeners)])
    befores = [await group_before(listener) for listener in listeners]

    bits = [de_gen.random_bits(config.pairs, seed=1710 + index) for index in range(len(listeners))]
    for listener, sweep_bits in zip(listeners, bits):
        listener.set_comparator(CHANGE_LAST_MINUS)
        await listener.configure(config)
        await listener.write(REGISTERS["IRQ_EN"].address, status_mask("LISTEN_DONE"))
        await listener.prepare(sweep_bits)

    # immediate starts one cycle apart, so one step lands at its own offset from each result
    base = time_add(tb.time, 20 * TB_STEP)
    latest = max(offsets)
    readies = await all_of(*[pin_access(listener, CMD, time_add(base, TB_STEP * (latest - offset - 1)), LISTEN_WORD)
                             for listener, offset in zip(listeners, offsets)])
    timings = []
    results = []
    for listener, offset, sweep_bits, (ready, _, _, error) in zip(listeners, offsets, bits, readies):
        assert ready == time_add(base, TB_STEP * (latest - offset)) and not error, f"{listener.name}: start not written"
        assert listener.model.start_listen(), f"{listener.name}: the model refused {config}"
        timing = start_timing(0, ready)
        timings.append(timing)
        results.append(wait_cycles(config, timing, max_index_of(config, sweep_bits))[1])
    jump_at = cycle_time(timings[0], results[0] + offsets[0])
    for timing, result, offset in zip(timings, results, offsets):
        assert cycle_time(timing, result + offset) == jump_at, "the step does not land at every offset"
        assert listen.listen_on_cycles(config, timing.start_lane)[1] < result + offset, "strobes after the step"
    tb.timebase.jump(time_add(jump_at, JUMP_UNITS), at=jump_at, sync=False)
    await tb.timebase.wait_jump()
    await tb.cycles(60)

    def seen_time(timing, cycle, jump_cycle):
        time = cycle_time(timing, cycle)
        return time_add(time, JUMP_UNITS) if cycle >= jump_cycle else time

    failures = []
    committed_flags = []
    for listener, offset, sweep_bits, timing, result in zip(listeners, offsets, bits, timings, results):
        name = listener.name
        jump_cycle = result + offset
        committed = end_near_result(listener.model, sweep_bits, timing, jump_cycle, result, "TB_JUMP")
        assert committed == (jump_cycle >= result), f"{name}: the model commits {committed} for a step in r{offset:+d}"
        committed_flags.append(committed)
        dut._log.info(f"{name}: timebase step in r{offset:+d}, {'commit' if committed else 'no result'} expected")

        check_strobes(name, config, timing, await listener.antenna.strobes())
        times, data = await check_listen_on(listener, config, timing)
        irq_rises, _ = event_edges(times, data, 3)
        wanted_irq = [seen_time(timing, result + RESULT_SLACK_CYCLES, jump_cycle)] if committed else []
        if irq_rises != wanted_irq:
            failures.append(f"{name}: irq rose at {[hex(time) for time in irq_rises]}, "
                            f"expected {[hex(time) for time in wanted_irq]}")
        status = await listener.read("STATUS")
        expected = listener.model.read(REGISTERS["STATUS"].address)[0]
        if status != expected:
            failures.append(f"{name}: STATUS {status:#x}, model {expected:#x}")
        failures += await compare_group(listener, timing, befores[listener.antenna.index], committed)
    assert not failures, "; ".join(failures)

    for listener, before, committed in zip(listeners, befores, committed_flags):
        if committed:
            await check_ade_window(listener, config)
        else:
            await check_no_result(listener, config, before)

    async def next_sweep(listener, index):
        timing, outcome, irq_time = await run_sweep(listener, config,
                                                    de_gen.random_bits(config.pairs, seed=1720 + index))
        check_result_cycle(listener, config, timing, outcome, irq_time)

    await all_of(*[next_sweep(listener, index) for index, listener in enumerate(listeners)])


@cocotb.test()
async def ade_read_at_commit(dut):
    """ADE reads with their setup phase in r - 2, r - 1, r and r + 1. Up to r - 1 they complete with PSLVERR,
    also when PREADY comes after r, and from r on they return the new count."""
    tb, listeners = await setup(dut)
    config = WAIT_CONFIG
    offsets = [-2, -1, 0, 1]

    async def read_at(listener, index, offset):
        name = listener.name
        await run_sweep(listener, config, de_gen.random_bits(config.pairs, seed=1800 + index))
        bits = de_gen.random_bits(config.pairs, seed=1810 + index)
        timing = await start_now(listener, config, bits, irq_events=status_mask("LISTEN_DONE"))
        max_index = max_index_of(config, bits)
        _, result = wait_cycles(config, timing, max_index)
        setup_cycle = result + offset
        ready, waits, data, error = await pin_access(listener, ADE_WINDOW[0] + 4 * max_index,
                                                     cycle_time(timing, setup_cycle))
        await tb.cycles(40)

        outcome = listener.model.finish_listen(bits, timing)
        readable = setup_cycle + 1 >= listen.first_readable_request(result)
        expected, expected_error = listener.model.read(ADE_WINDOW[0] + 4 * max_index) if readable else (0, True)
        assert readable or expected_error
        ready_cycle = time_difference(ready, cycle_time(timing, result)) // TB_STEP
        dut._log.info(f"{name}: ADE read of position {max_index} set up in r{offset:+d}, PREADY in "
                      f"r{ready_cycle:+d} after {waits} wait states, data {data} PSLVERR {error}")
        failures = []
        if (data, bool(error)) != (expected, expected_error):
            failures.append(f"{name}: ADE read set up in r{offset:+d} gave {data} PSLVERR {error}, "
                            f"expected {expected} PSLVERR {int(expected_error)}")
        if offset == -1 and ready_cycle <= 0:
            failures.append(f"{name}: the read set up in r - 1 had PREADY in r{ready_cycle:+d}, not after r")
        if waits >= WINDOW_TIMEOUT_WAITS:
            failures.append(f"{name}: the listen unit did not answer the ADE read")
        assert not failures, "; ".join(failures)

        check_strobes(name, config, timing, await listener.antenna.strobes())
        times, data = await check_listen_on(listener, config, timing)
        irq_rises, _ = event_edges(times, data, 3)
        assert len(irq_rises) == 1, f"{name}: irq rose {len(irq_rises)} times"
        check_result_cycle(listener, config, timing, outcome, irq_rises[0])
        await check_result(listener, config, timing)

    await all_of(*[read_at(listener, index, offset)
                   for index, (listener, offset) in enumerate(zip(listeners, offsets))])


# CMD abort with PREADY in cycle a, counted from the cycle holding T0, and the lane of T0, two rounds on each
# instance. The control unit sees the end in a + 1, and an end seen from the fire on finds the sweep fired.
WAITING_ABORTS = [
    [(-400, 1), (-7, 1)],
    [(-7, 0), (-6, 1)],
    [(-6, 0), (-7, 2)],
    [(-6, 2), (-400, 2)],
]
FIRE_CYCLE = -5
TIMED_LEAD_CYCLES = 1000
WAITING_READ_CYCLES = 20
READ_AFTER_ABORT_CYCLES = 4


@cocotb.test()
async def abort_while_start_waits(dut):
    """CMD aborts of a timed start well ahead of T0 and with PREADY in cycles -7 and -6, on the two sides of
    the fire. Before the fire the counts of the previous sweep stay readable, from the fire on every ADE read
    completes with PSLVERR, and no strobe is driven in either case."""
    tb, listeners = await setup(dut)
    config = WAIT_CONFIG

    async def aborts(listener, index, placements):
        name = listener.name
        for round_index, (offset, lane) in enumerate(placements):
            seed = 1900 + 10 * index + 2 * round_index
            _, outcome, _ = await run_sweep(listener, config, de_gen.random_bits(config.pairs, seed=seed))
            before = await group_before(listener)
            position = outcome.result.max_index
            address = ADE_WINDOW[0] + 4 * position

            start_time = time_add(tb.time, TB_STEP * TIMED_LEAD_CYCLES + LANE_OFFSETS[lane])
            await listener.configure(config, start_time)
            await listener.prepare(de_gen.random_bits(config.pairs, seed=seed + 1))
            command_time = await listener.command(OP_LISTEN, when=1)
            assert listener.model.start_listen(), f"{name}: the model refused {config}"
            timing = start_timing(1, command_time, start_time)
            assert not timing.late and timing.start_lane == lane, f"{name}: start lane {timing.start_lane}"

            failures = []
            if offset < -WAITING_READ_CYCLES:
                expected = listener.model.read(address)
                seen = await pin_access(listener, address, cycle_time(timing, offset - WAITING_READ_CYCLES))
                if (seen[2], bool(seen[3])) != expected:
                    failures.append(f"{name}: ADE read while the start waits gave {seen[2]} PSLVERR {seen[3]}, "
                                    f"model {expected[0]} PSLVERR {int(expected[1])}")

            ready, _, _, error = await pin_access(listener, CMD, cycle_time(timing, offset - 1), ABORT_WORD)
            assert ready == cycle_time(timing, offset) and not error, f"{name}: abort not written in its cycle"
            fired = offset + 1 >= FIRE_CYCLE
            listener.model.abort(fired=fired)
            expected = listener.model.read(address)
            assert expected[1] == fired, f"{name}: the model reads {expected} after an end seen in {offset + 1}"
            seen = await pin_access(listener, address, cycle_time(timing, offset + READ_AFTER_ABORT_CYCLES))
            if (seen[2], bool(seen[3])) != expected:
                failures.append(f"{name}: ADE read of position {position} set up {READ_AFTER_ABORT_CYCLES} cycles "
                                f"after an abort with PREADY in {offset:+d} gave {seen[2]} PSLVERR {seen[3]}, "
                                f"model {expected[0]} PSLVERR {int(expected[1])}")

            # past the end that the sweep would have had, so a sweep that ran anyway would show
            await tb.cycles(time_difference(cycle_time(timing, sweep_end_cycle(config, timing) + 40), tb.time)
                            // TB_STEP)
            if listener.antenna.strobe_recorder.count:
                failures.append(f"{name}: {listener.antenna.strobe_recorder.count} strobe cycles after an abort "
                                f"with PREADY in {offset:+d}")
            times, data = await listener.antenna.event_recorder.read()
            if event_edges(times, data, 2)[0]:
                failures.append(f"{name}: rf_listen_on rose after an abort with PREADY in {offset:+d}")
            status = await listener.read("STATUS")
            expected_status = listener.model.read(REGISTERS["STATUS"].address)[0]
            if status != expected_status:
                failures.append(f"{name}: STATUS {status:#x}, model {expected_status:#x}")
            state = await listener.read("STATE")
            if state & 0xF:
                failures.append(f"{name}: STATE {state:#x} after the abort")
            failures += await compare_group(listener, timing, before, committed=False)
            dut._log.info(f"{name}: abort with PREADY in {offset:+d} at lane {lane}, "
                          f"{'fired' if fired else 'not fired'}, ADE read gave {seen[2]} PSLVERR {seen[3]}")
            assert not failures, "; ".join(failures)

            if fired:
                await check_no_result(listener, config, before)
            else:
                await check_ade_window(listener, config)

        timing, outcome, irq_time = await run_sweep(listener, config,
                                                    de_gen.random_bits(config.pairs, seed=1990 + index))
        check_result_cycle(listener, config, timing, outcome, irq_time)

    await all_of(*[aborts(listener, index, placements)
                   for index, (listener, placements) in enumerate(zip(listeners, WAITING_ABORTS))])


# a step of twelve symbols keeps every phase of the hand-off sweeps in line with the pulses, so a hand-off that
# survived a step would still keep acquisition off the arrivals
STEP_UNITS = 12 * UNITS_PER_NS * HANDOFF_PERIOD_NS
STEP_LEAD_CYCLES = 60
STEP_RECEIVE_GAP_CYCLES = 40
STEP_TIMED_CYCLES = 300
START_PULSE_CYCLES = START_LATENCY_CYCLES + 1


def far_position(config, start_time, arrival_phase):
    """The position whose phase lies furthest from the arrivals, so a window around it never holds them."""
    period = UNITS_PER_NS * HANDOFF_PERIOD_NS

    def distance(index):
        phase = time_add(start_time, UNITS_PER_NS * config.tstep_ns * index)
        offset = time_difference(phase, arrival_phase) % period
        return min(offset, period - offset)

    return max(range(config.positions), key=distance)


async def staggered_listens(tb, listeners, config, offsets, arrival_at):
    """Immediate hand-off listens, one cycle apart per unit of offset, so that one cycle lies offsets[i] cycles
    from the result cycle r of each. Each finds the position furthest from the arrivals, with arrival_at(T0) the
    arrival phase for the first of them. Returns the tb_time of that cycle, the arrival phase, the timings and
    the DE bits."""
    await RisingEdge(tb.clk)
    for listener in listeners:
        listener.set_comparator(CHANGE_LAST_MINUS)
        await listener.configure(config)
        await listener.write(REGISTERS["IRQ_EN"].address, status_mask("LISTEN_DONE"))
    base = time_add(tb.time, STEP_LEAD_CYCLES * TB_STEP)
    latest = max(offsets)
    readies = [time_add(base, TB_STEP * (latest - offset)) for offset in offsets]
    timings = [start_timing(0, ready) for ready in readies]
    arrival = arrival_at(timings[0].start_time)
    bits = [handoff_bits(config, far_position(config, timing.start_time, arrival)) for timing in timings]
    for listener, sweep_bits in zip(listeners, bits):
        await listener.prepare(sweep_bits)
    seen = await all_of(*[pin_access(listener, CMD, time_add(ready, -TB_STEP), LISTEN_WORD)
                          for listener, ready in zip(listeners, readies)])
    step_at = None
    for listener, offset, timing, ready, sweep_bits, (access, _, _, error) in zip(listeners, offsets, timings,
                                                                                   readies, bits, seen):
        assert access == ready and not error, f"{listener.name}: listen start not written in its cycle"
        assert listener.model.start_listen(), f"{listener.name}: the model refused {config}"
        result = wait_cycles(config, timing, max_index_of(config, sweep_bits))[1]
        at = cycle_time(timing, result + offset)
        assert step_at in (None, at), f"{listener.name}: the step does not land at r{offset:+d}"
        step_at = at
    return step_at, arrival, timings, bits


def handoff_outcomes(listener, receive_config, preamble, phase_kept):
    """The receive model with the hand-off that the listen model holds, and with the other outcome of the step.

    Both must differ, or the receive could not show whether the hand-off survived.
    """
    index = listener.antenna.index
    handed = listener.model.listen_phase()
    model = handoff_model(receive_config, preamble, index, handed.phase_time, handed.valid)
    other = handoff_model(receive_config, preamble, index, phase_kept, not handed.valid)
    kept, dropped = (model, other) if handed.valid else (other, model)
    assert "PRE_TIMEOUT" in kept.events and "RX_TS" in dropped.events, (
        f"{listener.name}: the receive model gives {kept.events} with the hand-off and {dropped.events} without it")
    return model


async def check_listen_status(listener):
    status = await listener.read("STATUS")
    expected = listener.model.read(REGISTERS["STATUS"].address)[0]
    return [] if status == expected else [f"{listener.name}: STATUS {status:#x} after the listen, model {expected:#x}"]


async def receive_with_window(tb, listeners, arrival, link_seed, phases_kept):
    """A timed receive with the listen window on every instance, against the model of each."""
    link = channel.Channel(delay=1000.0, antenna_delays=(0.0, 0.0, 0.0, 0.0), snr_db=30.0, seed=link_seed)
    preamble = Preamble(tb, arrival, link)
    receive_config = handoff_config(True)
    models = [handoff_outcomes(listener, receive_config, preamble, phase)
              for listener, phase in zip(listeners, phases_kept)]
    await receive_after_listen(tb, listeners, [receive_config] * len(listeners), preamble)
    failures = []
    for listener, model in zip(listeners, models):
        handed = "valid" if listener.model.listen_phase().valid else "dropped"
        tb.dut._log.info(f"{listener.name}: hand-off {handed}, receive model {model.events}")
        failures += await compare_receive(listener, model)
    return failures


@cocotb.test()
async def tb_jump_drops_handoff(dut):
    """A timebase step without tb_sync in r + 1, in r and 40 cycles after r of three hand-off listens, and while a
    fourth listen waits for its start time. Each group commits with TB_JUMP, nothing is left handed off, and a
    receive with the listen window then acquires the arrivals that the lost hand-off would have kept out. The
    fourth instance listens again after the step, and its hand-off keeps the receive off the arrivals."""
    tb, listeners = await setup(dut)
    config = NEAR_CONFIG
    sweepers = listeners[:3]
    waiter = listeners[3]
    offsets = [1, 0, 40]

    # a timed start that is still waiting when the step comes
    waiter.set_comparator(CHANGE_LAST_MINUS)
    wait_start = time_add(tb.time, (STEP_LEAD_CYCLES + 8_000) * TB_STEP)
    await waiter.configure(config, wait_start)
    await waiter.prepare(np.zeros(4, dtype=int))
    await waiter.command(OP_LISTEN, when=1)
    assert waiter.model.start_listen(), f"{waiter.name}: the model refused {config}"

    step_at, arrival, timings, bits = await staggered_listens(
        tb, sweepers, config, offsets,
        lambda start: time_add(start, UNITS_PER_NS * NEAR_ARRIVAL_INDEX * HANDOFF_TSTEP_NS))
    assert time_difference(wait_start, step_at) > 1000 * TB_STEP, "the timed start is not waiting at the step"
    step = (step_at, STEP_UNITS)
    tb.timebase.jump(time_add(step_at, STEP_UNITS), at=step_at, sync=False)
    await tb.timebase.wait_jump()
    await tb.cycles(20)

    failures = []
    phases_kept = []
    for listener, timing, sweep_bits, offset in zip(sweepers, timings, bits, offsets):
        outcome = listener.model.finish_listen(sweep_bits, timing)
        listener.model.tb_jump()
        phases_kept.append(outcome.result.phase_time)
        failures += await check_listen_status(listener)
        check_strobes(listener.name, config, timing, await listener.antenna.strobes(), step)
        times, data = await check_listen_on(listener, config, timing, step)
        irq_rises, _ = event_edges(times, data, 3)
        result = wait_cycles(config, timing, outcome.result.max_index)[1]
        wanted = [cycle_time(timing, result + RESULT_SLACK_CYCLES)]
        if list(irq_rises) != wanted:
            failures.append(f"{listener.name}: irq rose at {[hex(time) for time in irq_rises]}, expected "
                            f"{[hex(time) for time in wanted]}")
        await check_result(listener, config, timing)
        dut._log.info(f"{listener.name}: step in r{offset:+d}, found position {outcome.result.found_index}")

    waiter.model.tb_jump(fired=False)
    failures += await check_listen_status(waiter)
    if waiter.antenna.strobe_recorder.count:
        failures.append(f"{waiter.name}: strobes driven for a timed start ended by the step")
    assert not failures, "; ".join(failures)

    # a fresh hand-off on the new timebase, started at a time in line with the others
    new_arrival = time_add(arrival, STEP_UNITS)
    period = UNITS_PER_NS * HANDOFF_PERIOD_NS
    ahead = time_add(tb.time, STEP_TIMED_CYCLES * TB_STEP)
    start_time = time_add(new_arrival, (time_difference(ahead, new_arrival) // period + 1) * period)
    found = far_position(config, start_time, new_arrival)
    timing, outcome, _ = await run_sweep(waiter, config, handoff_bits(config, found), when=1, start_time=start_time)
    assert timing.start_time == start_time, f"{waiter.name}: T0 {timing.start_time:#x}, START_TIME {start_time:#x}"
    phases_kept.append(outcome.result.phase_time)

    await tb.cycles(STEP_RECEIVE_GAP_CYCLES)
    failures = await receive_with_window(tb, listeners, new_arrival, 47, phases_kept)
    assert not failures, "; ".join(failures)


async def sync_round(tb, listeners, load, link_seed):
    """Three immediate hand-off listens with a tb_sync 2,000 cycles before r, in r and in r + 1, and a fourth that
    waits for its start time across the tb_sync. The tb_sync continues the count, or with load moves the
    timebase forward by STEP_UNITS. Then a receive with the listen window on every instance."""
    config = NEAR_CONFIG
    sweepers = listeners[:3]
    waiter = listeners[3]
    offsets = [-2000, 0, 1]
    delta = STEP_UNITS if load else 0

    step_at, arrival, timings, bits = await staggered_listens(
        tb, sweepers, config, offsets,
        lambda start: time_add(start, UNITS_PER_NS * NEAR_ARRIVAL_INDEX * HANDOFF_TSTEP_NS))
    step = (step_at, delta) if load else None

    # START_TIME in line with the arrivals and STEP_TIMED_CYCLES after the tb_sync on the timebase after it
    period = UNITS_PER_NS * HANDOFF_PERIOD_NS
    new_arrival = time_add(arrival, delta)
    after_sync = time_add(step_at, delta + STEP_TIMED_CYCLES * TB_STEP)
    start_time = time_add(new_arrival, (time_difference(after_sync, new_arrival) // period + 1) * period)
    found = far_position(config, start_time, new_arrival)
    waiter_bits = handoff_bits(config, found)
    waiter.set_comparator(CHANGE_LAST_MINUS)
    await waiter.configure(config, start_time)
    await waiter.prepare(waiter_bits)
    command_time = await waiter.command(OP_LISTEN, when=1)
    await RisingEdge(tb.clk)
    assert waiter.model.start_listen(), f"{waiter.name}: the model refused {config}"
    unit_tb = time_add(command_time, START_LATENCY_CYCLES * TB_STEP)
    waiter_timing = listen.timed_start(lambda cycle: after_step(time_add(unit_tb, TB_STEP * cycle), step), start_time)
    assert not waiter_timing.late and waiter_timing.start_time == start_time, (
        f"{waiter.name}: the model starts at {waiter_timing.start_time:#x}, START_TIME {start_time:#x}")
    assert time_difference(step_at, unit_tb) > 0, f"{waiter.name}: the start reached the listen unit after the tb_sync"

    tb.timebase.jump(time_add(step_at, delta), at=step_at, sync=True)
    await tb.timebase.wait_jump()
    await waiter.wait_irq(sweep_cycles(config) + STEP_TIMED_CYCLES)
    await tb.cycles(20)

    failures = []
    phases_kept = []
    for listener, timing, sweep_bits, offset in zip(listeners, [*timings, waiter_timing], [*bits, waiter_bits],
                                                    [*offsets, None]):
        model = listener.model
        if offset is not None and offset > 0:
            outcome = model.finish_listen(sweep_bits, timing)
            model.tb_sync(load)
        else:
            model.tb_sync(load)
            outcome = model.finish_listen(sweep_bits, timing)
        phases_kept.append(outcome.result.phase_time)
        failures += await check_listen_status(listener)
        sweep_step = step if listener is not waiter else None
        check_strobes(listener.name, config, timing, await listener.antenna.strobes(), sweep_step)
        times, data = await check_listen_on(listener, config, timing, sweep_step)
        irq_rises, _ = event_edges(times, data, 3)
        result = wait_cycles(config, timing, outcome.result.max_index)[1]
        wanted = [cycle_time(timing, result + RESULT_SLACK_CYCLES)]
        if list(irq_rises) != wanted:
            failures.append(f"{listener.name}: irq rose at {[hex(time) for time in irq_rises]}, expected "
                            f"{[hex(time) for time in wanted]}")
        await check_result(listener, config, timing)
        where = "while the start waits" if offset is None else f"in r{offset:+d}"
        tb.dut._log.info(f"{listener.name}: tb_sync {'load' if load else 'in the count'} {where}, "
                         f"found position {outcome.result.found_index}")
    assert not failures, "; ".join(failures)

    await tb.cycles(STEP_RECEIVE_GAP_CYCLES)
    failures = await receive_with_window(tb, listeners, new_arrival, link_seed, phases_kept)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def tb_sync_keeps_handoff(dut):
    """A tb_sync that continues the count during a sweep, in r, in r + 1 and while a timed start waits. It marks
    the listens that run with TS_INVALID, every hand-off stays, and a receive with the listen window is kept off
    the arrivals."""
    tb, listeners = await setup(dut)
    await sync_round(tb, listeners, load=False, link_seed=48)


@cocotb.test()
async def tb_sync_load_drops_handoff(dut):
    """A tb_sync that loads a value twelve symbols ahead during a sweep, in r, in r + 1 and while a timed start
    waits. The sweep in progress keeps its strobes on the old timebase and the timed start is decided on the new
    one. Every group commits, none hands a phase off, and a receive with the listen window acquires."""
    tb, listeners = await setup(dut)
    await sync_round(tb, listeners, load=True, link_seed=49)


@cocotb.test()
async def tb_sync_load_at_start(dut):
    """A tb_sync load in the cycle before the start pulse of an immediate listen, in the start pulse cycle and in
    the cycle after it, and a listen started by the same tb_sync. The two whose start decision reads the new
    timebase sweep on it and hand their phases off. The two that read the old one sweep on the old timebase,
    are marked TS_INVALID and hand nothing off. A receive with the listen window then shows each hand-off."""
    tb, listeners = await setup(dut)
    config = NEAR_CONFIG
    delta = STEP_UNITS
    # the start pulse comes three cycles after the CMD access, so the step lies in s - 1, s and s + 1
    pulse_offsets = {0: -1, 1: 0, 3: 1}
    synced = listeners[2]

    for listener in listeners:
        listener.set_comparator(CHANGE_LAST_MINUS)
        await listener.configure(config)
        await listener.write(REGISTERS["IRQ_EN"].address, status_mask("LISTEN_DONE"))
    step_at = time_add(tb.time, STEP_LEAD_CYCLES * TB_STEP)
    step = (step_at, delta)
    readies = {index: time_add(step_at, -TB_STEP * (START_PULSE_CYCLES + offset))
               for index, offset in pulse_offsets.items()}
    timings = {index: start_timing(0, ready) for index, ready in readies.items()}
    timings[2] = listen.immediate_start(time_add(step_at, delta))
    # a start decision after the step reads the new timebase
    for index, offset in pulse_offsets.items():
        if offset < 0:
            timings[index] = listen.immediate_start(time_add(step_at, delta))
    new_arrival = time_add(timings[2].start_time, UNITS_PER_NS * NEAR_ARRIVAL_INDEX * HANDOFF_TSTEP_NS)

    def on_new(time, index):
        return time if index in (0, 2) else time_add(time, delta)

    bits = {index: handoff_bits(config, far_position(config, on_new(timing.start_time, index), new_arrival))
            for index, timing in timings.items()}
    for index, listener in enumerate(listeners):
        await listener.prepare(bits[index])
    await synced.command(OP_LISTEN, when=2)
    await RisingEdge(tb.clk)
    tb.timebase.jump(time_add(step_at, delta), at=step_at, sync=True)
    seen = await all_of(*[pin_access(listeners[index], CMD, time_add(ready, -TB_STEP), LISTEN_WORD)
                          for index, ready in readies.items()])
    for (index, ready), (access, _, _, error) in zip(readies.items(), seen):
        assert access == ready and not error, f"{listeners[index].name}: listen start not written in its cycle"
    await tb.timebase.wait_jump()
    for listener in listeners:
        await listener.wait_irq(sweep_cycles(config))
    await tb.cycles(20)

    failures = []
    phases_kept = []
    for index, listener in enumerate(listeners):
        model = listener.model
        offset = pulse_offsets.get(index)
        if offset is None or offset < 0:
            model.tb_sync(load=True)
            assert model.start_listen(), f"{listener.name}: the model refused {config}"
        else:
            assert model.start_listen(), f"{listener.name}: the model refused {config}"
            model.tb_sync(load=True)
        outcome = model.finish_listen(bits[index], timings[index])
        phases_kept.append(on_new(outcome.result.phase_time, index))
        failures += await check_listen_status(listener)
        sweep_step = None if offset is None or offset < 0 else step
        check_strobes(listener.name, config, timings[index], await listener.antenna.strobes(), sweep_step)
        times, data = await check_listen_on(listener, config, timings[index], sweep_step)
        irq_rises, _ = event_edges(times, data, 3)
        result = wait_cycles(config, timings[index], outcome.result.max_index)[1]
        wanted = [cycle_time(timings[index], result + RESULT_SLACK_CYCLES)]
        if list(irq_rises) != wanted:
            failures.append(f"{listener.name}: irq rose at {[hex(time) for time in irq_rises]}, expected "
                            f"{[hex(time) for time in wanted]}")
        await check_result(listener, config, timings[index])
        where = "the listen started by it" if offset is None else f"s{offset:+d}"
        dut._log.info(f"{listener.name}: tb_sync load in {where}, T0 {timings[index].start_time:#x}, "
                      f"hand-off {'valid' if model.listen_phase().valid else 'dropped'}")
    assert not failures, "; ".join(failures)

    await tb.cycles(STEP_RECEIVE_GAP_CYCLES)
    failures = await receive_with_window(tb, listeners, new_arrival, 50, phases_kept)
    assert not failures, "; ".join(failures)


WAIT_TESTS = [
    "result_cycle_exact",
    "abort_in_result_wait",
    "ade_read_in_result_wait",
    "reset_in_result_wait",
    "receive_right_after_result",
]
NEAR_RESULT_TESTS = [
    "abort_near_result",
    "tb_jump_near_result",
    "ade_read_at_commit",
    "abort_while_start_waits",
]
STEP_TESTS = [
    "tb_jump_drops_handoff",
    "tb_sync_keeps_handoff",
    "tb_sync_load_drops_handoff",
    "tb_sync_load_at_start",
]
EXPECTED_FAILURES: dict[str, str] = {}


def run_case(name):
    run("test_listen", testcase=name)


def test_target_one_decision_time():
    run_case("target_one_decision_time")


def test_twenty_sweeps_bit_exact():
    run_case("twenty_sweeps_bit_exact")


def test_range_ends():
    run_case("range_ends")


def test_gap_rule_boundaries():
    run_case("gap_rule_boundaries")


def test_shortest_de_delay():
    run_case("shortest_de_delay")


def test_de_delay_below_comparator_limit():
    run_case("de_delay_below_comparator_limit")


def test_abort_mid_sweep():
    run_case("abort_mid_sweep")


def test_reset_mid_sweep():
    run_case("reset_mid_sweep")


def test_timed_and_sync_starts():
    run_case("timed_and_sync_starts")


def test_odd_and_full_gain_sweeps():
    run_case("odd_and_full_gain_sweeps")


def test_late_timed_starts():
    run_case("late_timed_starts")


def test_handoff_to_acquisition():
    run_case("handoff_to_acquisition")


def test_window_against_reflection():
    run_case("window_against_reflection")


def test_handoff_longer_symbol():
    run_case("handoff_longer_symbol")


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in WAIT_TESTS],
)
def test_result_wait(case):
    run_case(case)


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in NEAR_RESULT_TESTS],
)
def test_end_near_result(case):
    run_case(case)


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in STEP_TESTS],
)
def test_timebase_step(case):
    run_case(case)
