import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb.constants import ApbProt

from itc_env import REGISTERS, Testbench, run, status_mask, time_add, time_difference
from itc_env import files
from model import channel, sts, tx
from model.receive import RX_INFO, RxConfig, msequence
from model.itc_model import CODE_WINDOW, ItcTop, status_bits, status_names
from model.timebase import LANES, TB_STEP, TIME_MASK, UNITS_PER_NS

CMD = REGISTERS["CMD"].address
OP_RECEIVE = 1
OP_TRANSMIT = 2
OP_ABORT = 4
WHEN_NOW = 0
WHEN_TIME = 1
WHEN_SYNC = 2
# the transmitter sees its start pulse 3 cycles after the CMD access
START_CYCLES = 3
ABORT_QUIET_CYCLES = 3
IRQ_EVENTS = status_mask("TX_DONE", "TX_LATE", "ABORTED", "CFG_ERR", "TB_JUMP")
WRAP_START = (1 << 40) - 9_000 * TB_STEP
RESULT_REGISTERS = ("STATUS", "TX_INFO", "TX_TS_LO", "TX_TS_HI")


def random_code(rng, length, leading_zeros=0):
    chips = rng.choice([-1, 0, 1], size=length, p=[0.4, 0.2, 0.4])
    chips[:leading_zeros] = 0
    if not chips[leading_zeros:].any():
        chips[leading_zeros] = 1
    chips[leading_zeros] = rng.choice([-1, 1])
    return tuple(int(chip) for chip in chips)


def random_pattern(rng, length=4):
    pattern = rng.choice([-1, 0, 1], size=length)
    return tuple(int(value) for value in pattern)


def nominal(command_time):
    """tb_time c cycles after the transmitter's start cycle, on a timebase without steps."""
    return lambda cycle: time_add(command_time, TB_STEP * (START_CYCLES + cycle))


def cycle_of(time, grid):
    """tb_time of the cycle that holds a time; grid is a tb_time of the same run, not far away.

    2^40 is not a multiple of 192, so the cycle grid is only valid near `grid`.
    """
    offset = time_difference(time, grid)
    return time_add(grid, offset - offset % TB_STEP)


async def wait_cycles_until(tb, time):
    """Return in the falling-edge half of the cycle before the one showing `time`."""
    ahead = time_difference(time, tb.time) // TB_STEP
    if ahead > 4:
        await ClockCycles(tb.clk, ahead - 3)
    for _ in range(16):
        await FallingEdge(tb.clk)
        if tb.time == time_add(time, -TB_STEP):
            return
    raise AssertionError(f"the timebase did not reach {time:#x}")


class Transmitter:
    def __init__(self, tb, antenna):
        self.tb = tb
        self.antenna = antenna
        self.model = ItcTop()

    @property
    def name(self):
        return f"antenna {self.antenna.index}"

    async def write(self, name_or_address, value):
        address = name_or_address if isinstance(name_or_address, int) else REGISTERS[name_or_address].address
        await self.antenna.write_address(address, value)
        self.model.write(address, value)

    async def configure(self, config, code_words=None):
        await self.write("CODE_CFG", config.code_cfg())
        await self.write("SFD_PATTERN", config.sfd_pattern())
        await self.write("TX_ANT_DELAY", config.ant_delay)
        for index, word in enumerate(code_words or config.code_words()):
            await self.write(CODE_WINDOW[0] + 4 * index, word)
        await self.write("IRQ_EN", IRQ_EVENTS)
        await self.write("STATUS", 0xFFFFFFFF)
        for recorder in (self.antenna.tx_recorder, self.antenna.event_recorder):
            await recorder.clear()

    async def set_start_time(self, time):
        await self.write("START_TIME_LO", time & 0xFFFFFFFF)
        await self.write("START_TIME_HI", (time >> 32) & 0xFF)

    async def command(self, value, access_time=None):
        """Drive a CMD write whose access cycle shows access_time; returns tb_time of that cycle.

        The APB master is bypassed so that the access lands in a known cycle.
        """
        handle = self.antenna.handle
        if access_time is not None:
            await wait_cycles_until(self.tb, time_add(access_time, -TB_STEP))
        await RisingEdge(self.tb.clk)
        handle.apb_psel.value = 1
        handle.apb_penable.value = 0
        handle.apb_pwrite.value = 1
        handle.apb_paddr.value = CMD
        handle.apb_pwdata.value = value
        handle.apb_pstrb.value = 0xF
        handle.apb_pprot.value = 0
        await RisingEdge(self.tb.clk)
        handle.apb_penable.value = 1
        await FallingEdge(self.tb.clk)
        await ReadOnly()
        assert int(handle.apb_pready.value) == 1, f"{self.name}: CMD write not completed without wait states"
        assert int(handle.apb_pslverr.value) == 0, f"{self.name}: CMD write answered with PSLVERR"
        command_time = self.tb.time
        await RisingEdge(self.tb.clk)
        handle.apb_psel.value = 0
        handle.apb_penable.value = 0
        handle.apb_pwrite.value = 0
        if access_time is not None:
            assert command_time == access_time, f"{self.name}: CMD access at {command_time:#x}, not {access_time:#x}"
        return command_time

    @staticmethod
    def cmd_value(op, when=0, turn=False):
        return op | when << 4 | int(turn) << 8

    async def wait_irq(self, cycles):
        waited = 0
        while not int(self.antenna.handle.irq.value):
            if waited > cycles:
                raise AssertionError(f"{self.name}: no interrupt within {cycles} cycles")
            await ClockCycles(self.tb.clk, 16)
            waited += 16

    async def compare_registers(self):
        for register in RESULT_REGISTERS:
            if register == "TX_TS_HI":
                continue
            value = await self.antenna.read(register)
            expected, _ = self.model.read(REGISTERS[register].address)
            assert value == expected, (f"{self.name}: {register} {value:#010x}, model {expected:#010x}"
                                       + (f" ({status_names(value)} against {status_names(expected)})"
                                          if register == "STATUS" else ""))
        timestamp = await self.antenna.read_time("TX_TS_LO")
        expected = self.model.ctl.tx_group.words.get(REGISTERS["TX_TS_LO"].address, 0)
        expected |= self.model.ctl.tx_group.words.get(REGISTERS["TX_TS_HI"].address, 0) << 32
        assert timestamp == expected, f"{self.name}: TX_TS {timestamp:#x}, model {expected:#x}"
        state = await self.antenna.read("STATE")
        assert state & 0xF == 0, f"{self.name}: STATE {state:#x} after the transmit"
        assert state >> 16 == self.model.ctl.frame, f"{self.name}: frame {state >> 16}, model {self.model.ctl.frame}"


