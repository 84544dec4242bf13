from __future__ import annotations

import fcntl
import os
import shlex
import subprocess
import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
TB_DIR = REPO / "dv" / "tb"
BUILD_ROOT = Path(os.environ.get("ITC_BUILD_ROOT", REPO / "build"))
DEFAULT_SEED = 20261220
# every core this process may use, so that taskset also bounds the build
BUILD_JOBS = int(os.environ.get("ITC_BUILD_JOBS", 0)) or len(os.sched_getaffinity(0))
CHECKER_LIST = "itc_chk.f"

TB_SOURCES = [
    "itc_tb_timebase.sv",
    "itc_tb_adc_player.sv",
    "itc_tb_de_player.sv",
    "itc_tb_settle.sv",
    "itc_tb_recorder.sv",
    "itc_tb_antenna.sv",
    "itc_tb.sv",
]

VERILATOR_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    # -j would also merge the C++ into one file per job, so that a mutant recompiles half the model
    "--output-groups", "0",
    "-j", str(BUILD_JOBS),
]


def _verilator():
    """The runner class, imported on first use because the simulator also imports this module and never builds."""
    import cocotb_tools.runner as cocotb_runner

    class _Verilator(cocotb_runner.Verilator):
        """The stock runner makes every signal public, which stops Verilator from optimizing the design.

        Only the testbench modules are public (dv/tb/itc_tb.vlt), and the model is compiled with -O2.
        """

        def _build_command(self):
            commands = super()._build_command()
            commands[0] = [argument for argument in commands[0] if argument != "--public-flat-rw"]
            if not coverage_enabled():
                commands[0] = [relative_source(argument, self.build_dir) for argument in commands[0]]
            commands[1] = [*commands[1], "OPT_FAST=-O2", f"OPT_SLOW={'-O0' if coverage_enabled() else '-O1'}"]
            return commands

    return cocotb_runner, _Verilator


def relative_source(argument: str, build_dir: Path) -> str:
    """A repository source named from the build folder.

    Verilator writes source names into the C++ it generates, so mutant copies at the same depth then
    give identical files for every unit they leave alone, and the compiler cache can reuse them.
    Coverage builds keep absolute names, which the coverage report resolves.
    """
    path = Path(argument)
    if not path.is_absolute() or not path.exists():
        return argument
    if not (path.is_relative_to(REPO) or path.is_relative_to(rtl_dir())):
        return argument
    return os.path.relpath(path, build_dir)


def coverage_enabled() -> bool:
    """make test COVERAGE=1 names a data folder, and the plugin of dv/coverage adds the coverage options.

    A coverage build registers the points of all four instances in one function of about 37,000
    calls, which gcc at -O1 compiles for more than half an hour, so the run-once code is compiled
    without optimization then.
    """
    return bool(os.environ.get("ITC_COVERAGE_DIR"))


def rtl_dir() -> Path:
    """The RTL under test; ITC_RTL_DIR points a run at a copy (mutants)."""
    return Path(os.environ.get("ITC_RTL_DIR", REPO / "rtl")).resolve()


def read_file_list(path: Path) -> tuple[list[Path], list[Path]]:
    """Sources and include folders of a .f list.

    A path is taken relative to the list first and to the repository root second,
    so lists written either way resolve, and a copied rtl/ stays self-contained.
    """
    sources: list[Path] = []
    includes: list[Path] = []
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].split("#", 1)[0].strip()
        for item in shlex.split(line):
            if item.startswith("+incdir+"):
                for folder in item[len("+incdir+"):].split("+"):
                    if folder:
                        includes.append(_resolve(path, folder))
            elif item.startswith("-"):
                raise ValueError(f"{path}: option {item} is not supported in a file list")
            else:
                sources.append(_resolve(path, item))
    return sources, includes


def _resolve(list_path: Path, item: str) -> Path:
    candidate = Path(item)
    if candidate.is_absolute():
        return candidate
    local = (list_path.parent / candidate).resolve()
    if local.exists():
        return local
    if candidate.parts and candidate.parts[0] == "rtl":
        copied = (list_path.parent / Path(*candidate.parts[1:])).resolve()
        if copied.exists():
            return copied
    rooted = (REPO / candidate).resolve()
    return rooted if rooted.exists() else local


