#!/usr/bin/env bash
# Apply rows of dv/mutants/mutants.tsv to a copy of the repository and run each row's test.
# Usage: dv/mutants/run.sh [ID ...]   (run from the repository root; no ID runs every row with a test)
set -uo pipefail

table=dv/mutants/mutants.tsv
build_dir="${BUILD_DIR:-build}"
mkdir -p "$build_dir/mutants"
work="$(cd "$build_dir/mutants" && pwd)"
[ -f "$table" ] || { echo "run: $table not found" >&2; exit 2; }
command -v verilator >/dev/null || { echo "run: verilator is needed for the build check" >&2; exit 2; }

# Copy of the tracked files
make_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  git ls-files -z | tar --null -T - -cf - | tar -xf - -C "$1"
}

# File list that builds the mutated file: MUTANT_FILELIST, its unit's list, or the full design
file_list() {
  local tree="$1" file="$2" list
  if [ -n "${MUTANT_FILELIST:-}" ]; then
    echo "$MUTANT_FILELIST"
    return
  fi
  # The full design list first: unit lists may leave out modules that a unit
  # instantiates from elsewhere
  for list in rtl/ams.f rtl/*/*.f; do
    [ -f "$tree/$list" ] || continue
    case "$list" in *checkers.f) continue ;; esac
    if grep -qx "$file" "$tree/$list"; then
      echo "$list"
      return
    fi
  done
}

# The mutated design must still parse and elaborate, so a build error is never counted as a kill
build_check() {
  local tree="$1" list="$2" log="$3" package=() search=() dir
  grep -qx "rtl/pkg/ams_pkg.sv" "$tree/$list" || package=(rtl/fpu/ams_fpu_pkg.sv rtl/pkg/ams_pkg.sv)
  for dir in "$tree"/rtl/*/; do
    search+=(-y "rtl/$(basename "$dir")")
  done
  (cd "$tree" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -Wno-MULTITOP \
    "${search[@]}" "${package[@]}" -f "$list") >"$log" 2>&1
}

# The unmutated copy must build with the row's file list. Rows with the same
# list over the same RTL share one check, which the first of them runs while
# the others wait for its result.
clean_check() {
  local tree="$1" list="$2" log="$3" key status
  key="$( (cd "$tree" && find rtl -type f -print0 | sort -z | xargs -0 sha256sum && echo "$list" &&
    verilator --version) | sha256sum | cut -c1-32)"
  mkdir -p "$work/clean"
  exec 8>"$work/clean/$key.lock"
  flock 8
  if [ ! -f "$work/clean/$key.status" ]; then
    status=0
    build_check "$tree" "$list" "$work/clean/$key.log" || status=1
    echo "$status" >"$work/clean/$key.status"
  fi
  exec 8>&-
  cp "$work/clean/$key.log" "$log"
  [ "$(cat "$work/clean/$key.status")" = 0 ]
}

run_test() {
  local tree="$1" test="$2" log="$3" words
  read -r -a words <<<"$test"
  make -C "$tree" "${words[@]}" BUILD_DIR="$tree/build" >"$log" 2>&1
}

if [ $# -gt 0 ]; then
  ids=("$@")
  explicit=1
else
  mapfile -t ids < <(tail -n +2 "$table" | cut -f1)
  explicit=0
fi

declare -A baseline
killed=0
failed=0
for id in "${ids[@]}"; do
  row="$(awk -F'\t' -v id="$id" '$1 == id' "$table")"
  if [ -z "$row" ]; then
    echo "$id: no such row"
    failed=$((failed + 1))
    continue
  fi
  IFS=$'\t' read -r _ file line old new test <<<"$row"

  case "$test" in
    "")
      echo "$id: no test assigned"
      [ "$explicit" -eq 1 ] && failed=$((failed + 1))
      continue
      ;;
    waived*)
      echo "$id: $test"
      continue
      ;;
    # A proof target that applies the row to its own copy and proves the
    # mutated design equal to this one, so it runs on the unmutated tree
    equivalent:*)
      target="${test#equivalent: }"
      mkdir -p "$work/$id"
      if make "$target" BUILD_DIR="$build_dir" >"$work/$id/equivalence.log" 2>&1; then
        echo "$id: equivalent ($target)"
      else
        echo "$id: not proved equivalent ($target, see $work/$id/equivalence.log)"
        failed=$((failed + 1))
      fi
      continue
      ;;
  esac

  # Each test must pass on the unmutated copy first, unless the caller has just
  # run it on the unmutated tree (MUTANT_BASELINE_DONE=1)
  if [ "${MUTANT_BASELINE_DONE:-0}" = 1 ]; then
    baseline[$test]=pass
  fi
  if [ -z "${baseline[$test]:-}" ]; then
    tag="$(echo "$test" | tr ' /=' '___')"
    tree="$work/baseline/$tag/tree"
    make_copy "$tree"
    if run_test "$tree" "$test" "$work/baseline/$tag.log"; then
      baseline[$test]=pass
    else
      baseline[$test]=fail
    fi
  fi
  if [ "${baseline[$test]}" != pass ]; then
    echo "$id: test '$test' fails without the mutant, nothing to judge"
    failed=$((failed + 1))
    continue
  fi

  tree="$work/$id/tree"
  make_copy "$tree"
  if [ "$(sed -n "${line}p" "$tree/$file")" != "$old" ]; then
    echo "$id: line $line of $file has changed, the row must leave the table"
    failed=$((failed + 1))
    continue
  fi

  list="$(file_list "$tree" "$file")"
  if [ -z "$list" ]; then
    echo "$id: no file list names $file"
    failed=$((failed + 1))
    continue
  fi
  if ! clean_check "$tree" "$list" "$work/$id/build_clean.log"; then
    echo "$id: $list does not build without the mutant (see $work/$id/build_clean.log)"
    failed=$((failed + 1))
    continue
  fi

  NEW="$new" awk -v line="$line" 'FNR == line { print ENVIRON["NEW"]; next } { print }' \
    "$tree/$file" >"$tree/$file.mutant" && mv "$tree/$file.mutant" "$tree/$file"
  if ! build_check "$tree" "$list" "$work/$id/build.log"; then
    echo "$id: build error, not a kill (see $work/$id/build.log)"
    failed=$((failed + 1))
    continue
  fi

  if run_test "$tree" "$test" "$work/$id/test.log"; then
    echo "$id: survived ($test)"
    failed=$((failed + 1))
  else
    echo "$id: killed ($test)"
    killed=$((killed + 1))
  fi
done

echo "mutants: $killed killed, $failed survived or could not be judged"
[ "$failed" -eq 0 ]
