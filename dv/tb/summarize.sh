#!/usr/bin/env bash
# Summarizes result files against the known-failure list.
# Usage: dv/tb/summarize.sh KNOWN_FAILURES RESULT_FILE...
# Exits non-zero on a failure that is not listed; listed failures are
# reported apart, and so is a listed test that now passes.
set -uo pipefail

known_file="$1"
shift

declare -A known
if [ -f "$known_file" ]; then
  while read -r name reason; do
    [ -z "$name" ] && continue
    [[ "$name" == \#* ]] && continue
    known["$name"]="$reason"
  done < "$known_file"
fi

passed=0
failed=0
known_failed=0
for result in "$@"; do
  if [ ! -f "$result" ]; then
    echo "FAIL $(basename "$result" .result) (no result: the run did not finish)"
    failed=$((failed + 1))
    continue
  fi
  line="$(cat "$result")"
  name="$(echo "$line" | awk '{ print $2 }')"
  case "$line" in
    PASS*)
      passed=$((passed + 1))
      echo "$line"
      if [ -n "${known[$name]+x}" ]; then
        echo "NOTE $name passes but is listed as a known failure"
      fi
      ;;
    *)
      if [ -n "${known[$name]+x}" ]; then
        known_failed=$((known_failed + 1))
        echo "KNOWN $line"
        echo "      listed: ${known[$name]}"
      else
        failed=$((failed + 1))
        echo "$line"
      fi
      ;;
  esac
done

echo "known failures (not counted below): $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
