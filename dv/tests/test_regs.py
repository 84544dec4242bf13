import random
from dataclasses import dataclass

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from itc_env import CYCLE_STEP, Testbench, run, time_add
from itc_env.harness import CLOCK_PERIOD_PS
from model import regs
from model.regs import BY_NAME, REGISTERS, WINDOW_BY_NAME, RegisterFile, command_word, status
from model.tx import TxConfig

SEED = 7310
TRANSFER_LIMIT = 200
ALL_LANES = 0xF

TX_CODE = (1, 0, -1, 1, 0, 0, 1, -1)
TX_PATTERN = (1, -1, 0, 1)
# FPD_CFG1 keeps its reset value of 0, so the search reads the peak tap alone at any fraction
RX_PEAK_FRACTION = 0x40


@dataclass
class Response:
    data: int
    error: bool
    wait_states: int
    cycle: int
    tb_time: int


class ApbPort:
    """Cycle-exact APB4 requester on one instance.

    Outputs are sampled at the falling edge, so a cycle number is the testbench cycle_count
    seen in that cycle and the access cycle is the one with pready high.
    """

    def __init__(self, tb, antenna):
        self.tb = tb
        self.antenna = antenna
        handle = antenna.handle
        self.psel = handle.apb_psel
        self.penable = handle.apb_penable
        self.pwrite = handle.apb_pwrite
        self.paddr = handle.apb_paddr
        self.pwdata = handle.apb_pwdata
        self.pstrb = handle.apb_pstrb
        self.pprot = handle.apb_pprot
        self.prdata = handle.apb_prdata
        self.pready = handle.apb_pready
        self.pslverr = handle.apb_pslverr
        self._edge_time = None

    def drive_setup(self, address: int, write: bool, data: int, strobe: int, prot: int) -> None:
        self.psel.value = 1
        self.penable.value = 0
        self.pwrite.value = int(write)
        self.paddr.value = address & 0xFFFF
        self.pwdata.value = data & 0xFFFFFFFF if write else 0
        self.pstrb.value = strobe if write else 0
        self.pprot.value = prot

    def drive_idle(self) -> None:
        self.psel.value = 0
        self.penable.value = 0
        self.pwrite.value = 0
        self.paddr.value = 0
        self.pwdata.value = 0
        self.pstrb.value = 0
        self.pprot.value = 0

    async def finish(self, limit: int = TRANSFER_LIMIT) -> Response:
        """Run the access phase from the edge that ends the setup cycle until pready."""
        self.penable.value = 1
        waits = 0
        while True:
            await FallingEdge(self.tb.clk)
            if int(self.pready.value):
                response = Response(int(self.prdata.value), bool(int(self.pslverr.value)), waits,
                                    self.tb.cycle_count, self.tb.time)
                await RisingEdge(self.tb.clk)
                self.drive_idle()
                self._edge_time = get_sim_time()
                return response
            waits += 1
            if waits > limit:
                raise AssertionError(f"antenna {self.antenna.index}: no pready within {limit} wait states")
            await RisingEdge(self.tb.clk)

    async def transfer(self, address: int, write: bool = False, data: int = 0, strobe: int = ALL_LANES,
                       prot: int = 0) -> Response:
        # back-to-back when called right after the edge that ended the previous transfer
        if self._edge_time != get_sim_time():
            await RisingEdge(self.tb.clk)
        self.drive_setup(address, write, data, strobe, prot)
        await RisingEdge(self.tb.clk)
        return await self.finish()


async def until_cycle(tb, cycle: int) -> None:
    """Return at the falling edge of the given cycle.

    A caller already in the low clock half of that cycle returns at once. A cycle before the caller's own fails.
    """
    # cycle_count still shows the cycle that ends in a rising edge callback, so it is read only with clk low
    if int(tb.clk.value):
        await FallingEdge(tb.clk)
    now = tb.cycle_count
    if now > cycle:
        raise AssertionError(f"cycle {cycle} has passed, now {now}")
    if cycle - now > 8:
        await tb.cycles(cycle - now - 4)
    while now < cycle:
        await FallingEdge(tb.clk)
        now = tb.cycle_count
    if now != cycle:
        raise AssertionError(f"cycle {cycle} was skipped, now {now}")


