#!/usr/bin/env bash
# Draw one-line RTL faults and append them to dv/mutants/mutants.tsv.
# Usage: dv/mutants/draw.sh [-n COUNT] [-s SEED] [UNIT ...]   (run from the repository root)
set -euo pipefail

count=30
seed=amidships
while getopts "n:s:" option; do
  case "$option" in
    n) count="$OPTARG" ;;
    s) seed="$OPTARG" ;;
    *) echo "usage: $0 [-n COUNT] [-s SEED] [UNIT ...]" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))

table=dv/mutants/mutants.tsv
[ -d rtl ] || { echo "draw: run from the repository root" >&2; exit 2; }
command -v openssl >/dev/null || { echo "draw: openssl is needed for the seeded random source" >&2; exit 2; }

# Units are the folders under rtl/ with committed sources, shared code excluded
if [ $# -gt 0 ]; then
  units=("$@")
else
  units=()
  while IFS= read -r unit; do
    case "$unit" in pkg | lib | lint) continue ;; esac
    units+=("$unit")
  done < <(git ls-files 'rtl/*/*.sv' | cut -d/ -f2 | LC_ALL=C sort -u)
fi

for unit in "${units[@]}"; do
  [ -d "rtl/$unit" ] || { echo "draw: no unit rtl/$unit" >&2; exit 2; }
done

# Fixed byte stream for shuf, the same on every machine for one seed and tag
random_bytes() {
  openssl enc -aes-256-ctr -md sha256 -nosalt -pass "pass:$seed:$1" </dev/zero 2>/dev/null
}

work="$(mktemp -d)"
trap 'rm -rf "$work"' EXIT

if [ ! -f "$table" ]; then
  printf 'id\tfile\tline\told\tnew\ttest\n' >"$table"
fi

# Fault operators, tried in a fixed order from a drawn start
cat >"$work/mutate.awk" <<'AWK'
function match_paren(text, open,    depth, i, c) {
  depth = 0
  for (i = open; i <= length(text); i++) {
    c = substr(text, i, 1)
    if (c == "(") depth++
    if (c == ")") { depth--; if (depth == 0) return i }
  }
  return 0
}

function replace_first(text, old, new,    position) {
  position = index(text, old)
  if (position == 0) return ""
  return substr(text, 1, position - 1) new substr(text, position + length(old))
}

# Invert the condition of an if
function invert_condition(text,    start, finish) {
  start = index(text, "if (")
  if (start == 0) return ""
  finish = match_paren(text, start + 3)
  if (finish == 0) return ""
  return substr(text, 1, start + 3) "!(" substr(text, start + 4, finish - start - 4) "))" substr(text, finish + 1)
}

function swap_and_or(text) {
  if (index(text, "&&")) return replace_first(text, "&&", "||")
  if (index(text, "||")) return replace_first(text, "||", "&&")
  return ""
}

function equal_not_equal(text) {
  if (index(text, "===") || index(text, "!==")) return ""
  if (index(text, " == ")) return replace_first(text, " == ", " != ")
  if (index(text, " != ")) return replace_first(text, " != ", " == ")
  return ""
}

function plus_minus(text) {
  if (index(text, " + ")) return replace_first(text, " + ", " - ")
  if (index(text, " - ")) return replace_first(text, " - ", " + ")
  return ""
}

