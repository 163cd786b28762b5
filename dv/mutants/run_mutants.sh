#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : apply each planted fault to a copy and run its tests
# =============================================================================
# usage: [MUTANTS="M01 M02"] run_mutants.sh [--suite | --find]
# Each row names one test, variant/test, that kills it. Only that variant is
# built and only that test is run; the test must pass on the unmodified tree,
# and a missing result is made first. A copy is built with the FAST_BUILD and
# COVERAGE settings of the run, FAST_BUILD=1 by default. Under CI these are
# the test phase's, so the compiler cache holds every object of the copy but
# the few its fault changes. A row whose test no longer kills it, or that
# names none, fails the run. A row named "-" survives and must be
# waived in waivers.tsv (two rows at most) or proved equivalent: a proof
# recorded in proved.tsv for the same file and row hashes stands, otherwise
# equiv.sh proves it again. --suite runs every row against its whole suite,
# and --find runs each row's suite a variant at a time, cheapest build first,
# and reports the killing test of the shortest run among those that pass on
# the unmodified tree. The faults are deliberate test bugs applied to copies;
# the product is untouched. A build error or a wall-clock time-out is not a
# kill.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
work=build/mutants
mkdir -p "$work"
rm -f "$work"/M*.cpu
mode=named
case "${1:-}" in
  --suite) mode=suite ;;
  --find) mode=find ;;
  "") ;;
  *) echo "usage: run_mutants.sh [--suite | --find]"; exit 1 ;;
esac

if [ ! -f "$table" ]; then echo "mutant table missing"; exit 1; fi

