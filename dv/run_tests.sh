#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build every testbench suite and run its tests
# =============================================================================
# A suite is a folder with files.f and one or more tests*.txt. A tests file may
# start with "#! <verilator arguments>" for its build variant, and a
# files<suffix>.f beside tests<suffix>.txt replaces files.f for that variant. A
# failing test listed in dv/known_failures.txt is reported as known, and does
# not fail the run, only when its failing line matches the entry's expected
# message.
# A test line that ends in the word "regress" runs only with REGRESS=1 (make
# regress) or when TESTS names it. SUITES, VARIANTS and TESTS (space-separated
# names) narrow the run; FAST_BUILD=1 builds with less C++ optimization, and
# the unit suites with the shortest tests without any. COVERAGE=1 builds with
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

# Unit variants whose tests take more than about 10 s of CPU in all, or 3 s in
# one, keep some C++ optimization with FAST_BUILD=1. The others are compiled
# without any, which roughly halves their builds and costs less than that in
# their tests.
long_units="unit-hash_table unit-hash_table_small unit-merge_tree unit-mem_port
  unit-result_writer unit-part_reader unit-part_reader_small unit-col_reader_small"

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

# A top-level variant that builds the whole engine (no --top-module of its own)
# holds the longest build, so both builds of the engine start ahead of the bus
# model self-test and the unit suites.
engine_build() {
  [[ ${1##*:} == top* ]] && ! sed -n '1p' "${1%%:*}" | grep -q -- '--top-module'
}
ordered=()
for entry in "${variants[@]}"; do engine_build "$entry" && ordered+=("$entry"); done
for entry in "${variants[@]}"; do engine_build "$entry" || ordered+=("$entry"); done
variants=("${ordered[@]}")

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
    1:unit-*)
      if grep -qw -- "$variant" <<<"$long_units"; then
        opt=(-O1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
      else
        opt=(-O1 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
      fi ;;
    1:*) opt=(-O1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0") ;;
  esac
  [ "$coverage" = 1 ] && opt+=(--coverage-line --coverage-user)

  # top-level build priority
  # The top-level builds start first and hold the longest pole of a run, so
  # they compile their C++ file by file on every job and the unit builds run
  # at a lower priority on the cores they leave idle. Verilator's grouping of
  # the files into one a job is turned off because a group is too large to
  # compile in parallel or in a few GB.
  local threads=2 groups=() priority=(nice -n 10)
  if engine_build "$1"; then
    threads=$jobs groups=(--output-groups 0) priority=()
  fi

  # Lint warnings are left to make lint, which checks the RTL alone, because
  # the testbench code is not held to -Wall.
  local TIMEFORMAT='%U %S'
  if { time "${priority[@]}" verilator --binary --timing --assert -j "$threads" "${groups[@]}" "${opt[@]}" \
      --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
      -f "$files" $extra \
      -Mdir "$dir/obj" -o sim >"$dir/build.log" 2>&1; } 2>"$dir/build.cpu"; then
    echo ok >"$dir/build.status"
  else
    echo failed >"$dir/build.status"
  fi
  echo $((SECONDS - start)) >"$dir/build.seconds"
}

# expected message of a listed test, empty when the test is not listed
known_message() {
  awk -F ' [|] ' -v entry="$1" '$1 == entry && NF >= 3 { print $2; exit }' \
    dv/known_failures.txt 2>/dev/null
}

# A failing line is the first error the simulator printed, or the reason the
# runner stopped a test that printed none.
failing_line() {
  local log=$1 reason=$2 line
  line=$(grep -m 1 -E '%(Fatal|Error)' "$log" 2>/dev/null)
  echo "${line:-$reason}"
}

# a test's own +wall_seconds=N replaces the default wall-clock limit
wall_limit() {
  case " $1 " in
    *" +wall_seconds="*) sed -n 's/.*+wall_seconds=\([0-9]*\).*/\1/p' <<<"$1" ;;
    *) echo "${TEST_TIMEOUT:-600}" ;;
  esac
}

run_one() {
  local variant=$1 name=$2 args=$3 dir="$build/$1"
  local log="$dir/$name.log"
  if [ "$(cat "$dir/build.status" 2>/dev/null)" != ok ]; then
    echo "FAIL $variant/$name (build failed, see $dir/build.log)" >"$dir/$name.result"; return
  fi
  local limit
  limit=$(wall_limit "$args")
  local cover=()
  if [ "$coverage" = 1 ]; then
    rm -f "$dir/$name.dat"
    cover=(+verilator+coverage+file+"$dir/$name.dat")
  fi
  # lines that share a +test= name run side by side, so each gets its own
  # folder for the sort script's files
  mkdir -p "$dir/$name.sort"
  local start=$SECONDS TIMEFORMAT='%U %S'
  # shellcheck disable=SC2086
  { time timeout "$limit" "$dir/obj/sim" $args +test="$name" +sort_dir="$dir/$name.sort" \
    +verilator+rand+reset+2 "${cover[@]}" >"$log" 2>&1; } 2>"$dir/$name.cpu"
  local rc=$? took=$((SECONDS - start))
  echo "$took" >"$dir/$name.seconds"
  if [ $rc -eq 0 ] && [ "$(grep -v '^- ' "$log" | grep -v '^\s*$' | tail -n 1)" = "TEST PASSED" ]; then
    echo "PASS $variant/$name" >"$dir/$name.result"; return
  fi

  # failure, known only with the expected message
  local reason="rc $rc, see $log" expected line
  [ $rc -eq 124 ] && reason="wall-clock time-out"
  expected=$(known_message "$variant/$name")
  line=$(failing_line "$log" "$reason")
  if [ -n "$expected" ] && grep -qE -- "$expected" <<<"$line"; then
    echo "KNOWN $variant/$name ($reason): $line" >"$dir/$name.result"
  elif [ -n "$expected" ]; then
    echo "FAIL $variant/$name ($reason): listed as known with \"$expected\", failed with: $line" \
      >"$dir/$name.result"
  else
    echo "FAIL $variant/$name ($reason): $line" >"$dir/$name.result"
  fi
}

# ----------------------------------------------------------------------------
# build and run in one pool of jobs
# ----------------------------------------------------------------------------
# A variant's tests start as soon as its own build ends, so the unit tests and
# the small build's tests run while the large top level still compiles. Every
# build starts before any test, in list order, and the ready test with the
# longest wall-clock limit goes next, to keep long tests off the end of the run.
work=()
order=0
for entry in "${variants[@]}"; do
  list=${entry%%:*}; variant=${entry##*:}
  while IFS=$'\t' read -r name args; do
    rm -f "$build/$variant/$name.result"
    work+=("$(wall_limit "$args")"$'\t'"$order"$'\t'"$variant"$'\t'"$name"$'\t'"$args")
    order=$((order + 1))
  done < <(selected "$list")
done
mapfile -t work < <(printf '%s\n' "${work[@]}" | sort -t $'\t' -k1,1nr -k2,2n)

declare -A running=() built=()
next_build=0
while true; do
  while [ ${#running[@]} -lt "$jobs" ]; do
    if [ "$next_build" -lt ${#variants[@]} ]; then
      entry=${variants[$next_build]}
      next_build=$((next_build + 1))
      build_one "$entry" &
      running[$!]="build ${entry##*:}"
      continue
    fi
    ready=""
    for index in "${!work[@]}"; do
      IFS=$'\t' read -r _ _ variant name args <<<"${work[$index]}"
      if [ -n "${built[$variant]:-}" ]; then ready=$index; break; fi
    done
    [ -n "$ready" ] || break
    unset "work[$ready]"
    run_one "$variant" "$name" "$args" &
    running[$!]=test
  done
  [ ${#running[@]} -gt 0 ] || break
  wait -n -p finished
  kind=${running[$finished]}
  unset "running[$finished]"
  [[ $kind == build* ]] && built[${kind#build }]=1
done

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
      KNOWN*) known=$((known + 1)); echo "$result" ;;
      *) failed=$((failed + 1)); echo "$result" ;;
    esac
  done < <(selected "$list")
done
echo "known failing (listed in dv/known_failures.txt, expected message seen): $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
