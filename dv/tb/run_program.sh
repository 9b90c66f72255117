#!/usr/bin/env bash
# Runs one program on the top-level testbench and writes its result line.
# Usage: dv/tb/run_program.sh NAME HEX RESULT_FILE
# RUN_LABEL, when set, names the result line and the logs in place of NAME.
# The program's source may carry lines "tb-args: +plusarg ..." (extra plusargs,
# where @symbol stands for the symbol's address) and "tb-seeds: N ..."
# (simulator seeds, 1 by default).
set -uo pipefail

name="$1"
hex="$2"
result="$3"
: "${SIM:?}" "${RTL_SIM_FILES:?}" "${TB_FILES:?}" "${MODEL_C:?}"
: "${TB_PLUSARGS:=}"
nm="${RISCV_PREFIX:-riscv64-unknown-elf-}nm"
label="${RUN_LABEL:-$name}"
elf="${hex%.hex}.elf"
log_dir="$(dirname "$result")"
mkdir -p "$log_dir"

source_file=""
for candidate in dv/tests/cases/*/"$name".S dv/tests/cases/*/"$name".c "$(dirname "$hex")/gen/$name.S"; do
  if [ -f "$candidate" ]; then
    source_file="$candidate"
    break
  fi
done

plusargs=()
seeds=(1)
if [ -n "$source_file" ]; then
  while read -r word; do
    while [[ "$word" == *@* ]]; do
      symbol="${word#*@}"
      symbol="${symbol%%[,:]*}"
      address="$("$nm" "$elf" | awk -v s="$symbol" '$3 == s { print $1 }')"
      if [ -z "$address" ]; then
        echo "FAIL $label (symbol $symbol not found)" > "$result"
        exit 0
      fi
      word="${word/@$symbol/$address}"
    done
    plusargs+=("$word")
  done < <(sed -n 's/^.*tb-args: *//p' "$source_file" | tr ' ' '\n' | grep -v '^$')
  seed_line="$(sed -n 's/^.*tb-seeds: *//p' "$source_file" | head -1)"
  if [ -n "$seed_line" ]; then
    read -r -a seeds <<< "$seed_line"
  fi
fi

status="PASS"
reason=""
for seed in "${seeds[@]}"; do
  log="$log_dir/$label.seed$seed.log"
  # shellcheck disable=SC2086
  $SIM -f "$RTL_SIM_FILES" -f "$TB_FILES" $MODEL_C --top ams_tb --seed "$seed" \
    --random-init ams_top "+hex=$hex" "${plusargs[@]}" $TB_PLUSARGS > "$log" 2>&1
  code=$?
  if [ $code -ne 0 ] || ! grep -q "^ams_tb: PASS" "$log"; then
    status="FAIL"
    first_error="$(grep -m1 -E '^(ERROR|FATAL)|%Error|%Fatal|[Aa]ssertion' "$log" | cut -c1-200)"
    reason="${reason}seed $seed: exit $code${first_error:+, $first_error}; "
  fi
done

if [ "$status" = "PASS" ]; then
  echo "PASS $label" > "$result"
else
  echo "FAIL $label ($reason)" > "$result"
fi
