import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from itc_env import run
from model import de_gen
from model.itc_model import ADE_WINDOW, CIR0_WINDOW
from test_listen import Listener, all_of, cfg, run_sweep, setup
from test_regs import ApbPort

SWEEP = cfg(20, 1, 4, 2, de_delay=5, dump=1, reset=1, window=2)
RESET_CYCLES = 3
# PREADY within 65 cycles of the setup cycle, counted from the first cycle out of reset
ANSWER_LIMIT = 65
ADE_POSITION = 7


async def sweep(listener: Listener, seed: int):
    await run_sweep(listener, SWEEP, de_gen.random_bits(SWEEP.pairs, seed=seed, one_probability=0.7))


async def reset_in_access(tb, listener: Listener, port: ApbPort, address: int, wait: int):
    """Start a read, reset the instance early in access cycle `wait` and return (response, release cycle).

    The release comes at a falling edge, so the logic leaves reset at the second rising edge after it.
    """
    handle = listener.antenna.handle
    await RisingEdge(tb.clk)
    port.drive_setup(address, False, 0, 0, 0)
    await RisingEdge(tb.clk)
    transfer = cocotb.start_soon(port.finish())

    if wait:
        await ClockCycles(tb.clk, wait)
    await Timer(100, unit="ps")
    assert not transfer.done(), f"the read completed before access cycle {wait}"
    handle.rst_n.value = 0
    for _ in range(RESET_CYCLES):
        await FallingEdge(tb.clk)
        assert int(handle.apb_pready.value) == 0, "pready high in reset"
    handle.rst_n.value = 1
    release = tb.cycle_count
    listener.model.reset()
    response = await transfer
    return response, release


async def wait_states(port: ApbPort, address: int) -> int:
    response = await port.transfer(address)
    assert not response.error, f"read 0x{address:04x} failed before the reset"
    return response.wait_states


def check_answer(listener: Listener, address: int, response, release: int, wait: int, defined: bool = True):
    name = f"{listener.name}, reset in access cycle {wait}"
    expected, error = listener.model.read(address)
    assert response.cycle > release + 1, f"{name}: pready in cycle {response.cycle}, release in {release}"
    assert response.cycle <= release + 1 + ANSWER_LIMIT, f"{name}: pready {response.cycle - release} cycles on"
    assert response.error == error, f"{name}: pslverr {int(response.error)}, model {int(error)}"
    if error:
        assert response.data == 0, f"{name}: data 0x{response.data:08x} with pslverr"
    elif defined:
        assert response.data == expected, f"{name}: 0x{response.data:08x}, model 0x{expected:08x}"


@cocotb.test()
async def ade_read_across_reset(dut):
    """A completed sweep makes the ADE window readable; the reset makes it fail until the next sweep."""
    tb, listeners = await setup(dut)
    victim, bystander = listeners[0], listeners[1]
    port = ApbPort(tb, victim.antenna)
    address = ADE_WINDOW[0] + 4 * ADE_POSITION

    await sweep(victim, 100)
    waits = await wait_states(port, address)
    dut._log.info(f"ADE read with {waits} wait states")
    for wait in range(waits + 1):
        await sweep(victim, 101 + wait)
        value, error = victim.model.read(address)
        assert not error and value is not None
        background = cocotb.start_soon(sweep(bystander, 200 + wait))
        response, release = await reset_in_access(tb, victim, port, address, wait)
        check_answer(victim, address, response, release, wait)
        follow = await port.transfer(address)
        assert follow.error and follow.data == 0, f"ADE read after the reset: {follow}"
        await background
    await all_of(sweep(victim, 150), sweep(bystander, 250))


@cocotb.test()
async def cir_read_across_reset(dut):
    """CIR0 is undefined after reset but not owned, so the read completes without PSLVERR."""
    tb, listeners = await setup(dut)
    victim, bystander = listeners[2], listeners[3]
    port = ApbPort(tb, victim.antenna)
    address = CIR0_WINDOW[0] + 8 * 37

    waits = await wait_states(port, address)
    dut._log.info(f"CIR0 read with {waits} wait states")
    for wait in range(waits + 1):
        background = cocotb.start_soon(sweep(bystander, 300 + wait))
        response, release = await reset_in_access(tb, victim, port, address, wait)
        check_answer(victim, address, response, release, wait, defined=False)
        await background
    await sweep(victim, 350)


CASES = ["ade_read_across_reset", "cir_read_across_reset"]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in CASES],
)
def test_window_reset(case):
    run("test_window_reset", testcase=case)
