from __future__ import annotations

import argparse
import importlib
import os
import resource
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path[:0] = [str(ROOT / "dv"), str(Path(__file__).resolve().parent)]

from swap_unit import swap  # noqa: E402

# one receive with timestamp serves the units of the receive chain
RECEIVE = "dv/tests/test_rx.py::test_rx[single_path]"
CASES = {
    "itc_tx": ["dv/tests/test_tx.py::test_frame_across_timebase_wrap"],
    "itc_led": ["dv/tests/test_listen.py::test_target_one_decision_time"],
    "itc_rxin": [RECEIVE],
    "itc_sts": ["dv/tests/test_sts.py::test_commit_order_and_end"],
    "itc_ctl": ["dv/tests/test_regs.py::test_regs[read_write_strobes]", RECEIVE,
                "dv/tests/test_loop_and_interpolation.py::test_loop_and_interpolation[loop_rate_boundary_l127]",
                "dv/tests/test_receive_faults.py::test_code_sidelobe_quarter"],
    "itc_dem": ["dv/tests/test_payload.py::test_loop_back_short_payloads"],
    "itc_acq": [RECEIVE],
    "itc_cir": [RECEIVE],
    "itc_fpd": [RECEIVE, "dv/tests/test_first_path_window.py::test_first_path_window[first_path_beyond_half_symbol]"],
    "itc_trk": [RECEIVE],
    "itc_sfd": [RECEIVE],
}

# The netlist's evaluation code is long runs of single-bit operations, which gcc takes about one and a
# half times as long to compile at -O2 as at -O1. The run-once code needs no optimization.
OPT_FAST = "-O1"
OPT_SLOW = "-O0"


def lower_optimization() -> None:
    """Give the C++ build of this process the gate-level optimization levels, after those of itc_env."""
    build = importlib.import_module("itc_env.build")
    original = build._verilator

    def verilator():
        cocotb_runner, runner_class = original()

        class GateVerilator(runner_class):
            def _build_command(self):
                commands = super()._build_command()
                commands[1] = [argument for argument in commands[1]
                               if not argument.startswith(("OPT_FAST=", "OPT_SLOW="))]
                commands[1] += [f"OPT_FAST={OPT_FAST}", f"OPT_SLOW={OPT_SLOW}"]
                return commands

        return cocotb_runner, GateVerilator

    build._verilator = verilator


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", choices=sorted(CASES))
    parser.add_argument("netlist", type=Path)
    parser.add_argument("build", type=Path, help="folder for the RTL copy and the model")
    parser.add_argument("cases", nargs="*", help="pytest node ids, by default the unit's own cases")
    options = parser.parse_args()
    cases = options.cases or CASES[options.unit]

    build = options.build.resolve()
    copy = build / "rtl"
    swap(options.unit, options.netlist, copy)

    # set before itc_env is imported, because it reads the build root once
    os.environ["ITC_RTL_DIR"] = str(copy)
    os.environ["ITC_BUILD_ROOT"] = str(build)
    os.environ.pop("ITC_COVERAGE_DIR", None)
    os.chdir(ROOT)
    lower_optimization()

    import pytest

    start = time.monotonic()
    status = pytest.main(["-p", "no:cacheprovider", "-q", "-rfEX", *cases])
    usage = [resource.getrusage(who) for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN)]
    cpu = sum(item.ru_utime + item.ru_stime for item in usage)
    outcome = "passed" if status == 0 else f"failed (pytest status {int(status)})"
    print(f"gate-top: {options.unit} from {options.netlist}: {' '.join(cases)} {outcome}, "
          f"{cpu:.0f} s CPU for build and run, {time.monotonic() - start:.0f} s wall")
    return int(status)


if __name__ == "__main__":
    sys.exit(main())