class Trace:
    """Outputs of one instance in every cycle, sampled at the falling edge."""

    NAMES = ("tb_time", "tb_sync", "irq", "rf_rx_on", "rf_tx_on", "rf_listen_on", "pready",
             "tx_pulse_pos", "tx_pulse_neg", "tx_fine_delay", "strobes")

    def __init__(self, tb, antenna):
        self.tb = tb
        ports = antenna.handle
        self._ports = [ports.irq, ports.rf_rx_on, ports.rf_tx_on, ports.rf_listen_on, ports.apb_pready,
                       ports.tx_pulse_pos, ports.tx_pulse_neg, ports.tx_fine_delay]
        self._strobes = [ports.led_int_plus, ports.led_int_minus, ports.led_dump, ports.led_reset]
        self.rows: dict[int, tuple] = {}
        self._task = None

    def start(self) -> "Trace":
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self) -> None:
        if self._task is not None:
            self._task.cancel()
            self._task = None

    async def _run(self) -> None:
        top = self.tb.dut
        while True:
            await FallingEdge(self.tb.clk)
            strobes = 0
            for handle in self._strobes:
                strobes |= int(handle.value)
            self.rows[int(top.cycle_count.value)] = (
                int(top.tb_time.value), int(top.tb_sync.value), *(int(handle.value) for handle in self._ports), strobes)

    def value(self, cycle: int, name: str) -> int:
        if cycle not in self.rows:
            raise AssertionError(f"cycle {cycle} was not traced")
        return self.rows[cycle][self.NAMES.index(name)]

    def cycles_where(self, name: str, first: int | None = None, last: int | None = None) -> list[int]:
        index = self.NAMES.index(name)
        return [cycle for cycle, row in sorted(self.rows.items())
                if row[index] and (first is None or cycle >= first) and (last is None or cycle <= last)]

    def first_high(self, name: str, after: int = -1) -> int | None:
        cycles = self.cycles_where(name, first=after + 1)
        return cycles[0] if cycles else None

    def pulses(self, first: int | None = None, last: int | None = None) -> list[tuple[int, int]]:
        """(time, value) of every transmit pulse, in order."""
        found = []
        for cycle, row in sorted(self.rows.items()):
            if (first is not None and cycle < first) or (last is not None and cycle > last):
                continue
            tb_time, positive, negative, fine = row[0], row[7], row[8], row[9]
            for lane in range(3):
                if (positive >> lane) & 1:
                    found.append((time_add(tb_time, 64 * lane + fine), 1))
                if (negative >> lane) & 1:
                    found.append((time_add(tb_time, 64 * lane + fine), -1))
        return found


