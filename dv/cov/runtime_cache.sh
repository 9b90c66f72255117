#!/usr/bin/env bash
# Compiler wrapper for the coverage builds: Verilator's own library sources
# compile once for all testbenches.
# Usage: COV_RUNTIME_CACHE=DIR dv/cov/runtime_cache.sh COMPILER ARGS... SOURCE
# Every other source compiles as usual. A library object is kept under a key
# of the command line, the compiler's version and the library's text, and
# copied with its dependency file to each build that asks for it again.
set -euo pipefail

source_file="${*: -1}"
library_dir="$(dirname "$source_file")"
if [ -z "${COV_RUNTIME_CACHE:-}" ] || [[ "$source_file" != *.cpp ]] || \
   [ ! -f "$library_dir/verilated.h" ] || [ "$library_dir" -ef . ]; then
  exec "$@"
fi

# Object name and the command without it
object=""
words=()
previous=""
for word in "$@"; do
  if [ "$previous" = "-o" ]; then
    object="$word"
  elif [ "$word" != "-o" ]; then
    words+=("$word")
  fi
  previous="$word"
done
[ -n "$object" ] || exec "$@"

# The testbench's name goes to every source as a define. The library never
# reads it, so it stays out of the key, unless the library starts to.
key_words=()
prefix_free=1
grep -rqs --include='*.cpp' --include='*.h' VM_PREFIX "$library_dir" && prefix_free=0
for word in "${words[@]}"; do
  if [ "$prefix_free" = 1 ] && [[ "$word" == -DVM_PREFIX=* || "$word" == -DVM_PREFIX_INCLUDE=* ]]; then
    continue
  fi
  key_words+=("$word")
done

key="$( {
  printf '%s\n' "${key_words[@]}" "$object"
  "$1" --version
  find "$library_dir" -type f \( -name '*.cpp' -o -name '*.h' \) -print0 | sort -z | xargs -0 cat
} | sha256sum | cut -c1-32)"

mkdir -p "$COV_RUNTIME_CACHE"
entry="$COV_RUNTIME_CACHE/$key"
depend="${object%.o}.d"

# The first build compiles, the others wait for it and copy
exec 9>"$entry.lock"
flock 9
if [ ! -f "$entry.o" ]; then
  "$@"
  cp "$object" "$entry.o.partial"
  if [ -f "$depend" ]; then
    cp "$depend" "$entry.d"
  fi
  mv "$entry.o.partial" "$entry.o"
else
  cp "$entry.o" "$object"
  if [ -f "$entry.d" ]; then
    cp "$entry.d" "$depend"
  fi
fi
