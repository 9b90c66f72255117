#!/usr/bin/env bash
# Runs a Verilator coverage binary with the arguments of tools/sim.
# Usage: COVERAGE_BINARY=PATH COVERAGE_DATA=DIR [COVERAGE_ASSERT_FROM=T] dv/cov/sim_coverage.sh -f FILES.f [model.c] --top TOP [--seed N] [--random-init MODULE] [+plusargs]
# The sources, file lists and top are already built into the binary, so they
# are skipped. Each run writes its own data file, named after the program
# image, the seed and a checksum of the plusargs, so runs side by side never
# share a file.
set -uo pipefail

: "${COVERAGE_BINARY:?}" "${COVERAGE_DATA:?}"

seed=1
random_init=0
plusargs=()
image="run"
while [ $# -gt 0 ]; do
  case "$1" in
    -f | --top) shift 2 ;;
    --seed) seed="$2"; shift 2 ;;
    --random-init) random_init=1; shift 2 ;;
    +hex=*) image="$(basename "${1#+hex=}" .hex)"; plusargs+=("$1"); shift ;;
    +*) plusargs+=("$1"); shift ;;
    *) shift ;;
  esac
done

if [ ! -x "$COVERAGE_BINARY" ]; then
  echo "sim_coverage: no binary $COVERAGE_BINARY" >&2
  exit 2
fi

checksum="$(printf '%s\n' "${plusargs[@]}" "$seed" "$random_init" | cksum | cut -d' ' -f1)"
mkdir -p "$COVERAGE_DATA"
data="$COVERAGE_DATA/$image.seed$seed.$checksum.dat"

# A random start means random values in every variable of the model, as the
# team simulator gives the design under --random-init
reset_mode=0
if [ "$random_init" = 1 ]; then
  reset_mode=2
fi

exec "$COVERAGE_BINARY" "+verilator+seed+$seed" "+verilator+rand+reset+$reset_mode" \
  "+coverage_assert_from=${COVERAGE_ASSERT_FROM:-0}" "+verilator+coverage+file+$data" "${plusargs[@]}"