class Instance:
    """One itc_top with its own requester and register model."""

    def __init__(self, tb, antenna):
        self.tb = tb
        self.antenna = antenna
        self.index = antenna.index
        # the nets on the ports of itc_top in the testbench
        self.ports = antenna.handle
        self.port = ApbPort(tb, antenna)
        self.model = RegisterFile()

    @staticmethod
    def address(target) -> int:
        return BY_NAME[target].address if isinstance(target, str) else target

    async def read(self, target, prot: int = 0, error: bool | None = None) -> Response:
        """Read; pslverr must match the model unless error says what the design's state demands."""
        address = self.address(target)
        response = await self.port.transfer(address, prot=prot)
        expected_error = self.model.response_error(address, prot) if error is None else error
        assert response.error == expected_error, (
            f"antenna {self.index}: read 0x{address:04x} pslverr {int(response.error)}, expected {int(expected_error)}")
        if response.error:
            assert response.data == 0, f"antenna {self.index}: read 0x{address:04x} with pslverr returned 0x{response.data:08x}"
        return response

    async def write(self, target, data: int, strobe: int = ALL_LANES, prot: int = 0, hardware_set: int = 0) -> Response:
        address = self.address(target)
        response = await self.port.transfer(address, write=True, data=data, strobe=strobe, prot=prot)
        expected_error, _ = self.model.write(address, data, strobe, prot, hardware_set)
        assert response.error == expected_error, (
            f"antenna {self.index}: write 0x{address:04x} pslverr {int(response.error)}, expected {int(expected_error)}")
        return response

    async def check(self, target, expected: int | None = None, mask: int = 0xFFFFFFFF) -> int:
        """Read and compare with the model, or with an explicit value."""
        address = self.address(target)
        response = await self.read(address)
        if expected is None:
            expected, _ = self.model.read(address)
        assert expected is not None, f"the model has no value for 0x{address:04x}"
        assert response.data & mask == expected & mask, (
            f"antenna {self.index}: 0x{address:04x} reads 0x{response.data:08x}, expected 0x{expected:08x}"
            f" (mask 0x{mask:08x})")
        return response.data

    async def status(self) -> int:
        return (await self.read("STATUS")).data

    async def expect_status(self, *names: str, clear: bool = True) -> None:
        value = await self.status()
        expected = status(*names)
        assert value == expected, (f"antenna {self.index}: STATUS {regs.status_names(value)},"
                                   f" expected {regs.status_names(expected)}")
        if clear:
            await self.clear_status()

    async def clear_status(self) -> None:
        await self.port.transfer(BY_NAME["STATUS"].address, write=True, data=0xFFFFFFFF)
        self.model.values["STATUS"] = 0

    async def state(self) -> dict[str, int]:
        value = (await self.read("STATE")).data
        return {"op": value & 0x7, "waiting": (value >> 3) & 1, "phase": (value >> 4) & 0xF,
                "frame": value >> 16, "reserved": value & 0xFF00}

    async def command(self, op: int, when: int = regs.WHEN_NOW, turn: bool = False,
                      strobe: int = ALL_LANES) -> Response:
        return await self.write("CMD", command_word(op, when, turn), strobe=strobe)

    async def abort(self) -> Response:
        return await self.command(regs.OP_ABORT)

    async def load(self, values: dict[str, int], code_words=None) -> None:
        for name, value in values.items():
            await self.write(name, value)
        if code_words is not None:
            base = WINDOW_BY_NAME["CODE"].first
            for index, word in enumerate(code_words):
                await self.write(base + 4 * index, word)

    async def write_start_time(self, time: int) -> None:
        await self.write("START_TIME_LO", time & 0xFFFFFFFF)
        await self.write("START_TIME_HI", (time >> 32) & 0xFF)

    async def read_time(self, low_name: str) -> int:
        low = (await self.read(low_name)).data
        high = (await self.read(regs.CAPTURES[low_name])).data
        return (high & 0xFF) << 32 | low


async def bench(dut, start_time: int = 0x00_1000_0000) -> tuple[Testbench, list[Instance]]:
    tb = Testbench(dut, seed=SEED)
    await tb.start(start_time=start_time)
    return tb, [Instance(tb, antenna) for antenna in tb.antennas]


def keep_adc_valid(tb, instance: Instance, cycles: int = 100_000) -> None:
    """Play zero samples with adc_valid high from two cycles on, so a receive sees no gap."""
    samples = np.zeros((cycles, 3), dtype=np.int64)
    instance.antenna.arm_adc(samples, samples, time_add(tb.time, 4 * CYCLE_STEP))


def tx_config(code=TX_CODE, preamble: int = 16, pattern=TX_PATTERN, ant_delay: int = 0) -> TxConfig:
    return TxConfig(code=tuple(code), preamble_symbols=preamble, pattern=tuple(pattern), ant_delay=ant_delay)


def tx_values(cfg: TxConfig) -> dict[str, int]:
    return {"CODE_CFG": cfg.code_cfg(), "SFD_PATTERN": cfg.sfd_pattern(), "TX_ANT_DELAY": cfg.ant_delay}


def rx_values(cfg: TxConfig | None = None, accumulate: int = 64, peak: int = 10, **timeouts) -> dict[str, int]:
    cfg = cfg or tx_config()
    values = {"CODE_CFG": cfg.code_cfg(), "SFD_PATTERN": cfg.sfd_pattern(), "SFD_MATCH": len(cfg.pattern),
              "RX_ACC": accumulate, "RX_PEAK": peak, "AGC_CFG": 0, "STS_CFG": 0, "PAY_CFG0": 0,
              "FPD_CFG0": RX_PEAK_FRACTION << 8}
    for name in ("PRE", "SFD", "FRAME"):
        values[f"RX_{name}_TIMEOUT"] = timeouts.get(name.lower(), 0)
    return values


def led_values(period: int = 20, step: int = 1, width: int = 4, gain: int = 1, de_delay: int = 5, dump: int = 1,
               reset: int = 1) -> dict[str, int]:
    return {"LED_CFG0": period | step << 10 | width << 16 | gain << 24,
            "LED_CFG1": de_delay | dump << 8 | reset << 16,
            "LED_CFG2": 4}


