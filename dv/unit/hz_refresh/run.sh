#!/usr/bin/env bash
# Runs every unit test of maintenance sequencing and ABO on fixed seeds: run.sh BINARY RESULTFILE
set -u
BIN=$1
OUT=$2
TESTS="t_reset_quiet t_r1_refab t_r1_refsb t_refsb_rrefd t_ref_cadence t_ref_cadence_sb t_ref_idle
       t_alert_refab t_alert_refsb t_alert_after_refab t_alert_after_refsb t_alert_ref_due
       t_alert_ref_due_sb t_alert_burst t_alert_burst_end t_alert_reset t_alert_bound
       t_alert_bound_sb t_alert_held t_alert_held_sb t_periodic t_periodic_burst t_periodic_alert t_periodic_quiet
       t_periodic_switch t_open_drain t_open_drain_sb t_open_drain_forced t_open_drain_alert
       t_quiet_stages t_quiet_domains t_cap_switch t_ref_switch t_switch_late t_switch_demand t_sb_rfm4"
SEEDS="1 2"
LOGDIR=$(dirname "$OUT")/hz_refresh_logs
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
done | xargs -P "${JOBS:-2}" -n 2 bash -c 'run_one "$0" "$1"' >> "$OUT"
