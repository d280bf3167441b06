#!/usr/bin/env bash
# Merge and check the coverage counts of the last test run
#
# Usage: report.sh TEST...
# Environment: COVERAGE_DIR, COVERAGE_DATA, COVERAGE_TARGET (percent), COVERAGE_EXCLUSIONS,
# COVERAGE_TOOL (verilator_coverage).
# The tests are not run again. Every listed test must have passed in the last make test and
# left counts from each of its runs, unless dv/known_failures.txt lists it.
set -uo pipefail

dir=${COVERAGE_DIR:-build/coverage}
data_dir=${COVERAGE_DATA:-$dir/data}
target=${COVERAGE_TARGET:-90}
exclusions=${COVERAGE_EXCLUSIONS:-scripts/coverage/exclusions.txt}
tool=${COVERAGE_TOOL:-verilator_coverage}
log_dir=build/logs
known_file=dv/known_failures.txt
shopt -s nullglob

if [ $# -eq 0 ]; then
  echo "coverage: no tests listed"
  exit 1
fi
if [ ! -d "$data_dir" ]; then
  echo "coverage: no data in $data_dir, so make test has not run"
  exit 1
fi

rm -rf "$dir/merged.dat" "$dir/merged.info" "$dir/annotated" "$dir/report.txt" "$dir/uncovered.txt"

# Check that every test ran and that each of its runs wrote counts
errors=0
known=0
data_files=()
listed=" $* "
echo "coverage: reading the counts of $# tests in $data_dir"
for name in "$@"; do
  status=$(cat "$log_dir/$name.status" 2>/dev/null || echo "not run")
  reason=""
  if [ -f "$known_file" ]; then
    reason=$(awk -v t="$name" '$1 == t { $1 = ""; sub(/^ +/, ""); print; exit }' "$known_file")
  fi
  written=()
  empty=0
  for file in "$data_dir/$name".*.dat; do
    if [ -s "$file" ]; then
      written+=("$file")
    else
      empty=$((empty + 1))
    fi
  done

  if [ "$status" = passed ]; then
    if [ ${#written[@]} -eq 0 ]; then
      errors=$((errors + 1))
      echo "  $name: passed but wrote no coverage data, so its testbench is not instrumented"
    elif [ $empty -ne 0 ]; then
      errors=$((errors + 1))
      echo "  $name: passed but $empty of its runs started and wrote no counts"
    fi
  elif [ "$status" = "not run" ]; then
    errors=$((errors + 1))
    echo "  $name: did not run in the last make test"
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    echo "  $name: known failure ($status), ${#written[@]} runs counted: $reason"
  else
    errors=$((errors + 1))
    echo "  $name: $status, see $log_dir/$name.log"
  fi
  data_files+=("${written[@]}")
done

# Name counts left by tests that are not listed, which are not merged
for file in "$data_dir"/*.dat; do
  base=$(basename "$file")
  name=${base%.*.dat}
  if [[ $listed != *" $name "* ]]; then
    echo "  warning: $base is from a test that coverage does not count"
  fi
done

echo "coverage: ${#data_files[@]} data files, $known known failures, $errors errors"
if [ ${#data_files[@]} -eq 0 ]; then
  echo "coverage: FAILED, no data to merge"
  exit 1
fi

# Merge and annotate
echo "coverage: merging into $dir/merged.dat"
if ! "$tool" --write "$dir/merged.dat" "${data_files[@]}" >"$dir/merge.log" 2>&1 ||
  ! "$tool" --write-info "$dir/merged.info" "$dir/merged.dat" >>"$dir/merge.log" 2>&1 ||
  ! "$tool" --annotate "$dir/annotated" --annotate-min 1 "$dir/merged.dat" >>"$dir/merge.log" 2>&1; then
  echo "coverage: FAILED, verilator_coverage stopped, see $dir/merge.log"
  tail -n 5 "$dir/merge.log" | sed 's/^/    | /'
  exit 1
fi
echo "coverage: annotated sources in $dir/annotated"

# Report lines, branches and cover points against the target
checkers=(rtl/checkers/*.sv rtl/*/checkers/*.sv)
python3 scripts/coverage/report.py --data "$dir/merged.dat" --info "$dir/merged.info" \
  --exclusions "$exclusions" --target "$target" --output "$dir/report.txt" \
  --checkers "${checkers[@]}"
report_rc=$?

if [ $errors -ne 0 ]; then
  echo "coverage: FAILED, $errors tests left no complete counts, so the figures are incomplete"
  exit 1
fi
if [ $report_rc -ne 0 ]; then
  echo "coverage: FAILED"
  exit 1
fi
echo "coverage: passed"
