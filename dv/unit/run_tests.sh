#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : unit tests of one test list on fixed seeds
# =============================================================================
# Usage: run_tests.sh LIST LIMIT NAME BINARY RESULTFILE
set -u

list=$1
limit=$2
format=$3
binary=$4
results=$5
jobs=${JOBS:-$(nproc)}
logs=${results%.txt}_logs
unit=$(basename "${results%.txt}")

rm -rf "$logs"
mkdir -p "$logs"
: > "$results"

# Test list: one run a line, test name, seed, then plusargs and an optional
# assert:NAME when that assertion must stop the run
runs=$(grep -v -E '^[[:space:]]*(#|$)' "$list" 2>/dev/null | sed -E 's/[[:space:]]+$//')
if [ -z "$runs" ]; then
  echo "FAIL ${unit}_list no runs in $list" >> "$results"
  exit 1
fi
repeated=$(echo "$runs" | awk '{print $1, $2}' | sort | uniq -d | tr '\n' ' ')
if [ -n "$repeated" ]; then
  echo "FAIL ${unit}_list repeated runs in $list: $repeated" >> "$results"
  exit 1
fi

run_one() {
  local test=$1 seed=$2
  shift 2
  local expect=pass args=() word
  for word in "$@"; do
    case $word in
      assert:*) expect=${word#assert:} ;;
      *) args+=("$word") ;;
    esac
  done

  local name=${format//\{test\}/$test}
  name=${name//\{seed\}/$seed}
  local log="$logs/$name.log"
  if [[ ! $seed =~ ^[0-9]+$ ]]; then
    echo "FAIL $name unparsed list line: $test $seed $*" > "$log.result"
    return
  fi

  timeout "$limit" "$binary" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 "${args[@]}" > "$log" 2>&1
  local code=$?

  # Expected assertion
  if [[ $expect != pass ]]; then
    if grep -q "Assertion failed in .*\.$expect" "$log"; then
      echo "PASS $name" > "$log.result"
    else
      echo "FAIL $name $expect did not fire (exit $code)" > "$log.result"
    fi
    return
  fi

  # The verdict line of the testbench, and a clean exit
  local line reason
  line=$(grep -E "^(PASS|FAIL) $test( |$)" "$log" | tail -n 1)
  if [[ $code -eq 0 && $line == "PASS $test" ]]; then
    echo "PASS $name" > "$log.result"
    return
  fi
  if [[ $line == "FAIL $test"* ]]; then
    reason=${line#FAIL "$test"}
    reason=${reason# }
  else
    reason=$(grep -m 1 -E "^FAIL|^ERROR|MISMATCH|Assertion|%Error" "$log" | tr -s ' ' | cut -c 1-160)
  fi
  echo "FAIL $name ${reason:-no result line} (exit $code)" > "$log.result"
}
export -f run_one
export binary limit format logs

echo "$runs" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _

# Results in list order
echo "$runs" | while read -r test seed _; do
  name=${format//\{test\}/$test}
  name=${name//\{seed\}/$seed}
  if [ -f "$logs/$name.log.result" ]; then
    cat "$logs/$name.log.result"
  else
    echo "FAIL $name no result"
  fi
done >> "$results"
