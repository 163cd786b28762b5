#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build every testbench suite and run its tests
# =============================================================================
# A suite is a folder with files.f and one or more tests*.txt. A tests file may
# start with "#! <verilator arguments>" for its build variant, and a
# files<suffix>.f beside tests<suffix>.txt replaces files.f for that variant. Failing tests
# named in dv/known_failures.txt are reported as known and do not fail the run.
# A test line that ends in the word "regress" runs only with REGRESS=1 (make
# regress) or when TESTS names it. SUITES, VARIANTS and TESTS (space-separated
# names) narrow the run; FAST_BUILD=1 builds with less C++ optimization for
# quicker local turnaround, and FAST_BUILD=units does so for the unit suites
# only, whose tests are short next to their builds. COVERAGE=1 builds with
# line, branch and cover-point coverage and writes each test's <test>.dat
# beside its log, for make coverage.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
jobs=${JOBS:-$(nproc)}
filter=${SUITES:-}
tests=${TESTS:-}
variant_filter=${VARIANTS:-}
regress=${REGRESS:-0}
fast=${FAST_BUILD:-0}
coverage=${COVERAGE:-0}
build=${BUILD_DIR:-build/test}
mkdir -p "$build"

# ----------------------------------------------------------------------------
# collect build variants
# ----------------------------------------------------------------------------
variants=()
for list in dv/top/tests*.txt dv/unit/*/tests*.txt; do
  [ -f "$list" ] || continue
  suite_dir=$(dirname "$list")
  suite=${suite_dir#dv/}
  suite=${suite//\//-}
  name=$(basename "$list" .txt)
  variant="$suite${name#tests}"
  if [ -n "$filter" ] && ! grep -qw -- "$suite" <<<"$filter"; then continue; fi
  if [ -n "$variant_filter" ] && ! grep -qw -- "$variant" <<<"$variant_filter"; then continue; fi
  variants+=("$list:$variant")
done
if [ ${#variants[@]} -eq 0 ]; then
  echo "no test suites found"; echo "0 passed, 1 failed"; exit 1
fi

# the tests of a list this run takes, as name and arguments
selected() {
  grep -v '^\s*#' "$1" | grep -v '^\s*$' | while read -r name args; do
    local tier=ci
    if [ "${args##* }" = regress ]; then
      tier=regress; args=$(sed 's/[[:space:]]*regress$//' <<<"$args")
    fi
    if [ -n "$tests" ]; then
      grep -qw -- "$name" <<<"$tests" || continue
    elif [ "$tier" = regress ] && [ "$regress" != 1 ]; then
      continue
    fi
    printf '%s\t%s\n' "$name" "$args"
  done
}

# a variant with no test to run is not built
taken=()
for entry in "${variants[@]}"; do
  [ -n "$(selected "${entry%%:*}")" ] && taken+=("$entry")
done
if [ ${#taken[@]} -eq 0 ]; then
  echo "no tests selected"; echo "0 passed, 1 failed"; exit 1
fi
variants=("${taken[@]}")

build_one() {
  local list=${1%%:*} variant=${1##*:}
  local dir suite_dir top extra
  suite_dir=$(dirname "$list")
  dir="$build/$variant"
  top=tb_mhj_$(basename "$suite_dir")
  extra=$(sed -n '1s/^#! //p' "$list")
  files=$suite_dir/files.f
  suffix=$(basename "$list" .txt); suffix=${suffix#tests}
  [ -f "$suite_dir/files$suffix.f" ] && files=$suite_dir/files$suffix.f
  mkdir -p "$dir"
  # shellcheck disable=SC2086
  case "$extra" in *--top-module*) ;; *) extra="--top-module $top $extra" ;; esac
  local opt=(-O2) start=$SECONDS
  case "$fast:$variant" in
    1:* | units:unit-*) opt=(-O1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0") ;;
  esac
  [ "$coverage" = 1 ] && opt+=(--coverage-line --coverage-user)
  # The top-level builds take longest, so they start first and split their
  # C++ into more groups to compile side by side.
  local threads=2
  [ "$(basename "$suite_dir")" = top ] && threads=4
  if verilator --binary --timing --assert -j "$threads" "${opt[@]}" \
      --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
      -f "$files" $extra \
      -Mdir "$dir/obj" -o sim >"$dir/build.log" 2>&1; then
    echo ok >"$dir/build.status"
  else
    echo failed >"$dir/build.status"
  fi
  echo $((SECONDS - start)) >"$dir/build.seconds"
}
export -f build_one
export build fast coverage

# ----------------------------------------------------------------------------
# build in parallel
# ----------------------------------------------------------------------------
printf '%s\n' "${variants[@]}" | xargs -P "$jobs" -I{} bash -c 'build_one "$@"' _ {}

# ----------------------------------------------------------------------------
# run every test, in parallel, each under a wall-clock limit
# ----------------------------------------------------------------------------
run_one() {
  local variant=$1 name=$2 args=$3 dir="$build/$1"
  local log="$dir/$name.log"
  if [ "$(cat "$dir/build.status" 2>/dev/null)" != ok ]; then
    echo "FAIL $variant/$name (build failed, see $dir/build.log)" >"$dir/$name.result"; return
  fi
  # a test's own +wall_seconds=N replaces the default wall-clock limit
  local limit=${TEST_TIMEOUT:-600}
  case " $args " in
    *" +wall_seconds="*) limit=$(sed -n 's/.*+wall_seconds=\([0-9]*\).*/\1/p' <<<"$args") ;;
  esac
  local cover=()
  if [ "$coverage" = 1 ]; then
    rm -f "$dir/$name.dat"
    cover=(+verilator+coverage+file+"$dir/$name.dat")
  fi
  local start=$SECONDS
  # shellcheck disable=SC2086
  timeout "$limit" "$dir/obj/sim" $args +test="$name" \
    +verilator+rand+reset+2 "${cover[@]}" >"$log" 2>&1
  local rc=$? took=$((SECONDS - start))
  if [ $rc -eq 0 ] && [ "$(grep -v '^- ' "$log" | grep -v '^\s*$' | tail -n 1)" = "TEST PASSED" ]; then
    echo "PASS $variant/$name" >"$dir/$name.result"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $variant/$name (wall-clock time-out)" >"$dir/$name.result"
  else
    echo "FAIL $variant/$name (rc $rc, see $log)" >"$dir/$name.result"
  fi
  echo "$took" >"$dir/$name.seconds"
}
export -f run_one

