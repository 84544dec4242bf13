#!/usr/bin/env bash
# usage: dv/mutants/run.sh [ID...]
#   runs every row of dv/mutants/mutants.tsv, or the rows given, each on its own
#   copy of rtl/ in build/mutants/ID/, against the test named in the row
set -euo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
time_limit=${MUTANT_TIME_LIMIT:-1800}
build_failure_exit=3

rows=$(grep -v -e '^#' -e '^id	' "$table" | grep -v '^[[:space:]]*$' || true)
if [ $# -gt 0 ]; then
  rows=$(awk -F '\t' 'NR == FNR { wanted[$1] = 1; next } $1 in wanted' <(printf '%s\n' "$@") <(printf '%s\n' "$rows"))
fi
if [ -z "$rows" ]; then
  echo "run.sh: no rows to run in $table" >&2
  exit 1
fi

# every catching test must pass on the unmutated RTL first
declare -A baseline
for test_id in $(cut -f8 <<<"$rows" | sort -u); do
  mkdir -p build/mutants/baseline
  if ITC_BUILD_ROOT="$root/build/mutants/baseline" PYTHONPATH="$root/dv${PYTHONPATH:+:$PYTHONPATH}" \
    timeout "$time_limit" python3 -m pytest -q -x -p no:cacheprovider "$test_id" \
    >"build/mutants/baseline/$(tr -c '[:alnum:]\n' _ <<<"$test_id").log" 2>&1; then
    baseline[$test_id]=pass
  else
    echo "run.sh: $test_id fails on the unmutated RTL" >&2
    baseline[$test_id]=fail
  fi
done

killed=0
survived=0
invalid=0
while IFS=$'\t' read -r id file line kind operator old new test_id; do
  if [ "${baseline[$test_id]}" != pass ]; then
    echo "$id invalid (its test fails without the mutant)"
    invalid=$((invalid + 1))
    continue
  fi
  work=build/mutants/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"

  # apply the row; a line that is gone or changed makes the row invalid, not a kill
  if ! python3 - "$work/${file}" "$line" "$old" "$new" <<'PYTHON'
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
current = lines[number - 1] if number <= len(lines) else ""
if current.strip() != old:
    sys.exit(f"line {number} of {path} no longer reads: {old}")
indent = current[: len(current) - len(current.lstrip())]
lines[number - 1] = indent + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
PYTHON
  then
    echo "$id invalid (line gone)"
    invalid=$((invalid + 1))
    continue
  fi

  set +e
  ITC_RTL_DIR="$root/$work/rtl" ITC_BUILD_ROOT="$root/$work/build" ITC_BUILD_FAILURE_EXIT=$build_failure_exit \
    PYTHONPATH="$root/dv${PYTHONPATH:+:$PYTHONPATH}" \
    timeout "$time_limit" python3 -m pytest -q -x -p no:cacheprovider "$test_id" >"$work/test.log" 2>&1
  status=$?
  set -e

  case $status in
    0)
      echo "$id survived ($file:$line $operator, $test_id)"
      survived=$((survived + 1))
      ;;
    1)
      if grep -q "itc_tb watchdog fired" "$work/test.log"; then
        echo "$id killed by the cycle watchdog"
      else
        echo "$id killed"
      fi
      killed=$((killed + 1))
      ;;
    "$build_failure_exit")
      echo "$id invalid (does not build)"
      invalid=$((invalid + 1))
      ;;
    124)
      echo "$id not killed (wall-clock limit of $time_limit s)"
      survived=$((survived + 1))
      ;;
    *)
      echo "$id not killed (pytest exit $status, see $work/test.log)"
      survived=$((survived + 1))
      ;;
  esac
done <<<"$rows"

echo "mutants: $killed killed, $survived not killed, $invalid invalid"
[ "$survived" -eq 0 ] && [ "$invalid" -eq 0 ] && [ "$killed" -gt 0 ]
