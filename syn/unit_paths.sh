#!/usr/bin/env bash
# =============================================================================
# unit_paths.sh : combinational paths through the units of mhj_top
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=${UNIT_PATHS_WORK:-$root/build/unit_paths}
builds=${*:-BUILD_LARGE BUILD_SMALL}
jobs=${UNIT_PATHS_JOBS:-2}
export TMPDIR=/tmp root work
mkdir -p "$work"
cd "$root"

# Parameters the top sets besides the build
params() { case $1 in mhj_page_alloc) echo "-G DRAW_PORTS=3 -G NEXT_PORTS=2" ;; esac; }
units="mhj_host_if mhj_sched mhj_rac mhj_mem_port mhj_col_reader mhj_key_norm
  mhj_key_norm_queue mhj_hash_table mhj_page_alloc mhj_partitioner mhj_part_reader
  mhj_ht_beat_arb mhj_run_gen mhj_run_writer mhj_merge_tree mhj_result_mux mhj_result_writer"
read_rtl="read_slang -f rtl/mhj.f -f rtl/common/models.f --ignore-assertions"

# One unit, flattened, flip-flops and RAM ports still as cells
unit() {
  local build=$1 name=$2
  yosys -q -l "$work/$build/$name.log" -p "$read_rtl --top $name -G BUILD=mhj_pkg::$build \
    $(params "$name"); hierarchy -check -top $name; proc; flatten; opt_clean; \
    write_json $work/$build/$name.json" >/dev/null \
    || { echo "cannot read $name for $build, see $work/$build/$name.log"; return 1; }
}
export -f unit params; export read_rtl

status=0
for build in $builds; do
  mkdir -p "$work/$build"
  blackboxes=$(printf -- '--blackboxed-module %s ' $units)
  yosys -q -l "$work/$build/mhj_top.log" -p "$read_rtl --top mhj_top -G BUILD=mhj_pkg::$build \
    $blackboxes; hierarchy -check -top mhj_top; proc; opt_clean; write_json $work/$build/mhj_top.json" \
    >/dev/null || { echo "cannot read mhj_top for $build"; exit 1; }

  # Every unit the top instantiates must be in the list
  missing=$(python3 -c "
import json, sys
cells = json.load(open('$work/$build/mhj_top.json'))['modules']['mhj_top']['cells'].values()
print(' '.join(sorted({c['type'] for c in cells if not c['type'].startswith('\$')} - set(sys.argv[1:]))))
" $units)
  [ -z "$missing" ] || { echo "units not analysed: $missing"; exit 1; }

  printf '%s\n' $units | xargs -P "$jobs" -I{} bash -c "unit $build {}" || exit 1
  echo "=== $build"
  python3 "$root/syn/unit_paths.py" "$work/$build/mhj_top.json" \
    $(for u in $units; do echo "$u=$work/$build/$u.json"; done) | tee "$work/$build/paths.txt" \
    || status=1
done
exit $status
