from __future__ import annotations

import logging
import os
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer, with_timeout
from cocotbext.apb import ApbBus, ApbMaster

from . import files
from .regmap import OPERATIONS, REGISTERS, START_WHEN, WINDOWS, Register, code_words, field_value

CLOCK_PERIOD_PS = 3000
CYCLE_STEP = 192
TIME_BITS = 40
TIME_MASK = (1 << TIME_BITS) - 1
ANTENNAS = 4
DEFAULT_WATCHDOG_CYCLES = 2_000_000


def time_add(time: int, delta: int) -> int:
    return (time + delta) & TIME_MASK


def time_difference(later: int, earlier: int) -> int:
    """Signed difference of two timebase values, modulo 2^40."""
    delta = (later - earlier) & TIME_MASK
    return delta - (1 << TIME_BITS) if delta >> (TIME_BITS - 1) else delta


def drive_write_setup(handle, address: int, value: int) -> None:
    """The setup phase of an APB write driven on the pins of one instance, for cycle-exact accesses."""
    handle.apb_psel.value = 1
    handle.apb_penable.value = 0
    handle.apb_pwrite.value = 1
    handle.apb_paddr.value = address
    handle.apb_pwdata.value = value
    handle.apb_pstrb.value = 0xF
    handle.apb_pprot.value = 0


def release_write(handle) -> None:
    handle.apb_psel.value = 0
    handle.apb_penable.value = 0
    handle.apb_pwrite.value = 0


class Timebase:
    def __init__(self, tb, handle):
        self.tb = tb
        self.handle = handle
        self._jump_request = 0

    def initialize(self, start_time: int) -> None:
        self._jump_request = int(self.handle.jump_acknowledge.value)
        self.handle.run.value = 0
        self.handle.start_time.value = start_time & TIME_MASK
        self.handle.jump_request.value = self._jump_request
        self.handle.jump_sync.value = 0
        self.handle.jump_at_enable.value = 0
        self.handle.jump_at.value = 0
        self.handle.jump_value.value = 0

    async def start(self, start_time: int) -> None:
        """Hold tb_time at start_time for a cycle, then let it run."""
        self.handle.start_time.value = start_time & TIME_MASK
        self.handle.run.value = 0
        await RisingEdge(self.tb.clk)
        self.handle.run.value = 1
        await RisingEdge(self.tb.clk)

    @property
    def time(self) -> int:
        return int(self.tb.dut.tb_time.value)

    def jump(self, new_time: int, at: int | None = None, sync: bool = True) -> None:
        """Show new_time in the cycle that would have shown `at`, with tb_sync high there if sync.

        Without `at` the jump lands in the first cycle after the request is taken.
        A sync pulse alone is a jump from `at` to itself.
        """
        self.handle.jump_at_enable.value = int(at is not None)
        self.handle.jump_at.value = 0 if at is None else at & TIME_MASK
        self.handle.jump_value.value = new_time & TIME_MASK
        self.handle.jump_sync.value = int(sync)
        self._jump_request ^= 1
        self.handle.jump_request.value = self._jump_request

    def sync_pulse(self, at: int) -> None:
        self.jump(at, at=at, sync=True)

    @property
    def jump_pending(self) -> bool:
        return int(self.handle.jump_acknowledge.value) != self._jump_request

    async def wait_jump(self) -> None:
        """Return at the clock edge that ends the first cycle after the jump was taken."""
        if not self.jump_pending:
            return
        while self.jump_pending:
            await self.handle.jump_acknowledge.value_change
        await RisingEdge(self.tb.clk)

    async def wait_until(self, time: int) -> None:
        """Wait for the clock edge that ends the cycle with tb_time == `time`; no jump may lie between.

        In a clock edge callback, signals still show the cycle that this edge ends,
        so `time` reads as tb_time on return.
        """
        cycles, remainder = divmod(time_difference(time, self.time), CYCLE_STEP)
        if cycles <= 0 or remainder:
            raise ValueError(f"tb_time 0x{self.time:010x} never reaches 0x{time:010x} in steps of 192")
        await self.tb.cycles(cycles)


