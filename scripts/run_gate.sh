#!/usr/bin/env bash
# Gate-level checks of a synthesized netlist
set -uo pipefail

netlist=$1
root=$(cd "$(dirname "$0")/.." && pwd)
export CTM_BUILD=${CTM_BUILD:-$root/build}
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
out=$CTM_BUILD/gate
mkdir -p "$out"
pass=0
fail=0

# Find the netlist and the cell models
if [ ! -s "$netlist" ] || ! ls "$cells"/*RVT*.v >/dev/null 2>&1; then
  echo "[gate] missing the netlist ($netlist) or the ASAP7 cell models ($cells)"
  echo "0 passed, 2 failed"
  exit 1
fi
echo "[gate] netlist $netlist"

# Run the smoke test on the netlist in Verilator. Two build jobs by default, because Verilator and
# each C++ compile of the flat netlist can take over 2 GB.
echo "[gate] smoke test in Verilator"
start=$SECONDS
if BUILD_JOBS=${BUILD_JOBS:-2} CTM_COVERAGE=0 CTM_GATE_NETLIST=$netlist \
  "$root/scripts/run_test.sh" gate_smoke; then
  pass=$((pass + 1))
else
  fail=$((fail + 1))
fi
echo "[gate] smoke test took $((SECONDS - start)) s"

# Start the netlist from X in Icarus and check the outputs after reset
echo "[gate] reset from X in Icarus"
start=$SECONDS
if iverilog -gno-specify -o "$out/gate_reset.vvp" -s gate_reset "$root/dv/gate_reset/gate_reset.v" \
  "$netlist" "$cells"/*RVT*.v "$cells/empty.v" >"$out/iverilog.log" 2>&1; then
  vvp -n "$out/gate_reset.vvp" 2>&1 | tee "$out/gate_reset.log"
  status=${PIPESTATUS[0]}
  last=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/gate_reset.log" | tail -n 1)
  if [ "$status" -eq 0 ] && grep -qE ' 0 failed' <<<"$last"; then
    echo "[gate_reset] PASS"
    pass=$((pass + 1))
  else
    echo "[gate_reset] FAIL"
    fail=$((fail + 1))
  fi
else
  tail -n 20 "$out/iverilog.log"
  echo "[gate_reset] build failed"
  fail=$((fail + 1))
fi
echo "[gate] reset check took $((SECONDS - start)) s"

echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
