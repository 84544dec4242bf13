from __future__ import annotations

import argparse
import re
import sys
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
RTL = REPO / "rtl"
CHECKERS = RTL / "chk"
TARGET = 90.0
GAP_ROWS = 25


@dataclass
class Point:
    file: str
    line: int
    column: str
    kind: str
    label: str
    span: str
    count: int = 0

    @property
    def lines(self) -> range:
        first, _, last = self.span.partition("-")
        try:
            return range(int(first), int(last or first) + 1)
        except ValueError:
            return range(self.line, self.line + 1)


@dataclass
class Exclusion:
    file: str
    match: str
    length: int
    reason: str
    first: int = 0
    used: int = 0

    def holds(self, point: Point) -> bool:
        return point.file == self.file and self.first <= point.line < self.first + self.length


@dataclass
class Tally:
    lines: list[int] = field(default_factory=lambda: [0, 0])
    branches: list[int] = field(default_factory=lambda: [0, 0])
    excluded: int = 0

    def add(self, point: Point) -> None:
        tally = self.lines if point.kind == "line" else self.branches
        tally[1] += 1
        tally[0] += point.count > 0


def percent(hit: int, total: int) -> float:
    return 100.0 * hit / total if total else 100.0


def read_points(path: Path) -> dict[tuple, Point]:
    """Points of a coverage file, summed over hierarchies and builds, keyed by place and kind."""
    points: dict[tuple, Point] = {}
    for text in path.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, _, count = text[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        source = Path(fields.get("f", ""))
        try:
            name = str(source.resolve().relative_to(REPO))
        except ValueError:
            continue
        kind = fields.get("t", "")
        key = (name, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""), fields.get("S", ""))
        point = points.setdefault(key, Point(name, key[1], key[2], kind, key[4], key[5]))
        point.count += int(count)
    return points


def read_list(path: Path) -> list[str]:
    names = []
    for text in path.read_text().splitlines():
        text = text.split("//", 1)[0].split("#", 1)[0].strip()
        if text and not text.startswith("+"):
            names.append(str((path.parent / text).resolve().relative_to(REPO)))
    return names


def read_exclusions(path: Path, problems: list[str]) -> list[Exclusion]:
    exclusions = []
    rows = [row.split("\t") for row in path.read_text().splitlines() if row.strip()]
    for number, row in enumerate(rows[1:], start=2):
        if len(row) != 4 or not row[3].strip():
            problems.append(f"{path.name} row {number}: needs file, match, lines and a reason")
            continue
        exclusion = Exclusion(row[0].strip(), row[1], int(row[2]), row[3].strip())
        source = REPO / exclusion.file
        hits = [index for index, text in enumerate(source.read_text().splitlines(), start=1)
                if exclusion.match in text] if source.exists() else []
        if len(hits) != 1:
            problems.append(f"{path.name} row {number}: '{exclusion.match}' is found {len(hits)} times "
                            f"in {exclusion.file}, not once")
            continue
        exclusion.first = hits[0]
        exclusions.append(exclusion)
    return exclusions


def plan_cover_points(plan: Path) -> list[tuple[str, str, str]]:
    """Rows of the plan's cover-point table: checker module, cover label, meaning."""
    rows = []
    cells: list[str] = []
    for text in plan.read_text().splitlines() + ["end"]:
        stripped = text.strip()
        if stripped.startswith("* -") or (stripped and not text[0].isspace()):
            if len(cells) >= 3 and re.fullmatch(r"``itc_\w+_chk``", cells[0]):
                rows.append((cells[0].strip("`"), cells[1].strip("`"), cells[2]))
            cells = [stripped[3:].strip()] if stripped.startswith("* -") else []
        elif stripped.startswith("- ") and cells:
            cells.append(stripped[2:].strip())
        elif stripped and cells and not stripped.startswith(".."):
            cells[-1] += " " + stripped
    return rows


