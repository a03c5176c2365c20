#!/usr/bin/env bash
# Random programs of tb_top_hunt on many seeds
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
first=${HUNT_FIRST:-1}
last=${HUNT_LAST:-200}
jobs=${HUNT_JOBS:-4}
# Build apart from make test, whose simulator of the same name carries coverage
build=${CTM_BUILD:-$root/build}/hunt
logs=$build/logs
export CTM_ROOT=$root
export CTM_BUILD=$build
rm -rf "$logs"
mkdir -p "$logs"

# Each configuration is the argument file of a test folder that runs this simulator
configs=(default:tb_top_hunt weighted:tb_top_hunt_weighted signature:tb_top_hunt_signature)

# Judge a run as run_test.sh does, by its exit status and its closing line, and record it with
# its counted signature checks
judge() {
  local name=$1 seed=$2 status=$3 begin=$4 log=$logs/$1.$2.log last_line checks verdict=FAIL
  last_line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  checks=$(grep -oE 'signature checks: .*' "$log" | tail -n 1)
  if [ "$status" -eq 0 ] && grep -qE ' 0 failed' <<<"$last_line"; then verdict=PASS; fi
  [ $verdict = PASS ] && echo 0 >"$logs/$name.$seed.status" || echo 1 >"$logs/$name.$seed.status"
  echo "[hunt] $name seed $seed: $verdict in $(($(date +%s) - begin)) s" \
    "(${last_line:-no closing line}; ${checks:-no signature checks counted})"
}
export -f judge
export logs

# Build the simulator without coverage, with the first run of the default configuration
echo "[hunt] seeds $first to $last in ${#configs[@]} configurations, $jobs at a time"
start=$SECONDS
echo "[hunt] building tb_top_hunt"
begin=$(date +%s)
CTM_COVERAGE=0 SEED=$first nice -n "${HUNT_NICE:-5}" "$root/scripts/run_test.sh" tb_top_hunt \
  >"$logs/build.log" 2>&1
status=$?
if ! grep -E '^\[tb_top_hunt\] built' "$logs/build.log"; then
  tail -n 30 "$logs/build.log"
  echo "[hunt] build failed"
  echo "0 passed, 1 failed"
  exit 1
fi
cp "$build/test/tb_top_hunt/run.log" "$logs/default.$first.log"
judge default "$first" "$status" "$begin"

# List the other runs
for config in "${configs[@]}"; do
  for seed in $(seq "$first" "$last"); do
    [ "${config%%:*}" = default ] && [ "$seed" = "$first" ] && continue
    echo "${config%%:*} ${config#*:} $seed"
  done
done >"$logs/runs"

# Run them, each into its own log, with the arguments that run_test.sh gives. A seed in the
# folder's arguments is dropped, because the first +seed on the command line is the one taken.
export simulator=$build/test/tb_top_hunt/obj/tb_top_hunt
xargs -P "$jobs" -L 1 bash -c '
  read -r -a given <"$CTM_ROOT/dv/$2/args"
  args=()
  for arg in "${given[@]}"; do [[ $arg == +seed=* ]] || args+=("$arg"); done
  begin=$(date +%s)
  timeout "${HUNT_TIMEOUT:-1800}" nice -n "${HUNT_NICE:-5}" "$simulator" +verilator+rand+reset+2 \
    +verilator+seed+"$3" "${args[@]}" +seed="$3" >"$logs/$1.$3.log" 2>&1
  judge "$1" "$3" $? "$begin"
' _ <"$logs/runs"

# Name every failing run
pass=0
fail=0
for config in "${configs[@]}"; do
  name=${config%%:*}
  for seed in $(seq "$first" "$last"); do
    if [ "$(cat "$logs/$name.$seed.status" 2>/dev/null)" = 0 ]; then
      pass=$((pass + 1))
    else
      fail=$((fail + 1))
      echo "[hunt] failing: $name seed $seed, log in $logs/$name.$seed.log"
    fi
  done
done

# Sum the signature checks of each configuration, so that a run of mostly void checks shows
for config in "${configs[@]}"; do
  name=${config%%:*}
  for seed in $(seq "$first" "$last"); do
    grep -oE 'signature checks: .*' "$logs/$name.$seed.log" 2>/dev/null | tail -n 1
  done | awk -v name="$name" '
    { runs++; for (i = 3; i < NF; i += 2) { key = $(i + 1); sub(",", "", key); sum[key] += $i } }
    END {
      printf "[hunt] %s: signature checks of %d runs: %d passed, %d failed, %d void, %d missed, " \
        "%d undecided\n", name, runs, sum["passed"], sum["failed"], sum["void"], sum["missed"],
        sum["undecided"]
    }'
done
echo "[hunt] finished in $((SECONDS - start)) s, logs in $logs"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
