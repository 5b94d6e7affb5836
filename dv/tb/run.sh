#!/usr/bin/env bash
# =============================================================================
# run.sh : top-level tests on fixed seeds
# =============================================================================
set -u

binary=$(readlink -f "$1")
result=$2
jobs=${JOBS:-$(nproc)}
logs=$(dirname "$binary")/../logs
mkdir -p "$logs" "$(dirname "$result")"
logs=$(readlink -f "$logs")

# Test lists: one line per run, test name, seed and plusargs. LISTS names
# other list files, such as those of the small build.
lists=${LISTS:-$(dirname "$0")/tests_*.list}
list=$(cat $lists | grep -v '^#' | grep -E "^(${TESTS:-.*})( |$)")

run_one() {
  local test=$1 seed=$2
  shift 2
  local name="$test.s$seed"
  local log="$logs/$name.log"
  timeout 300 "$binary" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 "$@" > "$log" 2>&1
  local code=$?
  local line
  line=$(grep -m1 -E "^(PASS|FAIL) $test( |$)" "$log")
  if [ -z "$line" ]; then
    # An assertion stops the run before the testbench can print its verdict
    local stop
    stop=$(grep -m1 '%Error' "$log" | sed -E \
      's/^\[([0-9]+)\] %Error: ([^ ]+) Assertion failed in ([^:]+): .*/\1 \3 (\2)/')
    if [[ "$stop" =~ ^([0-9]+)\ (.*)$ ]]; then
      stop="assertion ${BASH_REMATCH[2]} at cycle $(( (BASH_REMATCH[1] - 1429) / 2857 ))"
    fi
    echo "FAIL $name ${stop:-no verdict} (exit $code)" > "$log.result"
  else
    echo "$line" | sed -E "s/^(PASS|FAIL) $test/\1 $name/" > "$log.result"
  fi
}
export -f run_one
export binary logs

echo "$list" | grep -v '^ *$' | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

echo "$list" | grep -v '^ *$' | while read -r test seed _; do
  cat "$logs/$test.s$seed.log.result"
done >> "$result"