def readable_locations() -> list[int]:
    """Every register and the stored or constant window words, in address order."""
    addresses = [register.address for register in REGISTERS]
    for name in ("CODE", "KEY", "TX_BUF", "RX_BUF"):
        window = WINDOW_BY_NAME[name]
        addresses += [window.first + 4 * index for index in range(window.words)]
    return addresses


async def compare_all(instance: Instance, hardware: bool = True) -> None:
    """Read every register and stored window word and compare with the model.

    With hardware, the registers written by the design are compared too, which is right while no
    operation has run since the reset. TB_LO is checked against the timebase of the cycle before the access.
    """
    for address in readable_locations():
        register = regs.BY_ADDRESS.get(address)
        if register is not None and register.hardware and not hardware:
            continue
        if register is not None and register.name == "TB_LO":
            response = await instance.read(address)
            assert response.wait_states == 0
            expected = time_add(response.tb_time, -CYCLE_STEP)
            assert response.data == expected & 0xFFFFFFFF, (
                f"antenna {instance.index}: TB_LO 0x{response.data:08x}, expected 0x{expected & 0xFFFFFFFF:08x}")
            instance.model.capture("TB_LO", expected)
            continue
        expected, _ = instance.model.read(address)
        if expected is None:
            continue
        response = await instance.read(address)
        assert response.wait_states == 0, f"antenna {instance.index}: 0x{address:04x} took {response.wait_states} wait states"
        assert response.data == expected, (
            f"antenna {instance.index}: 0x{address:04x}"
            f" ({register.name if register else 'window'}) reads 0x{response.data:08x}, expected 0x{expected:08x}")


def unmapped_addresses(rng: random.Random, count: int) -> list[int]:
    # holes of the map, and aliases of mapped words under a partial decode
    fixed = [0x0028, 0x00FC, 0x014C, 0x015C, 0x0168, 0x01FC, 0x024C, 0x0264, 0x026C, 0x027C, 0x0298, 0x03FC,
             0x0420, 0x04FC, 0x0530, 0x07FC, 0x0880, 0x08FC, 0x0980, 0x0FFC, 0x2000, 0x3FFC, 0x8000, 0xFFFC,
             0x800C, 0x810C, 0x210C, 0x0C00, 0x0A00, 0x0600, 0x0440, 0x0540, 0x2100, 0x8400, 0x8800, 0x9000]
    assert not any(regs.is_mapped(address) for address in fixed)
    found = list(fixed)
    while len(found) < len(fixed) + count:
        address = rng.randrange(0, 0x10000, 4)
        if not regs.is_mapped(address):
            found.append(address)
    return found


# tests


@cocotb.test()
async def reset_values_all(dut):
    tb, instances = await bench(dut, start_time=0xFF_FFF0_0000)

    for instance in instances:
        # the high timebase word is captured only by a read of TB_LO
        await instance.check("TB_HI", 0)
        await compare_all(instance)
        await instance.check("TB_HI")
        for address in (0x1000, 0x1004, 0x1FFC):
            await instance.read(address, error=True)


@cocotb.test()
async def read_write_strobes(dut):
    tb, instances = await bench(dut)
    rng = random.Random(SEED + 1)
    instance = instances[1]

    writable = [register for register in REGISTERS if register.access == "RW"]
    words = [WINDOW_BY_NAME[name].first + 4 * index for name in ("CODE", "TX_BUF")
             for index in range(WINDOW_BY_NAME[name].words)]

    # every bit of every field, and no reserved bit
    for register in writable:
        await instance.write(register.name, 0xFFFFFFFF)
        await instance.check(register.name, register.mask)
        await instance.write(register.name, 0)
        await instance.check(register.name, 0)
    for address in words:
        await instance.write(address, 0xFFFFFFFF)
        await instance.check(address, 0xFFFFFFFF)

    # random data with random byte strobes, against the model
    read_only = [register for register in REGISTERS if register.access == "RO" and register.name != "TB_LO"]
    key_words = [WINDOW_BY_NAME["KEY"].first + 4 * index for index in range(WINDOW_BY_NAME["KEY"].words)]
    rx_words = [WINDOW_BY_NAME["RX_BUF"].first + 4 * index for index in range(WINDOW_BY_NAME["RX_BUF"].words)]
    for _ in range(500):
        choice = rng.random()
        data = rng.getrandbits(32)
        strobe = rng.randrange(16)
        if choice < 0.45:
            address = BY_NAME[rng.choice(writable).name].address
        elif choice < 0.7:
            address = rng.choice(words)
        elif choice < 0.8:
            address = rng.choice([register.address for register in read_only] + rx_words)
        elif choice < 0.85:
            address = rng.choice(key_words)
        elif choice < 0.9:
            # nothing is set in STATUS, so a clear changes nothing
            address = BY_NAME["STATUS"].address
        else:
            # CMD with an OP outside 1 to 4 or WHEN 3 has no effect
            op = rng.choice([0, 5, 6, 7, rng.randrange(1, 5)])
            when = 3 if op in (1, 2, 3, 4) else rng.randrange(4)
            data = (data & ~0x37) | op | when << 4
            address = BY_NAME["CMD"].address
        await instance.write(address, data, strobe=strobe)
        if rng.random() < 0.5:
            target = rng.choice([register.address for register in writable] + words)
            await instance.check(target)

    await compare_all(instance)
    assert (await instance.state())["op"] == 0
    assert await instance.status() == 0

    # the other instances saw none of it
    for other in instances:
        if other is not instance:
            await compare_all(other)


