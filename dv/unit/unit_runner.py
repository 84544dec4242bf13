from __future__ import annotations

import ast
import fcntl
import os
import subprocess
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass
from pathlib import Path

import cocotb_tools.runner as runner
import pytest

from itc_env.build import coverage_enabled, relative_source

ROOT = Path(__file__).resolve().parents[2]
JOBS = int(os.environ.get("ITC_BUILD_JOBS", 0)) or len(os.sched_getaffinity(0))
BUILD_ARGS = ["-Wno-fatal", "-Wno-lint", "-Wno-style", "--assert", "-O2",
              "--x-assign", "unique", "--x-initial", "unique", "--output-groups", "0", "-j", str(JOBS)]


class _Verilator(runner.Verilator):
    """Sources are named from the build folder, so that mutant copies share the compiler cache."""

    def _build_command(self):
        commands = super()._build_command()
        if not coverage_enabled():
            commands[0] = [relative_source(argument, self.build_dir) for argument in commands[0]]
        return commands


def rtl_dir() -> Path:
    """The RTL under test; ITC_RTL_DIR points a run at a copy (mutants)."""
    return Path(os.environ.get("ITC_RTL_DIR", ROOT / "rtl")).resolve()


def failures(results: Path) -> str:
    try:
        root = ElementTree.parse(results).getroot()
    except (OSError, ElementTree.ParseError):
        return "no results"
    return "; ".join(item.get("message", "").split("\n")[0] for item in root.iter("failure"))


@dataclass
class UnitBench:
    """One unit testbench: its folder, RTL files, checkers, top module and case module."""

    here: Path
    name: str
    rtl: list[str]
    checkers: list[str]
    toplevel: str
    cases_module: str
    seed_variable: str
    cases_variable: str

    @property
    def build(self) -> Path:
        return Path(os.environ.get("ITC_BUILD_ROOT", ROOT / "build")).resolve() / self.name / "unit"

    def cases(self) -> list[str]:
        tree = ast.parse((self.here / f"{self.cases_module}.py").read_text())
        return [node.name for node in tree.body if isinstance(node, ast.AsyncFunctionDef)
                and any(ast.unparse(item) == "cocotb.test()" for item in node.decorator_list)]

    def selected(self, known: dict[str, str]) -> list:
        """Cases to run (all, or those named in the cases variable), known failures marked xfail."""
        wanted = os.environ.get(self.cases_variable)
        names = [name for name in self.cases() if not wanted or name in wanted.split(",")]
        return [pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=known[name]))
                if name in known else name for name in names]

    def simulator(self):
        rtl = rtl_dir()
        sources = [rtl / name for name in self.rtl] + [rtl / "chk" / name for name in self.checkers]
        missing = [str(path) for path in sources if not path.exists()]
        assert not missing, f"missing sources: {missing}"
        runner.MAX_PARALLEL_BUILD_JOBS = JOBS
        sim = _Verilator()
        self.build.mkdir(parents=True, exist_ok=True)

        # cases of one bench may run in several processes, which wait for one build
        lock = open(self.build / ".build.lock", "w")
        fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            sim.build(sources=sources + [self.here / f"{self.toplevel}.sv"], hdl_toplevel=self.toplevel,
                      build_dir=self.build / "sim_build", build_args=BUILD_ARGS, always=False)
        except (subprocess.CalledProcessError, SystemExit) as error:
            # a mutant that does not build is no kill, so the mutant runner asks for its own exit code
            if os.environ.get("ITC_BUILD_FAILURE_EXIT"):
                pytest.exit(f"{self.name} build failed: {error}",
                            returncode=int(os.environ["ITC_BUILD_FAILURE_EXIT"]))
            raise
        finally:
            fcntl.flock(lock, fcntl.LOCK_UN)
            lock.close()
        return sim

    def run(self, sim, case: str) -> None:
        # unreset flops and RAM words start random, from a seed per run
        seed = int(os.environ.get(self.seed_variable, "1"))
        folder = self.build / case
        try:
            results = sim.test(
                test_module=self.cases_module,
                hdl_toplevel=self.toplevel,
                build_dir=self.build / "sim_build",
                test_dir=folder,
                testcase=[case],
                plusargs=[f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
                extra_env={self.seed_variable: str(seed),
                           "PYTHONPATH": os.pathsep.join([str(self.here), str(ROOT / "dv")])},
                results_xml=str(folder / "results.xml"),
            )
        except SystemExit as error:
            # the runner exits when a case fails
            pytest.fail(f"{case}: {failures(folder / 'results.xml')} (exit {error.code}, see {folder})")
        tests, failed = runner.get_results(results)
        assert tests == 1, f"{case} did not run"
        assert failed == 0, f"{case}: {failures(results)} (see {folder})"
