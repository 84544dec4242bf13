"""Build the testbench of the receive pattern checks of itc_ctl on Verilator and run each case on its own."""

from __future__ import annotations

from pathlib import Path

import pytest

from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="ctl_pattern",
    rtl=["itc_pkg.sv", "itc_ctl_pattern.sv"],
    checkers=[],
    toplevel="itc_ctl_pattern_unit_tb",
    cases_module="ctl_pattern_cases",
    seed_variable="CTL_PATTERN_SEED",
    cases_variable="CTL_PATTERN_CASES",
)

# cases that the model or the RTL fails, each with its reason
KNOWN: dict[str, str] = {}


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected(KNOWN))
def test_ctl_pattern_unit(simulator, case):
    BENCH.run(simulator, case)