@cocotb.test()
async def unmapped_addresses_fail(dut):
    tb, instances = await bench(dut)
    rng = random.Random(SEED + 2)
    instance = instances[0]

    # distinct values everywhere, so a write that lands on an alias shows
    for register in REGISTERS:
        if register.access == "RW":
            await instance.write(register.name, rng.getrandbits(32))
    for name in ("CODE", "TX_BUF"):
        window = WINDOW_BY_NAME[name]
        for index in range(window.words):
            await instance.write(window.first + 4 * index, rng.getrandbits(32))
    await instance.write("IRQ_EN", 0xFFFFFFFF)

    for address in unmapped_addresses(rng, 40):
        response = await instance.port.transfer(address)
        assert response.error, f"read of unmapped 0x{address:04x} completed without pslverr"
        assert response.data == 0, f"read of unmapped 0x{address:04x} returned 0x{response.data:08x}"
        response = await instance.port.transfer(address, write=True, data=rng.getrandbits(32))
        assert response.error, f"write to unmapped 0x{address:04x} completed without pslverr"

    await compare_all(instance)
    assert await instance.status() == 0, "an unmapped access set a STATUS bit"
    assert not int(instance.ports.irq.value)

    # the two low address bits are ignored
    await instance.write(0x000E, 0x00000F3F)
    await instance.check(0x000D, 0x00000F3F)
    await instance.check(0x0003, regs.ID_VALUE)


@cocotb.test()
async def key_window_secure(dut):
    tb, instances = await bench(dut)
    rng = random.Random(SEED + 3)
    instance = instances[2]
    key = WINDOW_BY_NAME["KEY"]

    for index in range(key.words):
        address = key.first + 4 * index
        # secure writes are taken, and the window reads zero
        response = await instance.write(address, rng.getrandbits(32) | 1, prot=0b000)
        assert not response.error
        response = await instance.read(address, prot=0b000)
        assert response.data == 0 and not response.error, f"KEY 0x{address:04x} reads 0x{response.data:08x}"
        # only PPROT[1] is decoded
        response = await instance.write(address, rng.getrandbits(32), prot=0b101)
        assert not response.error
        response = await instance.read(address, prot=0b101)
        assert response.data == 0 and not response.error
        # non-secure accesses fail
        for prot in (0b010, 0b011, 0b110, 0b111):
            response = await instance.port.transfer(address, write=True, data=rng.getrandbits(32), prot=prot)
            assert response.error, f"non-secure write to KEY 0x{address:04x} with pprot {prot:03b} completed"
            response = await instance.port.transfer(address, prot=prot)
            assert response.error and response.data == 0, f"non-secure read of KEY 0x{address:04x} with pprot {prot:03b}"

    # other registers do not decode pprot
    await instance.write("IRQ_EN", 0x00010001, prot=0b010)
    await instance.check("IRQ_EN", 0x00010001)
    await compare_all(instance)
    assert await instance.status() == 0


