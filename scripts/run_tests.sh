#!/usr/bin/env bash
# Run every testbench, a few at a time, and close with one summary line
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${TEST_JOBS:-$(nproc)}
known=" ${KNOWN_FAIL:-} "
logs=${CTM_BUILD:-$root/build}/test/logs
mkdir -p "$logs"

# Tests that share a simulator build it once in this run
export CTM_RUN_ID=$$.$(date +%s)

# Start the top-level tests first, because they take longest
top_level() {
  local build=$1
  [ -f "$root/dv/$1/build" ] && build=$(<"$root/dv/$1/build")
  grep -q 'rtl/ctm_top_' "$root/dv/$build/files.f" 2>/dev/null
}
for test in "$@"; do
  top_level "$test" && echo "$test"
done >"$logs/order"
for test in "$@"; do
  top_level "$test" || echo "$test"
done >>"$logs/order"

# Run them, each writing its own log
xargs -P "$jobs" -I{} sh -c \
  "'$root/scripts/run_test.sh' {} >'$logs/{}.log' 2>&1; echo \$? >'$logs/{}.status'; echo '[{}] finished'" \
  <"$logs/order"

# Report each test in order
pass=0
fail=0
listed=0
for test in "$@"; do
  grep -E '^\[|passed, ' "$logs/$test.log" | grep -vE '^\[[0-9]+\] %' | tail -n 4
  if [ "$(cat "$logs/$test.status" 2>/dev/null)" = 0 ]; then
    pass=$((pass + 1))
  elif [[ $known == *" $test "* ]]; then
    listed=$((listed + 1))
    echo "[$test] fails, listed in doc/known_issues.rst"
  else
    fail=$((fail + 1))
    echo "[$test] unexpected failure, log in $logs/$test.log"
  fi
done
echo "known issues failing: $listed"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
