"""Build the itc_sfd unit testbench on Verilator and run the cases of sfd_cases.py."""

from __future__ import annotations

import os
from pathlib import Path

import subprocess

import cocotb_tools.runner as runner
import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("ITC_BUILD_ROOT", ROOT / "build")).resolve() / "cir" / "sfd"
RTL = ["itc_pkg.sv", "itc_sfd.sv"]
CHECKERS = ["itc_sfd_chk.sv"]
JOBS = 2


def rtl_dir() -> Path:
    return Path(os.environ.get("ITC_RTL_DIR", ROOT / "rtl")).resolve()


def test_sfd_unit():
    rtl = rtl_dir()
    sources = [rtl / name for name in RTL] + [rtl / "chk" / name for name in CHECKERS]
    missing = [str(path) for path in sources if not path.exists()]
    assert not missing, f"missing sources: {missing}"
    runner.MAX_PARALLEL_BUILD_JOBS = JOBS
    sim = runner.get_runner("verilator")
    try:
        sim.build(
            sources=sources + [HERE / "itc_sfd_unit_tb.sv"],
            hdl_toplevel="itc_sfd_unit_tb",
            build_dir=BUILD / "sim_build",
            build_args=["-Wno-fatal", "-Wno-lint", "-Wno-style", "--assert", "-O2",
                        "--x-assign", "unique", "--x-initial", "unique", "-j", str(JOBS)],
            always=False,
        )
    except (subprocess.CalledProcessError, SystemExit) as error:
        # a mutant that does not build is no kill, so the mutant runner asks for its own exit code
        if os.environ.get("ITC_BUILD_FAILURE_EXIT"):
            pytest.exit(f"build failed: {error}", returncode=int(os.environ["ITC_BUILD_FAILURE_EXIT"]))
        raise
    seed = int(os.environ.get("CIR_SEED", "1"))
    cases = os.environ.get("SFD_CASES")
    results = sim.test(
        test_module="sfd_cases",
        hdl_toplevel="itc_sfd_unit_tb",
        build_dir=BUILD / "sim_build",
        test_dir=BUILD,
        testcase=cases.split(",") if cases else None,
        plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
        extra_env={"CIR_SEED": str(seed), "PYTHONPATH": str(HERE)},
        results_xml=str(BUILD / "results.xml"),
    )
    tests, failed = runner.get_results(results)
    assert tests > 0, "no case ran"
    assert failed == 0, f"{failed} of {tests} cases failed, see {BUILD}"