# ----------------------------------------------------------------------------
# one row
# ----------------------------------------------------------------------------
# the variants of a suite, from its tests lists
suite_variants() {
  local dir=dv/unit/${1#unit-} list name
  [ "$1" = top ] && dir=dv/top
  for list in "$dir"/tests*.txt; do
    [ -f "$list" ] || continue
    name=$(basename "$list" .txt)
    echo "$1${name#tests}"
  done
}

# a fresh copy with the fault applied, or GONE
make_copy() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 copy=$work/$1
  rm -rf "$copy"; mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  # A line that moved is followed by its text to the nearest copy. Two copies
  # at the same distance make the row ambiguous until its line is set again.
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    local hits
    hits=$(grep -n -F -x -- "$old" "$copy/$file" | cut -d: -f1 |
      awk -v at="$line" '{d = $1 - at; if (d < 0) d = -d; print d, $1}' | sort -n | head -n 2)
    if [ -z "$hits" ]; then return 1; fi
    if [ "$(wc -l <<<"$hits")" -eq 2 ] && [ "$(cut -d' ' -f1 <<<"$hits" | uniq | wc -l)" -eq 1 ]; then
      return 2
    fi
    hits=$(head -n 1 <<<"$hits")
    line=${hits#* }
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split('\n')
index = int(os.environ['LINE']) - 1
assert lines[index] == os.environ['OLD']
lines[index] = os.environ['NEW']
open(path, 'w').write('\n'.join(lines))
PY
}

# the test runner's output in the copy
tests_in_copy() {
  (cd "$1" && VARIANTS="$2" TESTS="$3" JOBS=2 FAST_BUILD=${FAST_BUILD:-1} COVERAGE=${COVERAGE:-0} \
    BUILD_DIR=build/test dv/run_tests.sh 2>&1)
}

# run tests in the copy: KILLED, NOBUILD or SURVIVED
run_in_copy() {
  local out
  out=$(tests_in_copy "$1" "$2" "$3")
  if grep -q '(build failed' <<<"$out"; then echo NOBUILD
  elif grep -E '^FAIL ' <<<"$out" | grep -qv 'wall-clock time-out'; then echo KILLED
  else echo SURVIVED; fi
}

# a survivor: WAIVED, RECORDED, EQUIVALENT or SURVIVED
survivor() {
  local id=$1 file=$2 old=$3 new=$4 record file_hash row_hash
  if grep -q "^$id"$'\t' dv/mutants/waivers.tsv 2>/dev/null; then echo WAIVED; return; fi
  file_hash=$(sha256sum "$file" | cut -d' ' -f1)
  row_hash=$(printf '%s\t%s' "$old" "$new" | sha256sum | cut -d' ' -f1)
  record=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/proved.tsv 2>/dev/null)
  if [ -n "$record" ] && [ "$(cut -f3 <<<"$record")" = "$file_hash" ] &&
     [ "$(cut -f4 <<<"$record")" = "$row_hash" ]; then
    echo RECORDED; return
  fi
  if "$root/dv/mutants/equiv.sh" "$id" >/dev/null 2>&1; then echo EQUIVALENT; else echo SURVIVED; fi
}

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 suite=$6 named=$7
  local copy=$work/$1 variants verdict status
  variants=$(suite_variants "$suite" | tr '\n' ' ')
  if [ "$mode" = named ]; then
    case "$named" in
      -) echo "$id $(survivor "$id" "$file" "$old" "$new")"; return ;;
      "") echo "$id UNNAMED"; return ;;
      *" "* | *","*) echo "$id MANY $named"; return ;;
    esac
  fi
  make_copy "$id" "$file" "$line" "$old" "$new"
  status=$?
  if [ $status -eq 2 ]; then echo "$id AMBIGUOUS $file:$line"; rm -rf "$copy"; return; fi
  if [ $status -ne 0 ]; then echo "$id GONE"; rm -rf "$copy"; return; fi

  if [ "$mode" = find ]; then
    local variant out best
    for variant in $(cheapest_first $variants); do
      out=$(tests_in_copy "$copy" "$variant" "")
      if grep -q '(build failed' <<<"$out"; then echo "$id NOBUILD"; rm -rf "$copy"; return; fi
      best=$(grep -E '^FAIL ' <<<"$out" | grep -v 'wall-clock time-out' | awk '{print $2}' |
        while read -r entry; do
          grep -q '^PASS' "build/test/$entry.result" 2>/dev/null || continue
          printf '%s %s\n' "$(cat "build/test/$entry.seconds" 2>/dev/null || echo 9999)" "$entry"
        done | sort -n | head -n 1 | cut -d' ' -f2)
      if [ -n "$best" ]; then echo "$id FOUND $best"; rm -rf "$copy"; return; fi
    done
    echo "$id NONE"; rm -rf "$copy"; return
  fi

  local gap
  if [ "$mode" = named ]; then
    gap=$(reference_gap "${named%%/*}" "${named#*/}")
    if [ -n "$gap" ]; then echo "$id REFERENCE $gap"; rm -rf "$copy"; return; fi
    verdict=$(run_in_copy "$copy" "${named%%/*}" "${named#*/}")
    cat "$copy/build/test/${named%%/*}/build.cpu" "$copy/build/test/$named.cpu" 2>/dev/null |
      awk '{cpu += $1 + $2} END {printf "%d\n", cpu}' >"$work/$id.cpu"
    rm -rf "$copy"
    case $verdict in
      KILLED | NOBUILD) echo "$id $verdict" ;;
      *) echo "$id NOTKILLED $named" ;;
    esac
    return
  fi
  gap=$(reference_gap "$variants" "")
  if [ -n "$gap" ]; then echo "$id REFERENCE $gap"; rm -rf "$copy"; return; fi
  verdict=$(run_in_copy "$copy" "$variants" "")
  rm -rf "$copy"
  case $verdict in
    KILLED | NOBUILD) echo "$id $verdict" ;;
    *) echo "$id $(survivor "$id" "$file" "$old" "$new")" ;;
  esac
}

# the CI tests of a unit variant that are not known failures
ci_tests() {
  local variant=$1 list
  case $variant in
    *_small) list=dv/unit/${variant#unit-}; list=${list%_small}/tests_small.txt ;;
    *) list=dv/unit/${variant#unit-}/tests.txt ;;
  esac
  grep -v '^\s*#' "$list" | grep -v '^\s*$' | grep -v '[[:space:]]regress$' | while read -r name _; do
    grep -q "^$variant/$name[[:space:]]" dv/known_failures.txt || echo "$name"
  done
}

# variants in order of their recorded build time, cheapest first
cheapest_first() {
  local variant
  for variant in "$@"; do
    printf '%s %s\n' "$(cat "build/test/$variant/build.seconds" 2>/dev/null || echo 9999)" "$variant"
  done | sort -n | cut -d' ' -f2
}

# the first test of the unmodified tree without a passing result, if any
reference_gap() {
  local variants=$1 tests=$2 variant name
  for variant in $variants; do
    for name in ${tests:-$(ci_tests "$variant")}; do
      if ! grep -q '^PASS' "build/test/$variant/$name.result" 2>/dev/null; then
        echo "$variant/$name"; return
      fi
    done
  done
}
export -f suite_variants make_copy tests_in_copy run_in_copy survivor run_row ci_tests reference_gap cheapest_first
export root work mode

