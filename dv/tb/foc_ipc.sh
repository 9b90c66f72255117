#!/usr/bin/env bash
# IPC of the fixed-point FOC step against its target, as a result line.
# Usage: dv/tb/foc_ipc.sh RUN_RESULT LOG TARGET RESULT_FILE
# Prints the figures and writes PASS or FAIL foc_ipc to RESULT_FILE. It exits
# 0 whenever the result file was written, and the result line decides.
set -uo pipefail

run_result="$1"
log="$2"
target="$3"
result="$4"

rm -f "$result"

if ! [[ "$target" =~ ^[0-9]+(\.[0-9]+)?$ ]]; then
  echo "ipc: target '$target' is not a number"
  echo "FAIL foc_ipc (target '$target' is not a number)" > "$result"
  exit 0
fi

if ! grep -q '^PASS' "$run_result" 2>/dev/null; then
  echo "ipc: the FOC run failed, no figure"
  echo "FAIL foc_ipc (the FOC run failed, no figure)" > "$result"
  exit 0
fi

if [ ! -f "$log" ]; then
  echo "ipc: no log of the FOC run"
  echo "FAIL foc_ipc (no log of the FOC run)" > "$result"
  exit 0
fi

# Dump words of foc_measure: steps, cycles, instructions, errors, BTIC
# misses, mispredicts and jalr
awk -v target="$target" -v result="$result" '
  /^ams_tb: dump/ {
    if ($5 !~ /^[0-9]+$/) bad = 1
    value[n++] = $5
  }
  END {
    if (n != 6 || bad || value[0] == 0 || value[1] == 0) {
      print "ipc: no measurement in the log"
      print "FAIL foc_ipc (no measurement in the log)" > result
      exit 0
    }
    ipc = value[2] / value[1]
    met = ipc >= target + 0
    printf "ipc: %d FOC steps, %d instructions in %d cycles, IPC %.3f (target %.2f, %s)\n", \
      value[0], value[2], value[1], ipc, target, met ? "met" : "missed"
    printf "ipc: in the steps, %d BTIC misses and %d mispredicts or jalr\n", value[4], value[5]
    printf "%s foc_ipc (IPC %.3f, target %s)\n", met ? "PASS" : "FAIL", ipc, target > result
  }' "$log"
