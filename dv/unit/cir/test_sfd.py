from __future__ import annotations

import sys
from pathlib import Path

import numpy as np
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
KNOWN: dict[str, str] = {}


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected(KNOWN))
def test_sfd_unit(simulator, case):
    BENCH.run(simulator, case)


def test_model_seeded_restart():
    """The model's decisions of the seeded receives against those written from the specification."""
    sys.path.insert(0, str(BENCH.here))
    import sfd_cases
    from model.sfd import ItcSfd

    rng = np.random.default_rng(int(sfd_cases.seed()) + 17)
    for cfg, _, stream, _, _ in sfd_cases.seeded_frames(rng):
        decisions, match_sym, match_cycle, _ = sfd_cases.specified_decisions(cfg, stream)
        model, model_sym, model_cycle = ItcSfd().decide(cfg, sfd_cases.model_stream(stream))
        assert [(d.cycle, d.sym, d.value) for d in model] == [(d.cycle, d.sym, d.value) for d in decisions]
        assert (model_sym, model_cycle) == (match_sym, match_cycle)
