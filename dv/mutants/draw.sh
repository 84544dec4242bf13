#!/usr/bin/env bash
# usage: dv/mutants/draw.sh UNIT COUNT TEST [SEED]
#   UNIT   unit name, e.g. itc_led (draws from rtl/itc_led.sv and rtl/itc_led_*.sv, packages excluded)
#   COUNT  rows to add; half of them, rounded up, come from control lines
#   TEST   pytest node id that must catch every row of this draw
#   SEED   seed of the draw (default: the unit name)
set -euo pipefail

cd "$(dirname "$0")/../.."
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}

if [ $# -lt 3 ]; then
  sed -n '2,6s/^# \{0,1\}//p' "$0"
  exit 2
fi
unit=$1
count=$2
test_id=$3
seed=${4:-$unit}

shopt -s nullglob
files=()
for file in rtl/"$unit".sv rtl/"$unit"_*.sv; do
  case $file in
    *_pkg.sv) ;;
    *) files+=("$file") ;;
  esac
done
if [ ${#files[@]} -eq 0 ]; then
  echo "draw.sh: no RTL files for $unit" >&2
  exit 1
fi

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed${1:-}" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# the fixed operator list, in the order a line's applicable operators are offered
operators_py=$(
  cat <<'PYTHON'
import re
import sys

SKIP = re.compile(r"^\s*(//|`|input\b|output\b|inout\b|logic\b|wire\b|reg\b|localparam\b|parameter\b|typedef\b|"
                  r"import\b|module\b|endmodule\b|function\b|endfunction\b|package\b|assert\b|cover\b|assume\b|"
                  r"property\b|endproperty\b|for\b|\$|[A-Z][A-Z0-9_]*\s*(=|,|$))")
RESET = re.compile(r"\brst_n\b")
CONDITION = re.compile(r"\bif\s*\(|\bcase\s*\(|\?|==|!=|&&|\|\||!\w|!\(| < | > | >= ")
CONTROL_NAME = re.compile(r"(^|_)(state|valid|en|enable|start|done|busy|ready|req|ack|armed|active|clear|stall|last|"
                          r"first|fire|late|error|err|irq|go|stop|hit|match)(_|$)")
ASSIGNMENT = re.compile(r"^\s*([\w.]+)(\[[^\]]*\])*\s*<=")
CONTINUOUS = re.compile(r"^\s*assign\s+([\w.]+)")
CONSTANT = r"\b\d+'[dh][0-9a-fA-F]+\b|(?<![\w'.])\d+(?![\w'.])"
ENABLE = r"\bif \((\w*_(en|enable|valid)\w*)\)"
SIMPLE = {
    "eq_ne": (r"==", "!="),
    "ne_eq": (r"!=", "=="),
    "lt_le": (r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    "gt_ge": (r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    "ge_gt": (r" >= ", " > "),
    "add_sub": (r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    "sub_add": (r"(?<=[\w)\]]) - (?=[\w(])", " + "),
}
OPERATORS = ["eq_ne", "ne_eq", "lt_le", "le_lt", "gt_ge", "ge_gt", "add_sub", "sub_add", "and_or", "or_and",
             "invert_condition", "constant_plus_one", "stuck_enable"]


def is_control(code):
    """A line of control logic decides something or drives a control-named signal."""
    if CONDITION.search(code) or comparison_le(code) is not None:
        return True
    target = ASSIGNMENT.match(code) or CONTINUOUS.match(code)
    return bool(target and CONTROL_NAME.search(target.group(1).split(".")[-1]))


def comparison_le(code):
    """Start of the first <= that is a comparison, not a nonblocking assignment."""
    skip = ASSIGNMENT.match(code)
    begin = skip.end() if skip else 0
    found = code.find(" <= ", begin)
    return None if found < 0 else found


def condition(code):
    start = code.find("if (")
    if start < 0:
        return None
    start += len("if (")
    depth = 1
    for index in range(start, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return start, index
    return None


def bump(match):
    text = match.group(0)
    if "'" not in text:
        return str(int(text) + 1)
    size, value = text.split("'")
    base = 16 if value[0] in "hH" else 10
    number = int(value[1:], base) + 1
    if number >> int(size):
        number -= 2
    return f"{size}'{value[0]}{format(number, 'x') if base == 16 else number}"


def mutate(code, operator):
    """The mutated code, or None where the operator does not apply."""
    if operator in SIMPLE:
        pattern, replacement = SIMPLE[operator]
        return re.sub(pattern, replacement, code, count=1) if re.search(pattern, code) else None
    if operator == "le_lt":
        at = comparison_le(code)
        return None if at is None else code[:at] + " < " + code[at + 4:]
    if operator == "and_or":
        match = re.search(r" && | & ", code)
        return None if not match else code[:match.start()] + (" || " if "&&" in match.group(0) else " | ") + code[match.end():]
    if operator == "or_and":
        match = re.search(r" \|\| | \| ", code)
        return None if not match else code[:match.start()] + (" && " if "||" in match.group(0) else " & ") + code[match.end():]
    if operator == "invert_condition":
        span = condition(code)
        return None if not span else code[:span[0]] + "!(" + code[span[0]:span[1]] + ")" + code[span[1]:]
    if operator == "constant_plus_one":
        return re.sub(CONSTANT, bump, code, count=1) if re.search(CONSTANT, code) else None
    if operator == "stuck_enable":
        return re.sub(ENABLE, "if (1'b1)", code, count=1) if re.search(ENABLE, code) else None
    raise ValueError(operator)


def rows(table):
    with open(table) as handle:
        return [row.rstrip("\n").split("\t") for row in handle
                if row.strip() and not row.startswith("#") and not row.startswith("id\t")]


def candidates(table, files):
    taken = {(row[1], row[2]) for row in rows(table)}
    for path in files:
        with open(path) as handle:
            for number, line in enumerate(handle.read().split("\n"), 1):
                code = line.split("//", 1)[0]
                if not code.strip() or SKIP.match(code) or RESET.search(code) or "\t" in line:
                    continue
                if (path, str(number)) in taken:
                    continue
                applicable = [name for name in OPERATORS if mutate(code, name) not in (None, code)]
                if applicable:
                    kind = "control" if is_control(code) else "datapath"
                    print(f"{kind}\t{path}\t{number}\t{','.join(applicable)}")


def append(table, test_id, chosen):
    next_id = 1 + max((int(row[0]) for row in rows(table)), default=0)
    with open(chosen) as handle, open(table, "a") as out:
        for entry in handle:
            kind, path, number, operator = entry.rstrip("\n").split("\t")
            with open(path) as source:
                line = source.read().split("\n")[int(number) - 1]
            code, marker, comment = line.partition("//")
            old = line.strip()
            new = (mutate(code, operator) + marker + comment).strip()
            out.write(f"{next_id}\t{path}\t{number}\t{kind}\t{operator}\t{old}\t{new}\t{test_id}\n")
            print(f"{next_id}\t{path}:{number}\t{kind}\t{operator}")
            next_id += 1


if __name__ == "__main__":
    if sys.argv[1] == "candidates":
        candidates(sys.argv[2], sys.argv[3:])
    else:
        append(sys.argv[2], sys.argv[3], sys.argv[4])
PYTHON
)

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

python3 -c "$operators_py" candidates "$table" "${files[@]}" >"$work/candidates"

# half control, rounded up; a class that runs short is filled from the other
control_count=$(((count + 1) / 2))
grep '^control' "$work/candidates" | shuf --random-source=<(random_source :control) >"$work/control" || true
grep '^datapath' "$work/candidates" | shuf --random-source=<(random_source :datapath) >"$work/datapath" || true
control_lines=$(wc -l <"$work/control")
datapath_lines=$(wc -l <"$work/datapath")
if [ "$control_lines" -lt "$control_count" ]; then
  control_count=$control_lines
elif [ "$datapath_lines" -lt $((count - control_count)) ]; then
  control_count=$((count - datapath_lines))
fi
if [ "$control_count" -ne $(((count + 1) / 2)) ]; then
  echo "draw.sh: $control_count of $count rows are control lines" >&2
fi
{
  head -n "$control_count" "$work/control"
  head -n $((count - control_count)) "$work/datapath"
} >"$work/drawn"

drawn=$(wc -l <"$work/drawn")
if [ "$drawn" -ne "$count" ]; then
  echo "draw.sh: only $drawn of $count lines available in ${files[*]}" >&2
  exit 1
fi

while IFS=$'\t' read -r kind path number applicable; do
  operator=$(tr ',' '\n' <<<"$applicable" | shuf --random-source=<(random_source ":$path:$number") -n 1)
  printf '%s\t%s\t%s\t%s\n' "$kind" "$path" "$number" "$operator"
done <"$work/drawn" >"$work/chosen"

python3 -c "$operators_py" append "$table" "$test_id" "$work/chosen"
