#!/usr/bin/env bash
# Rewrite $onehot and $onehot0 on plain names into $countones in the proof's
# own copy of the RTL, because the prover's SystemVerilog reader lacks both.
# A cast of '1 to a named type (name_t, name_e) is spelled out as a fill of
# the type's width, because that reader takes the literal as one bit there.
set -euo pipefail
q="'"
find rtl -name '*.sv' -print0 | xargs -0 sed -i -E \
  -e 's/\$onehot0\(([A-Za-z0-9_.]+)\)/($countones(\1) <= 1)/g' \
  -e 's/\$onehot\(([A-Za-z0-9_.]+)\)/($countones(\1) == 1)/g' \
  -e "s/\\b([A-Za-z_][A-Za-z0-9_]*_[et])${q}\\(${q}1\\)/\\1${q}({\$bits(\\1){1${q}b1}})/g"
if grep -rn '\$onehot' rtl --include='*.sv' | grep -v '_checker\.sv'; then
  echo "slang_compat: a \$onehot call is left that the rewrite does not cover" >&2
  exit 1
fi
