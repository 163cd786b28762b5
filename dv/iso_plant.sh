#!/usr/bin/env bash
# =============================================================================
# iso_plant.sh : a hold split across two stages must fire a_iso_hold
# =============================================================================
# The rows of dv/iso_plant.tsv are applied to a copy of the tree, never to the
# product. In the copy the column reader picks nothing for 20 cycles after a
# kill and the hash table takes no beat for 20 cycles from 40 cycles after it,
# each under the stage bound of 32 but over it together. The large build's
# iso_abort must then stop on a_iso_hold and on no a_hold_bound. TOP_LOCK names
# a lock file for the build, and FAST_BUILD=1 builds with less optimization.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
work=${PLANT_WORK:-$root/build/iso_plant}
variant=${PLANT_VARIANT:-top}
test=${PLANT_TEST:-iso_abort}

rm -rf "$work"; mkdir -p "$work/tree"
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$work/tree" -xf -

# plant
python3 - "$work/tree" "$root/dv/iso_plant.tsv" <<'PY' || exit 1
import sys
tree, table = sys.argv[1], sys.argv[2]
rows = [line.rstrip('\n').split('\t') for line in open(table)
        if line.strip() and not line.startswith('#')][1:]
for row_id, path, old, new in rows:
    lines = open(f'{tree}/{path}').read().split('\n')
    if lines.count(old) != 1:
        sys.exit(f'iso plant: row {row_id} does not match one line of {path}')
    lines[lines.index(old)] = new
    open(f'{tree}/{path}', 'w').write('\n'.join(lines))
PY

# build, under the lock file named by TOP_LOCK if it is set
files=dv/top/files${variant#top}.f
build=$work/tree/build/$variant
mkdir -p "$build"
lock=()
[ -n "${TOP_LOCK:-}" ] && lock=(flock "$TOP_LOCK")
opt=(-O2)
[ "${FAST_BUILD:-0}" = 1 ] && opt=(-O1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
if ! (cd "$work/tree" && "${lock[@]}" verilator --binary --timing --assert -j 4 "${opt[@]}" \
      --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
      -f "$files" --top-module tb_mhj_top -Mdir "$build/obj" -o sim) >"$build/build.log" 2>&1; then
  echo "iso plant: the planted copy did not build, see $build/build.log"; exit 1
fi

# run
args=$(grep -E "^$test[[:space:]]" "$root/dv/top/tests${variant#top}.txt" | head -n 1 |
  sed -e "s/^$test[[:space:]]*//" -e 's/[[:space:]]*regress$//')
log=$build/$test.log
# shellcheck disable=SC2086
(cd "$work/tree" && timeout 3600 "$build/obj/sim" $args +test="$test" +verilator+rand+reset+2) \
  >"$log" 2>&1
if [ "$(grep -v '^- ' "$log" | grep -v '^\s*$' | tail -n 1)" != "TEST PASSED" ] &&
   grep -q 'a_iso_hold' "$log" &&
   ! grep -q 'a_hold_bound' "$log"; then
  echo "iso plant: a_iso_hold fired on the split hold"
  grep -m 1 'a_iso_hold:' "$log"
  exit 0
fi
echo "iso plant: a_iso_hold did not fire alone, see $log"; exit 1
