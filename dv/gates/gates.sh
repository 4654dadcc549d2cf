#!/usr/bin/env bash
# Gate-level run of the synthesized small build in Icarus: dv/gates/gates.sh [NETLIST]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
netlist=${1:-$root/build/small/flow_top/results/asap7/brl_small/base/1_2_yosys.v}
out=${OUT_DIR:-$root/build/small/gates}
cells=${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}/platforms/asap7/verilog/stdcell

if [ ! -s "$netlist" ]; then
  echo "gates: no netlist at $netlist, run make synth BUILD=small first" >&2
  exit 1
fi
mkdir -p "$out"
rm -f "$out/gates.vvp"

# Icarus cannot honour the cells' edge-sensitive ifnone paths and says so once per
# flop type. We run without timing, so those messages are dropped from the log.
iverilog -g2012 -s brl_gates_tb -o "$out/gates.vvp" "$root/dv/gates/brl_gates_tb.sv" \
  "$netlist" "$root"/dv/macros/*.sv "$cells"/*RVT*.v "$cells/empty.v" 2>&1 |
  { grep -v 'sorry: ifnone with an edge-sensitive path' || true; } | tee "$out/build.log"
[ -s "$out/gates.vvp" ] || {
  echo "gates: build failed, see $out/build.log" >&2
  exit 1
}

timeout "${RUN_TIMEOUT:-3600}" vvp -n "$out/gates.vvp" >"$out/gates.log" 2>&1 || true
grep '^gates:' "$out/gates.log" || true
if grep -q '^TEST PASSED' "$out/gates.log" && ! grep -q '^TEST FAILED' "$out/gates.log"; then
  echo "gates: pass"
else
  echo "gates: FAIL, see $out/gates.log"
  exit 1
fi
