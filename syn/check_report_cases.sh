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
rm -rf "$work"
exit $failed
