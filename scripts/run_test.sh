#!/usr/bin/env bash
# Build and run one testbench from dv/<name>
set -euo pipefail

name=$1
seed=${SEED:-1}
root=$(cd "$(dirname "$0")/.." && pwd)
dir=$root/dv/$name
export CTM_BUILD=${CTM_BUILD:-$root/build}
out=$CTM_BUILD/test/$name
export CTM_ROOT=$root

# Generate the test's inputs, where it has a preparation step
mkdir -p "$out"
if [ -x "$dir/prepare" ]; then
  echo "[$name] preparing"
  "$dir/prepare" "$out/gen" >"$out/prepare.log" 2>&1 || {
    tail -n 20 "$out/prepare.log"
    echo "[$name] preparation failed"
    exit 1
  }
fi

# Build the simulator
csrc=$(find "$dir" "$root/dv/common" -maxdepth 1 -name '*.c' 2>/dev/null | sort)
echo "[$name] building"
verilator --binary --timing --assert -j 2 -O2 \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SYNCASYNCNET \
  -CFLAGS "-O1 -I$root/dv/common" -LDFLAGS "-lz" \
  -f "$dir/files.f" $csrc \
  --top-module "$name" --Mdir "$out/obj" -o "$name" >"$out/build.log" 2>&1 || {
  tail -n 30 "$out/build.log"
  echo "[$name] build failed"
  exit 1
}

# Run with random initial state
args=()
[ -f "$dir/args" ] && read -r -a args <"$dir/args"
echo "[$name] running with seed $seed"
set +e
read -r -a extra <<<"${TEST_ARGS:-}"
"$out/obj/$name" +verilator+rand+reset+2 +verilator+seed+"$seed" "${args[@]}" "${extra[@]}" 2>&1 |
  tee "$out/run.log"
status=${PIPESTATUS[0]}
set -e

# Judge by exit status and the closing line
last=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/run.log" | tail -n 1 || true)
if [ "$status" -ne 0 ] || [ -z "$last" ] || ! grep -qE ' 0 failed' <<<"$last"; then
  echo "[$name] FAIL"
  exit 1
fi
echo "[$name] PASS"
