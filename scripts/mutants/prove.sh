#!/usr/bin/env bash
# Prove a mutant equivalent to the design
#
# Usage: prove.sh ID [TOP]
# Applies row ID of the table to a copy of rtl/ and checks the copy against the design with
# eqy, at the module of the mutated file unless TOP is given. Exits 0 only when every
# partition is proved equivalent. A partition that times out or stays undecided fails.
# A row whose proof eqy cannot close is proved instead by a SymbiYosys miter with invariants
# (formal/mutants/), and the script reports it as a miter proof.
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
engine=""
timeout=${PROVE_TIMEOUT:-3600}
groups=()
from_reset=0
miter=""
slang_options=""
method=eqy
flatten=0

# Settings of rows whose fault only dies past the module of the mutated file
case $id in
  M009)
    # Only the queue bit of an inserter word differs, and the grant reads a queue bit only
    # for words with the control bit set. The merge and grant words are unmatched, so the
    # three merge registers and the grant fall into one sequential partition, proved from
    # reset by induction deeper than the merge. The request and sort blocks are unchanged
    # and stay black boxes.
    top=${2:-pl_arbiter}
    blackboxes=(pl_fifo pl_arb_cancel_bucket pl_arb_credits pl_arb_tags pl_arb_admission
      pl_arb_request pl_arb_sorter)
    nomatch=('/(u_merger|u_grant)\..*/' merged_words)
    groups=('/^(grant_land|credit_take|bucket_refund)$/')
    engine='smtbmc bitwuzla'
    depth=6
    from_reset=1
    ;;
  M010)
    # The idle word differs only in fields of inactive words, which the grant never reads
    # and which only order inactive words among themselves. eqy cannot state that, and
    # without it induction has to unroll the whole pipeline. This row is therefore proved
    # by a SymbiYosys miter of the request, sort, merge and grant blocks, whose invariants
    # hold active words equal at every stage register.
    top=${2:-pl_arb_path}
    miter=formal/mutants/pl_arb_path_miter.v
    work=$root/build/mutants/$id-miter
    engine='smtbmc bitwuzla'
    depth=2
    ;;
  M027)
    # Every reader of commit_s7_q also needs the stage's valid bit, which resets with it.
    # The commit register and both copies of that valid bit are left unmatched, so the
    # proof runs across reset, at the lane core that holds the commit and exposure
    # stages. The blocks of the core that never see the commit are black boxes.
    top=${2:-pl_lane_core}
    blackboxes=(pl_ram_1r1w pl_ram_1rw pl_fifo pl_skid pl_symbol_table pl_order_table
      pl_order_match pl_static_check pl_lane_walk pl_lane_decision)
    # Names that the flattened exposure and output blocks give to their ports and wide
    # buses are left unmatched too, to cut the number of partitions.
    nomatch=(commit_s7_q valid_q u_exposure.valid_s7_q 'u_exposure.cfg' 'u_exposure.exp_lane_*'
      'u_exposure.lane_exp_*' 'u_commit.u_output.lane_*' 'u_commit.u_output.exp_lane_*'
      u_commit.u_output.msg_s7 u_commit.u_output.command_s7)
    ;;
  M014)
    # eqy cuts the egress block into tens of thousands of partitions
    method=equiv
    ;;
  M048 | M050)
    # The extra pass of the generate loop indexes one past its arrays with a constant,
    # which the front end rejects unless told to read it as the language defines it:
    # the read gives the default value and the write is discarded.
    slang_options="-Wno-index-oob "
    # eqy cuts these blocks into tens of thousands of partitions, which take hours one
    # by one. Yosys' own equivalence passes match the two sides by name and prove them
    # in one run instead, in minutes.
    method=equiv
    ;;
  M080)
    # The same fault as M048 and M050, in the loop that delays the port count's release.
    # The order table is read at a small handle depth, whose RAMs map to registers.
    slang_options="-Wno-index-oob -G HANDLE_DEPTH=64 "
    method=equiv
    ;;
  M056 | M062)
    # Both faults are hidden by the engine around the changed line, so the proof runs at
    # the engine, flattened, at a small size whose RAMs map to registers. M056 reads the
    # head-valid bit at the bucket of the write stage, which in a load's write stage is
    # the walk's bucket after one clock from any state, so temporal induction closes it.
    # M062 gates a report on the removal signal, which a step's write stage raises under
    # the same conditions as the report.
    top=${2:-pl_ack_wheel_engine}
    slang_options="-G TIMER_W=4 -G BUCKET_W=3 -G DUE_W=8 "
    method=equiv
    flatten=1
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

