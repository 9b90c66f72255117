#!/usr/bin/env bash
# Check that a mutant row still names its line and that the shadow bind
# carries the row's new expression. Runs in a proof's work folder.
set -euo pipefail

id="$1"
bind="$2"
table=dv/mutants/mutants.tsv

row="$(awk -F'\t' -v id="$id" '$1 == id' "$table")"
if [ -z "$row" ]; then
  echo "check_row: no row $id in $table" >&2
  exit 1
fi
IFS=$'\t' read -r _ file line old new _ <<<"$row"

if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
  echo "check_row: line $line of $file is not the row's old text" >&2
  exit 1
fi

# The right-hand side of the mutated line, blanks squeezed
expression="$(echo "${new#*=}" | tr -s ' ' | sed 's/^ //')"
if ! tr -s ' \n' ' ' <"$bind" | grep -qF "$expression"; then
  echo "check_row: $bind does not carry '$expression'" >&2
  exit 1
fi