class Recorder:
    def __init__(self, antenna, handle, name: str, data_width: int):
        self.antenna = antenna
        self.handle = handle
        self.name = name
        self.data_width = data_width
        self._clear_request = 0
        self._dump_request = 0

    def initialize(self) -> None:
        self._clear_request = int(self.handle.clear_acknowledge.value)
        self._dump_request = int(self.handle.dump_acknowledge.value)
        self.handle.clear_request.value = self._clear_request
        self.handle.dump_request.value = self._dump_request

    @property
    def path(self) -> Path:
        return Path(os.getcwd()) / files.record_file_name(self.antenna.index, self.name)

    @property
    def count(self) -> int:
        return int(self.handle.count.value)

    @property
    def overflow(self) -> bool:
        return bool(self.handle.overflow.value)

    def clear_nowait(self) -> None:
        """Empty the memory at the next clock edge."""
        self._clear_request ^= 1
        self.handle.clear_request.value = self._clear_request

    async def clear(self) -> None:
        self.clear_nowait()
        await RisingEdge(self.antenna.tb.clk)

    async def read(self):
        """Dump the memory and return (tb_time, data) arrays of every entry so far."""
        if self.overflow:
            raise RuntimeError(f"antenna {self.antenna.index} {self.name} recorder overflowed")
        self.path.unlink(missing_ok=True)
        self._dump_request ^= 1
        self.handle.dump_request.value = self._dump_request
        while int(self.handle.dump_acknowledge.value) != self._dump_request:
            await RisingEdge(self.antenna.tb.clk)
        count = self.count
        times, data = files.read_record_file(self.path, self.data_width)
        if times.size > count:
            times, data = times[:count], data[:count]
        return times, data


