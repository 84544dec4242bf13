from __future__ import annotations

from pathlib import Path

import pytest

from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="sts",
    rtl=["itc_pkg.sv", "itc_sts_sbox.sv", "itc_sts_aes.sv", "itc_sts_chan.sv", "itc_sts.sv"],
    checkers=["itc_sts_chk.sv"],
    toplevel="itc_sts_unit_tb",
    cases_module="sts_cases",
    seed_variable="STS_SEED",
    cases_variable="STS_CASES",
)

# cases that the RTL fails, each with its reason
KNOWN: dict[str, str] = {}


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected(KNOWN))
def test_sts_unit(simulator, case):
    BENCH.run(simulator, case)
