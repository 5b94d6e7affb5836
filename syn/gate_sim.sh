#!/usr/bin/env bash
# =============================================================================
# gate_sim.sh : reset and one top-level test on a netlist
# =============================================================================
# Usage: gate_sim.sh NETLIST OUT_DIR. The netlist is of the small build.
set -uo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
netlist="$(readlink -f "$1")"
out="$(mkdir -p "$2" && cd "$2" && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
status=0
cd "$root"

# Reset from X in Icarus, with the PDK's own flip-flop models
if [ ! -s "$netlist" ]; then
  echo "FAIL gate: missing netlist $netlist"
  exit 1
fi
if iverilog -g2012 -o "$out/reset.vvp" dv/gate/tb_gate_reset.sv "$netlist" \
     "$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v" syn/macros/*.v > "$out/reset_build.log" 2>&1 &&
   vvp -n "$out/reset.vvp" > "$out/reset.log" 2>&1 && grep -q '^PASS gate_reset' "$out/reset.log"; then
  echo "PASS gate_reset"
else
  echo "FAIL gate_reset, see $out/reset.log"
  status=1
fi

# One top-level test in Verilator. It cannot run the UDP tables of the cell
# library, so the flip-flops come from behavioural models.
test=${GATE_TEST:-single_rw}
if verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -j "${JOBS:-2}" \
     -CFLAGS -O1 -CFLAGS -std=c++17 -DHZ_REDUCED -Mdir "$out/obj" rtl/hz_pkg.sv "$netlist" \
     "$cells"/asap7sc7p5t_{AO,OA,INVBUF,SIMPLE}_RVT_*.v "$cells/dff.v" "$cells/empty.v" \
     dv/gate/asap7_dff.v \
     syn/macros/*.v -f dv/tb/tb.f --top-module tb_top -o tb_top > "$out/build.log" 2>&1 &&
   "$out/obj/tb_top" +TEST="$test" +SEED=1 +verilator+seed+1 > "$out/$test.log" 2>&1 &&
   grep -q "^PASS $test" "$out/$test.log"; then
  echo "PASS gate_$test"
else
  echo "FAIL gate_$test, see $out/$test.log or $out/build.log"
  status=1
fi
exit $status