@cocotb.test()
async def status_w1c_and_irq(dut):
    tb, instances = await bench(dut)
    instance = instances[0]
    trace = Trace(tb, instance.antenna).start()

    # CFG_ERR: a listen start with the reset configuration
    await instance.command(regs.OP_LISTEN)
    assert await instance.status() == status("CFG_ERR")
    assert not int(instance.ports.irq.value)

    # TB_JUMP while idle, on every instance
    tb.timebase.jump(time_add(tb.time, 1000 * CYCLE_STEP), sync=False)
    await tb.timebase.wait_jump()
    await tb.cycles(2)
    assert await instance.status() == status("CFG_ERR", "TB_JUMP")

    # BUSY, then ABORTED with OP_END, from a receive that waits for its start time
    await instance.load(rx_values(), tx_config().code_words())
    await instance.write_start_time(time_add(tb.time, 100_000 * CYCLE_STEP))
    await instance.command(regs.OP_RECEIVE, regs.WHEN_TIME)
    await instance.command(regs.OP_TRANSMIT)
    await instance.abort()
    set_bits = status("CFG_ERR", "TB_JUMP", "BUSY", "ABORTED", "OP_END")
    assert await instance.status() == set_bits

    # irq follows STATUS and IRQ_EN from the cycle after the IRQ_EN write
    enables = [1 << bit for bit in range(32) if (regs.STATUS_MASK >> bit) & 1]
    for enable in enables + [regs.STATUS_MASK & ~set_bits, set_bits, 0]:
        previous = instance.model.values["IRQ_EN"]
        response = await instance.write("IRQ_EN", enable)
        await tb.cycles(2)
        cycle = response.cycle
        assert trace.value(cycle, "irq") == int(bool(previous & set_bits)), f"irq changed early for IRQ_EN 0x{enable:08x}"
        assert trace.value(cycle + 1, "irq") == int(bool(enable & set_bits)), f"irq wrong for IRQ_EN 0x{enable:08x}"
    await instance.write("IRQ_EN", regs.STATUS_MASK)

    # a zero write and a write with the byte strobe low clear nothing
    await instance.write("STATUS", 0)
    await instance.write("STATUS", status("BUSY"), strobe=0b1101)
    assert await instance.status() == set_bits

    # one bit at a time, with only its byte enabled
    remaining = set_bits
    for name in ("BUSY", "OP_END", "ABORTED", "CFG_ERR"):
        bit = regs.STATUS_BITS[name]
        response = await instance.write("STATUS", 1 << bit, strobe=1 << (bit // 8))
        remaining &= ~(1 << bit)
        await tb.cycles(2)
        assert trace.value(response.cycle, "irq") == 1
        assert trace.value(response.cycle + 1, "irq") == int(bool(remaining))
        assert await instance.status() == remaining
    assert remaining == status("TB_JUMP")

    # a clear in the cycle of a hardware set keeps the bit; one cycle earlier it clears
    for lead, kept in ((1, False), (0, True)):
        await until_cycle(tb, tb.cycle_count + 4)
        access = tb.cycle_count + 2
        jump_at = time_add(tb.time, (2 - lead) * CYCLE_STEP)
        tb.timebase.jump(time_add(jump_at, 500 * CYCLE_STEP), at=jump_at, sync=False)
        response = await instance.write("STATUS", status("TB_JUMP"))
        assert response.cycle == access
        await tb.cycles(2)
        value = await instance.status()
        assert value == (status("TB_JUMP") if kept else 0), (
            f"TB_JUMP set {lead} cycle(s) before the clear: STATUS {regs.status_names(value)}")
        await instance.clear_status()
    trace.stop()

    for other in instances[1:]:
        assert await other.status() == status("TB_JUMP"), f"antenna {other.index} missed the timebase jumps"


@cocotb.test()
async def timebase_capture(dut):
    start = (1 << 40) - 400 * CYCLE_STEP
    tb, instances = await bench(dut, start_time=start)
    instance = instances[3]

    await instance.check("TB_HI", 0)
    response = await instance.read("TB_LO")
    before = time_add(response.tb_time, -CYCLE_STEP)
    assert response.data == before & 0xFFFFFFFF
    await instance.check("TB_HI", before >> 32)
    assert before >> 32 == 0xFF

    # the high word stays as captured across the wrap until the next TB_LO read
    await tb.timebase.wait_until(time_add(0, 10 * CYCLE_STEP))
    await instance.check("TB_HI", 0xFF)
    response = await instance.read("TB_LO")
    after = time_add(response.tb_time, -CYCLE_STEP)
    assert after < 0x1_0000_0000 and response.data == after
    await instance.check("TB_HI", 0)


@cocotb.test()
async def read_only_windows(dut):
    tb, instances = await bench(dut)
    rng = random.Random(SEED + 4)
    instance = instances[1]

    rx = WINDOW_BY_NAME["RX_BUF"]
    for index in range(rx.words):
        await instance.write(rx.first + 4 * index, rng.getrandbits(32))
        await instance.check(rx.first + 4 * index, 0)

    # ADE reads fail until a sweep completes, and writes are ignored without an error
    for address in (0x1000, 0x1100, 0x1FFC):
        response = await instance.write(address, 0x3F)
        assert not response.error
        await instance.read(address, error=True)

    # a CIR bank that no receive owns answers without an error within 64 wait states
    for address in (0x4000, 0x4004, 0x5FFC, 0x6000, 0x7FF8):
        response = await instance.read(address)
        assert not response.error, f"CIR read 0x{address:04x} failed while no receive runs"
        assert response.wait_states <= 64
        response = await instance.write(address, rng.getrandbits(32))
        assert not response.error
    await compare_all(instance)


@cocotb.test()
async def instances_independent(dut):
    tb, instances = await bench(dut)
    rng = random.Random(SEED + 5)

    # through the harness requesters, distinct values on each instance
    values = {antenna.index: [rng.getrandbits(32) for _ in range(3)] for antenna in tb.antennas}
    for antenna in tb.antennas:
        turn, irq_enable, tx_word = values[antenna.index]
        await antenna.write("TURN_DELAY", turn)
        await antenna.write("IRQ_EN", irq_enable & regs.STATUS_MASK)
        await antenna.write_address(WINDOW_BY_NAME["TX_BUF"].first + 8, tx_word)
    for antenna in tb.antennas:
        turn, irq_enable, tx_word = values[antenna.index]
        assert await antenna.read("TURN_DELAY") == turn
        assert await antenna.read("IRQ_EN") == irq_enable & regs.STATUS_MASK
        assert await antenna.read_address(WINDOW_BY_NAME["TX_BUF"].first + 8) == tx_word
    for instance in instances:
        turn, irq_enable, tx_word = values[instance.index]
        instance.model.write(BY_NAME["TURN_DELAY"].address, turn)
        instance.model.write(BY_NAME["IRQ_EN"].address, irq_enable)
        instance.model.write(WINDOW_BY_NAME["TX_BUF"].first + 8, tx_word)

    # a refused start and a reset on one instance only
    await tb.cycles(2)
    await instances[2].command(regs.OP_RECEIVE)
    assert await instances[2].status() == status("CFG_ERR")
    instances[2].model.set_status(status("CFG_ERR"))
    await instances[1].antenna.reset()
    instances[1].model.reset()
    for instance in instances:
        if instance.index != 2:
            assert await instance.status() == 0
        await compare_all(instance)


@cocotb.test()
async def until_cycle_edges(dut):
    """until_cycle from either clock edge, for the caller's own cycle, near and far cycles and a passed one."""
    tb, _ = await bench(dut)
    await FallingEdge(tb.clk)
    reference, reference_time = tb.cycle_count, get_sim_time(unit="ps")

    async def edge_of(start: str) -> int:
        await FallingEdge(tb.clk)
        cycle = tb.cycle_count
        if start == "rising":
            await RisingEdge(tb.clk)
            cycle += 1
        return cycle

    for lead in (0, 1, 2, 8, 9, 64, 70, 300):
        for start in ("falling", "rising"):
            base = await edge_of(start)
            await until_cycle(tb, base + lead)
            seen = (tb.cycle_count, get_sim_time(unit="ps") - reference_time)
            expected = (base + lead, (base + lead - reference) * CLOCK_PERIOD_PS)
            assert seen == expected, f"{lead} on from the {start} edge of cycle {base}: {seen}, expected {expected}"

    for start in ("falling", "rising"):
        base = await edge_of(start)
        with pytest.raises(AssertionError, match="has passed"):
            await until_cycle(tb, base - 1)


REG_TESTS = [
    "reset_values_all",
    "read_write_strobes",
    "unmapped_addresses_fail",
    "key_window_secure",
    "status_w1c_and_irq",
    "timebase_capture",
    "read_only_windows",
    "instances_independent",
    "until_cycle_edges",
]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in REG_TESTS],
)
def test_regs(case):
    run("test_regs", testcase=case)
