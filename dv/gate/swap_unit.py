"""Copy rtl/ with one unit replaced by its netlist, for a top-level run through ITC_RTL_DIR."""

from __future__ import annotations

import argparse
import os
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CELL_DIR = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "verilog" / "stdcell"
RAM_MODELS = Path(__file__).resolve().parent / "asap7_ram_models.v"


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("netlist", type=Path)
    parser.add_argument("copy", type=Path)
    options = parser.parse_args()
    if not options.netlist.is_file():
        sys.exit(f"swap_unit: missing netlist {options.netlist}")

    if options.copy.exists():
        shutil.rmtree(options.copy)
    shutil.copytree(ROOT / "rtl", options.copy)

    # the unit's own sources give way to the netlist, the cell models and the RAM models
    top_list = options.copy / "itc_top.f"
    unit_files = [line for line in top_list.read_text().splitlines()
                  if line == f"{options.unit}.sv" or line.startswith(f"{options.unit}_")]
    if f"{options.unit}.sv" not in unit_files:
        sys.exit(f"swap_unit: {options.unit}.sv is not in {top_list}")
    kept = [line for line in top_list.read_text().splitlines() if line not in unit_files]
    cells = sorted(CELL_DIR.glob("*RVT*.v")) + [CELL_DIR / "empty.v", RAM_MODELS]
    top_list.write_text("\n".join(kept + [str(path) for path in cells] + [str(options.netlist.resolve())]) + "\n")

    # the unit's checker binds to internal signals that the netlist no longer has
    checker_list = options.copy / "itc_chk.f"
    checkers = [line for line in checker_list.read_text().splitlines() if line != f"chk/{options.unit}_chk.sv"]
    checker_list.write_text("\n".join(checkers) + "\n")
    print(f"swap_unit: {', '.join(unit_files)} replaced by {options.netlist}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
