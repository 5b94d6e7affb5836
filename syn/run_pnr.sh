#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh : small-build netlist checks and layout unit by unit
# =============================================================================
# Usage: run_pnr.sh WORK_DIR. PNR_UNITS overrides the list of units,
# PNR_WHOLE=0 skips the whole small build, and PNR_JOBS runs that many flows
# at a time, each on NUM_CORES threads.
set -uo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
work="$(mkdir -p "$1" && cd "$1" && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

export TMPDIR=/tmp
export TERM="${TERM:-dumb}"
export HZ_ROOT="$root"
export HZ_REDUCED=1
export HZ_VERILOG_FILES="$(sed "s|^|$root/|" "$root/rtl/hz_ddr5_mc.f" | tr '\n' ' ')"

# One flow runs at a time by default, because the detailed routing of
# hz_axi_front alone took 11 GB on three threads and that of hz_req_queue
# about 10 GB. With more memory, PNR_JOBS=2 runs two, longest first.
units=${PNR_UNITS:-"hz_axi_front hz_req_queue hz_csr hz_sched hz_bank_timing hz_prac hz_dfi_if hz_refresh"}
max_jobs=${PNR_JOBS:-1}
cores=$(( $(nproc) / max_jobs ))
export NUM_CORES=${NUM_CORES:-$(( cores > 0 ? cores : 1 ))}

flow() {
  local unit=$1 dir=$2
  shift 2
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$dir" \
    NUM_CORES="$NUM_CORES" HZ_UNIT="$unit" "$@"
}

# -----------------------------------------------------------------------------
# Whole small build: synthesis, netlist simulations, and placement with its
# clock tree timed across unit boundaries
# -----------------------------------------------------------------------------
# The unit layouts below take every port at a fixed budget, which does not
# hold for paths that pass through more than one unit in a cycle, so the
# clock of the whole build is shown here, with placement parasitics.
whole() {
  local dir="$work/top" status=0
  mkdir -p "$dir"
  if ! flow hz_ddr5_mc "$dir" synth > "$dir/flow.log" 2>&1; then
    echo "FAIL pnr: synthesis of the small build stopped, see $dir/flow.log"
    return 1
  fi
  bash "$root/syn/gate_sim.sh" \
    "$dir/results/asap7/hz_ddr5_mc_small/base/1_2_yosys.v" "$dir/gate" || status=1
  if ! flow hz_ddr5_mc "$dir" cts >> "$dir/flow.log" 2>&1; then
    echo "FAIL pnr: placement of the small build stopped, see $dir/flow.log"
    return 1
  fi
  flow hz_ddr5_mc "$dir" HZ_TIMED_STEP=4_cts RUN_SCRIPT="$root/syn/place_timing.tcl" \
    run > "$dir/place_timing.rpt" 2>&1
  python3 "$root/scripts/check_pnr.py" --placed "$dir/place_timing.rpt" || status=1
  return $status
}

# -----------------------------------------------------------------------------
# Layout and sign-off checks per unit
# -----------------------------------------------------------------------------
layout() {
  local unit=$1 dir="$work/$1"
  mkdir -p "$dir"
  if ! flow "$unit" "$dir" finish > "$dir/flow.log" 2>&1; then
    echo "FAIL pnr: $unit flow stopped, see $dir/flow.log"
    return 1
  fi
  flow "$unit" "$dir" RUN_SCRIPT="$root/syn/signoff.tcl" run > "$dir/signoff.rpt" 2>&1
  python3 "$root/scripts/check_pnr.py" "$dir/logs/asap7/${unit}_small/base/5_2_route.log" \
    "$dir/signoff.rpt"
}

# -----------------------------------------------------------------------------
# Job pool
# -----------------------------------------------------------------------------
# Each job prints its checks when it ends, and the run fails unless every job
# wrote a zero exit code.
names=$units
if [ "${PNR_WHOLE:-1}" = 1 ]; then
  names="top $units"
fi

job() {
  local name=$1 rc
  if [ "$name" = top ]; then
    whole > "$work/$name.out" 2>&1
  else
    layout "$name" > "$work/$name.out" 2>&1
  fi
  rc=$?
  echo "$rc" > "$work/$name.rc"
  { echo "=== $name"; cat "$work/$name.out"; } | flock "$work/.print" cat
}

rm -f "$work"/*.rc
for name in $names; do
  while [ "$(jobs -rp | wc -l)" -ge "$max_jobs" ]; do
    wait -n
  done
  job "$name" &
done
wait

status=0
for name in $names; do
  if [ "$(cat "$work/$name.rc" 2> /dev/null)" != 0 ]; then
    echo "FAIL pnr: $name"
    status=1
  fi
done
exit $status
