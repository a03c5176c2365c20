#!/usr/bin/env bash
# Prove surviving mutants equivalent to the RTL
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
proofs=$root/dv/mutants/proofs
build=${CTM_BUILD:-$root/build}
out=$build/mutants/proofs
limit=${PROOF_TIME_LIMIT:-3600}
passed=0
failed=0

# Build the mutant copy and run the miter or the equivalence check of one row
prove_one() {
  local id=$1 row file line old new module dir status seconds proof tool
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -f "$proofs/$id.sby" ]; then
    proof=$id.sby
    tool=sby
  elif [ -f "$proofs/$id.eqy" ]; then
    proof=$id.eqy
    tool=eqy
  fi
  if [ -z "$row" ] || [ -z "${proof:-}" ]; then
    echo "[$id] ERROR: no table row or no proof script"
    return 1
  fi
  IFS=$'\t' read -r _ file line old new _ <<<"$row"
  module=$(basename "$file" .sv)
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir/rtl"
  cp -r "$root/rtl/pkg" "$root/rtl/prim" "$root/$(dirname "$file")" "$dir/rtl/"

  # Find the old text on its line or the nearest line that reads the same
  line=$(OLD=$old LINE=$line awk '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      distance = NR - ENVIRON["LINE"]; if (distance < 0) distance = -distance
      if (best == "" || distance < best) { best = distance; found = NR }
    }
    END { print found }' "$root/$file")
  if [ -z "$line" ]; then
    echo "[$id] ERROR: $file no longer has '$old'"
    return 1
  fi

  # Write the mutant as its own module beside the original
  NEW=$new LINE=$line MODULE=$module awk '
    NR == ENVIRON["LINE"] { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
    $0 == "module " ENVIRON["MODULE"] { print $0 "_mutant"; next }
    { print }' "$root/$file" >"$dir/${module}_mutant.sv"
  cp "$proofs/$proof" "$dir/"
  if [ "$tool" = sby ]; then
    cp "$proofs/${module}_miter.sv" "$dir/"
  fi

  echo "[$id] proving $file:$line equivalent with $tool"
  (cd "$dir" && timeout "$limit" "$tool" -f "$proof") >"$dir/$tool.log" 2>&1
  status=$?
  if [ "$status" -eq 0 ] && grep -q 'DONE (PASS' "$dir/$tool.log"; then
    seconds=$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$dir/$tool.log" | head -1)
    echo "[$id] equivalent, proved in ${seconds:-?} s"
    return 0
  fi
  tail -n 5 "$dir/$tool.log"
  echo "[$id] not proved, see $dir/$tool.log"
  return 1
}

if [ $# -eq 0 ]; then
  echo "usage: $0 ID..."
  echo "0 passed, 1 failed"
  exit 1
fi

for id in "$@"; do
  if prove_one "$id"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
