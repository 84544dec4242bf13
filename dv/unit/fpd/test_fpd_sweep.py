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
    cases_module="fpd_sweep_cases",
    seed_variable=FPD_BENCH.seed_variable,
    cases_variable="FPD_SWEEP_CASES",
)


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected({}))
def test_fpd_sweep(simulator, case):
    BENCH.run(simulator, case)