for entry in "${variants[@]}"; do
  list=${entry%%:*}; variant=${entry##*:}
  selected "$list" | while IFS=$'\t' read -r name args; do
    rm -f "$build/$variant/$name.result"
    printf '%s\t%s\t%s\n' "$variant" "$name" "$args"
  done
done | xargs -P "$jobs" -d '\n' -I{} bash -c 'IFS=$'"'"'\t'"'"' read -r v n a <<<"$1"; run_one "$v" "$n" "$a"' _ {}

# ----------------------------------------------------------------------------
# summary
# ----------------------------------------------------------------------------
passed=0; failed=0; known=0
for entry in "${variants[@]}"; do
  list=${entry%%:*}; variant=${entry##*:}
  echo "BUILD $variant $(cat "$build/$variant/build.status" 2>/dev/null || echo missing) in $(cat "$build/$variant/build.seconds" 2>/dev/null || echo "?") s"
  while IFS=$'\t' read -r name _; do
    result=$(cat "$build/$variant/$name.result" 2>/dev/null || echo "FAIL $variant/$name (no result)")
    took=$(cat "$build/$variant/$name.seconds" 2>/dev/null || echo "?")
    case "$result" in
      PASS*) passed=$((passed + 1)); echo "$result in $took s" ;;
      *)
        if grep -q "^$variant/$name[[:space:]]" dv/known_failures.txt 2>/dev/null; then
          known=$((known + 1)); echo "KNOWN ${result#FAIL }"
        else
          failed=$((failed + 1)); echo "$result"
        fi ;;
    esac
  done < <(selected "$list")
done
echo "known failing (listed in dv/known_failures.txt): $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
