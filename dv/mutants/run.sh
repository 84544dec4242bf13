#!/usr/bin/env bash
# usage: dv/mutants/run.sh [ID...]
#   runs every row of dv/mutants/mutants.tsv, or the rows given, each on its own
#   copy of rtl/ in MUTANT_DIR/ID/ (default build/mutants), against the test named in the row.
#   The junit results of the last make test in MUTANT_BASELINE (default build/test)
#   must show that test passing on the unmutated RTL. MUTANT_JOBS rows run at once
#   (default: every core).
set -euo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
junit=${MUTANT_BASELINE:-build/test}
time_limit=${MUTANT_TIME_LIMIT:-1800}
cores=$(nproc)
jobs=${MUTANT_JOBS:-$cores}
build_failure_exit=3
mkdir -p "${MUTANT_DIR:-build/mutants}"
out=$(cd "${MUTANT_DIR:-build/mutants}" && pwd)

rows=$(grep -v -e '^#' -e '^id	' "$table" | grep -v '^[[:space:]]*$' || true)
if [ -z "$rows" ]; then
  echo "run.sh: $table has no rows" >&2
  exit 1
fi
if [ $# -gt 0 ]; then
  rows=$(awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")' <<<"$rows")
fi
if ! compgen -G "$junit/*.xml" >/dev/null; then
  echo "run.sh: no junit results in $junit, run make test first" >&2
  exit 1
fi

run_test() {
  # run_test RTL_DIR BUILD_DIR TEST LOG
  ITC_RTL_DIR="$1" ITC_BUILD_ROOT="$2" ITC_BUILD_FAILURE_EXIT=$build_failure_exit \
    PYTHONPATH="$root/dv${PYTHONPATH:+:$PYTHONPATH}" \
    timeout "$time_limit" python3 -m pytest -q -x -p no:cacheprovider "$3" >"$4" 2>&1
}

warm() {
  # build the unmutated models once at the depth of a row's copy, so the rows compile only what they change
  local base=$out/base
  rm -rf "$base"
  mkdir -p "$base"
  cp -r rtl "$base/rtl"
  ITC_RTL_DIR="$base/rtl" ITC_BUILD_ROOT="$base/build" PYTHONPATH="$root/dv${PYTHONPATH:+:$PYTHONPATH}" \
    python3 - "$@" <<'EOF'
import importlib.util
import sys

from itc_env import build

for index, path in enumerate(sorted({test.split("::")[0] for test in sys.argv[1:]})):
    if not path.endswith(".py"):
        continue
    if path.startswith("dv/tests/"):
        build()
        continue
    spec = importlib.util.spec_from_file_location(f"bench_{index}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    module.BENCH.simulator()
EOF
}

mutant() {
  local id=$1 file=$2 line=$3 operator=$5 old=$6 new=$7 test_id=$8 work baseline status
  work=$out/$id
  baseline=$(python3 dv/mutants/baseline.py "$junit" "$test_id")
  if [ "$baseline" != pass ]; then
    echo "$id invalid (its test did not pass in make test: $baseline)" >"$out/$id.result"
    return
  fi
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl "$work/rtl"

  # apply the row; a line that is gone or changed makes the row invalid, not a kill
  if ! python3 dv/mutants/apply.py "$work/${file}" "$line" "$old" "$new"; then
    echo "$id invalid (line gone)" >"$out/$id.result"
    return
  fi

  set +e
  run_test "$work/rtl" "$work/build" "$test_id" "$work/test.log"
  status=$?
  set -e
  case $status in
    0) echo "$id survived ($file:$line $operator, $test_id)" ;;
    1)
      if grep -q "itc_tb watchdog fired" "$work/test.log"; then
        echo "$id killed by the cycle watchdog"
      else
        echo "$id killed"
      fi
      ;;
    "$build_failure_exit") echo "$id invalid (does not build)" ;;
    124) echo "$id survived (wall-clock limit of $time_limit s, no kill)" ;;
    *) echo "$id survived (pytest exit $status, see $work/test.log)" ;;
  esac >"$out/$id.result"
}

export -f run_test mutant
export root out junit time_limit build_failure_exit

# the warm build has the machine to itself, and the rows share its cores
mapfile -t tests < <(cut -f8 <<<"$rows" | sort -u)
if ! warm "${tests[@]}" >"$out/base.log" 2>&1; then
  echo "run.sh: the unmutated models do not build, see $out/base.log" >&2
  exit 1
fi
export ITC_BUILD_JOBS=$(( (cores + jobs - 1) / jobs ))
while IFS=$'\t' read -r -a row; do
  printf '%s\0' "${row[@]}"
done <<<"$rows" | xargs -0 -n 8 -P "$jobs" bash -c 'mutant "$@"' _

killed=0
survived=0
waived=0
invalid=0
while IFS=$'\t' read -r id _; do
  result=$(cat "$out/$id.result")
  echo "$result"
  case $result in
    "$id killed"*) killed=$((killed + 1)) ;;
    "$id survived"*)
      if [ -f "$waivers" ] && cut -f1 "$waivers" | grep -qx "$id"; then
        echo "$id waived: $(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$waivers")"
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    *) invalid=$((invalid + 1)) ;;
  esac
done <<<"$rows"

echo "mutants: $killed killed, $survived survived, $waived waived, $invalid invalid"
[ "$waived" -le 2 ] && [ "$survived" -eq 0 ] && [ "$invalid" -eq 0 ] && [ "$killed" -gt 0 ]