class Antenna:
    """One itc_top instance with its players, responder and recorders."""

    def __init__(self, tb, index: int, handle, apb_seed: int):
        self.tb = tb
        self.index = index
        self.handle = handle
        self.adc = handle.u_adc_player
        self.de = handle.u_de_player
        self.settle = handle.u_settle
        self.tx_recorder = Recorder(self, handle.u_tx_recorder, "tx", 12)
        self.strobe_recorder = Recorder(self, handle.u_strobe_recorder, "strobe", 12)
        self.gain_recorder = Recorder(self, handle.u_gain_recorder, "gain", 5)
        self.event_recorder = Recorder(self, handle.u_event_recorder, "event", 4)
        self.recorders = [self.tx_recorder, self.strobe_recorder, self.gain_recorder, self.event_recorder]
        self._adc_request = 0
        self._adc_plays = 0
        self._de_request = 0
        self.apb = None
        self._apb_seed = apb_seed

    def initialize(self) -> None:
        self.handle.rst_n.value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(self.handle, f"apb_{name}").value = 0
        # a request of length zero stops whatever an earlier test left playing
        self._adc_request = int(self.adc.play_acknowledge.value) ^ 1
        self.adc.play_request.value = self._adc_request
        self.adc.start_time.value = 0
        self.adc.length.value = 0
        self._de_request = int(self.de.play_acknowledge.value) ^ 1
        self.de.play_request.value = self._de_request
        self.de.length.value = 0
        self.settle.settle_cycles.value = 8
        for recorder in self.recorders:
            recorder.initialize()

    def attach_apb(self) -> None:
        bus = ApbBus.from_prefix(self.handle, "apb")
        # the master logs a banner and every transfer at INFO
        logger = logging.getLogger("cocotb.apb_host.apb")
        logger.disabled = True
        self.apb = ApbMaster(bus, self.tb.clk, timeout_max=self.tb.apb_timeout, seednum=self._apb_seed)
        logger.disabled = False
        self.apb.log.setLevel(logging.WARNING)
        self.apb.return_int = True

    # registers

    @staticmethod
    def _register(name: str | Register) -> Register:
        return name if isinstance(name, Register) else REGISTERS[name]

    async def read(self, name: str | Register, error_expected: bool = False) -> int:
        register = self._register(name)
        return await self.read_address(register.address, error_expected)

    async def write(self, name: str | Register, value: int = 0, error_expected: bool = False, **fields) -> None:
        register = self._register(name)
        if fields:
            value = field_value(register, value, **fields)
        await self.write_address(register.address, value, error_expected)

    async def read_address(self, address: int, error_expected: bool = False) -> int:
        return int(await self.apb.read(address, error_expected=error_expected))

    async def write_address(self, address: int, value: int, error_expected: bool = False, strobe: int = -1) -> None:
        await self.apb.write(address, value & 0xFFFFFFFF, strb=strobe, error_expected=error_expected)

    async def read_time(self, low_name: str) -> int:
        """Read a 40-bit value as its low word and then its high word."""
        low_register = self._register(low_name)
        low = await self.read_address(low_register.address)
        high = await self.read_address(low_register.address + 4)
        return ((high & 0xFF) << 32) | low

    async def command(self, operation: str, when: str = "NOW", turn: bool = False) -> None:
        """Write CMD, e.g. command("RECEIVE"), command("TRANSMIT", when="AT_TIME", turn=True)."""
        await self.write("CMD", OP=OPERATIONS[operation], WHEN=START_WHEN[when], TURN=int(turn))

    async def write_start_time(self, time: int) -> None:
        await self.write("START_TIME_LO", time & 0xFFFFFFFF)
        await self.write("START_TIME_HI", (time >> 32) & 0xFF)

    async def write_code(self, chips) -> None:
        """Load a ternary code into the CODE window, chip 0 first."""
        base = WINDOWS["CODE"][0]
        for index, word in enumerate(code_words(chips)):
            await self.write_address(base + 4 * index, word)

    async def clear_status(self, mask: int = 0xFFFFFFFF) -> None:
        await self.write("STATUS", mask)

    async def wait_irq(self, timeout_cycles: int) -> None:
        """Wait for irq high, at most timeout_cycles cycles of simulated time."""
        if not int(self.handle.irq.value):
            await with_timeout(RisingEdge(self.handle.irq), timeout_cycles * CLOCK_PERIOD_PS, "ps")
        await RisingEdge(self.tb.clk)

    # reset

    async def reset(self, cycles: int = 4) -> None:
        self.handle.rst_n.value = 0
        await ClockCycles(self.tb.clk, cycles)
        self.handle.rst_n.value = 1
        await RisingEdge(self.tb.clk)

    # stimulus

    def arm_adc(self, i_samples, q_samples, start_time: int, valid=None) -> int:
        """Write the player file and request a start in the cycle with tb_time == start_time.

        The request is taken at the next clock edge and the start compared from
        the edge after, so start_time must lie at least three cycles after the
        tb_time read now. Returns the length in cycles.
        """
        lead = time_difference(start_time, self.tb.time)
        if lead < 3 * CYCLE_STEP or lead % CYCLE_STEP:
            raise ValueError(f"start 0x{start_time:010x} is not a cycle at least three after 0x{self.tb.time:010x}")
        path = Path(os.getcwd()) / files.adc_file_name(self.index)
        length = files.write_adc_file(path, i_samples, q_samples, valid)
        depth = 1 << int(self.tb.dut.ADC_DEPTH_LOG2.value)
        if length > depth:
            raise ValueError(f"{length} cycles exceed the player depth of {depth}")
        self.adc.start_time.value = start_time & TIME_MASK
        self.adc.length.value = length
        self._adc_request ^= 1
        self.adc.play_request.value = self._adc_request
        self._adc_plays = int(self.adc.play_count.value) + 1
        return length

    async def play_adc(self, i_samples, q_samples, start_time: int, valid=None) -> int:
        """Load samples of shape (cycles, 3) and start them in the cycle tb_time == start_time."""
        length = self.arm_adc(i_samples, q_samples, start_time, valid)
        await ClockCycles(self.tb.clk, 2)
        return length

    @property
    def adc_armed(self) -> bool:
        return bool(self.adc.armed.value)

    @property
    def adc_playing(self) -> bool:
        return bool(self.adc.playing.value)

    async def wait_adc_done(self) -> None:
        """Wait until the last armed stream has played to its end."""
        while int(self.adc.play_count.value) < self._adc_plays:
            await self.adc.play_count.value_change
        await RisingEdge(self.tb.clk)

    async def play_de(self, bits) -> int:
        """Load comparator bits: bit n is driven after integration pair n."""
        path = Path(os.getcwd()) / files.de_file_name(self.index)
        length = files.write_de_file(path, bits)
        depth = 1 << int(self.tb.dut.DE_DEPTH_LOG2.value)
        if length > depth:
            raise ValueError(f"{length} bits exceed the DE player depth of {depth}")
        self.de.length.value = length
        self._de_request ^= 1
        self.de.play_request.value = self._de_request
        await RisingEdge(self.tb.clk)
        await RisingEdge(self.tb.clk)
        return length

    @property
    def de_pair_count(self) -> int:
        return int(self.de.pair_count.value)

    def set_settle_cycles(self, cycles: int) -> None:
        self.settle.settle_cycles.value = cycles

    @property
    def gain_update_count(self) -> int:
        return int(self.settle.update_count.value)

    # captures

    async def tx_pulses(self):
        """Recorded pulses as (chip_times, chips), ready for the channel generator."""
        times, data = await self.tx_recorder.read()
        return files.pulses_from_tx_record(times, data)

    async def strobes(self):
        times, data = await self.strobe_recorder.read()
        return files.split_strobe_record(times, data)


