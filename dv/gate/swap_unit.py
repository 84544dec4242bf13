"""Copy rtl/ with one unit replaced by its netlist, for a top-level run through ITC_RTL_DIR."""

from __future__ import annotations

import argparse
import os
import re
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CELL_DIR = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "verilog" / "stdcell"
GATE_DIR = Path(__file__).resolve().parent
RAM_MODELS = GATE_DIR / "asap7_ram_models.v"
CONTROL_FILE = GATE_DIR / "gate_top.vlt"

# the timing-check notifier of a sequential cell
NOTIFIER = re.compile(r"^(\s*)reg\s+notifier\s*;", re.MULTILINE)


def copy_cells(folder: Path) -> list[Path]:
    """The platform's cell models, with the notifier of every sequential cell tied low.

    Verilator ignores the specify blocks that drive the notifier, but the notifier still enters the
    cell's primitive as a level input, so each flop got a scheduling trigger of its own and the
    generated C++ grew several times over.
    """
    folder.mkdir(parents=True, exist_ok=True)
    cells = []
    for source in sorted(CELL_DIR.glob("*RVT*.v")):
        original = source.read_text()
        text, count = NOTIFIER.subn(r"\1wire notifier = 1'b0;", original)
        if "notifier" in original and not count:
            sys.exit(f"swap_unit: {source} declares its notifier in an unexpected form")
        target = folder / source.name
        target.write_text(text)
        cells.append(target)
    if not cells:
        sys.exit(f"swap_unit: no cell models in {CELL_DIR}")
    return cells + [CELL_DIR / "empty.v"]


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
    sources = [CONTROL_FILE, *copy_cells(copy / "cells"), RAM_MODELS, netlist.resolve()]
    missing = [str(path) for path in sources if not path.is_file()]
    if missing:
        sys.exit(f"swap_unit: missing {', '.join(missing)}")
    top_list.write_text("\n".join(kept + [str(path) for path in sources]) + "\n")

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
