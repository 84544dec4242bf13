from __future__ import annotations

import os
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb_tools.runner as runner
import pytest

from gate.swap_unit import PHYSICAL_CELLS, RAM_MODELS, with_cell_functions
from unit.unit_runner import BUILD_ARGS, JOBS, ROOT, UnitBench, rtl_dir

DEFAULT_NETLIST = ROOT / "build" / "synth" / "itc_tx" / "results" / "asap7" / "itc_tx" / "base" / "1_2_yosys.v"


@dataclass
class GateBench(UnitBench):
    netlist: Path
    unit: str

    def simulator(self):
        rtl = rtl_dir()
        sources = [rtl / name for name in self.rtl] + [rtl / "chk" / name for name in self.checkers]
        missing = [str(path) for path in sources + [self.netlist, RAM_MODELS, PHYSICAL_CELLS] if not path.exists()]
        assert not missing, f"missing sources: {missing}"

        # Verilator mis-evaluates the sequential primitives of the platform's Verilog cell models
        self.build.mkdir(parents=True, exist_ok=True)
        gate = self.build / f"{self.unit}_gate.v"
        try:
            with_cell_functions(self.unit, self.netlist.resolve(), gate)
        except SystemExit as error:
            pytest.fail(str(error))

        runner.MAX_PARALLEL_BUILD_JOBS = JOBS
        sim = runner.get_runner("verilator")
        sim.build(sources=sources + [RAM_MODELS, PHYSICAL_CELLS, gate, self.here / f"{self.toplevel}.sv"],
                  hdl_toplevel=self.toplevel, build_dir=self.build / "sim_build", build_args=BUILD_ARGS,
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
    unit="itc_tx",
)

# the runner hands this process's path to the simulator, which imports the cases from there
sys.path.insert(0, str(BENCH.here))


@pytest.fixture(scope="module")
def simulator():
    return BENCH.simulator()


@pytest.mark.parametrize("case", BENCH.selected({}))
def test_tx_gate(simulator, case):
    BENCH.run(simulator, case)