def check_pulses(name, frame, times, data, grid):
    """Recorded slots against the model frame: every pulse, its polarity and the fine delay."""
    recorded_times, recorded_chips = files.pulses_from_tx_record(times, data)
    model_times, model_chips = frame.pulses()
    assert recorded_times.size == model_times.size, (
        f"{name}: {recorded_times.size} pulses sent, model {model_times.size}")
    difference = (recorded_times - model_times) & TIME_MASK
    wrong = np.flatnonzero(difference)
    assert not wrong.size, (f"{name}: pulse {wrong[0]} at {int(recorded_times[wrong[0]]) & TIME_MASK:#x}, "
                            f"model {int(model_times[wrong[0]]) & TIME_MASK:#x}")
    assert np.array_equal(recorded_chips, model_chips), f"{name}: pulse polarities differ from the model"
    _, _, _, fine = files.split_tx_record(times, data)
    assert np.all(fine == frame.fine_delay), f"{name}: fine delay {set(fine.tolist())}, model {frame.fine_delay}"
    first = int(recorded_times[0]) & TIME_MASK
    assert first == frame.first_pulse, f"{name}: first pulse at {first:#x}, target {frame.first_pulse:#x}"
    # no cycle carries more than one pulse and every slot sits in its own cycle
    for time, value in zip(times, data):
        assert bin(int(value) & 0x3F).count("1") <= 1, f"{name}: two pulses in the cycle at {int(time):#x}"
        assert time_difference(int(time), grid) % TB_STEP == 0, f"{name}: slot cycle off the timebase grid"


def event_edges(times, data, bit):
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


async def check_sent(transmitter, outcome, grid):
    name = transmitter.name
    times, data = await transmitter.antenna.tx_recorder.read()
    check_pulses(name, outcome.frame, times, data, grid)

    event_times, event_data = await transmitter.antenna.event_recorder.read()
    chip0_cycle = cycle_of(outcome.frame.chip0, grid)
    marker_cycle = cycle_of(outcome.frame.marker_time, grid)
    rises, falls = event_edges(event_times, event_data, 1)
    assert rises == [time_add(chip0_cycle, -tx.RF_AHEAD_CYCLES * TB_STEP)], f"{name}: rf_tx_on rose at {rises}"
    assert falls == [time_add(marker_cycle, TB_STEP)], f"{name}: rf_tx_on fell at {falls}"
    irq_rises, _ = event_edges(event_times, event_data, 3)
    assert irq_rises == [time_add(marker_cycle, 2 * TB_STEP)], f"{name}: irq rose at {irq_rises}"
    await transmitter.compare_registers()


async def check_late(transmitter):
    name = transmitter.name
    assert transmitter.antenna.tx_recorder.count == 0, f"{name}: a late transmit sent pulses"
    event_times, event_data = await transmitter.antenna.event_recorder.read()
    assert not event_edges(event_times, event_data, 1)[0], f"{name}: rf_tx_on rose for a late transmit"
    await transmitter.compare_registers()


async def delayed(transmitter, config, lead_units, when_ahead=40, code_words=None):
    """Delayed transmit whose chip 0 lies lead_units after the transmitter's now; checked against the model."""
    tb = transmitter.tb
    await transmitter.configure(config, code_words)
    access = time_add(tb.time, when_ahead * TB_STEP)
    now = time_add(access, (START_CYCLES + 1) * TB_STEP)
    chip0 = time_add(now, lead_units)
    target = time_add(chip0, tx.CHIP_UNITS * config.first_chip)
    await transmitter.set_start_time(target)
    accepted = transmitter.model.start_transmit()
    command_time = await transmitter.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_TIME), access)
    if not accepted:
        return None
    outcome = transmitter.model.finish_transmit(WHEN_TIME, nominal(command_time))
    if outcome.late:
        await ClockCycles(tb.clk, 40)
        await check_late(transmitter)
    else:
        wait = time_difference(outcome.frame.marker_time, tb.time) // TB_STEP + 64
        await transmitter.wait_irq(wait)
        await ClockCycles(tb.clk, 4)
        await check_sent(transmitter, outcome, command_time)
        assert outcome.frame.first_pulse == target
    return outcome


async def setup(dut, start_time=0):
    tb = Testbench(dut)
    await tb.start(start_time=start_time)
    return tb, [Transmitter(tb, antenna) for antenna in tb.antennas]


async def all_of(*coroutines):
    tasks = [cocotb.start_soon(coroutine) for coroutine in coroutines]
    return [await task for task in tasks]


@cocotb.test()
async def first_pulse_every_fine_delay_and_slot(dut):
    tb, transmitters = await setup(dut, start_time=WRAP_START)
    rng = np.random.default_rng(31)
    combinations = [(slot, fine) for slot in range(LANES) for fine in range(UNITS_PER_NS)]

    async def sequence(transmitter, items, seed):
        local = np.random.default_rng(seed)
        for slot, fine in items:
            leading = int(local.integers(0, 4))
            config = tx.TxConfig(code=random_code(local, 8, leading), preamble_symbols=16,
                                 pattern=random_pattern(local), ant_delay=int(local.integers(0, 1 << 16)))
            ahead = tx.LEAD + TB_STEP * int(local.integers(0, 6)) + UNITS_PER_NS * slot + fine
            outcome = await delayed(transmitter, config, ahead)
            assert outcome and not outcome.late
            assert outcome.decision.slot == slot and outcome.decision.fine_delay == fine

    jobs = []
    for index, transmitter in enumerate(transmitters):
        jobs.append(sequence(transmitter, combinations[index::len(transmitters)], seed=int(rng.integers(1 << 30))))
    await all_of(*jobs)


