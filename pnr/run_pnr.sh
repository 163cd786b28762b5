#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh : ASAP7 layout of units at reduced sizes
# =============================================================================
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "FLOW_HOME does not point at the OpenROAD flow"; exit 1
fi

# Run table: run name, module, instance of the small build's mhj_top whose
# parameters the run takes, starting core utilization in percent. A unit past
# 40,000 cells is laid out by its submodules, and its own logic between them
# is not.
# Of instances with equal parameters one is laid out. Smallest first. A unit
# with many ports for its logic gets a lower utilization, because its pins
# need the longer die edge.
runs="
mhj_sched_sort          mhj_sched_sort           u_sched.u_sort                        40
mhj_sched_part_lock     mhj_sched_part_lock      u_sched.u_part_lock                   40
mhj_rac                 mhj_rac                  u_rac                                 40
mhj_result_mux          mhj_result_mux           u_result_mux                          15
mhj_ht_beat_arb         mhj_ht_beat_arb          u_ht_beat_arb                         40
mhj_sched_issue         mhj_sched_issue          u_sched.u_issue                       40
mhj_sched_grant         mhj_sched_grant          u_sched.u_grant                       40
mhj_sched_loader        mhj_sched_loader         u_sched.g_slot[0].u_loader            25
mhj_sched_part_0        mhj_sched_part           u_sched.g_slot[0].u_part              40
mhj_sched_part_1        mhj_sched_part           u_sched.g_slot[1].u_part              40
mhj_sched_seq_0         mhj_sched_seq            u_sched.g_slot[0].u_seq               40
mhj_sched_seq_1         mhj_sched_seq            u_sched.g_slot[1].u_seq               40
mhj_mem_port_arb_rd     mhj_mem_port_arb         u_mem_port.u_rd_arb                   40
mhj_mem_port_arb_wr     mhj_mem_port_arb         u_mem_port.u_wr_arb                   40
mhj_mem_port_issue_rd   mhj_mem_port_issue       u_mem_port.u_rd_issue                 40
mhj_mem_port_issue_wr   mhj_mem_port_issue       u_mem_port.u_wr_issue                 40
mhj_mem_port_fw_rd      mhj_mem_port_fw          u_mem_port.u_rd_fw                    40
mhj_mem_port_fw_wr      mhj_mem_port_fw          u_mem_port.u_wr_fw                    40
mhj_mem_port_track      mhj_mem_port_track       u_mem_port.u_track                    40
mhj_page_alloc          mhj_page_alloc           u_page_alloc                          40
mhj_key_norm_queue      mhj_key_norm_queue       g_dest_queue[1].u_queue               40
mhj_ht_in_queue         mhj_ht_in_queue          u_ht_queue                            40
mhj_key_norm            mhj_key_norm             u_key_norm                            40
mhj_part_reader         mhj_part_reader          u_part_reader                         40
mhj_run_writer          mhj_run_writer           u_run_writer                          40
mhj_host_if             mhj_host_if              u_host_if                             40
mhj_result_writer       mhj_result_writer        u_result_writer                       40
mhj_mem_port_wr         mhj_mem_port_wr          u_mem_port.u_wr                       40
mhj_mem_port_blocks     mhj_mem_port_blocks      u_mem_port.u_rob.u_blocks             40
mhj_mem_port_blocks_control mhj_mem_port_blocks u_mem_port.u_rob.u_control_blocks   40
mhj_col_reader_bitmap   mhj_col_reader_bitmap    u_col_reader.u_bitmap                 40
mhj_col_reader_assembler mhj_col_reader_assembler u_col_reader.u_assembler             40
mhj_col_reader_fetch    mhj_col_reader_fetch     u_col_reader.u_fetch                  40
mhj_partitioner_page    mhj_partitioner_page     u_partitioner.u_page                  40
mhj_partitioner_wr      mhj_partitioner_wr       u_partitioner.u_buf.u_wr              40
mhj_ht_window           mhj_ht_window            u_hash_table.u_window                 40
mhj_ht_bank             mhj_ht_bank              u_hash_table.g_bank[0].u_bank         40
mhj_ht_out              mhj_ht_out               u_hash_table.u_out                    40
mhj_ht_walks            mhj_ht_walks             u_hash_table.u_walks                  40
mhj_ht_log              mhj_ht_log               u_hash_table.u_log                    40
mhj_ht_scan             mhj_ht_scan              u_hash_table.u_scan                   40
mhj_ht_chain_emit       mhj_ht_chain_emit        u_hash_table.u_chain.u_emit           40
mhj_ht_chain_match      mhj_ht_chain_match       u_hash_table.u_chain.u_match          40
mhj_ht_chain_node       mhj_ht_chain_node        u_hash_table.u_chain.u_node           40
mhj_ht_chain_scan       mhj_ht_chain_scan        u_hash_table.u_chain.u_scan           40
mhj_merge_cell          mhj_merge_cell           u_merge_tree.u_net.g_cell[1].u_cell   40
mhj_merge_tree_pool     mhj_merge_tree_pool      u_merge_tree.u_pool                   40
mhj_merge_tree_feed     mhj_merge_tree_feed      u_merge_tree.u_feed                   40
"

