#!/usr/bin/env bash
# Run the listed test targets and summarize
#
# Usage: run_tests.sh "SHARED_BUILDS" TEST...
# A test passes when its make target exits 0. Tests named in dv/known_failures.txt are
# reported but do not fail the run. TEST_BUILD_FIRST names shared products that build alone
# before the others, and every run of an instrumented testbench writes its coverage counts
# to its own file in COVERAGE_DATA, named after the test.
set -uo pipefail

shared_builds=$1
shift
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-900}
log_dir=build/logs
known_file=dv/known_failures.txt
data_dir=${COVERAGE_DATA:-build/coverage/data}
first_builds=${TEST_BUILD_FIRST:-}

# Sub-makes start clean rather than joining the caller's job server
unset MAKEFLAGS MFLAGS MAKELEVEL

mkdir -p "$log_dir"
rm -f "$log_dir"/*.status

# Start with no counts, so that every data file comes from this run
rm -rf "$data_dir"
mkdir -p "$data_dir"

if [ $# -eq 0 ]; then
  echo "test: no tests listed"
  echo "0 passed, 1 failed"
  exit 1
fi

# Build the largest products alone, because their own compile uses every core
: >"$log_dir/shared-builds.log"
for product in $first_builds; do
  echo "test: building $product"
  start=$(date +%s)
  if make --no-print-directory "$product" >>"$log_dir/shared-builds.log" 2>&1; then
    echo "test: built $product in $(($(date +%s) - start)) s"
  else
    echo "test: the build of $product failed, see $log_dir/shared-builds.log"
  fi
done

# Build the other shared products once so parallel tests do not race on them
rest=""
for product in $shared_builds; do
  [[ " $first_builds " == *" $product "* ]] || rest+=" $product"
done
if [ -n "${rest// /}" ]; then
  echo "test: building shared products:$rest"
  start=$(date +%s)
  # shellcheck disable=SC2086
  if make --no-print-directory -j "$jobs" $rest >>"$log_dir/shared-builds.log" 2>&1; then
    echo "test: built the shared products in $(($(date +%s) - start)) s"
  else
    echo "test: a shared build failed, see $log_dir/shared-builds.log"
  fi
fi

run_one() {
  local name=$1
  local start status rc summary
  start=$(date +%s)
  # shellcheck disable=SC2086
  PL_COVERAGE_DIR=$DATA_DIR PL_COVERAGE_TEST=$name \
    timeout "$TEST_TIMEOUT_S" make --no-print-directory $SHARED_OLD "$name" >"$LOG_DIR/$name.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ]; then
    status=passed
  elif [ $rc -eq 124 ]; then
    status=timeout
  else
    status=failed
  fi
  echo "$status" >"$LOG_DIR/$name.status"
  summary=$(grep -E '[0-9]+ passed, [0-9]+ failed' "$LOG_DIR/$name.log" | tail -n 1)
  printf '  %-32s %-8s %4ds  %s\n' "$name" "$status" $(($(date +%s) - start)) "$summary"
}
export -f run_one
# Tests never remake a shared product, so a failed shared build is not retried in parallel
shared_old=""
for product in $shared_builds; do
  shared_old+=" -o $product"
done
data_path=$data_dir
[[ $data_path == /* ]] || data_path=$PWD/$data_path
export TEST_TIMEOUT_S=$timeout_s LOG_DIR=$log_dir SHARED_OLD=$shared_old DATA_DIR=$data_path

echo "test: running $# tests, $jobs at a time, logs in $log_dir"
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

# Summarize against the known failures
passed=0
failed=0
known=0
unexpected_pass=0
echo "test: summary"
for name in "$@"; do
  status=$(cat "$log_dir/$name.status" 2>/dev/null || echo missing)
  reason=""
  if [ -f "$known_file" ]; then
    reason=$(awk -v t="$name" '$1 == t { $1 = ""; sub(/^ +/, ""); print; exit }' "$known_file")
  fi
  if [ "$status" = passed ]; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      unexpected_pass=$((unexpected_pass + 1))
      echo "  $name: passed, but is listed as a known failure ($reason)"
    fi
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    echo "  $name: known failure ($status): $reason"
  else
    failed=$((failed + 1))
    echo "  $name: $status, see $log_dir/$name.log"
    tail -n 5 "$log_dir/$name.log" 2>/dev/null | sed 's/^/    | /'
  fi
done

echo "$passed passed, $failed failed, $known known failures"
[ $failed -eq 0 ]