@cocotb.test()
async def frame_across_timebase_wrap(dut):
    tb, transmitters = await setup(dut, start_time=(1 << 40) - 400 * TB_STEP)
    rng = np.random.default_rng(32)
    jobs = []
    for index, transmitter in enumerate(transmitters):
        config = tx.TxConfig(code=random_code(rng, 8 + 5 * index, index), preamble_symbols=16,
                             pattern=random_pattern(rng), ant_delay=0xFFFF - index)
        jobs.append(delayed(transmitter, config, tx.LEAD + 64 * index + 17 * index))
    outcomes = await all_of(*jobs)
    for outcome in outcomes:
        assert outcome.frame.marker_time < outcome.frame.chip0, "the frame does not cross the timebase wrap"


@cocotb.test()
async def lead_boundaries(dut):
    tb, transmitters = await setup(dut)
    config = tx.TxConfig(code=(1, -1, 0, 1, 1, -1, 0, -1), preamble_symbols=16, pattern=(1, -1, 0, 1))
    cases = [
        (tx.LEAD, False),
        (tx.LEAD - 1, True),
        (tx.LEAD + 1, False),
        (tx.LEAD + TB_STEP - 1, False),
        (tx.LEAD + TB_STEP, False),
        (200, True),
        (0, True),
        (-5000, True),
        (-(1 << 30), True),
        ((1 << 39) - 1 + tx.LEAD + 1, True),
    ]
    for offset in range(0, len(cases), len(transmitters)):
        chunk = cases[offset:offset + len(transmitters)]
        outcomes = await all_of(*[delayed(transmitter, config, lead) for transmitter, (lead, _) in
                                  zip(transmitters, chunk)])
        for (lead, late), outcome in zip(chunk, outcomes):
            assert outcome.late == late, f"lead {lead}: the model gives late {outcome.late}"
    # the earliest accepted target fires at once on slot 0 with fine delay 0
    outcome = await delayed(transmitters[0], config, tx.LEAD)
    assert outcome.decision.cycle == tx.FIRST_LOOK_CYCLES and outcome.decision.remainder == 0


@cocotb.test()
async def targets_half_a_wrap_away(dut):
    tb, transmitters = await setup(dut)
    config = tx.TxConfig(code=(1, -1, 0, 1, 1, -1, 0, -1), preamble_symbols=16, pattern=(1, -1, 0, 1))
    # S - now read as a signed value is negative for all of these, so each is late
    leads = [1 << 39, (1 << 39) + tx.LEAD - 1, -(1 << 39), -(1 << 39) + tx.LEAD - 1]

    async def attempt(transmitter, lead):
        try:
            await delayed(transmitter, config, lead)
        except AssertionError as error:
            return f"S - now = {lead:#x}: {error}"
        return None

    failures = [text for text in await all_of(*[attempt(transmitter, lead)
                                               for transmitter, lead in zip(transmitters, leads)]) if text]
    assert not failures, "; ".join(failures)


@cocotb.test()
async def far_targets_wait(dut):
    tb, transmitters = await setup(dut)
    config = tx.TxConfig(code=(1, -1, 0, 1, 1, -1, 0, -1), preamble_symbols=16, pattern=(1, -1, 0, 1))
    # S - now is positive and at least the lead for all of these, so each waits until it is aborted
    leads = [1 << 38, (1 << 38) + (1 << 37), (1 << 39) - 1, tx.LEAD + (1 << 20)]

    async def armed(transmitter, lead):
        await transmitter.configure(config)
        access = time_add(tb.time, 40 * TB_STEP)
        now = time_add(access, (START_CYCLES + 1) * TB_STEP)
        await transmitter.set_start_time(time_add(now, lead))
        assert transmitter.model.start_transmit()
        await transmitter.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_TIME), access)
        await ClockCycles(tb.clk, 200)
        await transmitter.command(Transmitter.cmd_value(OP_ABORT))
        transmitter.model.abort()
        await ClockCycles(tb.clk, 20)
        assert transmitter.antenna.tx_recorder.count == 0, f"S - now = {lead:#x}: pulses were sent"
        await transmitter.compare_registers()

    await all_of(*[armed(transmitter, lead) for transmitter, lead in zip(transmitters, leads)])


@cocotb.test()
async def leading_zero_chips(dut):
    tb, transmitters = await setup(dut)
    rng = np.random.default_rng(33)
    jobs = [
        delayed(transmitters[0], tx.TxConfig(code=(0, 1) + random_code(rng, 6), preamble_symbols=16), tx.LEAD + 700),
        delayed(transmitters[1], tx.TxConfig(code=random_code(rng, 127, 100), preamble_symbols=16,
                                             pattern=random_pattern(rng, 5)), tx.LEAD + 5),
        # chips coded 10 count as zero, so the first pulse is chip 3
        delayed(transmitters[2], tx.TxConfig(code=(0, 0, 0, 1, -1, 1, 0, 1), preamble_symbols=16),
                tx.LEAD + 300, code_words=tx.encode_code_words((0, 0, 0, 1, -1, 1, 0, 1), {0: 0b10, 2: 0b10})),
        delayed(transmitters[3], tx.TxConfig(code=random_code(rng, 31, 7), preamble_symbols=20,
                                             pattern=random_pattern(rng, 16)), tx.LEAD + 1000),
    ]
    await all_of(*jobs)

    # the lead applies to chip 0, not to the first pulse
    code = (0, 1, -1, 1, 0, 0, 1, -1)
    late = await delayed(transmitters[0], tx.TxConfig(code=code), tx.LEAD - 1)
    assert late.late
    sent = await delayed(transmitters[1], tx.TxConfig(code=code), tx.LEAD)
    assert not sent.late and sent.frame.first_pulse == time_add(sent.frame.chip0, tx.CHIP_UNITS)


