#!/usr/bin/env bash
# Write a copy of a mutant row's file with the row applied and its module
# renamed, for a proof that sets the mutated unit beside the real one.
# Usage: formal/mutant/apply_row.sh ID NEW_MODULE OUT_FILE
set -euo pipefail

id="$1"
module="$2"
out="$3"
table=dv/mutants/mutants.tsv

row="$(awk -F'\t' -v id="$id" '$1 == id' "$table")"
[ -n "$row" ] || { echo "apply_row: no row $id in $table" >&2; exit 1; }
IFS=$'\t' read -r _ file line old new _ <<<"$row"

if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
  echo "apply_row: line $line of $file is not the row's old text" >&2
  exit 1
fi

base="$(basename "$file" .sv)"
NEW="$new" awk -v line="$line" 'NR == line { print ENVIRON["NEW"]; next } { print }' "$file" |
  sed -E "s/^module ${base}\b/module ${module}/" >"$out"
if ! grep -q "^module ${module}\b" "$out"; then
  echo "apply_row: module $base not found in $file" >&2
  exit 1
fi
if diff -q <(sed -E "s/^module ${module}\b/module ${base}/" "$out") "$file" >/dev/null; then
  echo "apply_row: the row changes nothing in $file" >&2
  exit 1
fi
