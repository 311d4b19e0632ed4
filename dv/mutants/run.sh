#!/usr/bin/env bash
# Applies mutants of dv/mutants/mutants.tsv to copies of rtl/ and runs each one's test.
# Usage: dv/mutants/run.sh [ID ...]   (no ID runs every row)
# Only a failing testbench kills a mutant. A build error, a crash or a timeout does not.
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/mutants.tsv}
work=$root/build/mutants
timeout_s=${MUTANT_TIMEOUT:-600}
jobs=${MUTANT_JOBS:-$(( ($(nproc) + 1) / 2 ))}

# ONE MUTANT
if [ "${1:-}" = "--one" ]; then
  id=$2
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then echo "$id unknown"; exit 0; fi
  IFS=$'\t' read -r _ _ file line op old new test <<< "$row"
  dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  cp -r "$root/dv" "$dir/dv"
  ln -s "$root/Makefile" "$dir/Makefile"

  if ! python3 "$here/apply.py" "$dir/$file" "$line" "$old" "$new"; then
    echo "$id stale ($file:$line no longer holds the old text)"
    exit 0
  fi

  # Lint warnings of a deliberate fault do not stop its build.
  make -C "$dir" --no-print-directory top-build BUILD=build TOP_EXTRA_VFLAGS=-Wno-fatal > "$dir/make.log" 2>&1
  if [ ! -x "$dir/build/top/sim" ]; then
    echo "$id build-error ($file:$line $op)"
    exit 0
  fi

  seed=$(sed -n "s/^[[:space:]]*$test:\([0-9]*\).*/\1/p" "$root/dv/top/test.mk" | head -n 1)
  log=$dir/run_${test}_${seed}.log
  timeout "$timeout_s" "$dir/build/top/sim" +test="$test" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo "$id timeout ($test, $file:$line $op)"
  elif grep -q '^FAIL' "$log"; then
    echo "$id killed ($test: $(grep -m 1 '^FAIL' "$log" | cut -c 1-120))"
  elif grep -q '^PASS' "$log" && [ $rc -eq 0 ]; then
    echo "$id survived ($test, $file:$line $op)"
  else
    echo "$id error (exit $rc without a verdict, see $log)"
  fi
  exit 0
fi

# EVERY MUTANT ASKED FOR
if [ $# -eq 0 ]; then
  set -- $(awk -F'\t' '/^M[0-9]/ {print $1}' "$table")
fi
mkdir -p "$work"
printf '%s\n' "$@" | MUTANT_TABLE=$table xargs -P "$jobs" -n 1 "$0" --one | tee "$work/results.txt"
killed=$(grep -c ' killed' "$work/results.txt" || true)
echo "$killed of $# mutants killed"
