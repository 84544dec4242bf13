"""Build the itc_acq unit testbench on Verilator and run the cases of acq_cases.py."""

from __future__ import annotations

import os
import subprocess
from pathlib import Path

import cocotb_tools.runner as runner
import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("ITC_BUILD_ROOT", ROOT / "build")).resolve() / "acq"
RTL = ["itc_pkg.sv", "itc_acq_tree.sv", "itc_acq_corr.sv", "itc_acq_stat.sv", "itc_acq_tl.sv",
       "itc_acq.sv"]
CHECKERS = ["itc_acq_chk.sv"]
JOBS = 2


def rtl_dir() -> Path:
    return Path(os.environ.get("ITC_RTL_DIR", ROOT / "rtl")).resolve()


def test_acq_unit():
    rtl = rtl_dir()
    sources = [rtl / name for name in RTL] + [rtl / "chk" / name for name in CHECKERS]
    missing = [str(path) for path in sources if not path.exists()]
    assert not missing, f"missing sources: {missing}"
    runner.MAX_PARALLEL_BUILD_JOBS = JOBS
    sim = runner.get_runner("verilator")
    try:
        sim.build(
            sources=sources + [HERE / "itc_acq_unit_tb.sv"],
            hdl_toplevel="itc_acq_unit_tb",
            build_dir=BUILD / "sim_build",
            build_args=["-Wno-fatal", "-Wno-lint", "-Wno-style", "--assert", "-O2",
                        "--x-assign", "unique", "--x-initial", "unique", "-j", str(JOBS)],
            always=False,
        )
    except (subprocess.CalledProcessError, SystemExit) as error:
        # a mutant that does not build is no kill, so the mutant runner asks for a distinct exit code
        if os.environ.get("ITC_BUILD_FAILURE_EXIT"):
            pytest.exit(f"itc_acq build failed: {error}",
                        returncode=int(os.environ["ITC_BUILD_FAILURE_EXIT"]))
        raise
    seed = int(os.environ.get("ACQ_SEED", "1"))
    cases = os.environ.get("ACQ_CASES")
    results = sim.test(
        test_module="acq_cases",
        hdl_toplevel="itc_acq_unit_tb",
        build_dir=BUILD / "sim_build",
        test_dir=BUILD,
        testcase=cases.split(",") if cases else None,
        plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
        extra_env={"ACQ_SEED": str(seed), "PYTHONPATH": str(HERE), "PYTHONDONTWRITEBYTECODE": "1"},
        results_xml=str(BUILD / "results.xml"),
    )
    tests, failed = runner.get_results(results)
    assert tests > 0, "no case ran"
    assert failed == 0, f"{failed} of {tests} cases failed, see {BUILD}"
