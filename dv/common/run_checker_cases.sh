#!/usr/bin/env bash
# Run the checker scenarios: legal traffic must pass, each broken rule must be caught
#
# Usage: run_checker_cases.sh two-state|four-state COMMAND...
# The command runs the testbench and gets +scenario=NAME appended. Unknown values exist
# only in four-state simulation, so their scenarios run only there.
set -uo pipefail

states=$1
shift
command=("$@")
passed=0
failed=0

# Scenario and the message its checker must print
cases=(
  "axis-valid-dropped|tvalid dropped before tready"
  "axis-data-changed|tdata or tlast changed while stalled"
  "axil-aw-dropped|awvalid dropped before awready"
  "axil-w-changed|write data changed while stalled"
  "axil-b-unrequested|write response without address and data"
  "axil-r-unrequested|read data without a read address"
  "axil-r-dropped|rvalid dropped before rready"
  "fifo-pop-empty|pop while empty"
  "fifo-push-full|push while full without pop"
)
if [ "$states" = four-state ]; then
  cases+=("axis-valid-unknown|tvalid unknown")
fi

echo "pl_checkers: $states, $((${#cases[@]} + 1)) scenarios"
if "${command[@]}" +scenario=legal >/dev/null 2>&1; then
  passed=$((passed + 1))
  echo "pl_checkers legal: passed"
else
  failed=$((failed + 1))
  echo "pl_checkers legal: FAILED, a checker fired on legal traffic"
  "${command[@]}" +scenario=legal 2>&1 | tail -n 5
fi

# Count no coverage of broken rules, because a run stopped by its assertion writes no counts
for entry in "${cases[@]}"; do
  scenario=${entry%%|*}
  message=${entry#*|}
  output=$(env -u PL_COVERAGE_DIR "${command[@]}" +scenario="$scenario" 2>&1)
  rc=$?
  if [ $rc -ne 0 ] && grep -qF "$message" <<<"$output"; then
    passed=$((passed + 1))
    echo "pl_checkers $scenario: passed (caught)"
  else
    failed=$((failed + 1))
    echo "pl_checkers $scenario: FAILED, exit $rc without '$message'"
  fi
done

echo "pl_checkers: $passed passed, $failed failed"
[ $failed -eq 0 ]
