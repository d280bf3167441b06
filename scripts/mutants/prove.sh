#!/usr/bin/env bash
# Prove a mutant equivalent to the design
#
# Usage: prove.sh ID [TOP]
# Applies row ID of the table to a copy of rtl/ and checks the copy against the design with
# eqy, at the module of the mutated file unless TOP is given. Exits 0 only when every
# partition is proved equivalent.
set -euo pipefail

id=$1
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
IFS=$'\t' read -r _ unit file line old new _ _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
top=${2:-$(basename "$file" .sv)}
work=$root/build/mutants/$id-eqy
jobs=${JOBS:-$(nproc)}

# Copy the sources and apply the fault
echo "prove: $id, $file:$line at $top"
rm -rf "$work"
mkdir -p "$work/gate"
cp -r rtl "$work/gate/"
python3 scripts/mutants/mutate.py apply "$work/gate/$file" "$line" "$old" "$new"

# Read the package, the common blocks and the unit on both sides
mapfile -t sources < <(echo rtl/pl_pkg.sv
  grep -v -e '^#' -e '^[[:space:]]*$' rtl/common/files.f "rtl/$unit/files.f" | sed 's/^[^:]*://')
gold=$(printf "$root/%s " "${sources[@]}")
gate=$(printf "$work/gate/%s " "${sources[@]}")
for side in gold gate; do
  list=$gold
  [ $side = gate ] && list=$gate
  printf '[%s]\nread_slang --top %s %s\nprep -top %s\nmemory_map\nopt_clean\n\n' \
    "$side" "$top" "$list" "$top"
done >"$work/$id.eqy"
printf '[strategy sat]\nuse sat\ndepth 5\n' >>"$work/$id.eqy"

# Run the proof and report the partitions that fail
if eqy -f -j "$jobs" -d "$work/eqy" "$work/$id.eqy" >"$work/eqy.log" 2>&1; then
  echo "prove: $id equivalent, $(grep -c 'Proved equivalence' "$work/eqy.log") partitions proved"
else
  grep -i -e 'failed' -e 'error' "$work/eqy.log" | head -n 5
  echo "prove: $id not proved, see build/mutants/$id-eqy/eqy.log"
  exit 1
fi