def build(name: str = "tb", parameters: dict | None = None, top_list: str = "itc_top.f",
          extra_sources: list[Path] | None = None):
    """Verilate itc_tb, with the bound checkers of rtl/itc_chk.f, into build/<name>/ and return the runner."""
    cocotb_runner, runner_class = _verilator()
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    list_path = rtl_dir() / top_list
    if not list_path.exists():
        pytest.fail(f"{list_path} is missing")
    sources, includes = read_file_list(list_path)
    checker_path = rtl_dir() / CHECKER_LIST
    if checker_path.exists():
        checker_sources, checker_includes = read_file_list(checker_path)
        sources += checker_sources
        includes += checker_includes
    missing = [str(source) for source in sources if not source.exists()]
    if missing:
        pytest.fail(f"sources named in {list_path} are missing: {', '.join(missing)}")
    sources += list(extra_sources or [])
    sources += [TB_DIR / source for source in TB_SOURCES]
    sources.insert(0, cocotb_runner.VerilatorControlFile(TB_DIR / "itc_tb.vlt"))

    runner = runner_class()
    build_dir = BUILD_ROOT / name
    build_dir.mkdir(parents=True, exist_ok=True)
    # runs that share a build folder wait for each other's build instead of writing it together
    lock = open(build_dir / ".build.lock", "w")
    fcntl.flock(lock, fcntl.LOCK_EX)
    try:
        runner.build(
            sources=sources,
            includes=includes,
            hdl_toplevel="itc_tb",
            build_dir=build_dir,
            build_args=VERILATOR_ARGS,
            parameters=parameters or {},
            timescale=("1ns", "1ps"),
            waves=False,
        )
    except (subprocess.CalledProcessError, SystemExit) as error:
        # a mutant that does not build is no kill, so the mutant runner asks for a distinct exit code
        if os.environ.get("ITC_BUILD_FAILURE_EXIT"):
            pytest.exit(f"itc_tb build failed: {error}", returncode=int(os.environ["ITC_BUILD_FAILURE_EXIT"]))
        raise
    finally:
        fcntl.flock(lock, fcntl.LOCK_UN)
        lock.close()
    return runner


def run(test_module: str, testcase: str | list[str] | None = None, name: str = "tb",
        seed: int = DEFAULT_SEED, parameters: dict | None = None, plusargs: list[str] | None = None,
        extra_env: dict | None = None):
    """Build (or reuse) build/<name>/ and run the cocotb tests of `test_module` there.

    Every test module runs in its own folder build/<name>/<test_module>/, which
    holds its player files, recorder dumps and results, and a single named case
    in a folder of its own below that, so that cases of one module can run at once.
    """
    runner = build(name=name, parameters=parameters)
    test_dir = BUILD_ROOT / name / test_module
    if isinstance(testcase, str):
        test_dir = test_dir / testcase
    test_dir.mkdir(parents=True, exist_ok=True)
    results = runner.test(
        test_module=test_module,
        hdl_toplevel="itc_tb",
        testcase=testcase,
        seed=seed,
        test_dir=test_dir,
        plusargs=[f"+verilator+seed+{seed % (1 << 31) or 1}", "+verilator+rand+reset+2", *(plusargs or [])],
        extra_env=extra_env or {},
    )

    # a module that fails to import or a case name that matches nothing runs no test and fails nothing
    from cocotb_tools.check_results import get_results

    tests, failed = get_results(Path(results))
    expected = [testcase] if isinstance(testcase, str) else list(testcase or [])
    if tests == 0 or (expected and tests != len(expected)):
        raise AssertionError(f"{test_module}: {tests} cases ran, expected {len(expected) or 'at least one'} "
                             f"(see {test_dir})")
    if failed:
        raise AssertionError(f"{test_module}: {failed} of {tests} cases failed (see {test_dir})")
    return results


def main(argv: list[str]) -> int:
    """`python3 dv/itc_env/build.py flatten LIST...` prints the lists with absolute paths for lint and elab."""
    if len(argv) < 2 or argv[0] != "flatten":
        print("usage: build.py flatten LIST...", file=sys.stderr)
        return 2
    for name in argv[1:]:
        sources, includes = read_file_list(Path(name).resolve())
        for folder in includes:
            print(f"+incdir+{folder}")
        for source in sources:
            if not source.exists():
                print(f"build.py: {source} named in {name} is missing", file=sys.stderr)
                return 1
            print(source)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