@cocotb.test()
async def refused_configurations(dut):
    tb, transmitters = await setup(dut)
    first = transmitters[0]
    plain = (1, -1, 1, 1, -1, 1, -1, -1)
    cases = [
        (tx.TxConfig(code=(0,) * 8), None),
        (tx.TxConfig(code=(0,) * 8), tx.encode_code_words((0,) * 8 + (1, -1))),
        (tx.TxConfig(code=(0,) * 8), tx.encode_code_words((0,) * 8, {index: 0b10 for index in range(8)})),
        (tx.TxConfig(code=plain[:7]), None),
        (tx.TxConfig(code=plain, pattern=(1, -1, 1)), None),
        (tx.TxConfig(code=plain, pattern=(1, -1) * 8 + (1,)), None),
        (tx.TxConfig(code=plain, preamble_symbols=15), None),
    ]
    for config, words in cases:
        if len(config.pattern) > 16:
            # 17 symbols do not fit the pattern register, only the length field says 17
            await first.configure(tx.TxConfig(code=plain, pattern=(1, -1) * 8))
            await first.write("CODE_CFG", (config.code_cfg() & ~(0x1F << 24)) | 17 << 24)
        else:
            await first.configure(config, words)
        frame_before = (await first.antenna.read("STATE")) >> 16
        assert not first.model.start_transmit(), f"the model accepts {config}"
        await first.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_NOW))
        await ClockCycles(tb.clk, 40)
        status = await first.antenna.read("STATUS")
        assert status & status_bits("CFG_ERR"), f"{config} not refused, STATUS {status_names(status)}"
        assert not status & status_bits("TX_DONE", "TX_LATE")
        assert (await first.antenna.read("STATE")) >> 16 == frame_before, "a refused start advanced the frame"
        assert first.antenna.tx_recorder.count == 0, "a refused start sent pulses"
        event_times, event_data = await first.antenna.event_recorder.read()
        assert not event_edges(event_times, event_data, 1)[0], "rf_tx_on rose for a refused start"

    # the longest code is accepted
    rng = np.random.default_rng(34)
    outcome = await delayed(first, tx.TxConfig(code=random_code(rng, 127), preamble_symbols=16,
                                               pattern=random_pattern(rng, 16), ant_delay=0xFFFF), tx.LEAD + 77)
    assert not outcome.late


@cocotb.test()
async def immediate_and_sync_starts(dut):
    tb, transmitters = await setup(dut, start_time=WRAP_START)
    rng = np.random.default_rng(35)
    configs = [tx.TxConfig(code=random_code(rng, 8, index), pattern=random_pattern(rng),
                           ant_delay=int(rng.integers(0, 1 << 16))) for index in range(len(transmitters))]

    async def immediate(transmitter, config):
        await transmitter.configure(config)
        assert transmitter.model.start_transmit()
        command_time = await transmitter.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_NOW))
        outcome = transmitter.model.finish_transmit(WHEN_NOW, nominal(command_time))
        assert outcome.frame.chip0 == time_add(command_time, (START_CYCLES + 1) * TB_STEP + tx.LEAD)
        assert outcome.frame.fine_delay == 0
        await transmitter.wait_irq(config.chips_per_frame * 8 // 3 + 100)
        await ClockCycles(tb.clk, 4)
        await check_sent(transmitter, outcome, command_time)

    await all_of(*[immediate(transmitter, config) for transmitter, config in zip(transmitters, configs)])

    # every instance starts on one tb_sync that reloads the timebase
    for transmitter, config in zip(transmitters, configs):
        await transmitter.configure(config)
        assert transmitter.model.start_transmit()
    await all_of(*[transmitter.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_SYNC))
                   for transmitter in transmitters])
    await ClockCycles(tb.clk, 20)
    for transmitter in transmitters:
        state = await transmitter.antenna.read("STATE")
        assert state & 0xF == OP_TRANSMIT | 8, f"{transmitter.name}: STATE {state:#x} before tb_sync"
    new_time = 0x45_6789_AB00
    tb.timebase.jump(new_time, at=time_add(tb.time, 30 * TB_STEP), sync=True)
    await tb.timebase.wait_jump()
    for transmitter, config in zip(transmitters, configs):
        # the start pulse follows the tb_sync cycle, so c_s shows new_time + 192
        outcome = transmitter.model.finish_transmit(WHEN_NOW, lambda cycle: time_add(new_time, TB_STEP * (1 + cycle)))
        await transmitter.wait_irq(config.chips_per_frame * 8 // 3 + 100)
        await ClockCycles(tb.clk, 4)
        await check_sent(transmitter, outcome, new_time)


@cocotb.test()
async def timebase_steps_while_armed(dut):
    tb, transmitters = await setup(dut)
    config = tx.TxConfig(code=(0, 1, -1, 1, 1, 0, -1, 1), preamble_symbols=16, pattern=(1, 1, -1, 0))
    far = 2_000 * TB_STEP
    jump_cycles = 900
    jump_forward = 1_000 * TB_STEP

    # three targets around one forward reload: passed by it, still ahead after it, and well clear
    leads = [far - 400 * TB_STEP + 5, far + 600 * TB_STEP + 70, far + 1500 * TB_STEP + 130]
    chosen = transmitters[:3]
    starts = []
    for transmitter, lead in zip(chosen, leads):
        await transmitter.configure(config)
        access = time_add(tb.time, 40 * TB_STEP)
        target = time_add(access, (START_CYCLES + 1) * TB_STEP + lead + tx.CHIP_UNITS * config.first_chip)
        await transmitter.set_start_time(target)
        assert transmitter.model.start_transmit()
        command_time = await transmitter.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_TIME), access)
        starts.append(command_time)
    jump_at = time_add(tb.time, jump_cycles * TB_STEP)
    before = time_add(jump_at, -TB_STEP)
    tb.timebase.jump(time_add(before, jump_forward), at=jump_at, sync=True)
    await tb.timebase.wait_jump()

    def stepped(command_time):
        def at(cycle):
            time = time_add(command_time, TB_STEP * (START_CYCLES + cycle))
            if time_difference(time, jump_at) >= 0:
                time = time_add(time, jump_forward - TB_STEP)
            return time
        return at

    outcomes = [transmitter.model.finish_transmit(WHEN_TIME, stepped(command_time))
                for transmitter, command_time in zip(chosen, starts)]
    assert [outcome.late for outcome in outcomes] == [True, False, False]
    for transmitter, outcome in zip(chosen, outcomes):
        transmitter.model.ctl.set_status("TS_INVALID")
        await transmitter.wait_irq(4000)
        if outcome.late:
            await ClockCycles(tb.clk, 10)
            await check_late(transmitter)
        else:
            wait = time_difference(outcome.frame.marker_time, tb.time) // TB_STEP + 64
            await transmitter.wait_irq(wait)
            await ClockCycles(tb.clk, 4)
            status = await transmitter.antenna.read("STATUS")
            while not status & status_bits("TX_DONE"):
                await ClockCycles(tb.clk, 64)
                status = await transmitter.antenna.read("STATUS")
            await ClockCycles(tb.clk, 4)
            await check_sent(transmitter, outcome, time_add(before, jump_forward))

    # a reload backward only delays the frame to the same target
    transmitter = transmitters[3]
    await transmitter.configure(config)
    access = time_add(tb.time, 40 * TB_STEP)
    lead = 800 * TB_STEP + 99
    target = time_add(access, (START_CYCLES + 1) * TB_STEP + lead + tx.CHIP_UNITS * config.first_chip)
    await transmitter.set_start_time(target)
    assert transmitter.model.start_transmit()
    command_time = await transmitter.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_TIME), access)
    jump_at = time_add(tb.time, 200 * TB_STEP)
    back = -300 * TB_STEP
    tb.timebase.jump(time_add(jump_at, back - TB_STEP), at=jump_at, sync=True)
    await tb.timebase.wait_jump()

    def backward(cycle):
        time = time_add(command_time, TB_STEP * (START_CYCLES + cycle))
        if time_difference(time, jump_at) >= 0:
            time = time_add(time, back - TB_STEP)
        return time

    outcome = transmitter.model.finish_transmit(WHEN_TIME, backward)
    transmitter.model.ctl.set_status("TS_INVALID")
    assert not outcome.late
    await transmitter.wait_irq(2000)
    await ClockCycles(tb.clk, 4)
    await check_sent(transmitter, outcome, jump_at)

    # a step without tb_sync ends the waiting transmit with TB_JUMP and sends nothing
    await transmitter.configure(config)
    access = time_add(tb.time, 40 * TB_STEP)
    target = time_add(access, 900 * TB_STEP)
    await transmitter.set_start_time(target)
    assert transmitter.model.start_transmit()
    await transmitter.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_TIME), access)
    jump_at = time_add(tb.time, 100 * TB_STEP)
    tb.timebase.jump(time_add(jump_at, 64 - TB_STEP), at=jump_at, sync=False)
    await tb.timebase.wait_jump()
    await ClockCycles(tb.clk, 1000)
    assert transmitter.antenna.tx_recorder.count == 0, "a transmit ended by TB_JUMP sent pulses"
    status = await transmitter.antenna.read("STATUS")
    assert status & status_bits("TB_JUMP", "OP_END") == status_bits("TB_JUMP", "OP_END"), status_names(status)
    assert not status & status_bits("TX_DONE", "TX_LATE"), status_names(status)


