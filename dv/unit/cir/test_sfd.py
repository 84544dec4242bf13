"""Build the itc_sfd unit testbench on Verilator and run each case of sfd_cases.py on its own."""

from __future__ import annotations

import ast
import os
import subprocess
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner as runner
import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = Path(os.environ.get("ITC_BUILD_ROOT", ROOT / "build")).resolve() / "cir" / "sfd"
RTL = ["itc_pkg.sv", "itc_sfd.sv"]
CHECKERS = ["itc_sfd_chk.sv"]
JOBS = 2

# cases that the model or the RTL fails, each with its reason
KNOWN = {}


def rtl_dir() -> Path:
    return Path(os.environ.get("ITC_RTL_DIR", ROOT / "rtl")).resolve()


def failures(results: Path) -> str:
    try:
        root = ElementTree.parse(results).getroot()
    except (OSError, ElementTree.ParseError):
        return "no results"
    return "; ".join(item.get("message", "").split("\n")[0] for item in root.iter("failure"))


def cases() -> list:
    tree = ast.parse((HERE / "sfd_cases.py").read_text())
    return [node.name for node in tree.body if isinstance(node, ast.AsyncFunctionDef)
            and any(ast.unparse(item) == "cocotb.test()" for item in node.decorator_list)]


def selected() -> list:
    wanted = os.environ.get("SFD_CASES")
    names = [name for name in cases() if not wanted or name in wanted.split(",")]
    return [pytest.param(name, marks=pytest.mark.xfail(strict=False, reason=KNOWN[name]))
            if name in KNOWN else name for name in names]


@pytest.fixture(scope="module")
def simulator():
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
    return sim


@pytest.mark.parametrize("case", selected())
def test_sfd_unit(simulator, case):
    seed = int(os.environ.get("CIR_SEED", "1"))
    try:
        results = simulator.test(
            test_module="sfd_cases",
            hdl_toplevel="itc_sfd_unit_tb",
            build_dir=BUILD / "sim_build",
            test_dir=BUILD / case,
            testcase=[case],
            plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
            extra_env={"CIR_SEED": str(seed), "PYTHONPATH": os.pathsep.join([str(HERE), str(ROOT / "dv")])},
            results_xml=str(BUILD / case / "results.xml"),
        )
    except SystemExit as error:
        # the runner exits when a case fails
        pytest.fail(f"{case}: {failures(BUILD / case / 'results.xml')} (exit {error.code}, see {BUILD / case})")
    tests, failed = runner.get_results(results)
    assert tests == 1, f"{case} did not run"
    assert failed == 0, f"{case}: {failures(results)} (see {BUILD / case})"
