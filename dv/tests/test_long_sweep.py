import cocotb
import pytest

from itc_env import run, time_add
from model import de_gen
from model.timebase import TB_STEP, UNITS_PER_NS
from test_listen import WRAP_START, cfg, run_sweep, setup

# Ts at its upper limit, tstep prime to Ts and to the three lanes, so the phase visits every lane
LONG = cfg(1000, 11, 40, 6, window=4)
# the timed start puts the timebase wrap a third of the way into the sweep
WRAP_FRACTION = 3


@cocotb.test()
async def longest_period_sweep(dut):
    tb, listeners = await setup(dut, start_time=WRAP_START - LONG.sweep_ns * 64 // WRAP_FRACTION)
    generator = de_gen.ImpulseDeGenerator(LONG.ts_ns, LONG.tstep_ns, LONG.tw_ns, LONG.pg, 1.5, 612.0, seed=17)
    start_time = time_add(tb.time, 900 * TB_STEP + 101)
    timing, _, _ = await run_sweep(listeners[2], LONG, generator.sweep(), when=1, start_time=start_time)
    end_time = time_add(timing.start_time, LONG.sweep_ns * UNITS_PER_NS)
    assert end_time < timing.start_time, "the timebase does not wrap inside the sweep"


CASES = ["longest_period_sweep"]
EXPECTED_FAILURES: dict[str, str] = {}


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=pytest.mark.xfail(reason=EXPECTED_FAILURES[case], strict=True))
     if case in EXPECTED_FAILURES else case for case in CASES],
)
def test_long_sweep(case):
    run("test_long_sweep", testcase=case)
