"""Read the layout reports of each unit and print one results row per unit."""

from __future__ import annotations

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_text(path: Path) -> str:
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def metric(path: Path, key: str) -> float:
    # the flow writes some keys twice, once per corner, and the last one is kept
    try:
        metrics = json.loads(read_text(path))
        return float(metrics[key])
    except (ValueError, KeyError, TypeError) as error:
        raise ReportError(f"no figure {key} in {path}: {error}") from error


def corner_figures(path: Path) -> dict[str, float]:
    figures = {}
    for line in read_text(path).splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] in ("nets", "unrouted"):
            figures[fields[0]] = int(fields[1])
        elif len(fields) >= 3 and fields[0] in CORNERS and fields[1] in CHECKS:
            if not re.fullmatch(r"-?\d+(\.\d+)?", fields[2]):
                raise ReportError(f"unparsed slack in {path}: {line}")
            figures[f"{fields[0]} {fields[1]}"] = float(fields[2])
        elif fields:
            raise ReportError(f"unparsed line in {path}: {line}")
    wanted = ["nets", "unrouted"] + [f"{corner} {check}" for corner in CORNERS for check in CHECKS]
    missing = [name for name in wanted if name not in figures]
    if missing:
        raise ReportError(f"no {', '.join(missing)} in {path}")
    return figures


def unit_row(work_home: Path, unit: str) -> tuple[list[str], bool]:
    logs = work_home / "logs" / "asap7" / unit / "base"
    reports = work_home / "reports" / "asap7" / unit / "base"
    figures = corner_figures(reports / "6_corners.rpt")
    drc = int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    cells = int(metric(logs / "6_report.json", "finish__design__instance__count__stdcell"))
    area = metric(logs / "6_report.json", "finish__design__instance__area")
    slacks = [figures[f"{corner} {check}"] for corner in CORNERS for check in CHECKS]
    met = figures["unrouted"] == 0 and drc == 0 and min(slacks) >= 0
    routed = figures["nets"] - figures["unrouted"]
    row = [unit, f"{routed:,} of {figures['nets']:,}", str(drc)] + [f"{slack:+,.0f}" for slack in slacks]
    row += [f"{cells:,}", f"{area:,.0f}", "met" if met else "not met", f"make pnr UNIT={unit}"]
    return row, met


def main(arguments: list[str]) -> int:
    if len(arguments) < 2:
        print("usage: pnr_report.py BUILD_PNR_DIR UNIT...", file=sys.stderr)
        return 2
    root = Path(arguments[0])
    header = ["Unit", "Routed nets", "DRC", "WC setup (ps)", "WC hold (ps)", "BC setup (ps)",
              "BC hold (ps)", "Cells", "Area (µm²)", "Result", "Target"]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    status = 0
    for unit in arguments[1:]:
        try:
            row, met = unit_row(root / unit, unit)
        except ReportError as error:
            print(f"pnr_report: {unit}: {error}", file=sys.stderr)
            status = 1
            continue
        print("| " + " | ".join(row) + " |")
        if not met:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
