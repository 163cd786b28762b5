#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh : ASAP7 layout of units at reduced sizes
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FLOW_HOME does not point at the OpenROAD flow"; exit 1
fi

# Runs and their parameters
runs="mhj_result_mux mhj_ht_beat_arb mhj_rac mhj_page_alloc mhj_key_norm mhj_part_reader
  mhj_key_norm_queue mhj_host_if mhj_run_writer mhj_result_writer"
params() {
  case $1 in
    mhj_page_alloc) echo "BUILD mhj_pkg::BUILD_SMALL NEXT_PORTS 2" ;;
    *)              echo "BUILD mhj_pkg::BUILD_SMALL" ;;
  esac
}
# Core utilization in percent. A unit with many ports for its logic gets a
# lower figure, because its pins need the longer die edge.
utilization() {
  case $1 in
    mhj_result_mux) echo 15 ;;
    *)              echo 40 ;;
  esac
}

expand() {
  while read -r entry path; do
    case "$entry" in
      -f) expand <"$root/$path" ;;
      ""|"#"*) ;;
      *) echo "$root/$entry" ;;
    esac
  done
}
files=$(expand <"$root/rtl/mhj.f" | tr '\n' ' ')

# One layout, synthesis to final report, then the corner report and its check.
# Hold is repaired to 10 ps, because routing moves the clock tree's wires and
# left a flip-flop to flip-flop path of the page allocator 0.8 ps short at the
# fast corner after a repair to 0 ps.
layout() {
  local unit=$1 work=${PNR_WORK:-$root/build/pnr}/$1
  mkdir -p "$work"
  cd "$work"
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
    DESIGN_NAME="$unit" DESIGN_NICKNAME="$unit"
    MHJ_VERILOG_FILES="$files" MHJ_SYN_DIR="$root/syn"
    VERILOG_TOP_PARAMS="$(params "$unit")" CORE_UTILIZATION="$(utilization "$unit")"
    PRE_CTS_TCL="$root/pnr/cts_repair.tcl" HOLD_SLACK_MARGIN=10 NUM_CORES="${NUM_CORES:-2}")
  echo "layout of $unit in $work"
  "${flow[@]}" >"$work/flow.log" 2>&1 || { echo "flow of $unit failed, see $work/flow.log"; return 1; }
  "${flow[@]}" run RUN_SCRIPT="$root/pnr/report_corners.tcl" RUN_LOG_NAME_STEM=6_corners \
    >>"$work/flow.log" 2>&1 || { echo "corner report of $unit failed, see $work/flow.log"; return 1; }
  # Run time is the sum of the stage times, so a run resumed after a stop
  # counts every stage once.
  "${flow[@]}" elapsed >"$work/elapsed.txt" 2>&1
  local reports logs
  reports=$("${flow[@]}" print-REPORTS_DIR | sed -n "s/^REPORTS_DIR: //p")
  logs=$("${flow[@]}" print-LOG_DIR | sed -n "s/^LOG_DIR: //p")
  "$root/pnr/check_pnr.sh" "$reports" "$logs" "$work/elapsed.txt"
}

# One run at a time, every run attempted
failed=""
for unit in ${PNR_UNIT:-$runs}; do
  (layout "$unit") || failed="$failed $unit"
done
[ -z "$failed" ] || { echo "layout failed:$failed"; exit 1; }
