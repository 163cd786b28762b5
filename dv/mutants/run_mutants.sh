#!/usr/bin/env bash
# =============================================================================
# run_mutants.sh : apply each planted fault to a copy and run its suite
# =============================================================================
# usage: [MUTANTS="M01 M02"] run_mutants.sh [--ci]
# With --ci only the rows whose suite passed in the last make test are run.
# The faults are deliberate test bugs applied to copies; the product is untouched.
# A build error or a wall-clock time-out is not a kill. A survivor that is not
# waived in waivers.tsv or proved equivalent (equiv.sh, with eqy or with ABC
# for the rows of proofs.tsv) fails the run.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
work=build/mutants
mkdir -p "$work"
ci=0; [ "${1:-}" = --ci ] && ci=1

if [ ! -f "$table" ]; then echo "mutant table missing"; exit 1; fi

suite_passed() {
  local dir=build/test/$1
  [ -d "$dir" ] && ls "$dir"/*.result >/dev/null 2>&1 && ! grep -qv '^PASS' "$dir"/*.result
}

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 suite=$6
  local copy=$work/$id
  rm -rf "$copy"; mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  # a line that moved is followed by its text, taking the nearest copy
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    local hits
    hits=$(grep -n -F -x -- "$old" "$copy/$file" | cut -d: -f1 |
      awk -v at="$line" '{d = $1 - at; if (d < 0) d = -d; print d, $1}' | sort -n | head -n 1)
    if [ -z "$hits" ]; then echo "$id GONE"; return; fi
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
  local out
  out=$(cd "$copy" && SUITES="$suite" JOBS=2 BUILD_DIR=build/test dv/run_tests.sh 2>&1)
  if grep -q '(build failed' <<<"$out"; then echo "$id NOBUILD"
  elif grep -E '^FAIL ' <<<"$out" | grep -qv 'wall-clock time-out'; then echo "$id KILLED"
  elif grep -q "^$id"$'\t' "$root/$waivers" 2>/dev/null; then echo "$id WAIVED"
  elif "$root/dv/mutants/equiv.sh" "$id" >/dev/null 2>&1; then echo "$id EQUIVALENT"
  else echo "$id SURVIVED"; fi
  rm -rf "$copy"
}
export -f run_row
export root work waivers

rows=$(grep '^M' "$table")
selected=""
while IFS=$'\t' read -r id unit file line class op old new suite; do
  [ -n "$id" ] || continue
  variant=${suite}
  if [ $ci -eq 1 ] && ! suite_passed "$variant"; then continue; fi
  if [ -n "${MUTANTS:-}" ] && ! grep -qw -- "$id" <<<"$MUTANTS"; then continue; fi
  selected+="$id"$'\t'"$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$suite"$'\n'
done <<<"$rows"

if [ -z "$selected" ]; then
  echo "mutants: no unit has passing tests and rows in the table"; exit 1
fi

results=$(printf '%s' "$selected" | xargs -P "${MUTANT_JOBS:-4}" -d '\n' -I{} \
  bash -c 'IFS=$'"'"'\t'"'"' read -r a b c d e f <<<"$1"; run_row "$a" "$b" "$c" "$d" "$e" "$f"' _ {})

killed=0; bad=0
while read -r id verdict; do
  case $verdict in
    KILLED) killed=$((killed + 1)); echo "$id killed" ;;
    WAIVED) echo "$id survived (waived)" ;;
    EQUIVALENT)
      if grep -q "^$id"$'\t' dv/mutants/proofs.tsv; then
        echo "$id survived, proved equivalent by ABC dprove"
      else
        echo "$id survived, proved equivalent by eqy"
      fi ;;
    SURVIVED) bad=$((bad + 1)); echo "$id SURVIVED (no proof, see build/mutants/equiv/$id)" ;;
    *) bad=$((bad + 1)); echo "$id $verdict" ;;
  esac
done < <(sort <<<"$results")
echo "mutants: $killed killed, $bad not killed"
[ "$bad" -eq 0 ]
