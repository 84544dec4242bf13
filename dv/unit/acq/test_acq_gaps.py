from __future__ import annotations

from pathlib import Path

import pytest

from unit.acq.test_acq import BENCH as ACQ_BENCH
from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="acq_gaps",
    rtl=ACQ_BENCH.rtl,
    checkers=ACQ_BENCH.checkers,
    toplevel=ACQ_BENCH.toplevel,
    cases_module="acq_gap_cases",
    seed_variable=ACQ_BENCH.seed_variable,
    cases_variable="ACQ_GAP_CASES",
)


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected({}))
def test_acq_gaps(simulator, case):
    BENCH.run(simulator, case)
