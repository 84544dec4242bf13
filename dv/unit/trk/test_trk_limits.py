from __future__ import annotations

from pathlib import Path

import pytest

from unit.trk.test_trk import BENCH as TRK_BENCH
from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="trk_limits",
    rtl=TRK_BENCH.rtl,
    checkers=TRK_BENCH.checkers,
    toplevel=TRK_BENCH.toplevel,
    cases_module="trk_limit_cases",
    seed_variable=TRK_BENCH.seed_variable,
    cases_variable="TRK_LIMIT_CASES",
)


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected({}))
def test_trk_limits(simulator, case):
    BENCH.run(simulator, case)
