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

# Start the longest builds first: the full-size testbench, then the other top-level tests, then the
# unit tests. A test that runs another folder's simulator goes last, so that it does not hold a
# slot while it waits for that build. The first tests keep this script's priority and build with
# more jobs, and the others run below it, so that the full-size build gets its cores when the
# machine is full.
simulator() {
  if [ -f "$root/dv/$1/build" ]; then cat "$root/dv/$1/build"; else echo "$1"; fi
}
top_level() {
  grep -q 'rtl/ctm_top_' "$root/dv/$(simulator "$1")/files.f" 2>/dev/null
}
first=" ${TEST_FIRST:-tb_top_targets} "
later=${TEST_NICE:-2}
build_jobs=${BUILD_JOBS:-4}
{
  for test in "$@"; do
    [[ $first == *" $test "* ]] && echo "$test 0 ${TEST_FIRST_JOBS:-8}"
  done
  for test in "$@"; do
    [[ $first != *" $test "* && ! -f $root/dv/$test/build ]] && top_level "$test" &&
      echo "$test $later $build_jobs"
  done
  for test in "$@"; do
    [[ $first != *" $test "* && ! -f $root/dv/$test/build ]] && ! top_level "$test" &&
      echo "$test $later $build_jobs"
  done
  for test in "$@"; do
    [[ $first != *" $test "* && -f $root/dv/$test/build ]] && echo "$test $later $build_jobs"
  done
} >"$logs/order"
echo "test order: $(cut -d' ' -f1 "$logs/order" | tr '\n' ' ')"

# Run them, each writing its own log
export root logs
xargs -P "$jobs" -L 1 sh -c '
  start=$(date +%s)
  BUILD_JOBS=$3 nice -n "$2" "$root/scripts/run_test.sh" "$1" >"$logs/$1.log" 2>&1
  echo $? >"$logs/$1.status"
  echo "[$1] finished in $(($(date +%s) - start)) s"' _ <"$logs/order"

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
