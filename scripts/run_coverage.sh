#!/usr/bin/env bash
# Merge and check the coverage of the last test run
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${CTM_BUILD:-$root/build}
out=$build/coverage
target=${COVERAGE_TARGET:-90}
points=$root/dv/coverage/cover_points.txt
passed=0
failed=0
rm -rf "$out"
mkdir -p "$out"
cd "$root" || exit 1

# Check that every test left data newer than every source, and merge stale data all the same
# so that the figures are still printed
echo "[coverage] reading the data of $# tests from $build/test"
inputs=()
for test in "$@"; do
  # Skip a test whose simulator is built without coverage, giving its reason
  simulator=$test
  [ -f "dv/$test/build" ] && simulator=$(<"dv/$test/build")
  if [ -f "dv/$simulator/no_coverage" ]; then
    echo "[coverage] $test: built without coverage, $(tr '\n' ' ' <"dv/$simulator/no_coverage")"
    continue
  fi
  data=$build/test/$test/coverage.dat
  if [ ! -s "$data" ]; then
    echo "[coverage] $test: no coverage data, run make test first"
    failed=$((failed + 1))
    continue
  fi
  newer=$(find rtl dv -type f -newer "$data" ! -path "${points#"$root"/}" -print -quit)
  if [ -n "$newer" ]; then
    echo "[coverage] $test: data older than $newer, run make test again"
    failed=$((failed + 1))
  else
    passed=$((passed + 1))
  fi

  # Drop the instance and variant names, so that a point counts once for every copy of its module
  sed -e "s/\x01h\x02[^\x01']*//" -e "s/\x01page\x02[^\x01']*//" "$data" >"$out/$test.dat"
  inputs+=("$out/$test.dat")
  [ -n "${newest:-}" ] && [ ! "$data" -nt "$newest" ] || newest=$data
done
if [ ${#inputs[@]} -eq 0 ]; then
  echo "$passed passed, $failed failed"
  exit 1
fi

# Merge the tests and keep lines and branches of the RTL
echo "[coverage] merging"
verilator_coverage --write "$out/merged.dat" "${inputs[@]}" || failed=$((failed + 1))
grep -aE "^#|$(printf '\001t\002')(line|branch)$(printf '\001')" "$out/merged.dat" >"$out/lines.dat"
verilator_coverage --write-info "$out/all.info" "$out/lines.dat" || failed=$((failed + 1))
lcov --rc branch_coverage=1 --extract "$out/all.info" 'rtl/*' --output-file "$out/rtl.info" \
  >"$out/lcov.log" 2>&1 || { cat "$out/lcov.log"; failed=$((failed + 1)); }

# List every file, worst lines first, and the totals
lcov --rc branch_coverage=1 --list-full-path --list "$out/rtl.info" >"$out/files.txt" 2>&1
lcov --rc branch_coverage=1 --summary "$out/rtl.info" >"$out/totals.txt" 2>&1
{
  echo "RTL coverage of the tests run up to $(date -u -r "$newest" '+%Y-%m-%d %H:%M') UTC"
  echo
  printf "%-36s %7s %6s %9s %6s\n" file lines of branches of
  awk -F'|' '/^rtl\// { split($2, l, " "); split($4, b, " "); sub(/ +$/, "", $1)
      printf "%-36s %7s %6s %9s %6s\n", $1, l[1], l[2], b[1], b[2] }' "$out/files.txt" |
    sort -k2 -n
  echo
  grep -E 'lines|branches' "$out/totals.txt"
} >"$out/summary.txt"
cat "$out/summary.txt"

# Judge lines and branches against the target
for kind in lines branches; do
  rate=$(sed -n "s/^ *$kind\.*: *\([0-9.]*\)%.*/\1/p" "$out/totals.txt")
  if [ -z "$rate" ]; then
    echo "[coverage] no $kind figure"
    failed=$((failed + 1))
  elif awk -v rate="$rate" -v target="$target" 'BEGIN { exit !(rate < target) }'; then
    echo "[coverage] $kind at $rate %, below $target %"
    failed=$((failed + 1))
  else
    echo "[coverage] $kind at $rate %, target $target %"
    passed=$((passed + 1))
  fi
done

# Count the cover properties of the RTL
echo "[coverage] cover properties of the RTL"
tr "\001\002" '|=' <"$out/merged.dat" |
  sed -n "s/^C '.*|f=\(rtl\/[^|]*\)|l=\([0-9]*\).*|t=user.*|o=\([^|']*\).*' \([0-9]*\)$/\1:\2 \3 \4/p" |
  sort | tee "$out/properties.txt"

# Count an RTL cover property (module.name) in the data of one testbench, over every instance
property_count() {
  local data=$build/test/$1/coverage.dat
  [ -f "$data" ] || {
    echo 0
    return
  }
  tr '\001\002' '|=' <"$data" | awk -v file="/${2%%.*}.sv" -v name="${2#*.}" '
    index($0, "|t=user|") && $0 ~ ("[|]o=" name "[|\047]") {
      match($0, /[|]f=[^|]*/)
      path = substr($0, RSTART + 3, RLENGTH - 3)
      if (substr(path, length(path) - length(file) + 1) == file) sum += $NF
    }
    END { print sum + 0 }'
}

# Sum the test plan's cover points over the runs of their testbenches. A point named
# "property module.name" is a cover property of the RTL, counted in the testbenches' own coverage
# data rather than in their logs.
while IFS=$'\t' read -r benches name; do
  [[ -z $benches || $benches == \#* ]] && continue
  count=0
  kind="cover point"
  property=
  if [[ $name =~ ^property\ ([a-z0-9_]+\.[a-z0-9_]+)$ ]]; then
    property=${BASH_REMATCH[1]}
    kind="cover property"
    name=$property
  fi
  for bench in ${benches//,/ }; do
    if [ -n "$property" ]; then
      n=$(property_count "$bench" "$property")
    else
      log=$build/test/$bench/run.log
      [ -f "$log" ] || continue
      n=$(grep -F "] cover $name: " "$log" | sed 's/.*: //' | tail -n 1)
    fi
    count=$((count + ${n:-0}))
  done
  if [ "$count" -gt 0 ]; then
    echo "[coverage] $kind '$name': $count"
  else
    echo "[coverage] $kind '$name' never hit in $benches"
  fi
done <"$points" | tee "$out/cover_points.txt"

# Require every cover property of a module with listed properties to be listed too
listed=$(sed -n 's/^[^#].*\tproperty \([a-z0-9_]*\.[a-z0-9_]*\)$/\1/p' "$points" | sort -u)
for module in $(sed 's/\..*//' <<<"$listed" | sort -u); do
  source=$(find rtl -name "$module.sv" | head -n 1)
  if [ -z "$source" ]; then
    echo "[coverage] cover properties listed for $module, which is not in rtl/"
    continue
  fi
  for name in $(tr '\n' ' ' <"$source" | grep -o '`CTM_COVER( *[A-Za-z0-9_]*' | sed 's/.*( *//'); do
    grep -qx "$module.$name" <<<"$listed" ||
      echo "[coverage] cover property '$module.$name' not listed in ${points#"$root"/}"
  done
done | tee "$out/unlisted.txt"

hit=$(grep -c "': " "$out/cover_points.txt")
missed=$(grep -c "never hit" "$out/cover_points.txt")
unlisted=$(grep -c . "$out/unlisted.txt")
passed=$((passed + hit))
failed=$((failed + missed + unlisted))

echo "[coverage] $hit cover points hit, $missed never hit, $unlisted unlisted, summary in $out/summary.txt"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