# Prove with a miter of the arbiter word path instead of eqy
if [ -n "$miter" ]; then
  mkdir -p "$work/sby"
  {
    printf '[options]\nmode prove\ndepth %s\ntimeout %s\n\n' "$depth" "$timeout"
    printf '[engines]\n%s\n\n[script]\n' "$engine"
    printf 'read_slang --top pl_arb_path %s%s\n' "$gold" "$root/formal/mutants/pl_arb_path.sv"
    printf 'rename pl_arb_path pl_arb_path_gold\n'
    printf 'read_slang --top pl_arb_path %s%s\n' "$gate" "$root/formal/mutants/pl_arb_path.sv"
    printf 'rename pl_arb_path pl_arb_path_gate\n'
    printf 'read_verilog -formal %s\nprep -top pl_arb_path_miter\n' "$root/$miter"
  } >"$work/$id.sby"
  echo "prove: SymbiYosys miter $miter, $engine, depth $depth"
  if sby -f -d "$work/sby/$id" "$work/$id.sby" >"$work/sby.log" 2>&1; then
    # Refuse a proof in which the fixed port widths of the miter no longer fit the path
    if grep -q 'Resizing cell port' "$work/sby/$id/model/design.log"; then
      echo "prove: $id not proved, the miter ports no longer match pl_arb_path"
      exit 1
    fi
    echo "prove: $id equivalent, $(grep -m 1 'successful proof' "$work/sby.log" | sed 's/.*summary: //')"
    exit 0
  fi
  grep -e 'summary' -e 'ERROR' "$work/sby.log" | head -n 5
  echo "prove: $id not proved, see ${work#"$root"/}/sby.log"
  exit 1
fi

# Prove with Yosys' equivalence passes instead of eqy
if [ "$method" = equiv ]; then
  {
    for side in gold gate; do
      list=$gold
      [ $side = gate ] && list=$gate
      printf 'read_slang %s--top %s %s\nprep -top %s\n' "$slang_options" "$top" "$list" "$top"
      if [ "$flatten" = 1 ]; then
        printf 'flatten\n'
      fi
      printf 'rename %s %s\ndesign -stash %s\n' "$top" "$side" "$side"
    done
    printf 'design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n'
    printf 'memory_map\nopt_clean\nasync2sync\nequiv_make gold gate equiv\nhierarchy -top equiv\n'
    printf 'equiv_simple -seq %s\nequiv_induct -seq %s\nequiv_status -assert\n' "$depth" "$depth"
  } >"$work/$id.ys"
  echo "prove: Yosys equivalence passes, depth $depth"
  if timeout "$timeout" yosys -q -l "$work/equiv.log" "$work/$id.ys" >/dev/null 2>&1; then
    echo "prove: $id equivalent, $(grep 'Of those cells' "$work/equiv.log" | tail -n 1 | sed 's/^ *//')"
    exit 0
  fi
  grep -e 'unproven' -e 'ERROR' "$work/equiv.log" | tail -n 3
  echo "prove: $id not proved, see ${work#"$root"/}/equiv.log"
  exit 1
fi

# Check that a changed package reaches no black box
if grep -q '^package' "$file"; then
  for module in "${blackboxes[@]}"; do
    for side in gold gate; do
      list=$gold
      [ $side = gate ] && list=$gate
      yosys -q -p "read_slang --top $module $list; hierarchy -top $module; proc; opt_clean;
        write_verilog -noattr $work/box-$module-$side.v" >/dev/null
    done
    if ! cmp -s "$work/box-$module-gold.v" "$work/box-$module-gate.v"; then
      echo "prove: $id changes how $module elaborates, so it must not be a black box"
      exit 1
    fi
  done
fi

# Write the eqy configuration
for side in gold gate; do
  list=$gold
  [ $side = gate ] && list=$gate
  printf '[%s]\nread_slang %s--top %s %s%s\nprep -top %s\nmemory_map\nopt_clean\n' \
    "$side" "$slang_options" "$top" "$boxes" "$list" "$top"
  if [ $from_reset -eq 1 ]; then
    # Start every register from its reset value. The simulator refuses black boxes, so
    # they are opened as empty modules while it holds rst_n low, then closed again.
    printf 'select -set boxes =A:blackbox\nsetattr -mod -unset blackbox @boxes\n'
    printf 'sim -clock clk -resetn rst_n -rstlen 4 -n 2 -w\n'
    printf 'setattr -mod -set blackbox 1 @boxes\n'
  fi
  printf '\n'
done >"$work/$id.eqy"
if [ ${#nomatch[@]} -gt 0 ]; then
  printf '[match *]\n' >>"$work/$id.eqy"
  printf 'gold-nomatch %s\n' "${nomatch[@]}" >>"$work/$id.eqy"
  printf '\n' >>"$work/$id.eqy"
fi
if [ ${#groups[@]} -gt 0 ]; then
  printf '[collect *]\n' >>"$work/$id.eqy"
  printf 'group %s\n' "${groups[@]}" >>"$work/$id.eqy"
  printf '\n' >>"$work/$id.eqy"
fi
if [ -n "$engine" ]; then
  printf '[strategy sby]\nuse sby\nengine %s\ndepth %s\ntimeout %s\n' \
    "$engine" "$depth" "$timeout" >>"$work/$id.eqy"
else
  printf '[strategy sat]\nuse sat\ndepth %s\n' "$depth" >>"$work/$id.eqy"
fi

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
