#!/usr/bin/env bash
# =============================================================================
# run.sh : hz_bank_timing unit tests on fixed seeds
# =============================================================================
set -u

binary=$1
results=$2
logs=$(dirname "$results")/unit_hz_bank_timing_logs
mkdir -p "$logs"

# test seed expectation (pass: PASS line, assert:<name>: that assertion stops the run)
tests="
legal_default          1 pass
legal_random_timing    2 pass
legal_random_timing    3 pass
legal_small_timing     4 pass
legal_small_timing     5 pass
legal_max_timing       6 pass
legal_mid_timing       15 pass
legal_mid_timing       16 pass
mixed_default          7 pass
mixed_random_timing    8 pass
mixed_random_timing    9 pass
mixed_random_timing    17 pass
r1_maint               10 pass
r2_rank_default        11 pass
r2_rank_stretched      12 pass
legal_faw_edge         18 pass
assert_rank_switch     13 assert:a_rd_legal
assert_refsb_after_act 14 assert:a_refsb_legal
"

run_one() {
  local name=$1 seed=$2 want=$3
  local log="$logs/${name}_${seed}.log"
  timeout 600 "$binary" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > "$log" 2>&1
  if [[ $want == pass ]]; then
    if grep -q "^PASS $name" "$log"; then
      echo "PASS ${name}_${seed}"
    else
      reason=$(grep -m1 -E "^FAIL|MISMATCH|Assertion failed|%Error" "$log" | tr -s ' ')
      echo "FAIL ${name}_${seed} ${reason:-no result line}"
    fi
  else
    assertion=${want#assert:}
    if grep -q "Assertion failed in .*\.$assertion" "$log"; then
      echo "PASS ${name}_${seed}"
    else
      echo "FAIL ${name}_${seed} $assertion did not fire"
    fi
  fi
}
export -f run_one
export binary logs

echo "$tests" | grep -v '^$' | xargs -P "$(nproc)" -L 1 bash -c 'run_one "$@"' _ >> "$results"
