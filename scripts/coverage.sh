#!/usr/bin/env bash
# Coverage of the default build's top-level tests: coverage.sh OUT_DIR JOBS
# Builds one model with line, toggle and user coverage, runs every non-LONG
# default line of the test list on it, merges the data and prints the report.
set -u
out=${1:-build/coverage}
jobs=${2:-2}
export TEST_TIMEOUT=${COVERAGE_TIMEOUT:-2400}
model=$out/model
mkdir -p "$out"
rm -rf "$out/results" "$out/data"
mkdir -p "$out/results" "$out/data"

# Exclusions first, because a moved row would otherwise only show after the whole run
scripts/coverage_exclusions.py dv/coverage/exclusions.tsv || exit 1

# Model
MAKEFLAGS=-j$jobs OPT=${OPT:--O1} scripts/vl_build.sh "$model" --top-module tb_top \
  --coverage-line --coverage-toggle --coverage-user dv/coverage/coverage.vlt \
  -f rtl/bsq_default.f -f dv/tb/tb.f -f dv/coverage/coverage.f
if [ "$(cat "$model/build.status")" != 0 ]; then
  echo "FAIL coverage model build (see $model/build.log)"
  exit 1
fi

# Tests, one data file each
awk '{ sub(/#.*/, "") } NF >= 2 && $NF == "default" && !/ \+LONG( |$)/ {
  args = ""; for (i = 2; i < NF; i++) args = args " " $i; print $1 args }' \
  dv/tests/tests.list >"$out/tests.txt"
while read -r name args; do
  echo "scripts/run_test.sh $out/results/top_$name.result $model $args" \
    "+verilator+coverage+file+$out/data/$name.dat"
done <"$out/tests.txt" | xargs -P "$jobs" -I{} bash -c '{}'

# Merge and report
verilator_coverage --write "$out/merged.dat" "$out"/data/*.dat >"$out/merge.log" 2>&1 ||
  { echo "FAIL verilator_coverage merge (see $out/merge.log)"; exit 1; }
scripts/coverage_report.sh "$out" dv/coverage/exclusions.tsv | tee "$out/report.txt"
exit "${PIPESTATUS[0]}"
