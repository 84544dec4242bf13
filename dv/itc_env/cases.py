"""Run the pytest cases of the given test files, several processes at once.

usage: cases.py JOBS JUNIT_DIR FILE... [--apart FILE...] [--group N] [-- PYTEST_OPTION...]

Every case of a file named after --apart runs in a process of its own. The cases of any other file
run in groups of at most N (default 6) per process, which spares the start-up of pytest, cocotb
and the model for all but the first case of a group.
"""

from __future__ import annotations

import argparse
import itertools
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
PYTEST = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", f"--rootdir={REPO}"]


def collect(name: str, options: list[str]) -> tuple[list[str], str]:
    """Node ids of one test file; files are collected apart because unit and top-level modules share names."""
    result = subprocess.run([*PYTEST, *options, "-q", "--collect-only", name], capture_output=True, text=True)
    nodes = [line.strip() for line in result.stdout.splitlines() if line.startswith(f"{name}::")]
    if result.returncode != 0:
        return nodes, f"{name} collection failed (pytest exit {result.returncode}):\n{result.stdout}{result.stderr}"
    return nodes, "" if nodes else f"{name} has no test cases"


def outcomes(results: Path) -> dict[str, tuple[str, float]]:
    """Outcome and seconds of every case in one junit file, by node id."""
    found: dict[str, tuple[str, float]] = {}
    try:
        root = ElementTree.parse(results).getroot()
    except (OSError, ElementTree.ParseError):
        return found
    for case in root.iter("testcase"):
        node = f"{case.get('classname', '').replace('.', '/')}.py::{case.get('name')}"
        outcome = "passed"
        for child in case:
            if child.tag in ("failure", "error"):
                outcome = "failed"
            elif child.tag == "skipped":
                outcome = "xfailed" if child.get("type") == "pytest.xfail" else "skipped"
        found[node] = (outcome, float(case.get("time", 0)))
    return found


def run_group(index: int, nodes: list[str], junit: Path, options: list[str]) -> tuple[list[str], int, float, str, Path]:
    start = time.monotonic()
    results = junit / f"{index:04d}.xml"
    result = subprocess.run([*PYTEST, *options, "-q", "-rfEX", f"--junitxml={results}", *nodes],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return nodes, result.returncode, time.monotonic() - start, result.stdout, results


def groups(files: list[str], collected: list[list[str]], apart: set[str], size: int) -> list[list[str]]:
    runs: list[list[str]] = []
    for name, nodes in zip(files, collected):
        if name in apart:
            runs += [[node] for node in nodes]
        else:
            runs += [nodes[start:start + size] for start in range(0, len(nodes), size)]
    return runs


def main(argv: list[str]) -> int:
    options = argv[argv.index("--") + 1:] if "--" in argv else []
    parser = argparse.ArgumentParser()
    parser.add_argument("jobs", type=int)
    parser.add_argument("junit", type=Path)
    parser.add_argument("files", nargs="+")
    parser.add_argument("--apart", nargs="*", default=[])
    parser.add_argument("--group", type=int, default=6)
    arguments = parser.parse_args(argv[:argv.index("--")] if "--" in argv else argv)
    arguments.junit.mkdir(parents=True, exist_ok=True)

    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        collected = list(pool.map(lambda name: collect(name, options), arguments.files))
    problems = [problem for _, problem in collected if problem]
    for problem in problems:
        print(f"test: {problem}")
    runs = groups(arguments.files, [nodes for nodes, _ in collected], set(arguments.apart), max(arguments.group, 1))

    # a group that stops early (a crash of pytest itself) runs its cases without a result again, one per
    # process, so that the failure is reported against the case that caused it
    failed = []
    total = sum(len(nodes) for nodes in runs)
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        index = itertools.count()
        pending = {pool.submit(run_group, next(index), nodes, arguments.junit, options) for nodes in runs}
        while pending:
            finished, pending = wait(pending, return_when=FIRST_COMPLETED)
            for done in finished:
                nodes, status, seconds, output, results = done.result()
                if len(nodes) == 1:
                    # pytest exit 5 (nothing ran) counts as a failure like any other non-zero exit
                    summary = next((line.strip("= ") for line in reversed(output.splitlines()) if line.strip()),
                                   "no output")
                    print(f"test: {nodes[0]} {summary} (pytest exit {status}, {seconds:.0f} s)", flush=True)
                    bad = nodes if status != 0 else []
                else:
                    found = outcomes(results)
                    missing = [node for node in nodes if node not in found]
                    bad = [node for node in nodes if found.get(node, ("",))[0] == "failed"]
                    for node in nodes:
                        if node in found:
                            outcome, case_seconds = found[node]
                            print(f"test: {node} {outcome} ({case_seconds:.0f} s in a group of {len(nodes)})", flush=True)
                    if missing:
                        print(f"test: a group stopped (pytest exit {status}), {len(missing)} of its cases run again apart",
                              flush=True)
                        pending |= {pool.submit(run_group, next(index), [node], arguments.junit, options)
                                    for node in missing}
                    elif status != 0 and not bad:
                        bad = nodes
                if bad or (len(nodes) > 1 and status != 0):
                    print(output, flush=True)
                failed += bad

    print(f"test: {total - len(failed)} of {total} cases ran without a failure")
    for node in failed:
        print(f"test: failed {node}")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
