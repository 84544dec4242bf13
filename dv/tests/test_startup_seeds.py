import cocotb
import pytest
from cocotb.triggers import ClockCycles

from itc_env import REGISTERS, Testbench, run

ID = REGISTERS["ID"].reset

# every seed gives another random start-up state to the flops, the synchronizers and the checkers
SEEDS = [1, 2, 3, 4]


@cocotb.test()
async def start_up(dut):
    tb = Testbench(dut)
    await tb.start()

    # long enough for every checker to pass its enable
    await ClockCycles(tb.clk, 32)
    for antenna in tb.antennas:
        value = await antenna.read("ID")
        assert value == ID, f"antenna {antenna.index}: ID 0x{value:08x}, expected 0x{ID:08x}"


@pytest.mark.parametrize("seed", SEEDS)
def test_startup_seeds(seed):
    run("test_startup_seeds", testcase="start_up", seed=seed)
