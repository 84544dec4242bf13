"""Build the testbenches of the itc_sfd accumulation averages and their divider on Verilator and run each case on
its own."""

from __future__ import annotations

from pathlib import Path

import pytest

from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="sfd_avg",
    rtl=["itc_pkg.sv", "itc_sfd_div.sv", "itc_sfd_avg.sv"],
    checkers=[],
    toplevel="itc_sfd_avg_unit_tb",
    cases_module="sfd_avg_cases",
    seed_variable="SFD_AVG_SEED",
    cases_variable="SFD_AVG_CASES",
)

DIVIDER = UnitBench(
    here=Path(__file__).resolve().parent,
    name="sfd_div",
    rtl=["itc_pkg.sv", "itc_sfd_div.sv"],
    checkers=[],
    toplevel="itc_sfd_div_unit_tb",
    cases_module="sfd_div_cases",
    seed_variable="SFD_DIV_SEED",
    cases_variable="SFD_DIV_CASES",
)

# cases that the model or the RTL fails, each with its reason
KNOWN: dict[str, str] = {}


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected(KNOWN))
def test_sfd_avg_unit(simulator, case):
    BENCH.run(simulator, case)


@pytest.fixture(scope="module")
def divider():
    return DIVIDER.simulator()


@pytest.mark.parametrize("case", DIVIDER.selected(KNOWN))
def test_sfd_div_unit(divider, case):
    DIVIDER.run(divider, case)
