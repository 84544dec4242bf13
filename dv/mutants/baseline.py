"""Outcome of a catching test in the junit results of make test: baseline.py JUNIT_DIR TEST.

TEST is a node id, a test file or a folder. It prints pass only when at least one case of it passed
and every other case of it is an expected failure, and otherwise the reason.
"""

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

junit, test = Path(sys.argv[1]), sys.argv[2].rstrip("/")
outcomes = {}
for results in sorted(junit.glob("*.xml")):
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        node = f"{case.get('classname', '').replace('.', '/')}.py::{case.get('name')}"
        outcome = "passed"
        for child in case:
            if child.tag in ("failure", "error"):
                outcome = "failed"
            elif child.tag == "skipped":
                outcome = "xfailed" if child.get("type") == "pytest.xfail" else "skipped"
        outcomes[node] = outcome

mine = {node: outcome for node, outcome in outcomes.items()
        if node == test or node.startswith(f"{test}::") or node.startswith(f"{test}/")}
if not mine:
    print(f"did not run in {junit}")
elif "passed" not in mine.values() or any(outcome not in ("passed", "xfailed") for outcome in mine.values()):
    print("; ".join(f"{node} {outcome}" for node, outcome in mine.items() if outcome != "passed"))
else:
    print("pass")