# ----------------------------------------------------------------------------
# reference results for named tests that have none
# ----------------------------------------------------------------------------
rows=$(grep '^M' "$table")
selected=""
missing=""
while IFS=$'\t' read -r id unit file line class op old new suite named; do
  [ -n "$id" ] || continue
  if [ -n "${MUTANTS:-}" ] && ! grep -qw -- "$id" <<<"$MUTANTS"; then continue; fi
  selected+="$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$suite"$'\t'"$named"$'\n'
  [ "$mode" != find ] && [ "$named" != - ] || continue
  if [ "$mode" = named ]; then
    case "$named" in
      */*) [ -f "build/test/$named.result" ] || missing+="$named"$'\n' ;;
    esac
  else
    for variant in $(suite_variants "$suite"); do
      for name in $(ci_tests "$variant"); do
        [ -f "build/test/$variant/$name.result" ] || missing+="$variant/$name"$'\n'
      done
    done
  fi
done <<<"$rows"

if [ -z "$selected" ]; then echo "mutants: no row selected"; exit 1; fi

# results of the unmodified tree that this run lacks, made once a variant
if [ -n "$missing" ]; then
  echo "mutants: running the tests of the unmodified tree that have no result"
  while read -r variant; do
    tests=$(grep "^$variant/" <<<"$missing" | cut -d/ -f2 | sort -u | tr '\n' ' ')
    VARIANTS="$variant" TESTS="$tests" dv/run_tests.sh >>"$work/reference.log" 2>&1
  done < <(grep -v '^$' <<<"$missing" | cut -d/ -f1 | sort -u)
fi

# ----------------------------------------------------------------------------
# every row
# ----------------------------------------------------------------------------
jobs=${MUTANT_JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}
results=$(printf '%s' "$selected" | xargs -P "$jobs" -d '\n' -I{} \
  bash -c 'IFS=$'"'"'\t'"'"' read -r a b c d e f g <<<"$1"; run_row "$a" "$b" "$c" "$d" "$e" "$f" "$g"' _ {})

killed=0; bad=0
while read -r id verdict detail; do
  case $verdict in
    KILLED) killed=$((killed + 1)); echo "$id killed" ;;
    FOUND) echo "$id killed by $detail" ;;
    NONE) echo "$id killed by none of its suite's tests" ;;
    WAIVED) echo "$id survived (waived)" ;;
    RECORDED) echo "$id survived, equivalence recorded in proved.tsv for this file and row" ;;
    EQUIVALENT) echo "$id survived, proved equivalent again (proved.tsv is out of date)" ;;
    REFERENCE) bad=$((bad + 1)); echo "$id FAILED: its test $detail does not pass on the unmodified tree" ;;
    NOTKILLED) bad=$((bad + 1)); echo "$id FAILED: its test $detail no longer kills it" ;;
    UNNAMED) bad=$((bad + 1)); echo "$id FAILED: names no killing test (run --find)" ;;
    MANY) bad=$((bad + 1)); echo "$id FAILED: names more than one test ($detail)" ;;
    AMBIGUOUS) bad=$((bad + 1)); echo "$id FAILED: its text is at two lines equally near $detail" ;;
    SURVIVED) bad=$((bad + 1)); echo "$id SURVIVED (no proof, see build/mutants/equiv/$id)" ;;
    *) bad=$((bad + 1)); echo "$id $verdict" ;;
  esac
done < <(sort <<<"$results")

# at most two waivers, each with its reason and on a surviving row
waivers=$(grep '^M' dv/mutants/waivers.tsv 2>/dev/null)
if [ "$(grep -c . <<<"$waivers")" -gt 2 ]; then
  bad=$((bad + 1)); echo "mutants: $(grep -c . <<<"$waivers") rows waived, more than two"
fi
while IFS=$'\t' read -r id reason; do
  [ -n "$id" ] || continue
  if [ -z "$reason" ]; then bad=$((bad + 1)); echo "$id waived without a reason"; fi
  if [ "$(awk -F'\t' -v id="$id" '$1 == id {print $10}' "$table")" != - ]; then
    bad=$((bad + 1)); echo "$id waived but its tests column is not -"
  fi
done <<<"$waivers"

echo "mutants: $killed killed, $bad not killed or failed, $(cat "$work"/M*.cpu 2>/dev/null |
  awk '{cpu += $1} END {printf "%d", cpu}') CPU s in the copies' builds and tests"
[ "$bad" -eq 0 ]
