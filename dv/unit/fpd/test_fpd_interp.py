"""The itc_fpd interpolation on quantized pulses, on the unit testbench of test_fpd.py."""

from __future__ import annotations

from pathlib import Path

import pytest

from unit.fpd.test_fpd import BENCH as FPD_BENCH
from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name=FPD_BENCH.name,
    rtl=FPD_BENCH.rtl,
    checkers=FPD_BENCH.checkers,
    toplevel=FPD_BENCH.toplevel,
    cases_module="fpd_interp_cases",
    seed_variable=FPD_BENCH.seed_variable,
    cases_variable="FPD_INTERP_CASES",
)


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected({}))
def test_fpd_interp(simulator, case):
    BENCH.run(simulator, case)
