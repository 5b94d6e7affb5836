#!/usr/bin/env bash
# =============================================================================
# run_pnr.sh : small-build netlist checks and layout unit by unit
# =============================================================================
# Usage: run_pnr.sh WORK_DIR. PNR_UNITS overrides the list of units, and
# PNR_WHOLE=0 skips the whole small build and lays out the units alone.
set -uo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
work="$(mkdir -p "$1" && cd "$1" && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

export TMPDIR=/tmp
export TERM="${TERM:-dumb}"
export HZ_ROOT="$root"
export HZ_REDUCED=1
export HZ_VERILOG_FILES="$(sed "s|^|$root/|" "$root/rtl/hz_ddr5_mc.f" | tr '\n' ' ')"
units=${PNR_UNITS:-"hz_sched hz_req_queue hz_bank_timing hz_refresh hz_prac hz_dfi_if hz_csr hz_axi_front"}
status=0

flow() {
  local unit=$1 dir=$2
  shift 2
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$dir" \
    NUM_CORES="${NUM_CORES:-4}" HZ_UNIT="$unit" "$@"
}

# -----------------------------------------------------------------------------
# Whole small build: synthesis, netlist simulations, and placement with its
# clock tree timed across unit boundaries
# -----------------------------------------------------------------------------
# The unit layouts below take every port at a fixed budget, which does not
# hold for paths that pass through more than one unit in a cycle, so the
# clock of the whole build is shown here, with placement parasitics.
if [ "${PNR_WHOLE:-1}" = 1 ]; then
  mkdir -p "$work/top"
  if flow hz_ddr5_mc "$work/top" synth > "$work/top/flow.log" 2>&1; then
    bash "$root/syn/gate_sim.sh" \
      "$work/top/results/asap7/hz_ddr5_mc_small/base/1_2_yosys.v" "$work/top/gate" || status=1
    if flow hz_ddr5_mc "$work/top" cts >> "$work/top/flow.log" 2>&1; then
      flow hz_ddr5_mc "$work/top" HZ_TIMED_STEP=4_cts RUN_SCRIPT="$root/syn/place_timing.tcl" \
        run > "$work/top/place_timing.rpt" 2>&1
      python3 "$root/scripts/check_pnr.py" --placed "$work/top/place_timing.rpt" || status=1
    else
      echo "FAIL pnr: placement of the small build stopped, see $work/top/flow.log"
      status=1
    fi
  else
    echo "FAIL pnr: synthesis of the small build stopped, see $work/top/flow.log"
    status=1
  fi
fi

# -----------------------------------------------------------------------------
# Layout and sign-off checks per unit
# -----------------------------------------------------------------------------
for unit in $units; do
  dir="$work/$unit"
  base="asap7/${unit}_small/base"
  mkdir -p "$dir"
  echo "=== $unit"
  if ! flow "$unit" "$dir" finish > "$dir/flow.log" 2>&1; then
    echo "FAIL pnr: $unit flow stopped, see $dir/flow.log"
    status=1
    continue
  fi
  flow "$unit" "$dir" RUN_SCRIPT="$root/syn/signoff.tcl" run > "$dir/signoff.rpt" 2>&1
  python3 "$root/scripts/check_pnr.py" "$dir/logs/$base/5_2_route.log" "$dir/signoff.rpt" ||
    status=1
done
exit $status
