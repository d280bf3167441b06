#!/usr/bin/env bash
# Run mutants against their tests
#
# Usage: run.sh [--units FILE] [--record] [ID...]
# Each row is applied to its own copy of the tree in build/mutants/<id>/. A mutant is
# killed when its test fails. A build error, a time-out or a line that no longer reads
# as the row says is not a kill. Rows whose status begins "equivalent:" were proved equal to
# the design by prove.sh and are not run. The run fails unless every other row is killed or
# waived.
set -uo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
units_file=""
record=0
ids=()
while [ $# -gt 0 ]; do
  case $1 in
    --units) units_file=$2; shift 2 ;;
    --record) record=1; shift ;;
    *) ids+=("$1"); shift ;;
  esac
done
jobs=${JOBS:-$(nproc)}
export MUTANT_BUILD_TIMEOUT=${MUTANT_BUILD_TIMEOUT:-1800}
export MUTANT_RUN_TIMEOUT=${MUTANT_RUN_TIMEOUT:-300}
# Each copy is removed after its row unless MUTANT_KEEP_COPIES=1, and each log keeps its
# last MUTANT_LOG_BYTES, so that a failing test that prints on every cycle cannot fill
# the disk while the other copies build
export MUTANT_KEEP_COPIES=${MUTANT_KEEP_COPIES:-0}
export MUTANT_LOG_BYTES=${MUTANT_LOG_BYTES:-1000000}

# Build the copies without coverage counters, which only slow them, and keep the harness
# compile to two jobs because several copies build at once
export MUTANT_MAKE_VARS=${MUTANT_MAKE_VARS:-COVERAGE=0 TOP_HARNESS_JOBS=2 MUTANT_COPY=1}
out=$root/build/mutants
mkdir -p "$out"
unset MAKEFLAGS MFLAGS MAKELEVEL

# Every copy compiles through the cache of this tree
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}

# Select rows by id or by unit
select_rows() {
  if [ ${#ids[@]} -gt 0 ]; then
    printf '%s\n' "${ids[@]}" | awk -F'\t' 'NR == FNR { want[$1] = 1; next } $1 in want' - "$table"
  elif [ -n "$units_file" ]; then
    grep -v -e '^#' -e '^[[:space:]]*$' "$units_file" |
      awk -F'\t' 'NR == FNR { want[$1] = 1; next } $1 ~ /^M[0-9]+$/ && $2 in want' - "$table"
  else
    awk -F'\t' '$1 ~ /^M[0-9]+$/' "$table"
  fi
}

# Apply one row to a fresh copy, build, then run its test
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$OUT/$id log=$OUT/$id.log status rc start
  start=$(date +%s)
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$ROOT" --exclude=./build --exclude=./obj_dir --exclude=./.git -cf - . | tar -C "$copy" -xf -
  echo "mutant $id: $file:$line: $new" >"$log"
  (
    cd "$copy" || exit 3
    if ! python3 scripts/mutants/mutate.py apply "$file" "$line" "$old" "$new"; then
      exit 3
    fi
    # shellcheck disable=SC2086
    timeout "$MUTANT_BUILD_TIMEOUT" make --no-print-directory $MUTANT_MAKE_VARS "build-$test" || exit 4
    # shellcheck disable=SC2086
    timeout "$MUTANT_RUN_TIMEOUT" make --no-print-directory $MUTANT_MAKE_VARS "$test"
    rc=$?
    [ $rc -eq 124 ] && exit 5
    [ $rc -ne 0 ] && exit 1
    exit 0
  ) 2>&1 | tail -c "$MUTANT_LOG_BYTES" >>"$log"
  rc=${PIPESTATUS[0]}
  [ "$MUTANT_KEEP_COPIES" = 1 ] || rm -rf "$copy"
  case $rc in
    0) status=survived ;;
    1) status=killed ;;
    3) status=stale ;;
    4) status=build-error ;;
    5) status=timeout ;;
    *) status=error ;;
  esac
  printf '%s\t%s\n' "$id" "$status" >"$OUT/$id.status"
  printf '  %-5s %-32s %-5s %-12s %4ds  %s\n' "$id" "$file" "$line" "$status" \
    $(($(date +%s) - start)) "$test"
}
export -f run_row
export OUT=$out ROOT=$root

