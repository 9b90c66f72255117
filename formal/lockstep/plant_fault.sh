#!/usr/bin/env bash
# Plant one fault of ams_lockstep_fault.sv in a copy of the tree: the real
# unit is renamed and the wrapper takes its name. Runs in the copy.
set -euo pipefail

fault="$1"
name="FAULT_${fault^^}"
unit=rtl/lockstep/ams_lockstep.sv
wrapper=formal/lockstep/ams_lockstep_fault.sv

if ! grep -qE '^module ams_lockstep([^_A-Za-z0-9]|$)' "$unit"; then
  echo "plant_fault: no module ams_lockstep in $unit" >&2
  exit 1
fi
if ! grep -qE "^ +$name,?$" "$wrapper"; then
  echo "plant_fault: no fault $fault in $wrapper" >&2
  exit 1
fi

sed -i -E 's/^module ams_lockstep([^_A-Za-z0-9]|$)/module ams_lockstep_unfaulted\1/' "$unit"
sed -i -E "s/FAULT = FAULT_NONE/FAULT = $name/" "$wrapper"

# Both edits must have landed, or the run would test the unfaulted unit
if ! grep -qE '^module ams_lockstep_unfaulted([^_A-Za-z0-9]|$)' "$unit" \
    || grep -qE '^module ams_lockstep([^_A-Za-z0-9]|$)' "$unit"; then
  echo "plant_fault: renaming the unit in $unit failed" >&2
  exit 1
fi
if ! grep -qF "FAULT = $name" "$wrapper"; then
  echo "plant_fault: fault $fault not selected in $wrapper" >&2
  exit 1
fi
