from __future__ import annotations

from pathlib import Path

import pytest

from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="cir",
    rtl=["itc_pkg.sv", "itc_fpd_fir_pkg.sv", "itc_ram_sp.sv", "itc_cir_bank.sv", "itc_cir_lane.sv",
         "itc_cir_slip.sv", "itc_cir.sv", "itc_fpd_word.sv", "itc_fpd_interp.sv", "itc_fpd.sv"],
    checkers=["itc_cir_chk.sv", "itc_fpd_chk.sv"],
    toplevel="itc_cir_unit_tb",
    cases_module="cir_cases",
    seed_variable="CIR_SEED",
    cases_variable="CIR_CASES",
)

# cases that the model or the RTL fails, each with its reason
KNOWN: dict[str, str] = {}


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected(KNOWN))
def test_cir_unit(simulator, case):
    BENCH.run(simulator, case)
