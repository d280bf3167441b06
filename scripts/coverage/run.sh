#!/usr/bin/env bash
# Coverage runs, merge and report
#
# Usage: run.sh TEST...
# Environment: COVERAGE_DIR (the builds), COVERAGE_MAKE_VARS (the make variables that point
# the test recipes at them), COVERAGE_EXCLUSIONS, JOBS, TEST_TIMEOUT.
set -uo pipefail

dir=${COVERAGE_DIR:?COVERAGE_DIR is not set}
jobs=${JOBS:-$(nproc)}
timeout_s=${TEST_TIMEOUT:-900}
exclusions=${COVERAGE_EXCLUSIONS:-scripts/coverage/exclusions.txt}
known_file=dv/known_failures.txt
data_dir=$dir/data
log_dir=$dir/logs

# Sub-makes start clean rather than joining the caller's job server
unset MAKEFLAGS MFLAGS MAKELEVEL

if [ $# -eq 0 ]; then
  echo "coverage: no tests listed"
  exit 1
fi

rm -rf "$data_dir" "$log_dir" "$dir/merged.dat" "$dir/merged.info" "$dir/annotated"
mkdir -p "$data_dir" "$log_dir"

# Mark the coverage builds as current, so that listing a recipe never rebuilds
old_files=$(find "$dir" -type f \( -name Vtb -o -name Vpl_top_tb -o -name files.f \) -printf ' -o %p')

run_one() {
  local name=$1
  local log=$LOG_DIR/$name.log
  local recipe=$LOG_DIR/$name.recipe
  local start rc=0 measured=0 rebuild=0 line current="" wrapped status
  local -a commands=()
  start=$(date +%s)

  # List the recipe of the test target
  # shellcheck disable=SC2086
  if ! make -s -n --no-print-directory $COVERAGE_MAKE_VARS $OLD_FILES "$name" >"$recipe" 2>"$log"; then
    echo "coverage: cannot list the recipe of $name" >>"$log"
    echo error >"$LOG_DIR/$name.status"
    printf '  %-32s %-8s\n' "$name" error
    return
  fi

  # Join continued lines, as the shell would
  while IFS= read -r line || [ -n "$line" ]; do
    if [[ $line == *\\ ]]; then
      current+="${line%\\} "
      continue
    fi
    commands+=("$current$line")
    current=""
  done <"$recipe"

  for line in "${commands[@]}"; do
    [ -n "${line// /}" ] || continue

    # Refuse a recipe that would build, because the builds are made before the runs
    if [[ $line =~ (^|[[:space:]\;\&\|\(])verilator[[:space:]] || $line =~ (obj_dir|-Mdir) ]]; then
      echo "coverage: $name would rebuild: $line" >>"$log"
      rebuild=1
      break
    fi

    # Wrap every coverage executable
    wrapped=$(sed -E "s#(^|[[:space:]])($COVERAGE_DIR/[^[:space:]]*/V[A-Za-z0-9_]+)([[:space:]]|\$)#\\1scripts/coverage/measure.sh \\2\\3#g" <<<"$line")
    [ "$wrapped" = "$line" ] || measured=1

    echo "+ $wrapped" >>"$log"
    COVERAGE_TEST=$name COVERAGE_DATA=$DATA_DIR timeout "$TEST_TIMEOUT_S" bash -c "$wrapped" >>"$log" 2>&1
    rc=$?
    [ $rc -eq 0 ] || break
  done

  if [ $rebuild -eq 1 ]; then
    status=error
  elif [ $rc -eq 124 ]; then
    status=timeout
  elif [ -f "$DATA_DIR/$name.crashed" ]; then
    status=crashed
  elif [ $measured -eq 0 ] && [ $rc -eq 0 ]; then
    echo "coverage: $name runs no coverage build" >>"$log"
    status=unmeasured
  elif [ $rc -eq 0 ]; then
    status=passed
  else
    status=failed
  fi
  echo "$status" >"$LOG_DIR/$name.status"
  printf '  %-32s %-10s %4ds\n' "$name" "$status" $(($(date +%s) - start))
}
export -f run_one
export COVERAGE_MAKE_VARS OLD_FILES=$old_files LOG_DIR=$log_dir DATA_DIR=$data_dir
export TEST_TIMEOUT_S=$timeout_s COVERAGE_DIR=$dir

# Run the tests
echo "coverage: running $# tests, $jobs at a time, logs in $log_dir"
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

# Summarize against the known failures. A known failure may fail, but not crash or time out.
errors=0
known=0
echo "coverage: test summary"
for name in "$@"; do
  status=$(cat "$log_dir/$name.status" 2>/dev/null || echo missing)
  reason=""
  if [ -f "$known_file" ]; then
    reason=$(awk -v t="$name" '$1 == t { $1 = ""; sub(/^ +/, ""); print; exit }' "$known_file")
  fi
  case $status in
    passed) ;;
    failed)
      if [ -n "$reason" ]; then
        known=$((known + 1))
        echo "  $name: known failure: $reason"
      else
        errors=$((errors + 1))
        echo "  $name: failed, see $log_dir/$name.log"
      fi
      ;;
    *)
      errors=$((errors + 1))
      echo "  $name: $status, see $log_dir/$name.log"
      tail -n 5 "$log_dir/$name.log" 2>/dev/null | sed 's/^/    | /'
      ;;
  esac
done
echo "coverage: $(ls "$data_dir" | grep -c '\.dat$') data files, $known known failures, $errors errors"

# Merge and annotate
shopt -s nullglob
data_files=("$data_dir"/*.dat)
if [ ${#data_files[@]} -eq 0 ]; then
  echo "coverage: no data to merge"
  exit 1
fi
echo "coverage: merging into $dir/merged.dat"
if ! verilator_coverage --write "$dir/merged.dat" "${data_files[@]}" >"$log_dir/merge.log" 2>&1 ||
  ! verilator_coverage --write-info "$dir/merged.info" "$dir/merged.dat" >>"$log_dir/merge.log" 2>&1 ||
  ! verilator_coverage --annotate "$dir/annotated" --annotate-min 1 "$dir/merged.dat" >>"$log_dir/merge.log" 2>&1; then
  echo "coverage: verilator_coverage failed, see $log_dir/merge.log"
  tail -n 5 "$log_dir/merge.log" | sed 's/^/    | /'
  exit 1
fi
echo "coverage: annotated sources in $dir/annotated"

# Report per file, per area and in total
python3 scripts/coverage/report.py --data "$dir/merged.dat" --info "$dir/merged.info" \
  --exclusions "$exclusions" --output "$dir/report.txt"
report_rc=$?
if [ $report_rc -ne 0 ]; then
  echo "coverage: the report failed"
  exit 1
fi

if [ $errors -ne 0 ]; then
  echo "coverage: FAILED, $errors tests did not run cleanly, so the figures are incomplete"
  exit 1
fi
