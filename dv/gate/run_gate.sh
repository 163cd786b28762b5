#!/usr/bin/env bash
# =============================================================================
# run_gate.sh : routed unit netlist in Icarus with ASAP7 cell models
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
unit=${1:-mhj_result_mux}
netlist=${PNR_WORK:-$root/build/pnr}/$unit/results/asap7/$unit/base/6_final.v
bench=$root/dv/gate/${unit}_gate_tb.sv
work=${GATE_WORK:-$root/build/gate}
[ -n "${FLOW_HOME:-}" ] || { echo "FLOW_HOME is not set"; exit 1; }
[ -s "$netlist" ] || { echo "no routed netlist of $unit, run make pnr UNIT=$unit first"; exit 1; }
mkdir -p "$work"

# A unit without a testbench of its own gets the reset bench, which checks
# the outputs listed in control_outputs.txt
if [ ! -f "$bench" ]; then
  python3 "$root/dv/gate/gate_bench.py" "$netlist" "$root/dv/gate/control_outputs.txt" "$unit" \
    >"$work/${unit}_gate_tb.sv" || { echo "no gate-level testbench for $unit"; exit 1; }
  bench=$work/${unit}_gate_tb.sv
fi

# Cell models, with empty modules for tap and fill cells. Icarus reports every
# specify path with ifnone in the flop models as unsupported, which only drops
# that path's delay, so the log is shown on failure alone. A port width that
# differs from the testbench's fails the run.
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
iverilog -g2012 -o "$work/$unit.vvp" -s "${unit}_gate_tb" "$bench" "$netlist" \
  "$cells"/*RVT*.v "$cells/empty.v" "$root"/rtl/common/models/fakeram7_*.sv \
  >"$work/$unit.compile.log" 2>&1 \
  || { grep -v "sorry: ifnone" "$work/$unit.compile.log"; echo "compile failed"; exit 1; }
if grep -qi "port.*expects\|padding\|truncat" "$work/$unit.compile.log"; then
  echo "port widths differ between testbench and netlist"; exit 1
fi

vvp -n "$work/$unit.vvp" | tee "$work/$unit.log"
grep -q '^PASS$' "$work/$unit.log"