@cocotb.test()
async def abort_and_reset_mid_frame(dut):
    tb, transmitters = await setup(dut)
    rng = np.random.default_rng(36)
    config = tx.TxConfig(code=random_code(rng, 16, 1), preamble_symbols=16, pattern=(1, -1, 1, -1), ant_delay=100)
    first, second, third, fourth = transmitters

    async def aborted_mid_frame():
        await first.configure(config)
        assert first.model.start_transmit()
        command_time = await first.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_NOW))
        outcome = first.model.plan_transmit(WHEN_NOW, nominal(command_time))
        abort_time = await first.command(Transmitter.cmd_value(OP_ABORT),
                                         time_add(outcome.frame.chip0, 500 * TB_STEP))
        first.model.abort()
        await ClockCycles(tb.clk, 30)
        quiet = time_add(abort_time, ABORT_QUIET_CYCLES * TB_STEP)
        times, data = await first.antenna.tx_recorder.read()
        assert times.size, "nothing was sent before the abort"
        assert all(time_difference(int(time), quiet) < 0 for time in times), "pulses after the abort"
        recorded_times, recorded_chips = files.pulses_from_tx_record(times, data)
        model_times, model_chips = outcome.frame.pulses()
        keep = np.array([time_difference(int(cycle_of(int(time) & TIME_MASK, command_time)), quiet) < 0
                         for time in model_times])
        assert np.array_equal((recorded_times - model_times[keep]) & TIME_MASK, np.zeros(keep.sum())), (
            "pulses before the abort differ from the model")
        assert np.array_equal(recorded_chips, model_chips[keep])
        event_times, event_data = await first.antenna.event_recorder.read()
        _, falls = event_edges(event_times, event_data, 1)
        assert falls == [quiet], f"rf_tx_on fell at {falls}, expected {quiet:#x}"
        await first.compare_registers()

    async def aborted_while_waiting():
        await second.configure(config)
        access = time_add(tb.time, 40 * TB_STEP)
        await second.set_start_time(time_add(access, 3000 * TB_STEP))
        assert second.model.start_transmit()
        await second.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_TIME), access)
        await ClockCycles(tb.clk, 500)
        await second.command(Transmitter.cmd_value(OP_ABORT))
        second.model.abort()
        await ClockCycles(tb.clk, 3000)
        assert second.antenna.tx_recorder.count == 0, "an abort while waiting sent pulses"
        await second.compare_registers()

    async def reset_mid_frame():
        await third.configure(config)
        assert third.model.start_transmit()
        command_time = await third.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_NOW))
        outcome = third.model.plan_transmit(WHEN_NOW, nominal(command_time))
        await wait_cycles_until(tb, time_add(outcome.frame.chip0, 300 * TB_STEP))
        third.antenna.handle.rst_n.value = 0
        reset_time = tb.time
        await ReadOnly()
        assert int(third.antenna.handle.tx_pulse_pos.value) == 0 and int(third.antenna.handle.tx_pulse_neg.value) == 0
        assert int(third.antenna.handle.rf_tx_on.value) == 0 and int(third.antenna.handle.tx_fine_delay.value) == 0
        await ClockCycles(tb.clk, 3)
        third.antenna.handle.rst_n.value = 1
        await RisingEdge(tb.clk)
        third.model.reset()
        # first access right after the release
        await third.write("TX_ANT_DELAY", 5)
        times, _ = await third.antenna.tx_recorder.read()
        assert all(time_difference(int(time), reset_time) < 0 for time in times), "pulses after the reset"
        for register in ("STATUS", "TX_INFO", "TX_TS_LO", "STATE"):
            value = await third.antenna.read(register)
            assert value == 0, f"{register} {value:#x} after reset"
        follow = await delayed(third, config, tx.LEAD + 321)
        assert not follow.late
        assert (await third.antenna.read("TX_INFO")) & 0xFFFF == 1

    async def undisturbed():
        for index in range(3):
            outcome = await delayed(fourth, config, tx.LEAD + 1000 + 7 * index)
            assert not outcome.late

    await all_of(aborted_mid_frame(), aborted_while_waiting(), reset_mid_frame(), undisturbed())


