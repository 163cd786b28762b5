#!/usr/bin/env bash
# =============================================================================
# check_report_cases.sh : timing report checks on hand-written reports
# =============================================================================
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=$(mktemp -d)
failed=0
for report in "$root"/dv/tests/cases/timing_report/*.rpt; do
  name=$(basename "$report" .rpt)
  MHJ_CHECK_REPORT=$report SYN_WORK=$work "$root/syn/run_synth.sh" >"$work/$name.log" 2>&1
  rc=$?
  case $name in
    pass_*) want=0 ;;
    *) want=1 ;;
  esac
  if [ "$rc" = "$want" ]; then
    echo "ok    $name ($(tail -n 1 "$work/$name.log"))"
  else
    echo "wrong $name exit $rc"; failed=1
  fi
done
# The section's Tcl on a small netlist. The longest path between two
# instances runs from u_a through the top's inverter and u_b into u_c.
if [ -n "${FLOW_HOME:-}" ] && command -v openroad >/dev/null; then
  lib=$FLOW_HOME/platforms/asap7
  cat >"$work/crossing.tcl" <<TCL
read_lef $lib/lef/asap7_tech_1x_201209.lef
read_lef $lib/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_liberty $lib/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
read_liberty $lib/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
read_verilog $root/dv/tests/cases/timing_report/crossing.v
link_design top
create_clock -name clk -period 100 [get_ports clk]
set_input_delay 0 -clock clk [get_ports din]
set_output_delay 0 -clock clk [get_ports dout]
set report $work/crossing.rpt
close [open \$report w]
source $root/syn/report_crossing.tcl
TCL
  openroad -no_init -exit "$work/crossing.tcl" >"$work/crossing.log" 2>&1
  if grep -qx "  start    u_a/.*" "$work/crossing.rpt" && grep -qx "  end      u_c/.*" "$work/crossing.rpt" \
    && grep -qx "  through  u_a u_b u_c" "$work/crossing.rpt" \
    && grep -qx "  slack    -\{0,1\}[0-9]*\.[0-9]" "$work/crossing.rpt"; then
    echo "ok    crossing.v ($(grep '^  start' "$work/crossing.rpt" | tr -s ' '))"
  else
    echo "wrong crossing.v"; cat "$work/crossing.rpt" "$work/crossing.log" 2>/dev/null | tail -n 20; failed=1
  fi
else
  echo "wrong crossing.v, no FLOW_HOME or openroad"; failed=1
fi

rm -rf "$work"
exit $failed
