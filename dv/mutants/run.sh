#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================
# Usage: run.sh BUILD_DIR [UNIT...]. With units given, only their rows run.
# These mutants are deliberate test bugs; the product RTL is never changed.
set -uo pipefail
root="$(cd "$(dirname "$0")/../.." && pwd)"
out="$(mkdir -p "$1" && cd "$1" && pwd)"
shift
units=" $* "
table="$root/dv/mutants/mutants.tsv"

# Every copy compiles through one cache, so a mutant recompiles only the
# generated files that its changed line reaches
export CCACHE_DIR="${CCACHE_DIR:-$out/ccache}"
report="$out/report.txt"
: > "$report"

run_one() {
  local id="$1" file="$2" line="$3" old="$4" new="$5" test="$6"
  local copy="$out/$id"
  rm -rf "$copy" && mkdir -p "$copy"
  (cd "$root" && tar -cf - rtl dv scripts sw Makefile) | tar -xf - -C "$copy"
  if ! python3 "$root/dv/mutants/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo "$id GONE $file:$line" ; return
  fi
  rm -rf "$copy/build"
  if ! make -C "$copy" --no-print-directory "$test" BUILD="$copy/build" > "$copy/log.txt" 2>&1; then
    if ! ls "$copy"/build/results/*.txt >/dev/null 2>&1; then
      echo "$id NOBUILD $test"; return
    fi
  fi
  if grep -q '^FAIL' "$copy"/build/results/*.txt 2>/dev/null; then
    echo "$id KILLED $test"
  else
    echo "$id SURVIVED $test"
  fi
}
export -f run_one
export out root

grep '^M' "$table" | while IFS=$'\t' read -r id file line kind old new test; do
  unit="${test#unit-hz_}"
  if [ "$units" != "  " ] && [[ "$units" != *" $unit "* ]]; then
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$(nproc)" bash -c 'run_one "$@"' _ | sort | tee "$report"

python3 "$root/dv/mutants/verdict.py" "$report" "$root/dv/mutants/waivers.txt"
