#!/usr/bin/env bash
# Run every mutant of the table against its catching test
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
build=${CTM_BUILD:-$root/build}
out=$build/mutants
# Each copy builds its tests in its own folder, sharing one compiler cache
export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
unset CTM_BUILD
# Mutants run without coverage counters unless MUTANT_COVERAGE is set, which lets their builds
# reuse the compiled files of a test run with coverage from the shared compiler cache
export CTM_COVERAGE=${MUTANT_COVERAGE:-0}
jobs=${MUTANT_JOBS:-4}
limit=${MUTANT_TIME_LIMIT:-1800}

if [ ! -f "$table" ]; then
  echo "[mutants] no table at $table"
  echo "0 passed, 1 failed"
  exit 1
fi

# Select rows by unit folder (fabric) or by file (rtl/fabric/ctm_fab_hop.sv)
selected() {
  local file=$1 unit
  [ ${#units[@]} -eq 0 ] && return 0
  for unit in "${units[@]}"; do
    [[ $file == "$unit" || $file == rtl/"$unit"/* || $file == "$unit"/* ]] && return 0
  done
  return 1
}

# Read a row's status in the survivors table
survivors=$root/dv/mutants/survivors.tsv
status_of() { awk -F'\t' -v id="$1" '$1 == id { print $2 }' "$survivors" 2>/dev/null; }

# Apply one row to a fresh copy and judge its test
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 class=$6 test=$7
  local dir=$out/$id current status result verdict

  rm -rf "$dir"
  mkdir -p "$dir"
  for part in rtl dv scripts sw; do
    [ -d "$root/$part" ] && cp -r "$root/$part" "$dir/"
  done

  # Find the old text, on its line or, after edits above it, on the nearest line that reads the same
  line=$(OLD=$old LINE=$line awk '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] {
      distance = NR - ENVIRON["LINE"]; if (distance < 0) distance = -distance
      if (best == "" || distance < best) { best = distance; found = NR }
    }
    END { print found }' "$dir/$file" 2>/dev/null)
  if [ -z "$line" ]; then
    echo "[$id] ERROR: $file no longer has '$old'"
    echo "line gone" >"$dir/result"
    return
  fi

  # Replace the line, keeping its indentation
  NEW=$new LINE=$line awk '
    NR == ENVIRON["LINE"] { match($0, /^[ \t]*/); print substr($0, 1, RLENGTH) ENVIRON["NEW"]; next }
    { print }' "$dir/$file" >"$dir/$file.mutant" && mv "$dir/$file.mutant" "$dir/$file"

  # Run the catching test in the copy
  (cd "$dir" && timeout "$limit" scripts/run_test.sh "$test") >"$dir/test.log" 2>&1
  status=$?
  if grep -q "^\[$test\] build failed" "$dir/test.log"; then
    result="no build"
  elif [ "$status" -eq 0 ]; then
    result="survived"
  elif [ "$status" -eq 124 ]; then
    result="time-out"
  else
    result="killed"
  fi
  echo "$result" >"$dir/result"
  echo "[$id] $class $file:$line by $test: $result"

  # Drop the copy's build, because a CI machine has no room to keep one for every row
  rm -rf "$dir/build"

  # Prove a survivor equivalent right away where the table says so, and keep the verdict
  [ "$result" = survived ] && [ "$(status_of "$id")" = proved ] || return 0
  if CTM_BUILD=$build "$root/scripts/prove_mutants.sh" "$id" >"$dir/proof.log" 2>&1; then
    verdict="proved equivalent"
  else
    verdict="proof failed"
  fi
  echo "$verdict" >"$dir/verdict"
  echo "[$id] survived, $verdict"
}

units=("$@")
mkdir -p "$out"
ids=()
rows=()
running=0

# Read the selected rows
while IFS= read -r row; do
  IFS=$'\t' read -r id file _ <<<"$row"
  [[ -z $id || $id == \#* ]] && continue
  selected "$file" || continue
  ids+=("$id")
  rows+=("$row")
done <"$table"

# Launch the rows with a proof ahead of the rest, at most $jobs at a time. A proof can outlast all
# the other rows together, so it must start as early as possible.
first=()
rest=()
for index in "${!ids[@]}"; do
  if [ "$(status_of "${ids[index]}")" = proved ]; then
    first+=("$index")
  else
    rest+=("$index")
  fi
done
for index in "${first[@]}" "${rest[@]}"; do
  IFS=$'\t' read -r id file line old new class test <<<"${rows[index]}"
  echo "[$id] starting $test on $file:$line"
  run_one "$id" "$file" "$line" "$old" "$new" "$class" "$test" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

if [ ${#ids[@]} -eq 0 ]; then
  echo "[mutants] no rows match: ${units[*]:-all}"
  echo "0 passed, 1 failed"
  exit 1
fi

# Tally the results, with the survivors that are waived, proved or listed as known issues
waived=$(awk -F'\t' '$2 == "waived"' "$survivors" 2>/dev/null | wc -l)
if [ "$waived" -gt 2 ]; then
  echo "[mutants] ERROR: $waived waived survivors, at most two are allowed"
  exit 1
fi
killed=0
other=0
listed=0
summary=$out/results.tsv
: >"$summary"
for id in "${ids[@]}"; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo "no result")
  if [ "$result" = survived ]; then
    case $(status_of "$id") in
      waived) result="survived, waived" ;;
      open) result="survived, known issue" ;;
      proved)
        # Read the verdict that the row's own job stored. A missing verdict fails the row.
        verdict=$(cat "$out/$id/verdict" 2>/dev/null || true)
        if [ "$verdict" = "proved equivalent" ]; then
          result="survived, proved equivalent"
        else
          [ -n "$verdict" ] || echo "[$id] ERROR: no proof verdict in $out/$id"
          result="survived, proof failed"
        fi
        ;;
    esac
  fi
  printf '%s\t%s\n' "$id" "$result" >>"$summary"
  case $result in
    killed* | "survived, waived" | "survived, proved equivalent") killed=$((killed + 1)) ;;
    "survived, known issue") listed=$((listed + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done

for kind in survived "survived, waived" "survived, proved equivalent" "survived, proof failed" \
  "survived, known issue" "no build" "time-out" "line gone" "no result"; do
  n=$(grep -c $'\t'"$kind"'$' "$summary" || true)
  [ "$n" -gt 0 ] && echo "[mutants] $kind: $(grep $'\t'"$kind"'$' "$summary" | cut -f1 | tr '\n' ' ')"
done
echo "[mutants] results in $summary"
echo "[mutants] survivors listed as known issues: $listed"
echo "$killed passed, $other failed"
[ "$other" -eq 0 ]
