import re
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from itc_env import ANTENNAS, REGISTERS, Testbench, run

ID = REGISTERS["ID"].reset


@cocotb.test()
async def id_after_reset(dut):
    tb = Testbench(dut)
    await tb.start(start_time=0xFF_FFFF_F000)

    # first access in the cycle after the release
    for antenna in tb.antennas:
        value = await antenna.read("ID")
        assert value == ID, f"antenna {antenna.index}: ID 0x{value:08x}, expected 0x{ID:08x}"


@cocotb.test()
async def id_during_own_reset(dut):
    tb = Testbench(dut)
    await tb.start()
    held = tb[2]

    held.handle.rst_n.value = 0
    await RisingEdge(tb.clk)
    pending = cocotb.start_soon(held.read("ID"))
    await ClockCycles(tb.clk, 20)
    assert not pending.done(), "a read completed while its instance was in reset"

    for antenna in tb.antennas:
        if antenna is not held:
            assert await antenna.read("ID") == ID, f"antenna {antenna.index} disturbed by a reset of antenna 2"

    held.handle.rst_n.value = 1
    value = await pending
    assert value == ID, f"ID 0x{value:08x} after the reset, expected 0x{ID:08x}"


def test_smoke():
    # the ID in the register table must match the interface specification
    text = (Path(__file__).resolve().parents[2] / "doc" / "interface.rst").read_text()
    match = re.search(r"\*\s+-\s+0x0000\s+-\s+ID\s+-\s+RO\s+-\s+(0x[0-9A-Fa-f]+)", text)
    assert match, "ID row not found in doc/interface.rst"
    assert int(match.group(1), 16) == ID
    assert ANTENNAS == 4

    run("test_smoke")
