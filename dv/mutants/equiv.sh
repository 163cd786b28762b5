#!/usr/bin/env bash
# =============================================================================
# equiv.sh : prove a planted fault equivalent with eqy or ABC
# =============================================================================
# usage: equiv.sh <row id>
# The fault of the row is applied to a copy of the tree, and the mutated file's
# module is compared against the original on both builds, with the RAM macros
# as black boxes. Both sides start from the same all-zero state and read
# undefined bits as zero. A row listed in proofs.tsv is instead checked as one
# sequential miter by ABC's dprove, on the top and harness given there, with
# the macros (and with box=1 every submodule) cut into free inputs and
# compared outputs. Prints "<id> EQUIVALENT" only when every proof passes.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
id=$1
table=dv/mutants/mutants.tsv
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then echo "$id NOT PROVED (no row)"; exit 1; fi
IFS=$'\t' read -r _ _ file line _ _ old new _ <<<"$row"
work=$root/build/mutants/equiv/$id
rm -rf "$work"; mkdir -p "$work/gold" "$work/gate"
tar -C "$root" -cf - rtl | tar -C "$work/gold" -xf -
tar -C "$work/gold" -cf - rtl | tar -C "$work/gate" -xf -

# the same line the mutant runner picks, never one of two equally near
if [ "$(sed -n "${line}p" "$work/gate/$file")" != "$old" ]; then
  hits=$(grep -n -F -x -- "$old" "$work/gate/$file" | cut -d: -f1 |
    awk -v at="$line" '{d = $1 - at; if (d < 0) d = -d; print d, $1}' | sort -n | head -n 2)
  if [ "$(grep -c . <<<"$hits")" -eq 2 ] && [ "$(cut -d' ' -f1 <<<"$hits" | uniq | wc -l)" -eq 1 ]; then
    echo "$id NOT PROVED (text at two lines equally near line $line)"; exit 1
  fi
  line=$(head -n 1 <<<"$hits")
  line=${line#* }
fi
if [ -z "$line" ]; then echo "$id NOT PROVED (line gone)"; exit 1; fi
OLD="$old" NEW="$new" LINE="$line" python3 - "$work/gate/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split('\n')
index = int(os.environ['LINE']) - 1
assert lines[index] == os.environ['OLD']
lines[index] = os.environ['NEW']
open(path, 'w').write('\n'.join(lines))
PY
module=$(sed -n 's/^module \([a-z0-9_]*\).*/\1/p' "$file" | head -n 1)

# RAM macros as black boxes, so the memories are cut points
python3 - "$work/rams_bb.sv" rtl/common/models/fakeram7_*.sv <<'PY'
import re, sys
out = []
for path in sys.argv[2:]:
    header = re.search(r'module\s+\w+\s*\((.*?)\);', open(path).read(), re.S).group(0)
    out.append('(* blackbox *)\n' + header + '\nendmodule\n')
open(sys.argv[1], 'w').write('\n'.join(out))
PY

# RTL files in list order, without the top
sources() {
  local base=$1
  grep -h -v '^\s*$' "$base/rtl/mhj.f" | while read -r entry path; do
    case "$entry" in
      -f) grep -v '^\s*$' "$base/$path" ;;
      rtl/top/*) ;;
      *) echo "$entry" ;;
    esac
  done | sed "s#^#$base/#" | tr '\n' ' '
}

status=0
proof=$(awk -F'\t' -v id="$id" '$1 == id' "${EQUIV_PROOFS:-dv/mutants/proofs.tsv}" 2>/dev/null)
if [ -n "$proof" ]; then
  IFS=$'\t' read -r _ top box harness _ <<<"$proof"
  [ "$harness" = - ] && harness="" || harness=$root/$harness
  # submodules and macros become cut points shared by both sides
  if [ "$box" = 1 ]; then cut='c:* t:$* %d'; boxes='blackbox A:top %n'
  else cut='t:fakeram7_*'; boxes=''; fi
  for build in BUILD_LARGE BUILD_SMALL; do
    {
      for side in gold gate; do
        cat <<YS
read_slang $(sources "$work/$side") $work/rams_bb.sv $harness --top $top -G BUILD=mhj_pkg::$build -D SYNTHESIS
hierarchy -top $top
$boxes
proc
flatten
memory_map
setundef -undriven -zero
opt -fast
expose -evert $cut
opt_clean
setundef -undriven -zero
setundef -init -zero
rename $top $side
design -stash $side
YS
      done
      cat <<YS
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
hierarchy -top miter
async2sync
techmap
setundef -zero
opt -fast
dffunmap
aigmap
opt_clean
setundef -zero
write_aiger -zinit $work/$build.aig
YS
    } >"$work/$build.ys"
    start=$(date +%s)
    if (cd "$work" && TMPDIR=/tmp timeout "${EQUIV_TIMEOUT:-1800}" yosys -q -l "$build.log" "$build.ys" &&
        TMPDIR=/tmp timeout "${EQUIV_TIMEOUT:-1800}" yosys-abc -c "read_aiger $build.aig; print_stats; strash; dprove -v" \
          >>"$build.log" 2>&1) && grep -q -E "Networks are equivalent|^UNSATISFIABLE" "$work/$build.log"; then
      echo "$build: dprove proved the miter in $(($(date +%s) - start)) s" >>"$work/summary"
    else
      status=1
    fi
  done
  if [ $status -eq 0 ]; then echo "$id EQUIVALENT"; else echo "$id NOT PROVED (see build/mutants/equiv/$id)"; fi
  exit $status
fi

status=0
for build in BUILD_LARGE BUILD_SMALL; do
  cat >"$work/$build.eqy" <<EQY
[gold]
read_slang $(sources "$work/gold") $work/rams_bb.sv --top $module -G BUILD=mhj_pkg::$build -D SYNTHESIS
prep -top $module
memory_map
setundef -init -zero
opt_clean -purge

[gate]
read_slang $(sources "$work/gate") $work/rams_bb.sv --top $module -G BUILD=mhj_pkg::$build -D SYNTHESIS
prep -top $module
memory_map
setundef -init -zero
opt_clean -purge

[strategy sat]
use sat
depth 5
EQY
  if ! (cd "$work" && TMPDIR=/tmp timeout "${EQUIV_TIMEOUT:-1800}" eqy -j "${EQUIV_JOBS:-$(nproc)}" -f "$build.eqy" >"$build.log" 2>&1) ||
     ! grep -q "Successfully proved designs equivalent" "$work/$build.log"; then
    status=1
  fi
done
if [ $status -eq 0 ]; then echo "$id EQUIVALENT"; else echo "$id NOT PROVED (see build/mutants/equiv/$id)"; fi
exit $status
