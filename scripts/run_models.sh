#!/usr/bin/env bash
# Check the Murphi protocol models
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/model
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-4}

mkdir -p "$out"
pass=0
fail=0
models=("$root"/model/*.m)

# Install rumur when it is missing
if ! command -v rumur >/dev/null 2>&1; then
  echo "[model] installing rumur"
  if ! { apt-get update -qq && apt-get install -y -qq rumur; } >/dev/null 2>&1; then
    echo "[model] FAIL, rumur could not be installed"
    fail=$((fail + 1))
    models=()
  fi
fi

for model in "${models[@]}"; do
  name=$(basename "$model" .m)

  # Generate and compile the verifier
  echo "[$name] generating verifier"
  if ! rumur --threads "$threads" --output "$out/$name.c" "$model" >"$out/$name.gen.log" 2>&1 ||
    ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1; then
    cat "$out/$name.gen.log" "$out/$name.cc.log" 2>/dev/null | tail -n 20
    echo "[$name] FAIL, verifier does not build"
    fail=$((fail + 1))
    continue
  fi

  # Run it under the time limit and report progress every 20 s
  echo "[$name] checking, limit ${limit}s"
  start=$SECONDS
  timeout "$limit" stdbuf -oL "$out/$name" >"$out/$name.log" 2>&1 &
  pid=$!
  while kill -0 "$pid" 2>/dev/null; do
    sleep 1
    elapsed=$((SECONDS - start))
    if [ $((elapsed % 20)) -eq 0 ]; then
      last=$(grep -E 'states explored|constraints remaining|liveness constraints proved' \
        "$out/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//')
      echo "  ${elapsed}s: ${last:-starting}"
    fi
  done
  wait "$pid"
  status=$?
  elapsed=$((SECONDS - start))

  # Judge by exit status and the verifier's verdict
  summary=$(grep -oE '[0-9]+ states, [0-9]+ rules fired' "$out/$name.log" | tail -n 1)
  if [ "$status" -eq 124 ]; then
    echo "[$name] FAIL, ran past ${limit}s"
    fail=$((fail + 1))
  elif [ "$status" -ne 0 ] || ! grep -q 'No error found' "$out/$name.log"; then
    grep -E 'failed|error|Error' "$out/$name.log" | grep -v 'error trace' | head -n 5
    echo "[$name] FAIL after ${elapsed}s, trace in build/model/$name.log"
    fail=$((fail + 1))
  else
    echo "[$name] PASS, $summary in ${elapsed}s"
    pass=$((pass + 1))
  fi
done

# Check the run-length rules on the worked example and on random packets
echo "[rl_check] worked example and 2000 random packets, seed 1"
start=$SECONDS
if python3 "$root/dv/tools/ctm_rl_check.py" --random 2000 --seed 1 --out "$out/rl_random.txt" \
  "$root/dv/tests/cases/rl_example.txt" 2>&1 | sed 's/^/  /'; then
  echo "[rl_check] PASS in $((SECONDS - start))s"
  pass=$((pass + 1))
else
  echo "[rl_check] FAIL, packets in build/model/rl_random.txt"
  fail=$((fail + 1))
fi

echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
