#!/usr/bin/env bash
# Applies mutants of dv/mutants/mutants.tsv to copies of rtl/ and runs each one's test.
# Usage: dv/mutants/run.sh [ID ...]   (no ID runs every row, or the rows of MUTANT_UNITS when set)
# Only a failing testbench kills a mutant: a FAIL line from a check, a bound assertion or the
# cycle watchdog, or the assertion message of a unit testbench that stops on it. A build
# error, a crash or a wall-clock timeout does not.
set -u
# The makes below take their job counts from here, never from a make that runs this script.
unset MAKEFLAGS MFLAGS MAKELEVEL

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
work=${MUTANT_WORK:-$root/build/mutants}
source_dir=${MUTANT_SOURCE:-$root}  # tree whose rtl/, dv/ and Makefile are copied
timeout_s=${MUTANT_TIMEOUT:-600}
jobs=${MUTANT_JOBS:-3}
build_jobs=${MUTANT_BUILD_JOBS:-1}  # compile jobs of each mutant build
verilator=${VERILATOR:-verilator}
base=${MUTANT_BASE:-$work/base}  # unmutated tree whose objects every mutant build starts from
[ -d "$base" ] && base=$(cd "$base" && pwd)
base_build=${MUTANT_BASE_BUILD:-build}
case $base_build in /*) ;; *) base_build=$base/$base_build ;; esac
baseline_results=${MUTANT_BASELINE:-}  # results of make test on the base, which then need no rerun
export MUTANT_TABLE=$table MUTANT_WORK=$work MUTANT_SOURCE=$source_dir MUTANT_BASE=$base
export MUTANT_BASE_BUILD=$base_build

# TOP-LEVEL TEST NAMES AND SEEDS
top_cases() {
  sed -n 's/^[[:space:]]*\([a-z0-9_]*\):\([0-9]*\).*/\1 \2/p' "$source_dir/dv/top/test.mk"
}

# $1 test, prints killed, survived, timeout or error and the first FAIL line
run_top() {
  local test=$1 seed log rc
  seed=$(top_cases | awk -v t="$test" '$1 == t {print $2; exit}')
  if [ -z "$seed" ]; then echo "error no seed for $test in dv/top/test.mk"; return; fi
  log=${log_dir:-$dir}/run_${test}_${seed}.log
  timeout "$timeout_s" "${sim:-$dir/build/top/sim}" +test="$test" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > "$log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo "timeout $test"
  elif grep -q '^FAIL' "$log"; then
    echo "killed $(grep -m 1 '^FAIL' "$log" | cut -c 1-120)"
  elif grep -q '^PASS' "$log" && [ $rc -eq 0 ]; then
    echo "survived $test"
  else
    echo "error $test exit $rc without a verdict"
  fi
}

