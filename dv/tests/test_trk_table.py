from __future__ import annotations

import re
from pathlib import Path

from model.trk import CORDIC_TABLE, reciprocal

TABLE = Path(__file__).resolve().parents[2] / "rtl" / "itc_trk_table_pkg.sv"
CODE_LENGTHS = range(8, 128)


def function_rows(name: str) -> tuple[dict[int, int], int | None]:
    """Case rows of one table function as {selector: value}, and its default value."""
    text = TABLE.read_text()
    body = re.search(rf"function automatic [^;]*\b{name}\(.*?endfunction", text, re.S)
    assert body, f"{name} is missing from {TABLE.name}"
    rows = {}
    default = None
    for line in body.group(0).splitlines():
        row = re.fullmatch(r"\s*(?:\d+'d)?(\d+): value = \d+'d(\d+);", line)
        if row:
            rows[int(row.group(1))] = int(row.group(2))
        elif re.fullmatch(r"\s*default: value = '0;", line):
            default = 0
    return rows, default


# Verilator records no coverage inside package functions at the top level, so the rows that no
# simulation reaches are compared here
def test_code_length_reciprocals():
    rows, default = function_rows("code_len_recip")
    assert default == 0, "code_len_recip has no zero default"
    assert sorted(rows) == list(CODE_LENGTHS), f"code_len_recip rows {sorted(rows)}"
    wrong = {length: (rows[length], reciprocal(length)) for length in CODE_LENGTHS if rows[length] != reciprocal(length)}
    assert not wrong, f"code_len_recip (table, model): {wrong}"


def test_arctangent_steps():
    rows, default = function_rows("atan_step")
    assert default == 0, "atan_step has no zero default"
    assert rows == dict(enumerate(CORDIC_TABLE)), f"atan_step {rows}, model {list(CORDIC_TABLE)}"
