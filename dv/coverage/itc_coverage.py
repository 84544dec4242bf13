from __future__ import annotations

import itertools
import os
import re
from pathlib import Path

import cocotb_tools.runner as cocotb_runner

COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

_counter = itertools.count()
_current_test = "outside_test"


def data_dir() -> Path:
    return Path(os.environ["ITC_COVERAGE_DIR"]).resolve()


def _file_stem(node_id: str) -> str:
    return re.sub(r"[^A-Za-z0-9_.-]+", "_", node_id).strip("_")[:150]


def _build_command(original):
    def build_command(self):
        commands = original(self)
        verilator = commands[0]
        if not any(argument in COVERAGE_ARGS for argument in verilator):
            commands[0] = [verilator[0], *COVERAGE_ARGS, *verilator[1:]]
        return commands
    build_command.itc_coverage = True
    return build_command


def _test_command(original):
    def test_command(self):
        commands = original(self)
        folder = data_dir()
        folder.mkdir(parents=True, exist_ok=True)
        path = folder / f"{_file_stem(_current_test)}.{os.getpid()}.{next(_counter)}.dat"

        # the file is named before the run starts, so a run that dies before writing it is counted
        with open(folder / f"manifest.{os.getpid()}.tsv", "a") as manifest:
            manifest.write(f"{_current_test}\t{path.name}\n")
        commands[-1] = [*commands[-1], f"+verilator+coverage+file+{path}"]
        return commands
    test_command.itc_coverage = True
    return test_command


def enable() -> None:
    verilator = cocotb_runner.Verilator
    if not getattr(verilator._build_command, "itc_coverage", False):
        verilator._build_command = _build_command(verilator._build_command)
    if not getattr(verilator._test_command, "itc_coverage", False):
        verilator._test_command = _test_command(verilator._test_command)


def pytest_configure(config):
    if not os.environ.get("ITC_COVERAGE_DIR"):
        raise RuntimeError("itc_coverage: ITC_COVERAGE_DIR is not set")
    enable()


def pytest_runtest_protocol(item, nextitem):
    global _current_test
    _current_test = item.nodeid


def pytest_collection_modifyitems(session, config, items):
    # module fixtures build before the first case, so builds are named after the file
    global _current_test
    if items:
        _current_test = items[0].nodeid.split("::", 1)[0]