def checker_covers(source: Path) -> list[str]:
    """Labels of the cover properties of a checker file; an unlabelled one is named by its line."""
    text = source.read_text()
    labels = []
    for match in re.finditer(r"(?:\b(\w+)\s*:\s*)?\bcover\s+property\b", text):
        labels.append(match.group(1) or f"line {text.count(chr(10), 0, match.start()) + 1}")
    return labels


def ranges(numbers: list[int]) -> list[tuple[int, int]]:
    spans: list[tuple[int, int]] = []
    for number in sorted(set(numbers)):
        if spans and number <= spans[-1][1] + 1:
            spans[-1] = (spans[-1][0], number)
        else:
            spans.append((number, number))
    return spans


def check_data(data: Path, junit: Path, tests: list[str], problems: list[str]) -> dict[str, str]:
    """Fail on a missing run: every test file needs fresh results and every simulation its file."""
    stamp = data / "started"
    if not stamp.exists():
        problems.append(f"{data} holds no run of make test COVERAGE=1")
        return {}
    # a source edited during the run leaves points of two versions in the merged file
    for name in read_list(RTL / "itc_top.f") + read_list(RTL / "itc_chk.f"):
        if (REPO / name).stat().st_mtime > stamp.stat().st_mtime:
            problems.append(f"{name} changed during the coverage run")
    outcomes: dict[str, str] = {}
    for results in sorted(junit.glob("*.xml")):
        if results.stat().st_mtime < stamp.stat().st_mtime:
            continue
        root = ElementTree.parse(results).getroot()
        for case in root.iter("testcase"):
            node = f"{case.get('classname', '').replace('.', '/')}.py::{case.get('name')}"
            outcome = "passed"
            for child in case:
                if child.tag in ("failure", "error"):
                    outcome = "failed"
                elif child.tag == "skipped":
                    outcome = "xfailed" if child.get("type") == "pytest.xfail" else "skipped"
            outcomes[node] = outcome
    for test in tests:
        if not any(node.startswith(f"{test}::") for node in outcomes):
            problems.append(f"{test}: no results of this coverage run in {junit}")
    runs = 0
    for manifest in sorted(data.glob("manifest.*.tsv")):
        for row in manifest.read_text().splitlines():
            node, _, name = row.partition("\t")
            runs += 1
            path = data / name
            if path.exists() and path.stat().st_size:
                continue
            if outcomes.get(node) in ("xfailed", "skipped"):
                print(f"coverage: no data from {node} ({outcomes[node]})")
                continue
            problems.append(f"{node}: its simulation wrote no coverage data ({name})")
    if not runs:
        problems.append(f"{data}: no simulation was started with coverage")
    return outcomes


