"""Outcome of a catching test in the junit results of make test: baseline.py JUNIT_DIR TEST.

TEST is a node id, a test file or a folder. It prints pass only when at least one case of it ran
and every case of it passed, and otherwise the reason.
"""

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

junit, test = Path(sys.argv[1]), sys.argv[2].rstrip("/")
outcomes = {}
for results in sorted(junit.glob("*.xml")):
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        node = f"{case.get('classname', '').replace('.', '/')}.py::{case.get('name')}"
        tags = [child.tag for child in case if child.tag in ("failure", "error", "skipped")]
        outcomes[node] = tags[0] if tags else "passed"

mine = {node: outcome for node, outcome in outcomes.items()
        if node == test or node.startswith(f"{test}::") or node.startswith(f"{test}/")}
if not mine:
    print(f"did not run in {junit}")
elif any(outcome != "passed" for outcome in mine.values()):
    print("; ".join(f"{node} {outcome}" for node, outcome in mine.items() if outcome != "passed"))
else:
    print("pass")
