#!/usr/bin/env bash
# Coverage run with its own data file
#
# Usage: measure.sh EXECUTABLE ARG...
# Environment: COVERAGE_DATA (data folder), COVERAGE_TEST (test name).
set -uo pipefail

data=$(mktemp --suffix=.dat "$COVERAGE_DATA/$COVERAGE_TEST.XXXXXX")

# Harnesses with their own main read PL_COVERAGE_FILE, the others the plusarg
PL_COVERAGE_FILE=$data "$@" "+verilator+coverage+file+$data"
rc=$?

# Mark a run killed by a signal, because a wrapping script may report it as a plain failure
if [ $rc -ge 128 ]; then
  echo "coverage: $1 was killed by signal $((rc - 128))" >&2
  echo "$1 signal $((rc - 128))" >>"$COVERAGE_DATA/$COVERAGE_TEST.crashed"
fi

# Check that a passing run wrote its counts
if [ ! -s "$data" ]; then
  rm -f "$data"
  if [ $rc -eq 0 ]; then
    echo "coverage: $1 passed but wrote no coverage data" >&2
    rc=3
  fi
fi
exit $rc