# Modules past 40,000 cells that cannot be laid out without an RTL split:
# module, instance, cells from synthesis at the small build's sizes, reason
blocked="
mhj_run_gen             u_run_gen                  131967  one module with no submodule
mhj_col_reader_buffer   u_col_reader.u_buffer       44499  one module with no submodule
mhj_merge_tree_fetch    u_merge_tree.u_fetch        43650  one module with no submodule
mhj_mem_port_rob        u_mem_port.u_rob            35000  own logic alone, past 40,000 with its block lists
mhj_partitioner_buf     u_partitioner.u_buf         51600  past 40,000 with its own logic beside the write stage
mhj_ht_chain            u_hash_table.u_chain        40000  own logic beside the emit, match, node and scan stages
"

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
# Hold is repaired to a 25 ps margin, because the repair times wires from
# placement and global routing estimates. In the routed result multiplexer the
# extracted wires took up to 12.6 ps of fast-corner hold slack from an output
# path, so a 10 ps margin left it 2.6 ps short.
layout() {
  local name=$1 module=$2 instance=$3 utilization=$4 work=${PNR_WORK:-$root/build/pnr}/$1
  mkdir -p "$work"
  cd "$work"
  python3 "$root/pnr/instance_params.py" "$root" mhj_pkg::BUILD_SMALL "$instance" "$work/params.f"
  local flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
    DESIGN_NAME="$module" DESIGN_NICKNAME="$name"
    MHJ_VERILOG_FILES="$files" MHJ_SYN_DIR="$root/syn"
    SYNTH_SLANG_ARGS="-f $work/params.f"
    PRE_CTS_TCL="$root/pnr/cts_repair.tcl" HOLD_SLACK_MARGIN=25 NUM_CORES="${NUM_CORES:-2}")
  echo "layout of $name ($module, mhj_top.$instance) in $work"

  # A unit with more pins than its die edge holds is floorplanned again, at
  # 90% of the utilization that gives the perimeter the pin placer asks for.
  local attempt need
  : >"$work/flow.log"
  for attempt in 1 2; do
    "${flow[@]}" CORE_UTILIZATION="$utilization" >>"$work/flow.log" 2>&1 && break
    need=$(sed -n 's/.*PPL-0024.* from \([0-9.]*\)um to \([0-9.]*\)um.*/\1 \2/p' "$work/flow.log")
    if [ "$attempt" = 2 ] || [ -z "$need" ]; then
      echo "flow of $name failed, see $work/flow.log"; return 1
    fi
    utilization=$(awk -v u="$utilization" -v a="${need% *}" -v b="${need#* }" \
      'BEGIN { printf "%d", u * (a / b) ^ 2 * 0.9 }')
    echo "utilization lowered to $utilization% for the pins"
    "${flow[@]}" clean_floorplan clean_place >>"$work/flow.log" 2>&1
  done
  "${flow[@]}" run RUN_SCRIPT="$root/pnr/report_corners.tcl" RUN_LOG_NAME_STEM=6_corners \
    >>"$work/flow.log" 2>&1 || { echo "corner report of $name failed, see $work/flow.log"; return 1; }
  # Run time is the sum of the stage times, so a run resumed after a stop
  # counts every stage once.
  "${flow[@]}" elapsed >"$work/elapsed.txt" 2>&1
  local reports logs
  reports=$("${flow[@]}" print-REPORTS_DIR | sed -n "s/^REPORTS_DIR: //p")
  logs=$("${flow[@]}" print-LOG_DIR | sed -n "s/^LOG_DIR: //p")
  "$root/pnr/check_pnr.sh" "$reports" "$logs" "$work/elapsed.txt"
}

# One run at a time, every run attempted. PNR_UNIT selects rows by run name
# or module. A blocked module fails the run, because it has no layout.
failed=""
selected() { [ -z "${PNR_UNIT:-}" ] || [[ " $PNR_UNIT " == *" $1 "* ]] || [[ " $PNR_UNIT " == *" $2 "* ]]; }
while read -r name module instance utilization; do
  [ -n "$name" ] && selected "$name" "$module" || continue
  (layout "$name" "$module" "$instance" "$utilization") </dev/null || failed="$failed $name"
done <<<"$runs"
while read -r module instance cells reason; do
  [ -n "$module" ] && selected "$module" "$module" || continue
  echo "not laid out: $module (mhj_top.$instance, $cells cells), $reason"
  failed="$failed $module"
done <<<"$blocked"
[ -z "$failed" ] || { echo "layout failed or not run:$failed"; exit 1; }