# $1 make target of a unit test, run in the copy with its own results file
run_unit() {
  local target=$1 results=$dir/build/test_results.txt log missing=0 verdict=""
  rm -f "$results"
  timeout "$timeout_s" make -C "$dir" --no-print-directory "$target" BUILD=build NUM="$build_jobs" \
    VERILATOR="$build_verilator" TEST_TIMEOUT="$timeout_s" > "$dir/make.log" 2>&1
  if [ $? -eq 124 ]; then echo "timeout $target"; return; fi
  grep -q '(no simulator' "$results" 2> /dev/null && missing=1
  for log in "$dir"/build/unit/*/*/run_*.log "$dir"/build/unit/*/run_*.log; do
    [ -f "$log" ] || continue
    if grep -q -E '^FAIL|Assertion failed' "$log"; then
      verdict="killed $(grep -m 1 -E '^FAIL|Assertion failed' "$log" | cut -c 1-120)"
      break
    fi
  done
  if [ -n "$verdict" ]; then
    echo "$verdict"
  elif [ $missing -eq 1 ]; then
    echo "build-error $target"
  elif grep -q '^FAIL' "$results" 2> /dev/null; then
    echo "timeout $target $(grep -m 1 '^FAIL' "$results" | cut -c 1-100)"
  elif grep -q '^PASS' "$results" 2> /dev/null; then
    echo "survived $target"
  else
    echo "error $target without a verdict"
  fi
}

# BASELINE OF ONE TOP-LEVEL TEST ON THE UNMUTATED BUILD
if [ "${1:-}" = "--base-top" ]; then
  dir=$base
  mkdir -p "$work/baseline"
  result=$(log_dir=$work/baseline sim=$base_build/top/sim run_top "$2")
  if [ "${result%% *}" = "survived" ]; then echo "PASS $2"; else echo "FAIL $2 $result"; fi
  exit 0
fi

# ONE MUTANT
if [ "${1:-}" = "--one" ]; then
  id=$2
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then echo "$id error unknown row"; exit 0; fi
  IFS=$'\t' read -r _ _ file line op old new test <<< "$row"
  # MUTANT_TEST runs the row against another test, to check a kill at a second level.
  test=${MUTANT_TEST:-$test}

  # Proved equivalent to the design by eqy, or a waived survivor, so there is nothing to run.
  if [ "$test" = "equivalent" ] || [ "$test" = "waived" ]; then
    echo "$id $test $file:$line $op"
    exit 0
  fi

  # A kill means nothing when the test already fails on the unmutated design.
  if grep -q "^FAIL $test\b" "$work/baseline.txt" 2> /dev/null; then
    echo "$id error $test fails on the unmutated design"
    exit 0
  fi

  # Times are kept so that make finds the objects of the unmutated build up to date.
  dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -rp "$base/rtl" "$dir/rtl"
  cp -rp "$base/dv" "$dir/dv"
  ln -s "$source_dir/Makefile" "$dir/Makefile"
  build_verilator="$verilator -Wno-fatal"
  export MUTANT_BASE_ROOT=$base MUTANT_COPY_ROOT=$dir MUTANT_COPY_BUILD=$dir/build

  if ! where=$(python3 "$here/apply.py" "$dir/$file" "$line" "$old" "$new" 2> "$dir/apply.log"); then
    echo "$id stale $(cat "$dir/apply.log")"
    exit 0
  fi
  moved=""
  [ "$where" != "$line" ] && moved=" (moved to line $where)"

  if [ "${test#unit:}" != "$test" ]; then
    result=$(run_unit "${test#unit:}")
    echo "$id $result$moved"
    exit 0
  fi

  # Lint warnings of a deliberate fault do not stop its build.
  make -C "$dir" --no-print-directory top-build BUILD=build NUM="$build_jobs" VERILATOR="$build_verilator" \
    > "$dir/make.log" 2>&1
  if [ ! -x "$dir/build/top/sim" ]; then
    echo "$id build-error $file:$line $op"
    exit 0
  fi
  result=$(run_top "$test")

  # A survivor is run against every other top-level test, to name tests that would catch it.
  if [ "${result%% *}" = "survived" ] && [ -n "${MUTANT_SWEEP:-}" ]; then
    others=""
    for other in $(top_cases | awk '{print $1}'); do
      [ "$other" = "$test" ] && continue
      r=$(run_top "$other")
      [ "${r%% *}" = "killed" ] && others="$others $other"
    done
    [ -n "$others" ] && result="$result, caught by$others"
  fi
  echo "$id $result$moved"
  exit 0
fi

# EVERY MUTANT ASKED FOR
if [ $# -eq 0 ]; then
  if [ -n "${MUTANT_UNITS:-}" ]; then
    units=$(echo "$MUTANT_UNITS" | tr ' ' '|')
    set -- $(awk -F'\t' -v u="^rtl/($units)/" '/^M[0-9]/ && $3 ~ u {print $1}' "$table")
  else
    set -- $(awk -F'\t' '/^M[0-9]/ {print $1}' "$table")
  fi
fi
mkdir -p "$work"

# UNMUTATED BASE
# A copy of the tree, or the tree itself with MUTANT_BASE=., is built once, and every test
# named by the rows runs on it first.
if [ "$base" != "$source_dir" ] && { ! diff -rq "$source_dir/rtl" "$base/rtl" > /dev/null 2>&1 ||
  ! diff -rq -x mutants "$source_dir/dv" "$base/dv" > /dev/null 2>&1; }; then
  rm -rf "$base"
  mkdir -p "$base"
  cp -rp "$source_dir/rtl" "$source_dir/dv" "$base/"
  ln -s "$source_dir/Makefile" "$base/Makefile"
fi
tests=$(for id in "$@"; do
  awk -F'\t' -v id="$id" '$1 == id {print $8}' "$table"
done | sed "s/.*/${MUTANT_TEST:-&}/" | grep -v -x -e equivalent -e waived | sort -u)
# A test that passed in the given results of make test on the base is not run again.
# The build folder is named as make test names it, so that Verilator sees the same command.
base_make() {
  make -C "$base" --no-print-directory "$@" BUILD="${base_build#"$base"/}" NUM="$jobs" VERILATOR="$verilator" \
    TEST_RESULTS="$work/baseline_units.txt" >> "$work/base_make.log" 2>&1
}
base_passed() {
  [ -n "$baseline_results" ] && [ -f "$baseline_results" ] || return 1
  case $1 in
    unit:test-*)
      local unit=${1#unit:test-}
      grep -q "^PASS $unit/" "$baseline_results" && ! grep -q -E "^(FAIL|XFAIL) $unit/" "$baseline_results"
      ;;
    *) grep -q "^PASS top/$1 seed=" "$baseline_results" ;;
  esac
}
: > "$work/baseline_units.txt"
: > "$work/baseline.txt"
: > "$work/base_make.log"
for test in $tests; do
  if base_passed "$test"; then
    echo "PASS $test (make test)" >> "$work/baseline.txt"
    continue
  fi
  case $test in
    unit:*)
      base_make "${test#unit:}"
      if grep -q '^FAIL' "$work/baseline_units.txt" || ! grep -q '^PASS' "$work/baseline_units.txt"; then
        echo "FAIL $test" >> "$work/baseline.txt"
      else
        echo "PASS $test" >> "$work/baseline.txt"
      fi
      : > "$work/baseline_units.txt"
      ;;
  esac
done
# The base build is made in any case, which costs only a link when make test has built it.
top_tests=$(echo "$tests" | grep -v '^unit:')
if [ -n "$top_tests" ]; then
  base_make top-build
  for test in $top_tests; do
    base_passed "$test" || echo "$test"
  done | xargs -r -P "$jobs" -n 1 "$0" --base-top >> "$work/baseline.txt"
fi
grep '^FAIL' "$work/baseline.txt"

printf '%s\n' "$@" | xargs -P "$jobs" -n 1 "$0" --one | tee "$work/results.txt"
killed=$(grep -c '^M[0-9]* killed' "$work/results.txt" || true)
echo "$killed of $# mutants killed"
