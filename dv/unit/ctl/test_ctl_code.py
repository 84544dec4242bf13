"""Build the testbench of the receive code check of itc_ctl on Verilator and run each case on its own."""

from __future__ import annotations

from pathlib import Path

import pytest

from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="ctl_code",
    rtl=["itc_pkg.sv", "itc_ctl_code_check.sv"],
    checkers=["itc_ctl_code_check_chk.sv"],
    toplevel="itc_ctl_code_unit_tb",
    cases_module="ctl_code_cases",
    seed_variable="CTL_CODE_SEED",
    cases_variable="CTL_CODE_CASES",
)

# cases that the model or the RTL fails, each with its reason
KNOWN: dict[str, str] = {}


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected(KNOWN))
def test_ctl_code_unit(simulator, case):
    BENCH.run(simulator, case)
