#!/usr/bin/env bash
# =============================================================================
# grant_plant.sh : a planted starvation must fire a_grant_bound
# =============================================================================
# The fault is applied to a copy of the tree, never to the product. In the copy
# the grant stage passes context 1 to the round robin only when no other
# context is eligible, and the small build's scheduler test random must then
# fail on a_grant_bound. The round robin's own bound cannot see this fault,
# because its eligible input no longer shows context 1.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
work=$root/build/grant_plant
file=rtl/sched/mhj_sched_grant.sv
old="  assign wrr_eligible = eligible_r & i_ctx_ready & ~i_ctx_abort & {CTXS{!cooldown_r}};"
new="  assign wrr_eligible = (((eligible_r & ~CTXS'(2)) != '0) ? (eligible_r & ~CTXS'(2)) : eligible_r) & i_ctx_ready & ~i_ctx_abort & {CTXS{!cooldown_r}};"

rm -rf "$work"; mkdir -p "$work/tree"
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work/tree" -xf -

# plant
if [ "$(grep -c -F -x -- "$old" "$work/tree/$file")" != 1 ]; then
  echo "grant plant: the eligibility line of $file is not found once"; exit 1
fi
OLD="$old" NEW="$new" python3 - "$work/tree/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split('\n')
lines[lines.index(os.environ['OLD'])] = os.environ['NEW']
open(path, 'w').write('\n'.join(lines))
PY

# run
(cd "$work/tree" && VARIANTS=unit-sched_small TESTS=random JOBS=1 FAST_BUILD=1 dv/run_tests.sh) \
  >"$work/run.log" 2>&1
log=$work/tree/build/test/unit-sched_small/random.log
if grep -q '(build failed' "$work/run.log"; then
  echo "grant plant: the planted copy did not build, see $work/run.log"; exit 1
fi
if grep -q '^FAIL unit-sched_small/random' "$work/run.log" && grep -q 'a_grant_bound' "$log"; then
  echo "grant plant: a_grant_bound fired on the planted starvation"
  grep -m 1 'a_grant_bound' "$log"
  exit 0
fi
echo "grant plant: a_grant_bound did not fire, see $log"; exit 1
