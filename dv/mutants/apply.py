"""Apply one mutant row to a copied RTL file: apply.py FILE LINE OLD NEW."""

import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
current = lines[number - 1] if number <= len(lines) else ""
if current.strip() != old:
    # the line may have moved with later edits; it is still found when its text is unique
    moved = [index for index, text in enumerate(lines) if text.strip() == old]
    if len(moved) != 1:
        sys.exit(f"line {number} of {path} no longer reads: {old}")
    number = moved[0] + 1
    current = lines[number - 1]
indent = current[: len(current) - len(current.lstrip())]
lines[number - 1] = indent + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
