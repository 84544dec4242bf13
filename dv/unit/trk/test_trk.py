from __future__ import annotations

from pathlib import Path

import pytest

from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="trk",
    rtl=["itc_pkg.sv", "itc_trk_table_pkg.sv", "itc_trk_pkg.sv", "itc_trk_farrow.sv", "itc_trk_cordic.sv",
         "itc_trk_delay.sv", "itc_trk_frame.sv"],
    checkers=[],
    toplevel="itc_trk_unit_tb",
    cases_module="trk_cases",
    seed_variable="TRK_SEED",
    cases_variable="TRK_CASES",
)

SEQUENCE_BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="trk_seq",
    rtl=["itc_pkg.sv", "itc_rxin_sin_pkg.sv", "itc_sincos_pkg.sv", "itc_trk_table_pkg.sv", "itc_trk_pkg.sv", "itc_trk_frame.sv",
         "itc_trk_delay.sv", "itc_trk_farrow.sv", "itc_trk_cordic.sv", "itc_trk_lags.sv", "itc_trk_dll.sv",
         "itc_trk_carrier.sv", "itc_trk_loops.sv", "itc_trk.sv"],
    checkers=["itc_trk_chk.sv"],
    toplevel="itc_trk_seq_unit_tb",
    cases_module="trk_seq_cases",
    seed_variable="TRK_SEED",
    cases_variable="TRK_CASES",
)

# cases that the model or the RTL fails, each with its reason
KNOWN: dict[str, str] = {}


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected(KNOWN))
def test_trk_unit(simulator, case):
    BENCH.run(simulator, case)


@pytest.fixture(scope="module")
def sequence_simulator():
    return SEQUENCE_BENCH.simulator()


@pytest.mark.parametrize("case", SEQUENCE_BENCH.selected(KNOWN))
def test_trk_sequence_unit(sequence_simulator, case):
    SEQUENCE_BENCH.run(sequence_simulator, case)