# Start the rows of the top-level harness first, because they build and run longest
select_rows | awk -F'\t' '{ print ($7 ~ /^test-top-/ ? 0 : 1) "\t" NR "\t" $0 }' |
  sort -t$'\t' -k1,1n -k2,2n | cut -f3- >"$out/rows.tsv"
awk -F'\t' '$8 ~ /^equivalent:/' "$out/rows.tsv" >"$out/equivalent.tsv"
awk -F'\t' '$8 !~ /^equivalent:/' "$out/rows.tsv" >"$out/selected.tsv"
total=$(wc -l <"$out/selected.tsv")
equivalent=$(wc -l <"$out/equivalent.tsv")
if [ "$equivalent" -gt 0 ]; then
  echo "mutants: $equivalent rows proved equivalent are not run: $(cut -f1 "$out/equivalent.tsv" | xargs)"
fi
echo "mutants: running $total rows, $jobs at a time, logs in build/mutants"
if [ "$total" -eq 0 ]; then
  echo "mutants: no rows selected"
  exit 1
fi
rm -f "$out"/*.status

# Build each test's model once from the unchanged tree, so that the copies find every
# file but the mutated one in the compiler cache. A failure here decides nothing, because
# each row still builds its own copy in full. The harness compile may use every job here,
# since it is the longest and the unit models finish early.
if command -v ccache >/dev/null; then
  builds=$(cut -f7 "$out/selected.tsv" | awk '!seen[$0]++ { printf " build-%s", $0 }')
  echo "mutants: building the unchanged models to fill the compiler cache:$builds"
  start=$(date +%s)
  rm -rf "$out/reference"
  mkdir -p "$out/reference"
  tar -C "$root" --exclude=./build --exclude=./obj_dir --exclude=./.git -cf - . |
    tar -C "$out/reference" -xf -
  # shellcheck disable=SC2086
  if (cd "$out/reference" && timeout "$MUTANT_BUILD_TIMEOUT" make --no-print-directory -j "$jobs" \
      $MUTANT_MAKE_VARS TOP_HARNESS_JOBS="$jobs" $builds) >"$out/reference.log" 2>&1; then
    echo "mutants: built the unchanged models in $(($(date +%s) - start)) s"
  else
    echo "mutants: an unchanged model did not build, see build/mutants/reference.log"
  fi
  [ "$MUTANT_KEEP_COPIES" = 1 ] || rm -rf "$out/reference"
fi

cut -f1,3-7 "$out/selected.tsv" |
  tr '\t\n' '\0\0' |
  xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$@"' _

# Tally, honouring waivers in the status column
killed=0
waived=0
bad=0
while IFS=$'\t' read -r id unit file line old new test status; do
  result=$(cut -f2 "$out/$id.status" 2>/dev/null || echo error)
  if [ "$result" = killed ]; then
    killed=$((killed + 1))
  elif [[ "$status" == waived:* ]]; then
    waived=$((waived + 1))
    echo "  $id: $result, waived (${status#waived: })"
  else
    bad=$((bad + 1))
    echo "  $id: $result, see build/mutants/$id.log"
  fi
done <"$out/selected.tsv"

# Write results back into the table's status column when asked
if [ $record -eq 1 ]; then
  cat "$out"/*.status >"$out/results.tsv"
  awk -F'\t' -v OFS='\t' 'NR == FNR { result[$1] = $2; next }
      ($1 in result) && $8 !~ /^(waived|equivalent):/ { $8 = result[$1] } { print }' \
    "$out/results.tsv" "$table" >"$out/table.tsv"
  cp "$out/table.tsv" "$table"
  echo "mutants: results written to $table"
fi

# Allow at most two waivers in the whole table
waivers=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ && $8 ~ /^waived:/' "$table" | wc -l)
if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waivers rows are waived, at most 2 are allowed"
  bad=$((bad + 1))
fi

echo "mutants: $killed killed, $equivalent equivalent, $waived waived, $bad not killed"
[ $bad -eq 0 ]
