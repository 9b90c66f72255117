#!/usr/bin/env bash
# Prove a mutant row equivalent to the unmutated design with eqy: the gold
# side reads the repository's RTL, the gate side a copy with the row applied.
# Extra arguments go to the reader, such as a parameter of the top (-G N=V).
# Usage: formal/mutant/equiv_row.sh ID TOP FILE_LIST WORK_DIR [READER_ARGS...]
set -euo pipefail

id="$1"
top="$2"
list="$3"
work="$4"
shift 4
reader_args="$*"
table=dv/mutants/mutants.tsv

command -v eqy >/dev/null || { echo "equiv_row: eqy not found" >&2; exit 1; }
row="$(awk -F'\t' -v id="$id" '$1 == id' "$table")"
[ -n "$row" ] || { echo "equiv_row: no row $id in $table" >&2; exit 1; }
IFS=$'\t' read -r _ file line old new _ <<<"$row"

if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
  echo "equiv_row: line $line of $file is not the row's old text" >&2
  exit 1
fi

rm -rf "$work"
mkdir -p "$work/gate"
git ls-files -z rtl | tar --null -T - -cf - | tar -xf - -C "$work/gate"
NEW="$new" awk -v line="$line" 'NR == line { print ENVIRON["NEW"]; next } { print }' \
  "$file" >"$work/gate/$file"
if cmp -s "$file" "$work/gate/$file"; then
  echo "equiv_row: the row changes nothing in $file" >&2
  exit 1
fi

# File lists with absolute paths, one for each side
root="$(pwd)"
sed "s#^#$root/#" "$list" >"$work/gold_list.f"
sed "s#^#$work/gate/#" "$list" >"$work/gate_list.f"

cat >"$work/$id.eqy" <<CONFIG
[gold]
read_slang -f $work/gold_list.f --top $top $reader_args
prep -flatten -top $top

[gate]
read_slang -f $work/gate_list.f --top $top $reader_args
prep -flatten -top $top

[strategy sat]
use sat
depth 5
CONFIG
status=0
(cd "$work" && eqy -f -d run "$id.eqy") >"$work/eqy.log" 2>&1 || status=$?
if [ "$status" -eq 0 ] && grep -q "Successfully proved" "$work/eqy.log"; then
  echo "$id: proved equivalent to the unmutated design"
else
  tail -n 20 "$work/eqy.log"
  echo "$id: not proved equivalent ($work/eqy.log)" >&2
  exit 1
fi