# Add one to the first sized or bare decimal constant outside a select or a replication
function constant_off_by_one(text,    i, c, previous, depth, j, digits, width, value, limit) {
  depth = 0
  for (i = 1; i <= length(text); i++) {
    c = substr(text, i, 1)
    if (c == "[") depth++
    if (c == "]") depth--
    previous = (i > 1) ? substr(text, i - 1, 1) : " "
    if (depth > 0 || c !~ /[0-9]/ || previous ~ /[A-Za-z0-9_$.`']/) continue
    j = i
    while (j <= length(text) && substr(text, j, 1) ~ /[0-9]/) j++
    digits = substr(text, i, j - i)
    if (substr(text, j, 2) == "'d") {
      width = digits + 0
      i = j + 2
      j = i
      while (j <= length(text) && substr(text, j, 1) ~ /[0-9]/) j++
      if (j == i || width > 30) return ""
      value = substr(text, i, j - i) + 0
      limit = 2 ^ width
      value = (value + 1 < limit) ? value + 1 : value - 1
      return substr(text, 1, i - 1) value substr(text, j)
    }
    if (substr(text, j, 1) ~ /[A-Za-z_'{]/) continue
    return substr(text, 1, i - 1) (digits + 1) substr(text, j)
  }
  return ""
}

function flip_bit_constant(text) {
  if (index(text, "1'b0")) return replace_first(text, "1'b0", "1'b1")
  if (index(text, "1'b1")) return replace_first(text, "1'b1", "1'b0")
  return ""
}

# Remove the last "&& term" of an expression
function drop_enable_term(text,    position, next_position, i, c, depth, stop) {
  position = 0
  next_position = index(text, "&&")
  while (next_position) {
    position += next_position
    next_position = index(substr(text, position + 2), "&&")
    if (next_position) next_position += 1
  }
  if (position == 0) return ""
  depth = 0
  stop = length(text) + 1
  for (i = position + 2; i <= length(text); i++) {
    c = substr(text, i, 1)
    if (c == "(" || c == "[" || c == "{") depth++
    if (c == ")" || c == "]" || c == "}") {
      if (depth == 0) { stop = i; break }
      depth--
    }
    if (depth == 0 && (c == ";" || c == "?" || c == "," || substr(text, i, 2) == "||")) { stop = i; break }
  }
  while (position > 1 && substr(text, position - 1, 1) == " ") position--
  while (stop > position && substr(text, stop - 1, 1) == " ") stop--
  return substr(text, 1, position - 1) substr(text, stop)
}

function drop_negation(text,    i, c) {
  for (i = 1; i <= length(text); i++) {
    c = substr(text, i, 1)
    if (c == "!" && substr(text, i + 1, 1) != "=") return substr(text, 1, i - 1) substr(text, i + 1)
  }
  if (index(text, "~")) return replace_first(text, "~", "")
  return ""
}

function relational(text) {
  if (index(text, " >= ")) return replace_first(text, " >= ", " > ")
  if (index(text, " > ")) return replace_first(text, " > ", " >= ")
  return ""
}

function mutate(text, operator) {
  if (operator == 0) return invert_condition(text)
  if (operator == 1) return swap_and_or(text)
  if (operator == 2) return equal_not_equal(text)
  if (operator == 3) return plus_minus(text)
  if (operator == 4) return constant_off_by_one(text)
  if (operator == 5) return flip_bit_constant(text)
  if (operator == 6) return drop_enable_term(text)
  if (operator == 7) return drop_negation(text)
  return relational(text)
}
AWK
operator_count=9

cat >"$work/apply.awk" <<'AWK'
BEGIN {
  text = ENVIRON["TEXT"]
  comment = ""
  if (index(text, "//")) {
    comment = substr(text, index(text, "//"))
    text = substr(text, 1, index(text, "//") - 1)
  }
  new = mutate(text, ENVIRON["OPERATOR"] + 0)
  if (new != "") print new comment
}
AWK

# Candidate lines: statements with an operator, a condition or a constant
cat >"$work/candidates.awk" <<'AWK'
function is_control(text,    target) {
  if (text ~ /(^|[^A-Za-z0-9_])(if|case) \(/ || index(text, "?")) return 1
  target = text
  sub(/(<=| = ).*/, "", target)
  return target ~ /(valid|_en|en_|req|gnt|grant|_we|kill|flush|stall|state|busy|done|ready|block|hit|sel|freeze|redirect|issue|ack|start|abort|mode|lock|pend|count|ptr)/
}

FNR == 1 { in_block = 0; depth = 0 }

{
  text = $0

  # Simulation-only branches of SYNTHESIS guards
  if (text ~ /^[ ]*`ifndef SYNTHESIS/) { depth++; skip[depth] = 1; next }
  if (text ~ /^[ ]*`ifdef SYNTHESIS/) { depth++; skip[depth] = 0; next }
  if (text ~ /^[ ]*`ifn?def /) { depth++; skip[depth] = skip[depth - 1]; next }
  if (text ~ /^[ ]*`else/) { if (depth > 0) skip[depth] = !skip[depth]; next }
  if (text ~ /^[ ]*`endif/) { if (depth > 0) depth--; next }
  if (depth > 0 && skip[depth]) next

  # Comments
  if (in_block) { if (index(text, "*/")) in_block = 0; next }
  if (text ~ /^[ ]*\/\*/) { if (!index(text, "*/")) in_block = 1; next }
  if (index(text, "//")) code = substr(text, 1, index(text, "//") - 1); else code = text
  if (code ~ /^[ ]*$/ || code ~ /^[ ]*[`)]/) next

  # Statements only
  if (index(text, "\t") || index(text, "$") || index(text, "\"")) next
  if (code ~ /^[ ]*(input|output|inout|logic|wire|reg|bit|int|parameter|localparam|module|endmodule|import|typedef|function|endfunction|task|endtask|package|endpackage|bind|genvar|end|begin|default:|always|initial|assert|assume|cover|property|endproperty|sequence)([^A-Za-z0-9_]|$)/) next
  if (code !~ /(assign |<=| = |if \(|case \(|\?|^[ ]*\.[A-Za-z_]+ *\(.*[^A-Za-z0-9_ ].*\))/) next

  # Reset branches and enum encodings are left alone
  if (code ~ /if \(!?[A-Za-z_]*rst_n/) next
  if (code ~ /^[ ]*[A-Z][A-Z0-9_]* *= [^;]*$/) next

  applicable = 0
  for (operator = 0; operator < operator_count; operator++) {
    if (mutate(code, operator) != "") { applicable = 1; break }
  }
  if (!applicable) next

  print (is_control(code) ? "control" : "data") "\t" FILENAME "\t" FNR "\t" text
}
AWK

# Lines already drawn stay out
cut -f2,4 "$table" | tail -n +2 >"$work/taken"

for unit in "${units[@]}"; do
  files=()
  while IFS= read -r file; do
    files+=("$file")
  done < <(git ls-files "rtl/$unit/*.sv" | grep -v -e '_checker\.sv$' -e '_bind\.sv$' | LC_ALL=C sort)
  [ ${#files[@]} -gt 0 ] || continue
  awk -v operator_count="$operator_count" -f "$work/mutate.awk" -f "$work/candidates.awk" "${files[@]}" |
    awk -F'\t' -v taken_file="$work/taken" '
      BEGIN { while ((getline row < taken_file) > 0) taken[row] = 1 }
      !(($2 "\t" $4) in taken)' \
      >"$work/$unit.all"
  for kind in control data; do
    grep "^$kind"$'\t' "$work/$unit.all" | cut -f2- |
      shuf --random-source=<(random_bytes "$unit:$kind") >"$work/$unit.$kind" || true
  done
done

# Units in turn, control and data alternating
last_id="$(tail -n +2 "$table" | cut -f1 | sed 's/^M//' | sort -n | tail -n 1)"
next_id=$((10#${last_id:-0} + 1))
drawn=0
while [ "$drawn" -lt "$count" ]; do
  progress=0
  for unit in "${units[@]}"; do
    for kind in control data; do
      [ "$drawn" -lt "$count" ] || break
      list="$work/$unit.$kind"
      [ -s "$list" ] || list="$work/$unit.$([ "$kind" = control ] && echo data || echo control)"
      [ -s "$list" ] || continue
      row="$(head -n 1 "$list")"
      tail -n +2 "$list" >"$list.rest" && mv "$list.rest" "$list"
      IFS=$'\t' read -r file line text <<<"$row"
      start="$(shuf -i 0-$((operator_count - 1)) -n 1 --random-source=<(random_bytes "operator:$file:$line"))"
      new=""
      for step in $(seq 0 $((operator_count - 1))); do
        operator=$(((start + step) % operator_count))
        new="$(TEXT="$text" OPERATOR="$operator" awk -f "$work/mutate.awk" -f "$work/apply.awk")"
        [ -n "$new" ] && break
      done
      printf 'M%03d\t%s\t%s\t%s\t%s\t\n' "$next_id" "$file" "$line" "$text" "$new" >>"$table"
      next_id=$((next_id + 1))
      drawn=$((drawn + 1))
      progress=1
    done
  done
  [ "$progress" -eq 1 ] || break
done

echo "draw: $drawn rows added to $table"
