"""Build the itc_fpd unit testbench on Verilator and run each case of fpd_cases.py on its own."""

from __future__ import annotations

from pathlib import Path

import pytest

from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="fpd",
    rtl=["itc_pkg.sv", "itc_fpd_fir_pkg.sv", "itc_fpd_word.sv", "itc_fpd_interp.sv", "itc_fpd.sv"],
    checkers=["itc_fpd_chk.sv"],
    toplevel="itc_fpd_unit_tb",
    cases_module="fpd_cases",
    seed_variable="FPD_SEED",
    cases_variable="FPD_CASES",
)

# cases that the model or the RTL fails, each with its reason
KNOWN: dict[str, str] = {}


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected(KNOWN))
def test_fpd_unit(simulator, case):
    BENCH.run(simulator, case)
