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
blackboxes=()
nomatch=()
depth=5
split=0

# Settings of rows whose fault only dies past the module of the mutated file
case $id in
  M009)
    # Only the queue bit, the lowest of each word, differs, and only in words that carry
    # an inserter. Those bits are left unmatched from the merge stages to the grant's
    # queue head lookup, which ignores them for inserters. The merge is three registers
    # deep.
    top=${2:-pl_arbiter}
    blackboxes=(pl_fifo pl_arb_cancel_bucket pl_arb_credits pl_arb_tags pl_arb_admission
      pl_arb_request pl_arb_sorter)
    queue_bits=$(seq -s '|' 0 33 $((33 * 4 * 20)))
    nomatch=("/(u_merger\\..*|merged_words|u_grant\\.merge_grant_words|u_grant\\.g_word\\[[0-9]+\\]\\.word)\\[($queue_bits)\\]/"
      'u_grant.g_word*head*')
    split=1
    ;;
  M027)
    # Every reader of commit_s7_q also needs the stage's valid bit, which resets with it.
    # The commit register and both copies of that valid bit are left unmatched, so the
    # proof runs across reset. The lane blocks that never see the commit are black boxes.
    blackboxes=(pl_ram_1r1w pl_ram_1rw pl_fifo pl_skid pl_symbol_table pl_order_table
      pl_order_match pl_static_check pl_lane_sequencer pl_dropcopy_ingest pl_lane_decision
      pl_rate_limiter)
    # Names that the flattened exposure and output blocks give to their ports and wide
    # buses are left unmatched too, to cut the number of partitions.
    nomatch=(commit_s7_q valid_q u_exposure.valid_s7_q 'u_exposure.cfg' 'u_exposure.exp_lane_*'
      'u_exposure.lane_exp_*' 'u_output.lane_*' 'u_output.exp_lane_*' u_output.msg_s7
      u_output.command_s7)
    ;;
esac

# A black box must not hide the fault
for module in "${blackboxes[@]}"; do
  if [ "$(basename "$file" .sv)" = "$module" ]; then
    echo "prove: $id changes $module, which must not be a black box"
    exit 1
  fi
done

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
boxes=""
for module in "${blackboxes[@]}"; do
  boxes+="--blackboxed-module $module "
done
for side in gold gate; do
  list=$gold
  [ $side = gate ] && list=$gate
  printf '[%s]\nread_slang --top %s %s%s\nprep -top %s\nmemory_map\nopt_clean\n\n' \
    "$side" "$top" "$boxes" "$list" "$top"
done >"$work/$id.eqy"
if [ ${#nomatch[@]} -gt 0 ]; then
  printf '[match *]\n' >>"$work/$id.eqy"
  printf 'gold-nomatch %s\n' "${nomatch[@]}" >>"$work/$id.eqy"
  printf '\n' >>"$work/$id.eqy"
fi
if [ $split -eq 1 ]; then
  printf '[options]\nsplitnets on\n\n' >>"$work/$id.eqy"
fi
printf '[strategy sat]\nuse sat\ndepth %s\n' "$depth" >>"$work/$id.eqy"

# Run the proof and report the partitions that fail
if [ ${#blackboxes[@]} -gt 0 ]; then
  echo "prove: unchanged modules kept as black boxes: ${blackboxes[*]}"
fi
if eqy -f -j "$jobs" -d "$work/eqy" "$work/$id.eqy" >"$work/eqy.log" 2>&1; then
  echo "prove: $id equivalent, $(grep -c 'Proved equivalence' "$work/eqy.log") partitions proved"
else
  grep -i -e 'failed' -e 'error' "$work/eqy.log" | head -n 5
  echo "prove: $id not proved, see build/mutants/$id-eqy/eqy.log"
  exit 1
fi
