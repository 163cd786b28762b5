#!/usr/bin/env bash
# =============================================================================
# run_gate_top.sh : small-build top-level test with unit netlists
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
[ -n "${FLOW_HOME:-}" ] || { echo "FLOW_HOME is not set"; exit 1; }
work=$(mkdir -p "${GATE_WORK:-build/gate/top}" && cd "${GATE_WORK:-build/gate/top}" && pwd)
pnr=${PNR_WORK:-$root/build/pnr}
test=${GATE_TEST:-smoke}
# Units that the testbench or the engine's assertions reach into by
# hierarchical name stay RTL
units=${GATE_UNITS:-"mhj_run_gen mhj_page_alloc mhj_rac mhj_ht_beat_arb mhj_result_mux"}
build=mhj_pkg::BUILD_SMALL
export TMPDIR=/tmp

# ----------------------------------------------------------------------------
# Cell models from the Liberty functions, tap, fill and decap cells empty
# ----------------------------------------------------------------------------
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
std_libs=()
for lib in AO_RVT_TT_nldm_211120 OA_RVT_TT_nldm_211120 INVBUF_RVT_TT_nldm_220122 \
           SIMPLE_RVT_TT_nldm_211120; do
  zcat "$libs/asap7sc7p5t_$lib.lib.gz" >"$work/$lib.lib"
  std_libs+=("$work/$lib.lib")
done
std_libs+=("$libs/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib")
macro_libs=$(ls "$libs"/fakeram7_*.lib | tr '\n' ' ')
yosys -q -l "$work/cells.log" -p "read_liberty -ignore_miss_func ${std_libs[*]}; \
  write_verilog -noattr $work/cells.v"

# ----------------------------------------------------------------------------
# Unit netlists: routed by make pnr where there is one, else synthesized
# ----------------------------------------------------------------------------
: >"$work/netlists.txt"
for unit in $units; do
  netlist=$pnr/$unit/results/asap7/$unit/base/6_final.v
  if [ ! -s "$netlist" ]; then
    netlist=$work/syn/results/asap7/$unit/base/1_2_yosys.v
    if [ ! -s "$netlist" ]; then
      echo "synthesis of $unit"
      SYN_WORK=$work/syn SYN_NETLIST_ONLY=1 MHJ_TOP_PARAMS="BUILD $build" \
        syn/run_synth.sh "$unit" >"$work/syn_$unit.log" 2>&1 \
        || { echo "synthesis of $unit failed, see $work/syn_$unit.log"; exit 1; }
    fi
  fi
  echo "$unit $netlist" | tee -a "$work/netlists.txt"

  # One flat module named <unit>_netlist, cells and macros left as instances
  yosys -q -l "$work/$unit.flat.log" -p "read_liberty -lib ${std_libs[*]} $macro_libs; \
    read_verilog -lib $cells/empty.v; read_verilog $netlist; hierarchy -top $unit; \
    flatten; rename $unit ${unit}_netlist; write_verilog -noattr $work/${unit}_netlist.v"
  rtl=$(grep -l "^module $unit\b" rtl/*/*.sv)
  python3 dv/gate/netlist_wrapper.py "$rtl" "$unit" "$build" >"$work/${unit}_wrapper.sv"
done

# ----------------------------------------------------------------------------
# File list: the small build's, with the units' RTL and the cover points out
# ----------------------------------------------------------------------------
expand() {
  while read -r entry rest; do
    case "$entry" in
      -f) expand <"$rest" ;;
      ""|"#"*) ;;
      *) echo "$entry" ;;
    esac
  done
}
expand <dv/top/files_small.f | while read -r entry; do
  case "$entry" in
    dv/coverage/*) continue ;;
  esac
  for unit in $units; do
    [ "$(basename "$entry")" = "$unit.sv" ] && continue 2
  done
  echo "$entry"
done >"$work/files.f"
{
  echo "$work/cells.v"
  echo "$cells/empty.v"
  for unit in $units; do
    echo "$work/${unit}_netlist.v"
    echo "$work/${unit}_wrapper.sv"
  done
} >>"$work/files.f"

# ----------------------------------------------------------------------------
# Build, under the lock file named by TOP_LOCK if it is set, and run one test
# of the small build's list
# ----------------------------------------------------------------------------
lock=()
[ -n "${TOP_LOCK:-}" ] && lock=(flock "$TOP_LOCK")
echo "build in $work"
"${lock[@]}" verilator --binary --timing --assert -j 4 -O1 --top-module tb_mhj_top \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -f "$work/files.f" -Mdir "$work/obj" -o sim >"$work/build.log" 2>&1 \
  || { tail -n 20 "$work/build.log"; echo "build failed, see $work/build.log"; exit 1; }
args=$(awk -v name="$test" '$1 == name { $1 = ""; print }' dv/top/tests_small.txt | sed 's/ regress$//')
[ -n "$args" ] || { echo "test $test is not in dv/top/tests_small.txt"; exit 1; }
limit=$(sed -n 's/.*+wall_seconds=\([0-9]*\).*/\1/p' <<<"$args")
# shellcheck disable=SC2086
timeout "${limit:-600}" "$work/obj/sim" $args +test="$test" +verilator+rand+reset+2 \
  >"$work/$test.log" 2>&1 || true
last=$(grep -v '^- ' "$work/$test.log" | grep -v '^\s*$' | tail -n 1)
echo "$test: $last"
[ "$last" = "TEST PASSED" ]
