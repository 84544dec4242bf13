#!/usr/bin/env bash
# usage: run.sh COVERAGE_DIR JUNIT_DIR TEST_FILE...
set -euo pipefail

cd "$(dirname "$0")/../.."
folder=$1
junit=$2
shift 2
data=$folder/data

if ! compgen -G "$data/*.dat" >/dev/null; then
  echo "coverage: no data in $data, run make test COVERAGE=1 with the same BUILD first"
  exit 1
fi

# one file of all runs, top level and unit benches together
verilator_coverage --write "$folder/merged.dat" "$data"/*.dat
rm -rf "$folder/annotated"
verilator_coverage --annotate "$folder/annotated" --annotate-min 1 "$folder/merged.dat" >/dev/null

python3 dv/coverage/report.py --merged "$folder/merged.dat" --data "$data" --junit "$junit" \
  --exclusions dv/coverage/exclusions.tsv --plan doc/test_plan.rst --out "$folder" "$@"