def main(argv: list[str]) -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", type=Path, required=True)
    parser.add_argument("--data", type=Path, required=True)
    parser.add_argument("--junit", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--plan", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("tests", nargs="*")
    options = parser.parse_args(argv)
    problems: list[str] = []

    outcomes = check_data(options.data, options.junit, options.tests, problems)
    failed = sorted(node for node, outcome in outcomes.items() if outcome == "failed")
    points = read_points(options.merged) if options.merged.exists() else {}
    if not points:
        problems.append(f"{options.merged} holds no coverage points")
    exclusions = read_exclusions(options.exclusions, problems)

    # line and branch points of the RTL
    units = [name for name in read_list(RTL / "itc_top.f") if not name.startswith("rtl/chk/")]
    tallies = {name: Tally() for name in units}
    uncovered: dict[str, list[Point]] = defaultdict(list)
    for point in points.values():
        if point.kind not in ("line", "branch") or point.file not in tallies:
            continue
        exclusion = next((item for item in exclusions if item.holds(point)), None)
        if exclusion:
            exclusion.used += 1
            tallies[point.file].excluded += 1
            continue
        tallies[point.file].add(point)
        if not point.count:
            uncovered[point.file].append(point)
    for exclusion in exclusions:
        if not exclusion.used:
            problems.append(f"exclusion '{exclusion.match}' in {exclusion.file} holds no coverage point")

    report: list[str] = []
    total = Tally()
    pointless: list[str] = []
    report.append(f"{'file':34} {'lines':>16} {'branches':>16} {'excluded':>9}")
    for name in units:
        tally = tallies[name]
        if not tally.lines[1] and not tally.branches[1]:
            # instances, assignments and constant functions have no points
            pointless.append(Path(name).name)
            continue
        for mine, whole in ((tally.lines, total.lines), (tally.branches, total.branches)):
            whole[0] += mine[0]
            whole[1] += mine[1]
        total.excluded += tally.excluded
        report.append(f"{Path(name).name:34} {tally.lines[0]:5}/{tally.lines[1]:5} {percent(*tally.lines):5.1f}% "
                      f"{tally.branches[0]:5}/{tally.branches[1]:5} {percent(*tally.branches):5.1f}% "
                      f"{tally.excluded:9}")
    line_total, branch_total = percent(*total.lines), percent(*total.branches)
    report.append(f"{'no points':34} {', '.join(pointless)}")
    report.append(f"{'total':34} {total.lines[0]:5}/{total.lines[1]:5} {line_total:5.1f}% "
                  f"{total.branches[0]:5}/{total.branches[1]:5} {branch_total:5.1f}% {total.excluded:9}")
    if line_total < TARGET:
        problems.append(f"line coverage {line_total:.1f}% is below {TARGET:.0f}%")
    if branch_total < TARGET:
        problems.append(f"branch coverage {branch_total:.1f}% is below {TARGET:.0f}%")

    # uncovered source lines, largest spans first
    gaps = []
    for name, missed in uncovered.items():
        for first, last in ranges([number for point in missed for number in point.lines]):
            size = sum(1 for point in missed if first <= point.lines[-1] and point.lines[0] <= last)
            gaps.append((size, last - first + 1, name, first, last))
    gaps.sort(key=lambda gap: (-gap[0], -gap[1], gap[2], gap[3]))
    listing = [f"{name}:{first}-{last}  {size} missed" for size, _, name, first, last in gaps]
    (options.out / "uncovered.txt").write_text("\n".join(listing) + "\n")
    report.append("")
    report.append(f"largest uncovered spans (all {len(listing)} in {options.out / 'uncovered.txt'})")
    report.extend(listing[:GAP_ROWS])

    # cover points of the test plan
    report.append("")
    report.append("cover points of the test plan")
    planned = plan_cover_points(options.plan)
    if not planned:
        problems.append(f"{options.plan} lists no cover points")
    listed = set()
    for module, label, meaning in planned:
        source = CHECKERS / f"{module}.sv"
        if not source.exists() or label not in checker_covers(source):
            problems.append(f"cover point {module}.{label} is not a cover property of {source.name}")
            continue
        listed.add((module, label))
        name = str(source.relative_to(REPO))
        found = [point for point in points.values()
                 if point.kind == "user" and point.file == name and point.label == label]
        count = sum(point.count for point in found)
        if not found:
            problems.append(f"cover point {module}.{label} has no data")
            state = "no data"
        elif count:
            state = f"hit {count}"
        else:
            problems.append(f"cover point {module}.{label} was missed")
            state = "missed"
        report.append(f"{module + '.' + label:34} {state:>12}  {meaning}")
    for source in sorted(CHECKERS.glob("*.sv")):
        for label in checker_covers(source):
            if (source.stem, label) not in listed:
                report.append(f"{source.stem + '.' + label:34} {'not planned':>12}")

    if failed:
        report.append("")
        report.append(f"{len(failed)} failing cases contributed data: {', '.join(failed)}")
    report.append("")
    report.extend(f"coverage: {problem}" for problem in problems)
    report.append("coverage: " + ("FAILED" if problems else "passed"))
    (options.out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
