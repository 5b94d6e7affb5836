#!/usr/bin/env bash
# =============================================================================
# run_synth.sh : ORFS synthesis and slow-corner timing of the full design
# =============================================================================
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
work="$(mkdir -p "$1" && cd "$1" && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"

export TMPDIR=/tmp
export TERM="${TERM:-dumb}"
export HZ_ROOT="$root"
export HZ_VERILOG_FILES="$(sed "s|^|$root/|" "$root/rtl/hz_ddr5_mc.f" | tr '\n' ' ')"

cd "$work"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  WORK_HOME="$work" NUM_CORES="${NUM_CORES:-$(nproc)}" synth 2>&1 | tail -20

make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  WORK_HOME="$work" RUN_SCRIPT="$root/syn/timing.tcl" run \
  2>&1 | tee "$work/timing.rpt" | tail -60
