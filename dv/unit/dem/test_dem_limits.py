from __future__ import annotations

from pathlib import Path

import pytest

from unit.dem.test_dem import BENCH as DEM_BENCH
from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name=DEM_BENCH.name,
    rtl=DEM_BENCH.rtl,
    checkers=DEM_BENCH.checkers,
    toplevel=DEM_BENCH.toplevel,
    cases_module="dem_limit_cases",
    seed_variable=DEM_BENCH.seed_variable,
    cases_variable="DEM_LIMIT_CASES",
)


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected({}))
def test_dem_limits(simulator, case):
    BENCH.run(simulator, case)
