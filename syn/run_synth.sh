#!/usr/bin/env bash
# =============================================================================
# run_synth.sh : ASAP7 synthesis of one module and its slow-corner timing
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
# MHJ_BLACKBOXES names modules synthesized in other runs, MHJ_TOP_PARAMS the
# module's parameters as the top sets them, and SYN_NETLIST_ONLY=1 stops at the
# netlist. MHJ_CHECK_REPORT=<report> only checks a timing report already written.
top=${1:-mhj_top}
work=${SYN_WORK:-$root/build/syn}
mkdir -p "$work"
report=${MHJ_CHECK_REPORT:-$work/${top}_timing.rpt}
[ -n "${MHJ_CHECK_REPORT:-}" ] && check_only=1 || check_only=0
if [ "$check_only" = 0 ] && { [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; }; then
  echo "FLOW_HOME does not point at the OpenROAD flow"; exit 1
fi

# Timing report checks
check_report() {
  grep -E "^(worst slack|tns|violations|instances|flip-flops|macros|area)" "$report" \
    || { echo "timing report missing"; exit 1; }

  # A report section runs from its title to "end of <title>". Every line of it
  # must match the pattern, and field N of the lines is summed into $sum (none
  # for 0).
  section_sum() {
    local title=$1 pattern=$2 field=$3 line section
    section=$(sed -n "/^$title/,/^end of $title\$/p" "$report")
    grep -q "^end of $title\$" <<<"$section" || { echo "$title missing"; return 1; }
    sum=0
    while IFS= read -r line; do
      case "$line" in "$title"* | "end of $title") continue ;; esac
      [[ $line =~ $pattern ]] || { echo "$title, unparsed line: $line"; return 1; }
      [ "$field" = 0 ] || sum=$((sum + BASH_REMATCH[field]))
    done <<<"$section"
    echo "$section"
  }

  # Flip-flops by instance add up to the report's flip-flop total
  section_sum "flip-flops by instance" '^  (.*[^ ]) +([0-9]+)$' 2 || exit 1
  flops=$(sed -n 's/^flip-flops *\([0-9]*\)$/\1/p' "$report")
  [ -n "$flops" ] && [ "$flops" -gt 0 ] && [ "$sum" = "$flops" ] \
    || { echo "flip-flops by instance count $sum, the report ${flops:-none}"; exit 1; }

  # Failing endpoints by instance add up to the violation count
  section_sum "setup by instance" '^  (.*[^ ]) +(-?[0-9]+\.[0-9]|none) +([0-9]+) +([0-9]+)$' 3 || exit 1
  violations=$(sed -n 's/^violations *//p' "$report")
  [ "$sum" = "$violations" ] \
    || { echo "setup by instance counts $sum failing endpoints, the report $violations"; exit 1; }

  # Worst path between instances: a slack, a start and an end in two different
  # instances, and the instances passed, from the start's to the end's
  section=$(section_sum "setup between instances" '^  (none|slack +-?[0-9]+\.[0-9]|(start|end|through) +[^ ].*)$' 0) \
    || { echo "$section"; exit 1; }
  echo "$section"
  body=$(grep -v "setup between instances" <<<"$section")
  if [ "$body" != "  none" ]; then
    slack=$(sed -n 's/^  slack  *//p' <<<"$body")
    start=$(sed -n 's/^  start  *//p' <<<"$body")
    end=$(sed -n 's/^  end  *//p' <<<"$body")
    read -r -a through <<<"$(sed -n 's/^  through  *//p' <<<"$body")"
    [ "$(wc -l <<<"$body")" = 4 ] && [ -n "$slack" ] && [ -n "$start" ] && [ -n "$end" ] \
      && [ "${#through[@]}" -ge 2 ] && [ "${start%%/*}" = "${through[0]}" ] \
      && [ "${end%%/*}" = "${through[-1]}" ] && [ "${start%%/*}" != "${end%%/*}" ] \
      || { echo "setup between instances does not parse"; exit 1; }
  fi
}

[ "$check_only" = 1 ] && { check_report; exit 0; }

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
  MHJ_BLACKBOXES="${MHJ_BLACKBOXES:-}"
  NUM_CORES="${NUM_CORES:-$(nproc)}")
# A black box has no area, so the flow's keep-by-size step is replaced by
# keeping every module, which is what a size of 0 does anyway.
[ -n "${MHJ_BLACKBOXES:-}" ] && flow+=(SYNTH_MINIMUM_KEEP_SIZE=)
# The hash table's walk store keeps 96 keys of 128 bits in flip-flops,
# which the flow's 4,096-bit memory limit would refuse. Yosys sizes the array
# at 128 rows, the next power of two, so the flow counts 16,384 bits.
case "$top" in
  mhj_hash_table) flow+=(SYNTH_MEMORY_MAX_BITS=16384) ;;
esac
[ -n "${MHJ_TOP_PARAMS:-}" ] && flow+=(VERILOG_TOP_PARAMS="$MHJ_TOP_PARAMS")
results=$("${flow[@]}" print-RESULTS_DIR | sed -n "s/^RESULTS_DIR: //p")
"${flow[@]}" "$results/1_2_yosys.v" 2>&1 | tee "$work/$top.log" | tail -n 3
[ -s "$results/1_2_yosys.v" ] || { echo "no netlist for $top"; exit 1; }
[ "${SYN_NETLIST_ONLY:-0}" = 1 ] && exit 0

# Worst paths at the slow corner
"${flow[@]}" MHJ_REPORT="$work/${top}_timing.rpt" MHJ_NETLIST="${MHJ_NETLIST:-1_2_yosys.v}" \
  run RUN_SCRIPT="$root/syn/report_timing.tcl" >>"$work/$top.log" 2>&1
check_report
