"""Run every pytest case of the given test files in a process of its own, several at once.

usage: cases.py JOBS JUNIT_DIR FILE... [-- PYTEST_OPTION...]
"""

from __future__ import annotations

import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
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


def run_case(index: int, node: str, junit: Path, options: list[str]) -> tuple[str, int, float, str]:
    start = time.monotonic()
    result = subprocess.run([*PYTEST, *options, "-q", "-rfEX", f"--junitxml={junit / f'{index:04d}.xml'}", node],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return node, result.returncode, time.monotonic() - start, result.stdout


def main(argv: list[str]) -> int:
    options = argv[argv.index("--") + 1:] if "--" in argv else []
    arguments = argv[:argv.index("--")] if "--" in argv else argv
    if len(arguments) < 3:
        print(__doc__.strip().splitlines()[-1], file=sys.stderr)
        return 2
    jobs, junit, files = int(arguments[0]), Path(arguments[1]), arguments[2:]
    junit.mkdir(parents=True, exist_ok=True)

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        collected = list(pool.map(lambda name: collect(name, options), files))
    nodes = [node for file_nodes, _ in collected for node in file_nodes]
    problems = [problem for _, problem in collected if problem]
    for problem in problems:
        print(f"test: {problem}")

    # pytest exit 5 (nothing ran) counts as a failure like any other non-zero exit
    failed = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = [pool.submit(run_case, index, node, junit, options) for index, node in enumerate(nodes)]
        for done in as_completed(runs):
            node, status, seconds, output = done.result()
            summary = next((line.strip("= ") for line in reversed(output.splitlines()) if line.strip()), "no output")
            print(f"test: {node} {summary} (pytest exit {status}, {seconds:.0f} s)", flush=True)
            if status != 0:
                print(output, flush=True)
                failed.append(node)

    print(f"test: {len(nodes) - len(failed)} of {len(nodes)} cases ran without a failure")
    for node in failed:
        print(f"test: failed {node}")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