LOOP_CODE = msequence(5)
LOOP_PATTERN = (1, -1, 1, 1, -1, -1, 1, -1)
LOOP_PREAMBLE = 48
LOOP_ANTENNA_DELAYS = (0.0, 23.0, 58.0, 83.0)
LOOP_TX_ANT_DELAY = 0x0123
LOOP_LEAD_SYMBOLS = 3.3
RECEIVE_LEAD_CYCLES = 16
# until interpolation lands the receive tests hold the timestamp to half a nanosecond
TIMESTAMP_TOLERANCE = 32


@cocotb.test()
async def loop_back_into_receivers(dut):
    """Antenna 0 transmits; its recorded slots go through the channel into all four receivers."""
    tb, transmitters = await setup(dut, start_time=0x00_2345_6700)
    sender = transmitters[0]
    config = tx.TxConfig(code=LOOP_CODE, preamble_symbols=LOOP_PREAMBLE, pattern=LOOP_PATTERN,
                         ant_delay=LOOP_TX_ANT_DELAY)
    outcome = await delayed(sender, config, tx.LEAD + 4321)
    assert not outcome.late
    tx_timestamp = await sender.antenna.read_time("TX_TS_LO")
    chip_times, chips = await sender.antenna.tx_pulses()

    # the channel delay leaves time to configure the receivers after the frame has left
    frame_units = tx.CHIP_UNITS * config.chips_per_frame
    delay = float(frame_units + 2_500 * TB_STEP) + 1234.5
    link = channel.Channel(delay=delay, antenna_delays=LOOP_ANTENNA_DELAYS, snr_db=30.0, seed=41)
    # the receive tests' single-path settings, where the threshold keeps the first path on the peak tap
    cfg = RxConfig(code=LOOP_CODE, preamble=LOOP_PREAMBLE, pattern=LOOP_PATTERN, match_min=len(LOOP_PATTERN),
                   acc_symbols=16, lock_symbols=4, peak_tap=40, noise_mult=0x30, peak_frac=0xF0, noise_log2=4,
                   sb_window=16, agc_enable=False, gain_init=12)
    first_arrival = int(chip_times[0]) + int(delay)
    player_time = time_add(first_arrival, -int(64 * LOOP_LEAD_SYMBOLS * cfg.period) - RECEIVE_LEAD_CYCLES * TB_STEP)
    player_time = time_add(tb.time, (time_difference(player_time, tb.time) // TB_STEP) * TB_STEP)
    start_time = time_add(player_time, RECEIVE_LEAD_CYCLES * TB_STEP)
    cycles = (time_difference(int(chip_times[-1]) & TIME_MASK, player_time) + int(delay)) // TB_STEP + 1500
    reception = link.generate(chips, chip_times, player_time, cycles)

    async def receive(transmitter):
        antenna = transmitter.antenna
        for address, value in cfg.registers().items():
            await antenna.write_address(address, value)
        await antenna.write("IRQ_EN", status_mask("RX_TS", "PRE_TIMEOUT", "SFD_TIMEOUT", "FRAME_TIMEOUT",
                                                  "CIR_SHORT", "ADC_GAP"))
        await antenna.write("STATUS", 0xFFFFFFFF)
        await antenna.write_start_time(start_time)
        await antenna.command("RECEIVE", when="AT_TIME")

    for transmitter in transmitters:
        transmitter.antenna.arm_adc(reception.i[transmitter.antenna.index], reception.q[transmitter.antenna.index],
                                    player_time, reception.valid)
    await all_of(*[receive(transmitter) for transmitter in transmitters])
    assert time_difference(start_time, tb.time) > 0, "the receive start passed before the commands"
    await ClockCycles(tb.clk, time_difference(player_time, tb.time) // TB_STEP + cycles + 200)

    failures = []
    for transmitter in transmitters:
        antenna = transmitter.antenna
        status = await antenna.read("STATUS")
        info = await antenna.read_address(RX_INFO)
        if not status & status_mask("RX_TS") or not info >> 16 & 1:
            state = await antenna.read("STATE")
            failures.append(f"antenna {antenna.index}: no RX timestamp, STATUS {status_names(status)}, "
                            f"STATE {state:#x}")
            continue
        rx_timestamp = await antenna.read_time("RX_TS_LO")
        measured = time_difference(rx_timestamp, tx_timestamp)
        expected = delay + LOOP_ANTENNA_DELAYS[antenna.index] - LOOP_TX_ANT_DELAY
        dut._log.info(f"antenna {antenna.index}: RX - TX {measured} units, channel and antenna delays "
                      f"{expected:.1f} units")
        if abs(measured - expected) > TIMESTAMP_TOLERANCE:
            failures.append(f"antenna {antenna.index}: RX - TX {measured}, expected {expected:.1f} "
                            f"within {TIMESTAMP_TOLERANCE}")
    assert not failures, "; ".join(failures)


TURN_CODE = (1, -1, 1, 1, -1, 1, 1, 1)
TURN_PATTERN = (1, -1, 1, -1)
TURN_PRE_TIMEOUT = 120


@cocotb.test()
async def turnaround_receive_on_time(dut):
    """A transmit with TURN opens a receive at marker + TURN_DELAY, or at once when that has passed."""
    tb, transmitters = await setup(dut)
    config = tx.TxConfig(code=TURN_CODE, preamble_symbols=16, pattern=TURN_PATTERN, ant_delay=0x0456)
    receive_config = RxConfig(code=TURN_CODE, preamble=16, pattern=TURN_PATTERN, match_min=4, acc_symbols=4,
                              lock_symbols=1, peak_tap=10, sb_window=0, pre_timeout=TURN_PRE_TIMEOUT)
    frame_cycles = tx.CHIP_UNITS * config.chips_per_frame // TB_STEP
    # antenna 0 opens after the commit, antenna 1 at once, antenna 2 is late, antenna 3 is aborted while armed
    turn_delays = [300 * TB_STEP + 77, 0, 500 * TB_STEP, 2_000 * TB_STEP]
    leads = [tx.LEAD + 1000, tx.LEAD + 2000, tx.LEAD - 64, tx.LEAD + 3000]

    # the receivers need valid samples in every cycle they run
    player_time = time_add(tb.time, 10 * TB_STEP)
    silence = np.zeros((frame_cycles + 6_000, LANES), dtype=np.int64)
    for transmitter in transmitters:
        transmitter.antenna.arm_adc(silence, silence, player_time)

    async def turnaround(transmitter, turn_delay, lead):
        antenna = transmitter.antenna
        for address, value in receive_config.registers().items():
            await transmitter.write(address, value)
        await transmitter.write("TURN_DELAY", turn_delay)
        await transmitter.configure(config)
        access = time_add(tb.time, 40 * TB_STEP)
        now = time_add(access, (START_CYCLES + 1) * TB_STEP)
        target = time_add(now, lead + tx.CHIP_UNITS * config.first_chip)
        await transmitter.set_start_time(target)
        frame_before = (await antenna.read("STATE")) >> 16
        assert transmitter.model.start_transmit()
        command_time = await transmitter.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_TIME, turn=True), access)
        outcome = transmitter.model.plan_transmit(WHEN_TIME, nominal(command_time))
        if antenna.index == 3:
            await transmitter.wait_irq(frame_cycles + 200)
            await ClockCycles(tb.clk, 100)
            await transmitter.command(Transmitter.cmd_value(OP_ABORT))
        await ClockCycles(tb.clk, time_difference(target, tb.time) // TB_STEP + frame_cycles
                          + turn_delay // TB_STEP + TURN_PRE_TIMEOUT + 100)

        status = await antenna.read("STATUS")
        frame = (await antenna.read("STATE")) >> 16
        event_times, event_data = await antenna.event_recorder.read()
        rises, falls = event_edges(event_times, event_data, 0)
        name = transmitter.name
        if outcome.late:
            assert status & status_mask("TX_LATE") and not rises, f"{name}: {status_names(status)}, rf_rx_on {rises}"
            assert frame == frame_before + 1, f"{name}: a late transmit armed a turnaround receive"
            return
        marker = outcome.frame.marker_time
        if antenna.index == 3:
            assert status & status_mask("ABORTED") and not rises, f"{name}: {status_names(status)}, rf_rx_on {rises}"
            assert not status & status_mask("PRE_TIMEOUT")
            return
        turn_time = time_add(marker, turn_delay)
        commit_cycle = time_add(cycle_of(marker, command_time), TB_STEP)
        opening = cycle_of(turn_time, command_time)
        if time_difference(opening, commit_cycle) <= 0:
            opening = time_add(commit_cycle, TB_STEP)
        expected_rise = time_add(opening, TB_STEP)
        assert status & status_mask("TX_DONE", "PRE_TIMEOUT") == status_mask("TX_DONE", "PRE_TIMEOUT"), (
            f"{name}: {status_names(status)}")
        assert frame == frame_before + 2, f"{name}: frame {frame}, expected {frame_before + 2}"
        assert rises == [expected_rise], (f"{name}: rf_rx_on rose {[time_difference(r, expected_rise) for r in rises]}"
                                          f" units from the expected cycle")
        assert falls == [time_add(expected_rise, (TURN_PRE_TIMEOUT + 1) * TB_STEP)], f"{name}: rf_rx_on fell at {falls}"
        timestamp = await antenna.read_time("TX_TS_LO")
        assert timestamp == outcome.frame.timestamp

    await all_of(*[turnaround(transmitter, turn_delay, lead)
                   for transmitter, turn_delay, lead in zip(transmitters, turn_delays, leads)])


KEY_WINDOW = 0x0500
TX_BUF_WINDOW = 0x0800
SEQUENCE_KEY = 0x2B7E_1516_28AE_D2A6_ABF7_1588_09CF_4F3C


async def load_sequence_and_payload(transmitter, config):
    """STS_CFG, PAY_CFG, the key with both counters and TX_BUF of a frame with sequence or payload."""
    await transmitter.write("STS_CFG", config.sts.register())
    cfg0, cfg1 = config.pay.registers()
    await transmitter.write("PAY_CFG0", cfg0)
    await transmitter.write("PAY_CFG1", cfg1)
    values = sts.words_of(config.key) + sts.words_of(config.counter) + sts.words_of(config.counter + (1 << 20))
    # the KEY window takes secure accesses only
    for index, word in enumerate(values):
        await transmitter.antenna.apb.write(KEY_WINDOW + 4 * index, word, prot=ApbProt(0))
    for index, word in enumerate(tx.buffer_words(config.payload)):
        await transmitter.write(TX_BUF_WINDOW + 4 * index, word)


async def check_long_frame(transmitter, frame, grid):
    """Pulses against the model, then rf_tx_on, irq and the TX group at the end of the frame."""
    name = transmitter.name
    times, data = await transmitter.antenna.tx_recorder.read()
    check_pulses(name, frame, times, data, grid)
    event_times, event_data = await transmitter.antenna.event_recorder.read()
    end_cycle = cycle_of(frame.end_time, grid)
    _, falls = event_edges(event_times, event_data, 1)
    assert falls == [time_add(end_cycle, TB_STEP)], (
        f"{name}: rf_tx_on fell at {[hex(fall) for fall in falls]}, frame end in cycle {end_cycle:#x}")
    irq_rises, _ = event_edges(event_times, event_data, 3)
    assert irq_rises == [time_add(end_cycle, 2 * TB_STEP)], f"{name}: irq rose at {irq_rises}"
    timestamp = await transmitter.antenna.read_time("TX_TS_LO")
    assert timestamp == frame.timestamp, f"{name}: TX_TS {timestamp:#x}, model {frame.timestamp:#x}"
    status = await transmitter.antenna.read("STATUS")
    assert status & status_bits("TX_DONE", "OP_END") == status_bits("TX_DONE", "OP_END"), status_names(status)


async def long_transmit(transmitter, config, lead_units=tx.LEAD + 1111, when_ahead=60):
    """Delayed transmit of a frame with sequence blocks or payload; returns the model frame."""
    tb = transmitter.tb
    await transmitter.configure(config)
    await load_sequence_and_payload(transmitter, config)
    access = time_add(tb.time, when_ahead * TB_STEP)
    now = time_add(access, (START_CYCLES + 1) * TB_STEP)
    target = time_add(now, lead_units + tx.CHIP_UNITS * config.first_chip)
    await transmitter.set_start_time(target)
    assert transmitter.model.start_transmit()
    assert not tx.config_errors(config), tx.config_errors(config)
    command_time = await transmitter.command(Transmitter.cmd_value(OP_TRANSMIT, WHEN_TIME), access)
    plan = transmitter.model.finish_transmit(WHEN_TIME, nominal(command_time))
    assert not plan.late
    frame = transmitter.model.tx.frame_at(config, plan.frame.chip0, nominal(command_time)(plan.decision.cycle))
    await ClockCycles(tb.clk, time_difference(frame.end_time, tb.time) // TB_STEP + 40)
    await check_long_frame(transmitter, frame, command_time)
    return frame


def sequence_config(rng, length, blocks, counter, pay=tx.PayConfig(), payload=b""):
    return tx.TxConfig(code=random_code(rng, length, int(rng.integers(0, 3))), preamble_symbols=16,
                       pattern=random_pattern(rng), ant_delay=int(rng.integers(0, 1 << 16)),
                       sts=sts.StsConfig(blocks), key=SEQUENCE_KEY, counter=counter, pay=pay, payload=payload)


@cocotb.test()
async def sequence_blocks_after_pattern(dut):
    """K = 1, 4 and 64 blocks of L = 8 and 127 chips from the transmit counter, bit-exact with AES-128."""
    tb, transmitters = await setup(dut)
    rng = np.random.default_rng(37)
    cases = [(8, 64, 0), (127, 1, (1 << 128) - 1), (8, 4, 0xFFFF_FFFF), (127, 4, 1 << 64)]
    frames = await all_of(*[long_transmit(transmitter, sequence_config(rng, length, blocks, counter))
                            for transmitter, (length, blocks, counter) in zip(transmitters, cases)])
    for frame, (length, blocks, counter) in zip(frames, cases):
        assert frame.chips.size == length * (16 + 4 + blocks)


@cocotb.test()
async def payload_bursts(dut):
    """Payloads of 0, 1 and 127 bytes with bursts of 1 and 16 pulses, CRC-32 and the (133, 171) code."""
    tb, transmitters = await setup(dut)
    rng = np.random.default_rng(38)
    full = bytes(rng.integers(0, 256, 127, dtype=np.uint8).tolist())
    # the last one at L = 31 and K = 2 lies on the spacing and silence limits, 3 N + 32 (B + 1) and
    # 8 L (K + 2) + 8 ns
    cases = [
        (tx.PayConfig(sym_ns=808, burst=1, bytes=0, burst_code=0, gap_ns=504), b""),
        (tx.PayConfig(sym_ns=1289, burst=16, bytes=1, burst_code=0xA5C3, gap_ns=1000), b"\x5a"),
        (tx.PayConfig(sym_ns=841, burst=2, bytes=127, burst_code=0b10, gap_ns=521), full),
        (tx.PayConfig(sym_ns=3 * 8 * 31 + 32 * 17, burst=16, bytes=3, burst_code=0xFFFF, gap_ns=8 * 31 * 4 + 8),
         b"\x00\xff\x81"),
    ]
    blocks = [0, 0, 0, 2]
    await all_of(*[long_transmit(transmitter, sequence_config(rng, 31, block, 7 * index, pay, data))
                   for index, (transmitter, (pay, data), block) in enumerate(zip(transmitters, cases, blocks))])


def run_case(name):
    run("test_tx", testcase=name)


def test_first_pulse_every_fine_delay_and_slot():
    run_case("first_pulse_every_fine_delay_and_slot")


def test_frame_across_timebase_wrap():
    run_case("frame_across_timebase_wrap")


def test_lead_boundaries():
    run_case("lead_boundaries")


def test_targets_half_a_wrap_away():
    run_case("targets_half_a_wrap_away")


def test_far_targets_wait():
    run_case("far_targets_wait")


def test_leading_zero_chips():
    run_case("leading_zero_chips")


def test_refused_configurations():
    run_case("refused_configurations")


def test_immediate_and_sync_starts():
    run_case("immediate_and_sync_starts")


def test_timebase_steps_while_armed():
    run_case("timebase_steps_while_armed")


def test_abort_and_reset_mid_frame():
    run_case("abort_and_reset_mid_frame")


def test_loop_back_into_receivers():
    run_case("loop_back_into_receivers")


def test_turnaround_receive_on_time():
    run_case("turnaround_receive_on_time")


def test_sequence_blocks_after_pattern():
    run_case("sequence_blocks_after_pattern")


def test_payload_bursts():
    run_case("payload_bursts")
