"""Run the itc_tx unit cases with the itc_tx netlist of the layout in place of its RTL."""

from __future__ import annotations

import os
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb_tools.runner as runner
import pytest

from unit.unit_runner import BUILD_ARGS, JOBS, ROOT, UnitBench, rtl_dir

CELL_DIR = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "verilog" / "stdcell"
DEFAULT_NETLIST = ROOT / "build" / "pnr" / "itc_tx" / "results" / "asap7" / "itc_tx" / "base" / "6_final.v"


@dataclass
class GateBench(UnitBench):
    netlist: Path

    def simulator(self):
        rtl = rtl_dir()
        cells = sorted(CELL_DIR.glob("*RVT*.v")) + [CELL_DIR / "empty.v"]
        sources = ([rtl / name for name in self.rtl] + [rtl / "chk" / name for name in self.checkers]
                   + [self.netlist] + cells)
        missing = [str(path) for path in sources if not path.exists()]
        assert not missing, f"missing sources: {missing}"
        runner.MAX_PARALLEL_BUILD_JOBS = JOBS
        sim = runner.get_runner("verilator")
        sim.build(sources=sources + [self.here / f"{self.toplevel}.sv"], hdl_toplevel=self.toplevel,
                  build_dir=self.build / "sim_build", build_args=BUILD_ARGS + ["-Wno-SPECIFYIGN"],
                  always=False)
        return sim


# the transmitter's own checker binds to internal signals, so only the sequence unit keeps one
BENCH = GateBench(
    here=ROOT / "dv" / "unit" / "sts",
    name="tx_gate",
    rtl=["itc_pkg.sv", "itc_sts_sbox.sv", "itc_sts_aes.sv", "itc_sts_chan.sv", "itc_sts.sv"],
    checkers=["itc_sts_chk.sv"],
    toplevel="itc_tx_unit_tb",
    cases_module="tx_cases",
    seed_variable="STS_SEED",
    cases_variable="TX_CASES",
    netlist=Path(os.environ.get("ITC_GATE_NETLIST", DEFAULT_NETLIST)),
)

# the runner hands this process's path to the simulator, which imports the cases from there
sys.path.insert(0, str(BENCH.here))


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected({}))
def test_tx_gate(simulator, case):
    BENCH.run(simulator, case)
