#!/usr/bin/env bash
# The hart reset path check on three small netlists, each with a known verdict.
# Usage: syn/reset_paths_test/run.sh BUILD_DIR
set -uo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
out="$1"
mkdir -p "$out"

# The blocked netlist with the checker's block net under another name
sed 's/\\gen_lockstep\.checker_block_q\[1\] /\\gen_lockstep.other_block /g' "$here/blocked.v" > "$out/renamed.v"
grep -q 'other_block' "$out/renamed.v" || { echo "reset-paths-test: renamed netlist not made" >&2; exit 1; }

check() {
  local case="$1" netlist="$2"
  RESET_PATHS_NETLIST="$netlist" RESET_PATHS_REPORT="$out/$case.rpt" RESET_PATHS_TOP=ams_top \
    RESET_PATHS_SDC="$here/test.sdc" sta -no_init -no_splash -exit "$here/../reset_paths.tcl" > "$out/$case.log" 2>&1
  echo $?
}

# Expected: exit code, result, unblocked paths, and the endpoint and failure lines
expect() {
  local case="$1" code="$2" want_code="$3" result="$4" unblocked="$5" lines="$6"
  local report="$out/$case.rpt" got
  if [ ! -f "$report" ] || [ "$(tail -n 1 "$report")" != "section end" ]; then
    echo "reset-paths-test: $case: no whole report" >&2
    return 1
  fi
  got="$(grep -E '^(endpoint|failure) ' "$report" | sort)"
  if [ "$code" != "$want_code" ] || ! grep -qx "result $result" "$report" ||
     ! grep -qx "unblocked_paths $unblocked" "$report" || [ "$got" != "$(printf '%s\n' "$lines" | sort)" ]; then
    echo "reset-paths-test: $case: exit $code, expected $want_code, report:" >&2
    grep -vE '^(section|path) ' "$report" >&2
    return 1
  fi
  echo "reset-paths-test: $case: $result as expected"
}

status=0
expect blocked "$(check blocked "$here/blocked.v")" 0 pass 0 "" || status=1
expect open "$(check open "$here/open.v")" 1 fail 2 \
"endpoint gen_lockstep.u_lockstep.u_out_line.checker_cmp_q paths 1 first_reset_flop gen_lockstep.u_checker_core.x_q
endpoint sleep_o paths 1 first_reset_flop u_core.x_q
failure 2 unblocked paths" || status=1
# Without its block net the checker's compare input is open as well
expect renamed "$(check renamed "$out/renamed.v")" 1 fail 1 \
"endpoint gen_lockstep.u_lockstep.u_out_line.checker_cmp_q paths 1 first_reset_flop gen_lockstep.u_checker_core.x_q
failure block net gen_lockstep.checker_block_q[1] of gen_lockstep.u_checker_core missing
failure 1 unblocked paths" || status=1
exit $status
