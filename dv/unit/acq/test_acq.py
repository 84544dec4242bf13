from __future__ import annotations

from pathlib import Path

import pytest

from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="acq",
    rtl=["itc_pkg.sv", "itc_clk_gate.sv", "itc_acq_tree.sv", "itc_acq_line.sv", "itc_acq_corr.sv",
         "itc_acq_stat.sv", "itc_acq_tl.sv", "itc_acq_seq.sv", "itc_acq.sv"],
    checkers=["itc_acq_chk.sv"],
    toplevel="itc_acq_unit_tb",
    cases_module="acq_cases",
    seed_variable="ACQ_SEED",
    cases_variable="ACQ_CASES",
)

# cases that the RTL fails, each with its reason
KNOWN: dict[str, str] = {}


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected(KNOWN))
def test_acq_unit(simulator, case):
    BENCH.run(simulator, case)
