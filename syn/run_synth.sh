#!/usr/bin/env bash
# =============================================================================
# run_synth.sh : ASAP7 synthesis and slow-corner timing
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
top=${1:-mhj_top}
work=${SYN_WORK:-$root/build/syn}
mkdir -p "$work"
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FLOW_HOME does not point at the OpenROAD flow"; exit 1
fi

# Flatten the nested file lists, RTL only. Macros come from Liberty.
expand() {
  while read -r entry path; do
    case "$entry" in
      -f) expand <"$root/$path" ;;
      ""|"#"*) ;;
      *) echo "$root/$entry" ;;
    esac
  done
}
# Every file of the design is read for a unit top too, because units take
# packages and RAM wrappers from other folders. Only the top's tree is elaborated.
files=$(expand <"$root/rtl/mhj.f" | tr '\n' ' ')

# Synthesis. The flow's synth-report step is skipped because its metrics pass
# adds about 20 minutes on the full design.
cd "$work"
export TMPDIR=/tmp
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$top" DESIGN_NICKNAME="$top"
  MHJ_VERILOG_FILES="$files" MHJ_SYN_DIR="$root/syn"
  NUM_CORES="${NUM_CORES:-$(nproc)}")
"${flow[@]}" synth 2>&1 | tee "$work/$top.log" | tail -n 5

# Worst paths at the slow corner
"${flow[@]}" MHJ_REPORT="$work/${top}_timing.rpt" \
  run RUN_SCRIPT="$root/syn/report_timing.tcl" >>"$work/$top.log" 2>&1
grep -E "^(worst slack|tns|violations|instances|macros)" "$work/${top}_timing.rpt" \
  || { echo "timing report missing"; exit 1; }
