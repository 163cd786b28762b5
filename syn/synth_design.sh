#!/usr/bin/env bash
# =============================================================================
# synth_design.sh : large build synthesized a unit a run, timed whole
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
top=${1:-mhj_top}
work=${SYN_WORK:-$root/build/syn}
jobs=${SYN_JOBS:-4}
mkdir -p "$work"
export SYN_WORK=$work NUM_CORES=${NUM_CORES:-2}

# One Yosys run takes hours on the whole design, because ABC maps the kept
# modules one after another and every merge cell separately. Each unit is
# therefore a run of its own, SYN_JOBS at a time, the merge cell is one run for
# all 63, and the top is a run with the units as black boxes.
# Largest first, so that the long runs start early
all_units="mhj_hash_table mhj_merge_tree mhj_col_reader mhj_mem_port mhj_merge_cell
  mhj_partitioner mhj_sched mhj_page_alloc mhj_run_writer mhj_host_if mhj_result_writer
  mhj_rac mhj_key_norm mhj_run_gen mhj_part_reader mhj_result_mux"
# Parameters the top sets besides the build
params() { case $1 in mhj_page_alloc) echo "NEXT_PORTS 2" ;; esac; }
inner() { case $1 in mhj_merge_tree) echo mhj_merge_cell ;; mhj_top) echo "$all_units" | sed 's/mhj_merge_cell//' ;; esac; }
# A module below the top (mhj_merge_tree) is timed whole from its own units
if [ "$top" = mhj_top ]; then units=$all_units; else units=$(inner "$top"); fi
[ -n "$units" ] || { echo "no units known for $top"; exit 1; }
run() {
  MHJ_BLACKBOXES="$(inner "$1" | tr -s ' \n' '  ')" MHJ_TOP_PARAMS="$(params "$1")" SYN_NETLIST_ONLY=1 \
    "$root/syn/run_synth.sh" "$1" >"$work/$1.out" 2>&1 \
    && echo "synthesized $1" || { echo "synthesis of $1 failed, see $work/$1.out"; return 1; }
}
export -f run inner params; export root work all_units
start=$(date +%s)
printf '%s\n' $units "$top" | xargs -P "$jobs" -I{} bash -c 'run {}'

# Join the netlists. The black-box instances carry the RTL parameters, which
# the synthesized units no longer have, so the parameter lists are dropped.
results=$work/results/asap7
full=$results/$top/base/1_2_yosys_full.v
for m in $units "$top"; do
  f=$results/$m/base/1_2_yosys.v
  [ -s "$f" ] || { echo "netlist of $m missing"; exit 1; }
  awk '/^ *mhj_[a-z_]+ #\($/ { sub(/ #\($/, ""); name = $0; skip = 1; next }
       skip && /^ *\) / { sub(/^ *\) /, name " "); skip = 0 }
       !skip' "$f"
done >"$full"
echo "Yosys runs took $(( ($(date +%s) - start) / 60 )) minutes"

# Flip-flops of each unit netlist, the merge tree with its merge cells
dffs() { grep -cE '^ *(ASYNC_)?DFF[A-Za-z0-9_]+ ' "$results/$1/base/1_2_yosys.v" || true; }
cell_flops=$(dffs mhj_merge_cell)
echo "flip-flops by unit netlist:"
for m in $units "$top"; do
  [ "$m" = mhj_merge_cell ] && continue
  n=$(dffs "$m")
  if [ "$m" = mhj_merge_tree ]; then
    cells=$(grep -cE '^ *mhj_merge_cell ' "$results/$m/base/1_2_yosys.v" || true)
    [ "$cells" -gt 0 ] || { echo "no merge cell in the merge tree netlist"; exit 1; }
    n=$((n + cells * cell_flops))
  fi
  printf '  %-20s %8d\n' "$m" "$n"
done

# Whole-design timing and counts. A unit synthesized with other parameters
# than the top gives it shows up as a port width mismatch when linking.
# SYN_TIMING_PREFIX runs the timing under another command, such as a lock or
# nice, because the whole design needs about 17 GB.
MHJ_BLACKBOXES="$(inner "$top")" MHJ_NETLIST=1_2_yosys_full.v ${SYN_TIMING_PREFIX:-} \
  "$root/syn/run_synth.sh" "$top"
if grep -q "STA-0200" "$work/$top.log"; then
  echo "a unit netlist's ports differ from the top's, see $work/$top.log"; exit 1
fi
