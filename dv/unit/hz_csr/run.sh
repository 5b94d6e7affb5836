#!/usr/bin/env bash
# =============================================================================
# run.sh : hz_csr unit tests on fixed seeds
# =============================================================================
set -u

binary=$1
results=$2
tests="reset_values access pslverr apply sticky counters carry first_cycle reset_mid random prd_regs header"
seeds="1 2 3"

for test in $tests; do
  for seed in $seeds; do
    log=$(timeout 60 "$binary" +TEST="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 2>&1)
    status=$?
    line=$(grep -E "^(PASS|FAIL) $test" <<<"$log" | tail -n 1)
    if [[ $status -ne 0 || -z $line ]]; then
      reason=$(grep -m 1 -E "Error|Assertion" <<<"$log" | tr -s ' ' | cut -c 1-160)
      line="FAIL $test exit $status ${reason:-no result}"
    fi
    echo "${line/ $test/ hz_csr.$test.seed$seed}" | tee -a "$results"
  done
done
