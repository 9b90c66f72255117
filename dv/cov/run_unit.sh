#!/usr/bin/env bash
# Runs a unit testbench's Verilator coverage binary once and writes its result line.
# Usage: dv/cov/run_unit.sh RESULT BINARY DATA SEED RANDOM CHECK [+plusargs]
# RANDOM 1 gives every variable a random start. CHECK names what the log must
# show besides a zero exit code: passed ("1 passed, 0 failed"), debug
# ("tb_debug: PASS") or exit (nothing more).
set -uo pipefail

result="$1"
binary="$2"
data="$3"
seed="$4"
random="$5"
check="$6"
shift 6

name="$(basename "$result" .result)"
log="${result%.result}.log"
mkdir -p "$(dirname "$result")" "$(dirname "$data")"

if [ ! -x "$binary" ]; then
  echo "FAIL $name (no binary $binary)" > "$result"
  exit 0
fi

reset_mode=0
if [ "$random" = 1 ]; then
  reset_mode=2
fi

"$binary" "+verilator+seed+$seed" "+verilator+rand+reset+$reset_mode" \
  "+coverage_assert_from=${COVERAGE_ASSERT_FROM:-0}" "+verilator+coverage+file+$data" "$@" \
  > "$log" 2>&1
code=$?

case "$check" in
  passed) pass_line="1 passed, 0 failed" ;;
  debug) pass_line="tb_debug: PASS" ;;
  *) pass_line="" ;;
esac

if [ $code -ne 0 ]; then
  first_error="$(grep -m1 -E '%Error|%Fatal|ERROR|FATAL|[Aa]ssertion' "$log" | cut -c1-200)"
  echo "FAIL $name (exit $code${first_error:+, $first_error})" > "$result"
elif [ -n "$pass_line" ] && ! grep -q "^$pass_line" "$log"; then
  echo "FAIL $name (no \"$pass_line\" in the log)" > "$result"
elif [ ! -s "$data" ]; then
  echo "FAIL $name (no coverage data)" > "$result"
else
  echo "PASS $name" > "$result"
fi
