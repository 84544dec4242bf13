from __future__ import annotations

import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PLATFORM_DIR = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7"
LIB_DIR = PLATFORM_DIR / "lib" / "NLDM"
# the physical-only cells of a routed netlist, which have no Liberty function
PHYSICAL_CELLS = PLATFORM_DIR / "verilog" / "stdcell" / "empty.v"
LIB_FAMILIES = ("AO", "OA", "INVBUF", "SIMPLE", "SEQ")
GATE_DIR = Path(__file__).resolve().parent
RAM_MODELS = GATE_DIR / "asap7_ram_models.v"


def liberty_files() -> list[Path]:
    files = []
    for family in LIB_FAMILIES:
        found = sorted(LIB_DIR.glob(f"asap7sc7p5t_{family}_RVT_TT_nldm_*.lib*"))
        if len(found) != 1:
            sys.exit(f"swap_unit: expected one {family} library in {LIB_DIR}, found {len(found)}")
        files += found
    return files


def with_cell_functions(unit: str, netlist: Path, target: Path) -> None:
    """Write the netlist together with a model of every cell it uses, built from the Liberty functions.

    Verilator mis-evaluates the sequential primitives of the platform's Verilog cell models. With the
    itc_led netlist in place a listen sweep wrote other ADE counts than the RTL, while Icarus on the same
    models and Verilator on the Liberty functions both matched the RTL.
    """
    script = [f"read_liberty -ignore_miss_func {path}" for path in liberty_files()]
    script += [
        f"read_verilog -lib {RAM_MODELS} {PHYSICAL_CELLS}",
        f"read_verilog {netlist}",
        f"hierarchy -check -top {unit}",
        "check -assert",
        f"write_verilog -noattr {target}",
    ]
    log = target.with_suffix(".log")
    result = subprocess.run(["yosys", "-q", "-l", str(log), "-p", "; ".join(script)])
    if result.returncode or not target.is_file():
        sys.exit(f"swap_unit: yosys could not model the cells of {netlist}, see {log}")


def swap(unit: str, netlist: Path, copy: Path) -> list[str]:
    """Write the copy and return the unit's own source files that the netlist replaced."""
    if not netlist.is_file():
        sys.exit(f"swap_unit: missing netlist {netlist}")
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy)

    # the unit's own modules give way to the netlist, the cell models and the RAM models, and its packages stay
    top_list = copy / "itc_top.f"
    lines = top_list.read_text().splitlines()
    unit_files = [line for line in lines
                  if line == f"{unit}.sv" or (line.startswith(f"{unit}_") and not line.endswith("_pkg.sv"))]
    if f"{unit}.sv" not in unit_files:
        sys.exit(f"swap_unit: {unit}.sv is not in {top_list}")
    kept = [line for line in lines if line not in unit_files]
    gate = copy / f"{unit}_gate.v"
    with_cell_functions(unit, netlist.resolve(), gate)
    top_list.write_text("\n".join(kept + [str(RAM_MODELS), str(PHYSICAL_CELLS), gate.name]) + "\n")

    # the checkers of the unit and of its sub-modules bind to signals that the netlist no longer has
    checker_list = copy / "itc_chk.f"
    checkers = checker_list.read_text().splitlines()
    dropped = [line for line in checkers if line == f"chk/{unit}_chk.sv" or line.startswith(f"chk/{unit}_")]
    checker_list.write_text("\n".join(line for line in checkers if line not in dropped) + "\n")
    print(f"swap_unit: {', '.join(unit_files)} replaced by {netlist}, checkers {', '.join(dropped) or 'none'} left out")
    return unit_files


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("copy", type=Path)
    options = parser.parse_args()
    swap(options.unit, options.netlist, options.copy)
    return 0


if __name__ == "__main__":
    sys.exit(main())