class Testbench:
    __test__ = False

    def __init__(self, dut, seed: int | None = None, apb_timeout: int = 1000):
        self.dut = dut
        self.clk = dut.clk
        self.seed = cocotb.RANDOM_SEED if seed is None else seed
        self.apb_timeout = apb_timeout
        self.timebase = Timebase(self, dut.u_timebase)
        self.antennas = []
        for index in range(ANTENNAS):
            handle = dut._id(f"g_antenna[{index}]", extended=False).u_antenna
            self.antennas.append(Antenna(self, index, handle, apb_seed=(self.seed + index) & 0xFFFFFF))

    def __getitem__(self, index: int) -> Antenna:
        return self.antennas[index]

    async def start(self, start_time: int = 0, watchdog_cycles: int = DEFAULT_WATCHDOG_CYCLES,
                    reset: bool = True) -> None:
        """Start the clock and the timebase, then reset every instance.

        rst_n falls before the first clock edge, as at power-on. With reset=False
        it stays low and the test releases each instance itself.
        """
        # the testbench initial blocks run in the first evaluation, after which the
        # request toggles can be matched to their acknowledges
        await Timer(1, unit="ps")
        self.set_watchdog(watchdog_cycles)
        self.timebase.initialize(start_time)
        for antenna in self.antennas:
            antenna.initialize()
            antenna.handle.rst_n.value = 1
        await Timer(1, unit="ps")
        for antenna in self.antennas:
            antenna.handle.rst_n.value = 0
        await Timer(1, unit="ps")
        Clock(self.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=False)
        await self.timebase.start(start_time)
        for antenna in self.antennas:
            antenna.attach_apb()
        if reset:
            await self.reset()
        for antenna in self.antennas:
            for recorder in antenna.recorders:
                recorder.clear_nowait()
        await RisingEdge(self.clk)

    async def play(self, reception, antennas=range(ANTENNAS)) -> None:
        """Arm the players of the given antennas with a channel generator output."""
        for index in antennas:
            self.antennas[index].arm_adc(reception.i[index], reception.q[index], reception.start_time, reception.valid)
        await ClockCycles(self.clk, 2)

    def set_watchdog(self, cycles: int) -> None:
        """Fire the watchdog `cycles` cycles from now; 0 turns it off."""
        limit = 0 if cycles == 0 else int(self.dut.cycle_count.value) + cycles
        self.dut.watchdog_limit.value = limit

    async def reset(self, cycles: int = 4) -> None:
        for antenna in self.antennas:
            antenna.handle.rst_n.value = 0
        await ClockCycles(self.clk, cycles)
        for antenna in self.antennas:
            antenna.handle.rst_n.value = 1
        await RisingEdge(self.clk)

    async def cycles(self, count: int) -> None:
        """Wait for `count` rising edges; long waits take one timer instead of an edge per cycle."""
        if count <= 64:
            await ClockCycles(self.clk, count)
            return
        await RisingEdge(self.clk)
        await Timer((count - 2) * CLOCK_PERIOD_PS + CLOCK_PERIOD_PS // 2, unit="ps")
        await RisingEdge(self.clk)

    @property
    def time(self) -> int:
        return self.timebase.time

    @property
    def cycle_count(self) -> int:
        return int(self.dut.cycle_count.value)
