#!/usr/bin/env bash
# =============================================================================
# run_coverage.sh : merge, annotate and judge the test run's coverage data
# =============================================================================
# Reads the <test>.dat files that COVERAGE=1 dv/run_tests.sh leaves in its build
# folder. Every test of the coverage list must have data newer than its
# simulator, which must be newer than every source its build read.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build=${BUILD_DIR:-build/test}
out=build/coverage
rm -rf "$out"
mkdir -p "$out"

# ----------------------------------------------------------------------------
# coverage list
# ----------------------------------------------------------------------------
# The CI list: every test line of every suite that is not marked regress.
tests_of() {
  grep -v '^\s*#' "$1" | grep -v '^\s*$' | grep -v '[[:space:]]regress$' | awk '{print $1}'
}

# ----------------------------------------------------------------------------
# find each test's data and check it is current
# ----------------------------------------------------------------------------
dats=()
problems=0
for list in dv/unit/*/tests*.txt dv/top/tests*.txt; do
  suite_dir=$(dirname "$list")
  suite=${suite_dir#dv/}
  suite=${suite//\//-}
  name=$(basename "$list" .txt)
  variant="$suite${name#tests}"
  dir="$build/$variant"
  sim="$dir/obj/sim"
  stale_src=""
  if [ -f "$sim" ]; then
    for deps in "$dir"/obj/*__ver.d; do
      [ -f "$deps" ] || continue
      stale_src=$(sed 's/^.*: //' "$deps" | tr ' ' '\n' | grep -v '^/' | grep -v '^\s*$' |
        while read -r source; do [ "$source" -nt "$sim" ] && echo "$source"; done | head -n 1)
    done
  fi
  for test in $(tests_of "$list"); do
    dat="$dir/$test.dat"
    result=$(cat "$dir/$test.result" 2>/dev/null || echo "no result")
    # A known failure (dv/run_tests.sh matched its message) stops before it
    # writes its data
    if [[ $result == KNOWN* ]]; then
      echo "known failing $variant/$test: no data taken"; continue
    fi
    if [ ! -f "$dat" ]; then
      echo "missing $variant/$test: no coverage data (run COVERAGE=1 dv/run_tests.sh)"
    elif [ ! "$dat" -nt "$sim" ]; then
      echo "stale $variant/$test: data older than its simulator"
    elif [ -n "$stale_src" ]; then
      echo "stale $variant/$test: $stale_src changed after the build"
    elif [[ $result != PASS* ]]; then
      echo "failed $variant/$test: $result"
    else
      dats+=("$dat"); continue
    fi
    problems=$((problems + 1))
  done
done
echo "coverage data files: ${#dats[@]}, missing, stale or failed: $problems"

# ----------------------------------------------------------------------------
# merge, annotate, report
# ----------------------------------------------------------------------------
[ ${#dats[@]} -gt 0 ] || { echo "coverage FAILED"; exit 1; }
verilator_coverage --write "$out/merged.dat" "${dats[@]}" || { echo "coverage FAILED"; exit 1; }
verilator_coverage --annotate "$out/annotate" --annotate-points "$out/merged.dat" \
  >"$out/annotate.log" 2>&1 || { echo "coverage FAILED"; exit 1; }
python3 dv/coverage/report.py "$out/merged.dat" dv/coverage/exclusions.txt \
  doc/test_plan.rst dv/coverage/*.sv | tee "$out/report.txt"
status=${PIPESTATUS[0]}
[ "$problems" -eq 0 ] || { echo "coverage FAILED: $problems tests without current data"; exit 1; }
exit "$status"
