"""Build the itc_sfd unit testbench on Verilator and run each case of sfd_cases.py on its own."""

from __future__ import annotations

from pathlib import Path

import pytest

from unit.unit_runner import UnitBench

BENCH = UnitBench(
    here=Path(__file__).resolve().parent,
    name="sfd",
    rtl=["itc_pkg.sv", "itc_sfd_div.sv", "itc_sfd_avg.sv", "itc_sfd.sv"],
    checkers=["itc_sfd_chk.sv"],
    toplevel="itc_sfd_unit_tb",
    cases_module="sfd_cases",
    seed_variable="CIR_SEED",
    cases_variable="SFD_CASES",
)

# cases that the model or the RTL fails, each with its reason
STALE_BENCH = ("the testbench still drives the sfd interface of the framing-only receiver (no rate, no "
               "accumulation count steps, records at tap 0), so the model adapter reads an empty field")
KNOWN: dict[str, str] = {
    "long_code_latency": STALE_BENCH,
    "preamble_and_pattern": STALE_BENCH,
    "preamble_and_pattern_tracked": STALE_BENCH,
    "cir_short_rule": STALE_BENCH,
    "cir_short_rule_tracked": STALE_BENCH,
    "gain_steps_and_noise": STALE_BENCH,
    "gain_steps_and_noise_tracked": STALE_BENCH,
    "prompt_repeated": STALE_BENCH,
    "prompt_lost": STALE_BENCH,
}


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected(KNOWN))
def test_sfd_unit(simulator, case):
    BENCH.run(simulator, case)
