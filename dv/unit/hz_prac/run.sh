#!/usr/bin/env bash
# Runs every unit test of hz_prac budgets, attribution and grid on fixed seeds: run.sh BINARY RESULTFILE
set -u
BIN=$1
OUT=$2
TESTS="t_budget_word t_budget_short t_budget_edge t_attr t_attr_periodic t_grid t_quota t_quota_enable t_quota_edge t_attr_warmup t_evt_timing t_mode_demand t_mode_periodic"
SEEDS="1 2"
LOGDIR=$(dirname "$OUT")/hz_prac_logs
mkdir -p "$LOGDIR"

run_one() {
  local test=$1 seed=$2 log="$LOGDIR/$1_$2.log"
  timeout 120 "$BIN" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > "$log" 2>&1
  if grep -q "^PASS $test" "$log"; then
    echo "PASS ${test}_s$seed"
  else
    local why
    why=$(grep -m1 -E "^FAIL|^ERROR|Assertion|%Error" "$log" | tr -s ' ' | cut -c1-160)
    echo "FAIL ${test}_s$seed ${why:-no result line}"
  fi
}
export -f run_one
export BIN LOGDIR

for test in $TESTS; do
  for seed in $SEEDS; do
    echo "$test $seed"
  done
done | xargs -P "${JOBS:-$(nproc)}" -n 2 bash -c 'run_one "$0" "$1"' >> "$OUT"
