"""Build the itc_dem unit testbench on Verilator and run each case of dem_cases.py on its own."""

from __future__ import annotations

from pathlib import Path

import pytest

from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="dem_top",
    rtl=["itc_pkg.sv", "itc_rxin_sin_pkg.sv", "itc_sincos_pkg.sv", "itc_ram_1r1w.sv", "itc_dem_comb.sv",
         "itc_dem_soft.sv", "itc_dem_vit.sv", "itc_dem.sv"],
    checkers=["itc_dem_chk.sv", "itc_dem_vit_chk.sv"],
    toplevel="itc_dem_unit_tb",
    cases_module="dem_cases",
    seed_variable="DEM_SEED",
    cases_variable="DEM_CASES",
)

# cases that the RTL fails, each with its reason
KNOWN: dict[str, str] = {}


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected(KNOWN))
def test_dem_unit(simulator, case):
    BENCH.run(simulator, case)
