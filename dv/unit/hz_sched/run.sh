#!/usr/bin/env bash
# =============================================================================
# run.sh : scheduler unit tests on fixed seeds
# =============================================================================
# Usage: run.sh BINARY RESULTFILE
set -u
BIN=$1
OUT=$2
TESTS="random_mix random_read starve_stress oldest_first act_oldest auto_pre row_hit_first
       head_row_kept
       dir_high dir_urgent dir_starve dir_cap dir_cap_turn dir_cap_share dir_idle dir_no_write
       dir_throttled
       share_3to1 share_3to1_equal share_2to1 share_1to1to2 share_rowhit disable"
SEEDS="1 2"
LOGDIR=$(dirname "$OUT")/hz_sched_logs
mkdir -p "$LOGDIR"

run_one() {
  local test=$1 seed=$2 log="$LOGDIR/$1_$2.log"
  timeout 120 "$BIN" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > "$log" 2>&1
  if grep -q "^PASS $test" "$log"; then
    echo "PASS ${test}_s$seed"
  else
    local why
    why=$(grep -m1 -E "^FAIL|Assertion|%Error" "$log" | tr -s ' ' | cut -c1-160)
    echo "FAIL ${test}_s$seed ${why:-no result line}"
  fi
}
export -f run_one
export BIN LOGDIR

for test in $TESTS; do
  for seed in $SEEDS; do
    echo "$test $seed"
  done
done | xargs -P "$(nproc)" -n 2 bash -c 'run_one "$0" "$1"' >> "$OUT"
