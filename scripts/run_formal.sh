#!/usr/bin/env bash
# Run the formal proofs and their property testbenches
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
export CTM_ROOT=$root
out=${CTM_BUILD:-$root/build}/formal
limit=${FORMAL_TIME_LIMIT:-1800}
jobs=${FORMAL_JOBS:-4}
mkdir -p "$out"
pass=0
fail=0

# Take the units named on the command line, or every unit
units=("$@")
if [ "${#units[@]}" -eq 0 ]; then
  for dir in "$root"/dv/formal/*/; do
    units+=("$(basename "$dir")")
  done
fi

# List every task of every proof as unit, file and task
tasks=()
for unit in "${units[@]}"; do
  found=0
  for sby in "$root"/dv/formal/"$unit"/*.sby; do
    [ -f "$sby" ] || continue
    for task in $(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$sby"); do
      tasks+=("$unit $sby $task")
      found=$((found + 1))
    done
  done
  if [ "$found" -eq 0 ]; then
    echo "[$unit] FAIL, no proof task found"
    fail=$((fail + 1))
  fi
done

# Run one task under the time limit and record its status and time
run_task() {
  local unit=$1 sby=$2 task=$3 dir=$out/${1}_$3 start status
  start=$SECONDS
  (cd "$(dirname "$sby")" &&
    timeout "$limit" sby -f -d "$dir" "$(basename "$sby")" "$task") >"$out/${unit}_$task.log" 2>&1
  status=$?
  if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$out/${unit}_$task.log"; then
    echo "[$unit $task] PASS in $((SECONDS - start)) s"
  else
    [ "$status" -eq 124 ] && echo "[$unit $task] stopped at the ${limit} s limit"
    grep -E "summary:.*(failed|FAIL|ERROR|unreached)" "$out/${unit}_$task.log" |
      sed "s/^/[$unit $task] /"
    echo "[$unit $task] FAIL in $((SECONDS - start)) s"
  fi
}
export -f run_task
export out limit

# Run the proofs side by side
echo "[formal] running ${#tasks[@]} proof tasks, $jobs at a time"
: >"$out/summary.log"
if [ "${#tasks[@]}" -gt 0 ]; then
  printf '%s\n' "${tasks[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_task "$@"' _ |
    tee "$out/summary.log"
fi
pass=$((pass + $(grep -c '] PASS in' "$out/summary.log")))
fail=$((fail + ${#tasks[@]} - $(grep -c '] PASS in' "$out/summary.log")))

# Run every harness in simulation with its own testbench
for unit in "${units[@]}"; do
  list=$root/dv/formal/$unit/tb.f
  top=tb_fv_$unit
  if [ ! -f "$list" ]; then
    echo "[$unit] FAIL, no testbench file list"
    fail=$((fail + 1))
    continue
  fi
  echo "[$unit] building $top"
  if ! (cd "$root" && verilator --binary --timing --assert -j 4 -O2 --x-assign unique \
    --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-SYNCASYNCNET -f "$list" \
    --top-module "$top" --Mdir "$out/sim_$unit" -o "$top") >"$out/sim_$unit.build.log" 2>&1; then
    tail -n 20 "$out/sim_$unit.build.log"
    echo "[$unit] FAIL, testbench does not build"
    fail=$((fail + 1))
    continue
  fi
  echo "[$unit] running $top"
  "$out/sim_$unit/$top" +verilator+rand+reset+2 +verilator+seed+"${SEED:-1}" 2>&1 |
    tee "$out/sim_$unit.log"
  status=${PIPESTATUS[0]}
  last=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/sim_$unit.log" | tail -n 1)
  if [ "$status" -eq 0 ] && grep -qE ' 0 failed' <<<"$last"; then
    pass=$((pass + 1))
  else
    echo "[$unit] FAIL in simulation"
    fail=$((fail + 1))
  fi
done

echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
