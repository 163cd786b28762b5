#!/usr/bin/env bash
# =============================================================================
# check_pnr.sh : routed run's figures and pass or fail
# =============================================================================
set -euo pipefail
reports=$1 logs=$2 elapsed=$3
fail() { echo "FAIL: $*"; exit 1; }

need() { [ -s "$1" ] || fail "report $1 missing or empty"; }
need "$reports/6_corners.rpt"
need "$reports/6_finish.rpt"
need "$logs/5_2_route.json"
need "$elapsed"
[ -f "$reports/5_route_drc.rpt" ] || fail "report $reports/5_route_drc.rpt missing"

# Corner report, every line parsed
declare -A slack failing
cells="" area="" unrouted="" ended=0
while IFS= read -r line; do
  if [[ $line =~ ^cells\ +([0-9]+)$ ]]; then cells=${BASH_REMATCH[1]}
  elif [[ $line =~ ^area\ +([0-9.]+)\ um2$ ]]; then area=${BASH_REMATCH[1]}
  elif [[ $line =~ ^unrouted\ nets\ +([0-9]+)$ ]]; then unrouted=${BASH_REMATCH[1]}
  elif [[ $line =~ ^([A-Z]+)\ +(setup|hold)\ +slack\ +(-?[0-9]+\.[0-9])\ ps\ +failing\ ([0-9]+)$ ]]; then
    slack[${BASH_REMATCH[1]}_${BASH_REMATCH[2]}]=${BASH_REMATCH[3]}
    failing[${BASH_REMATCH[1]}_${BASH_REMATCH[2]}]=${BASH_REMATCH[4]}
  elif [ "$line" = "end of corners" ]; then ended=1
  else fail "6_corners.rpt, unparsed line: $line"
  fi
done <"$reports/6_corners.rpt"
[ "$ended" = 1 ] || fail "6_corners.rpt is cut short"
[ -n "$cells" ] && [ -n "$area" ] && [ -n "$unrouted" ] || fail "6_corners.rpt lacks cells, area or nets"
for key in WC_setup WC_hold BC_setup BC_hold; do
  [ -n "${slack[$key]:-}" ] || fail "6_corners.rpt lacks $key"
done

# Router violations, from the DRC report and the route metrics
drc_entries=$(grep -c "^violation type:" "$reports/5_route_drc.rpt" || true)
drc_metric=$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9][0-9]*\).*/\1/p' "$logs/5_2_route.json")
[ -n "$drc_metric" ] || fail "5_2_route.json has no DRC count"
[ "$drc_entries" = "$drc_metric" ] || fail "DRC report lists $drc_entries violations, the route metrics $drc_metric"

# Final report violation counts, all corners
setup_count=$(sed -n 's/^setup violation count \([0-9][0-9]*\)$/\1/p' "$reports/6_finish.rpt")
hold_count=$(sed -n 's/^hold violation count \([0-9][0-9]*\)$/\1/p' "$reports/6_finish.rpt")
[ -n "$setup_count" ] && [ -n "$hold_count" ] || fail "6_finish.rpt lacks its violation counts"

# Stage times and peak memory, summed by the flow
read -r seconds memory < <(sed -n 's/^Total  *\([0-9][0-9]*\)  *\([0-9][0-9]*\) *$/\1 \2/p' "$elapsed") || true
[ -n "${seconds:-}" ] && [ -n "${memory:-}" ] || fail "stage time total missing from $elapsed"

printf '%-10s %s\n' cells "$cells" area "$area um2" unrouted "$unrouted" drc "$drc_metric" \
  "run time" "$((seconds / 60)) min $((seconds % 60)) s" memory "$memory MB"
for key in WC_setup WC_hold BC_setup BC_hold; do
  printf '%-10s %s ps, %s failing\n' "$key" "${slack[$key]}" "${failing[$key]}"
done

status=0
[ "$unrouted" = 0 ] || { echo "FAIL: $unrouted nets unrouted"; status=1; }
[ "$drc_metric" = 0 ] || { echo "FAIL: $drc_metric router DRC violations"; status=1; }
for key in WC_setup WC_hold BC_setup BC_hold; do
  [[ ${slack[$key]} != -* ]] || { echo "FAIL: negative $key slack"; status=1; }
done
[ "$setup_count" = 0 ] && [ "$hold_count" = 0 ] \
  || { echo "FAIL: final report counts $setup_count setup and $hold_count hold violations"; status=1; }
[ $status = 0 ] && echo PASS
exit $status
