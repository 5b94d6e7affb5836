#!/usr/bin/env bash
# =============================================================================
# run.sh : run the request queue unit tests on fixed seeds
# =============================================================================
set -u
binary=$1
results=$2

tests="links_raw links_war_waw links_same_cycle r5_reuse row_state throttle quota borrow dep_first_held dep_second_held dep_late_hold boundary caps age starve random_mix reset_mid"
seeds="1 2"

for test in $tests; do
  for seed in $seeds; do
    line=$(timeout 60 "$binary" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
             +verilator+rand+reset+2 2>&1 | grep -E '^(PASS|FAIL) ' | tail -1)
    if [ -z "$line" ]; then
      line="FAIL ${test}.${seed} no result line"
    fi
    echo "$line" | tee -a "$results"
  done
done
