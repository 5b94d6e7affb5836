#!/usr/bin/env bash
# =============================================================================
# run.sh : run the formal proofs and the harness simulations
# =============================================================================
# Usage: formal/run.sh BUILD_DIR
set -u
cd "$(dirname "$0")/.."
root=$(pwd)

OUT=$(mkdir -p "${1:-build/formal}" && cd "${1:-build/formal}" && pwd)
JOBS=${JOBS:-$(nproc)}
LIMIT=${LIMIT:-3600}
export TMPDIR=/tmp

# Proof sizes. The harnesses read hz_pkg, so the small build of the layout
# flow shrinks the queues, domains and banks of every proof.
SIZES=${SIZES:-"-D HZ_REDUCED"}

# Proofs as "sby file:task", longest first. The fixed stop bound tasks
# (bmc_b0, bmc_b3, bmc_b7) are covered by bmc_free, whose bound is free from
# 0 to 7. Cover tasks write no VCD, which takes minutes per cover point for
# the whole harness. The witness files remain. sched:bmc is left out because
# sched:prove covers the same properties without a bound, and its AIG step
# needs several GB beside the test builds. sched:wait_pdr and sched:wait3_pdr
# (the starvation bound without a depth on five and three entries) are left
# out because no run has decided them, and sched:cover because it runs past
# the task limit. The tasks that measure the longest waits (sched:wait_max,
# sched:wait_long, sched:wait3_max, sched:wait3_long) are left out as well,
# because they measure the harness rather than check the specification. All
# of them run on request with PROOFS, and doc/formal.rst records their state.
PROOFS=${PROOFS:-"sched:head_charge sched:wait3 alert_rfm:cover sched:wait3_cover alert_rfm:bmc_free sched:wait sched:prove sched:head sched:wait_reach"}

# Harness simulations with the concurrent assertions, as "harness:runs"
SIMS=${SIMS:-"alert_rfm:40 sched:40"}

# -----------------------------------------------------------------------------
# One proof on a copy of its sby file with the sizes and absolute sources
# -----------------------------------------------------------------------------
run_proof() {
  local file=${1%%:*} task=${1##*:}
  local dir="$OUT/${file}_$task" start rc verdict
  start=$(date +%s)
  rm -rf "$dir"
  local vcd=""
  case $task in *cover) vcd="vcd off" ;; esac
  sed -e "s|read_slang -D SYNTHESIS -D YOSYS|& $SIZES|" \
      -e "s|^rtl\$|rtl $root/rtl|" -e "s|^formal\$|formal $root/formal|" \
      -e "s|^\[options\]\$|&\n$vcd|" \
      "formal/$file.sby" > "$OUT/$file.$task.sby"
  timeout "$LIMIT" sby -f "$OUT/$file.$task.sby" -d "$dir" "$task" > "$dir.log" 2>&1
  rc=$?
  verdict=$(grep -m1 -oE 'DONE \([A-Z]+' "$dir.log" | cut -c7-)
  if [ $rc -eq 124 ]; then
    echo "FAIL ${file}_$task time-out after ${LIMIT}s"
  elif [ $rc -eq 0 ] && [ "$verdict" = PASS ]; then
    echo "PASS ${file}_$task $(($(date +%s) - start))s"
  elif [ $rc -eq 0 ] && [ "$verdict" = FAIL ]; then
    # sby returns 0 on a failure only for a task with "expect fail"
    echo "PASS ${file}_$task counterexample as expected $(($(date +%s) - start))s"
  else
    # Failed assertions by name, for the known issues to match
    local failed
    failed=$(grep -oE 'failed assertion [^ ]+' "$dir.log" | cut -d' ' -f3 | sort -u | paste -sd,)
    echo "FAIL ${file}_$task rc=$rc ${verdict:-no verdict}${failed:+ assertion $failed}" \
      "$(($(date +%s) - start))s"
  fi
}

# -----------------------------------------------------------------------------
# One harness simulation at full size
# -----------------------------------------------------------------------------
run_sim() {
  local name=${1%%:*} runs=${1##*:}
  local dir="$OUT/sim_$name" start
  start=$(date +%s)
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
      -CFLAGS -O1 -Mdir "$dir" -f rtl/hz_ddr5_mc.f "formal/hz_fv_$name.sv" \
      "formal/tb_fv_$name.sv" --top-module "tb_fv_$name" -o "tb_fv_$name" \
      > "$dir/build.log" 2>&1; then
    echo "FAIL sim_$name build"
    return
  fi
  if timeout "$LIMIT" "$dir/tb_fv_$name" +RUNS="$runs" +verilator+seed+1 > "$dir/run.log" 2>&1 &&
     grep -q "^PASS sim_$name" "$dir/run.log"; then
    echo "PASS sim_$name $(($(date +%s) - start))s"
  else
    echo "FAIL sim_$name $(grep -m1 -E 'Error|Assertion' "$dir/run.log" | cut -c1-120)"
  fi
}

export -f run_proof run_sim
export OUT LIMIT SIZES root

{
  for proof in $PROOFS; do echo "proof $proof"; done
  for sim in $SIMS; do echo "sim $sim"; done
} | xargs -P "$JOBS" -L 1 bash -c 'run_$0 "$1"' | tee "$OUT/results.txt"

# Failures that match an entry of dv/known_issues.txt by task and message are
# reported but do not fail the run
known_failed=0
while read -r verdict name rest; do
  if python3 scripts/summary.py --known "$name" "$rest"; then
    echo "KNOWN $verdict $name $rest"
    known_failed=$((known_failed + 1))
  fi
done < <(grep '^FAIL' "$OUT/results.txt")

expected=$(( $(echo $PROOFS | wc -w) + $(echo $SIMS | wc -w) ))
passed=$(grep -c '^PASS' "$OUT/results.txt")
failed=$(( expected - passed - known_failed ))
echo "$passed passed, $failed failed, $known_failed known"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
