#!/usr/bin/env bash
# Build and run one testbench from dv/<name>
set -euo pipefail

name=$1
seed=${SEED:-1}
root=$(cd "$(dirname "$0")/.." && pwd)
dir=$root/dv/$name
export CTM_BUILD=${CTM_BUILD:-$root/build}
export CTM_ROOT=$root
out=$CTM_BUILD/test/$name

# Run another testbench's simulator with this folder's arguments, where the folder names one
build=$name
[ -f "$dir/build" ] && build=$(<"$dir/build")
build_dir=$root/dv/$build
build_out=$CTM_BUILD/test/$build
mkdir -p "$out" "$build_out"

# Build each simulator once per suite run: the first test that needs it builds under a lock, and
# a test that shares it waits and then reuses it
exec {build_lock}>"$build_out.lock"
flock "$build_lock"
stamp=$build_out/built.${CTM_RUN_ID:-single}

# Count RTL lines, branches and cover properties unless CTM_COVERAGE=0. The control file comes
# first because Verilator applies it only to the files read after it.
coverage_args=()
if [ "${CTM_COVERAGE:-1}" != 0 ] && [ ! -f "$build_dir/no_coverage" ]; then
  coverage_args=(--coverage-line --coverage-user dv/coverage/exclusions.vlt)
fi

build_simulator() {
  # Generate the test's inputs, where it has a preparation step
  if [ -x "$build_dir/prepare" ]; then
    echo "[$name] preparing"
    "$build_dir/prepare" "$build_out/gen" >"$build_out/prepare.log" 2>&1 || {
      tail -n 20 "$build_out/prepare.log"
      echo "[$name] preparation failed"
      return 1
    }
  fi

  # Use the compiler cache where it is installed. The first build of each testbench holds a lock,
  # so that copies built at the same time (the mutants) wait for it and then reuse its objects.
  local first_build= lock= variant=$build${coverage_args:+.coverage}
  if command -v ccache >/dev/null; then
    export OBJCACHE=ccache
    export CCACHE_DIR=${CCACHE_DIR:-$CTM_BUILD/ccache}
    export CCACHE_BASEDIR=$root
    # Keep every testbench of a CI run in the cache, so that the mutants still find their objects
    export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-20G}
    mkdir -p "$CCACHE_DIR/built"
    if [ ! -e "$CCACHE_DIR/built/$variant" ]; then
      exec {lock}>"$CCACHE_DIR/built/$variant.lock"
      flock "$lock"
      [ -e "$CCACHE_DIR/built/$variant" ] || first_build=1
    fi
  fi

  # Build the simulator. Sources are named relative to the repository and the C++ output is
  # split. Verilator joins the split files into one compile unit per build job, so a copy of the
  # repository with one changed line recompiles only the units that hold a changed file, provided
  # it builds with the same number of jobs. A file list can set its own unit count instead.
  # Verilator's slow-path files are compiled at -O0 and the rest at -O1. They hold the code that
  # runs once, such as the constructors and the coverage point tables, so this halves the compile
  # time of a top-level testbench with coverage without slowing its run.
  local csrc
  csrc=$(cd "$root" && find "dv/$build" dv/common -maxdepth 1 -name '*.c' 2>/dev/null | sort)
  echo "[$name] building $build${coverage_args:+ with coverage}"
  local start=$SECONDS
  (cd "$root" && CTM_ROOT=. verilator --binary --timing --assert -j "${BUILD_JOBS:-4}" -O2 \
    --output-split 5000 --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Wno-SYNCASYNCNET "${coverage_args[@]}" \
    -CFLAGS "-I$root/dv/common" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    -LDFLAGS "-lz" \
    -f "dv/$build/files.f" $csrc \
    --top-module "$build" --Mdir "$build_out/obj" -o "$build") >"$build_out/build.log" 2>&1 || {
    tail -n 30 "$build_out/build.log"
    echo "[$name] build failed"
    return 1
  }
  echo "[$name] built $build in $((SECONDS - start)) s"

  # Keep only the simulator where CTM_PRUNE_OBJECTS is set, as in CI, whose disk can't hold the
  # objects of every testbench. The compiler cache still holds them.
  if [ "${CTM_PRUNE_OBJECTS:-0}" = 1 ]; then
    find "$build_out/obj" -mindepth 1 -maxdepth 1 ! -name "$build" -exec rm -rf {} +
  fi
  if [ -n "$lock" ]; then
    [ -n "$first_build" ] && touch "$CCACHE_DIR/built/$variant"
    exec {lock}>&-
  fi
  touch "$stamp"
}

if [ -n "${CTM_RUN_ID:-}" ] && [ -e "$stamp" ]; then
  echo "[$name] using the simulator of $build built in this run"
else
  rm -f "$build_out"/built.*
  build_simulator || exit 1
fi
exec {build_lock}>&-

# Run with random initial state. The seed drives the initial state and, unless the
# arguments name their own, the testbench's draws.
args=()
[ -f "$dir/args" ] && read -r -a args <"$dir/args"
echo "[$name] running with seed $seed"
set +e
read -r -a extra <<<"${TEST_ARGS:-}"
rm -f "$out/coverage.dat"
"$build_out/obj/$build" +verilator+rand+reset+2 +verilator+seed+"$seed" "${args[@]}" "${extra[@]}" \
  +seed="$seed" +verilator+coverage+file+"$out/coverage.dat" 2>&1 | tee "$out/run.log"
status=${PIPESTATUS[0]}
set -e

# Judge by exit status and the closing line
last=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/run.log" | tail -n 1 || true)
if [ "$status" -ne 0 ] || [ -z "$last" ] || ! grep -qE ' 0 failed' <<<"$last"; then
  echo "[$name] FAIL"
  exit 1
fi
echo "[$name] PASS"
