#!/usr/bin/env bash
# Layout results per unit

set -u
work=$1
shift

passed=0
failed=0
row_format='%-14s %7s %9s %6s %9s %9s %8s %8s %9s %8s %5s %7s %7s  %s'
units_table=""
clocks_table=""

for unit in "$@"; do
  dir=$work/$unit
  reasons=()

  # Add up the flow's steps, so a run resumed after a stop counts its finished steps once
  read -r minutes memory < <(cat "$dir"/logs/asap7/*/base/*.log 2>/dev/null | awk '
    /^Elapsed time:/ {
      split($3, clock, "[")
      count = split(clock[1], field, ":")
      seconds = 0
      for (i = 1; i <= count; i++) seconds = seconds * 60 + field[i]
      total += seconds
      if (match($0, /Peak memory: [0-9]+KB/)) {
        kbytes = substr($0, RSTART + 13, RLENGTH - 15) + 0
        if (kbytes > peak) peak = kbytes
      }
    }
    END {
      if (total > 0) printf "%.1f %.1f\n", total / 60, peak / 1048576
      else print "- -"
    }')
  if [[ ! -s $dir/timing.log ]] || ! grep -q '^paths written' "$dir/timing.log"; then
    units_table+=$(printf "$row_format" "$unit" - - - - - - - - - - "$minutes" "$memory" \
      "FAIL: flow or timing did not finish")$'\n'
    failed=$((failed + 1))
    continue
  fi

  # Take the cell count and unrouted nets from the routed database
  cells=$(sed -n 's/^cells \([0-9]*\)$/\1/p' "$dir/timing.log" 2>/dev/null)
  unrouted=$(sed -n 's/^unrouted nets \([0-9]*\)$/\1/p' "$dir/timing.log" 2>/dev/null)
  [[ $cells =~ ^[0-9]+$ ]] || { cells="-"; reasons+=("no cell count"); }
  area=$(sed -n 's/^core area \([0-9.]*\) um2$/\1/p' "$dir/timing.log" 2>/dev/null)
  utilization=$(sed -n 's/^utilization \([0-9.]*\) %$/\1/p' "$dir/timing.log" 2>/dev/null)
  [[ $area =~ ^[0-9]+(\.[0-9]+)?$ ]] || { area="-"; reasons+=("no core area"); }
  [[ $utilization =~ ^[0-9]+(\.[0-9]+)?$ ]] || { utilization="-"; reasons+=("no utilization"); }
  if [[ ! $unrouted =~ ^[0-9]+$ ]]; then
    unrouted="-"
    reasons+=("no unrouted net count")
  elif ((unrouted > 0)); then
    reasons+=("unrouted nets")
  fi

  # Take the violations left after the router's last iteration
  route_log=$(ls "$dir"/logs/asap7/*/base/5_2_route.log 2>/dev/null | head -n 1)
  drc=""
  if [[ -n $route_log ]]; then
    drc=$(sed -n 's/.*[Nn]umber of violations = \([0-9]*\).*/\1/p' "$route_log" | tail -n 1)
  fi
  if [[ ! $drc =~ ^[0-9]+$ ]]; then
    drc="-"
    reasons+=("no router DRC count")
  elif ((drc > 0)); then
    reasons+=("router DRC violations")
  fi

  # Check the slack of every clock, corner and check, and of the crossings
  clock_lines=$(awk '
    $2 ~ /^(WC|BC)$/ && $3 ~ /^(setup|hold)$/ { slack[$1, $2, $3] = $4; seen[$1] = 1 }
    END {
      for (clock in seen) {
        printf "%s %s %s %s %s\n", clock, slack[clock, "WC", "setup"], slack[clock, "BC", "setup"],
          slack[clock, "WC", "hold"], slack[clock, "BC", "hold"]
      }
    }' "$dir/timing.log" 2>/dev/null | sort)
  if [[ -z $clock_lines ]]; then
    reasons+=("no slack lines")
  fi

  # Keep the worst of every clock for each corner and check
  worst_slack=(- - - -)
  while read -r clock values; do
    [[ -z $clock ]] && continue
    read -r -a slacks <<<"$values"
    for i in 0 1 2 3; do
      value=${slacks[i]:-}
      [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || continue
      if [[ ${worst_slack[i]} == "-" ]] ||
        awk -v a="$value" -v b="${worst_slack[i]}" 'BEGIN { exit !(a < b) }'; then
        worst_slack[i]=$value
      fi
    done
  done <<<"$clock_lines"

  while read -r clock values; do
    [[ -z $clock ]] && continue
    clocks_table+=$(printf '%-14s %-10s %10s %10s %10s %10s' "$unit" "$clock" $values)$'\n'
    for value in $values; do
      if [[ $value == "-" ]]; then
        continue
      elif [[ ! $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
        reasons+=("$clock slack not parsed")
      elif [[ $value == -* ]]; then
        reasons+=("$clock negative slack")
      fi
    done
  done <<<"$clock_lines"

  # Check that the network outputs launch no earlier than the neighbours' inputs assume
  launch_line=$(grep '^network launch BC:' "$dir/timing.log" 2>/dev/null)
  if [[ $launch_line =~ shortest\ (-?[0-9.]+)\ ps\ at\ .*,\ assumed\ (-?[0-9.]+)\ ps$ ]]; then
    if awk -v a="${BASH_REMATCH[1]}" -v b="${BASH_REMATCH[2]}" 'BEGIN { exit !(a < b) }'; then
      reasons+=("network launch before the assumed minimum")
    fi
  elif [[ $launch_line != "network launch BC: no network output" ]]; then
    reasons+=("network launch not parsed")
  fi

  crossings="-"
  for corner in WC BC; do
    line=$(grep "^crossings $corner:" "$dir/timing.log" 2>/dev/null)
    worst=$(sed -n 's/.*worst max-delay slack \(-\{0,1\}[0-9.]*\|-\) ps.*/\1/p' <<<"$line")
    synchronous=$(sed -n 's/.*, \([0-9]*\) timed as synchronous$/\1/p' <<<"$line")
    if [[ -z $line || -z $worst || ! $synchronous =~ ^[0-9]+$ ]]; then
      reasons+=("crossings $corner not parsed")
      continue
    fi
    ((synchronous > 0)) && reasons+=("crossings $corner timed as synchronous")
    [[ $worst != "-" && $worst == -* ]] && reasons+=("crossings $corner negative slack")
    [[ $corner == WC ]] && crossings=$worst
  done

  if ((${#reasons[@]} == 0)); then
    result="pass"
    passed=$((passed + 1))
  else
    result="FAIL: $(IFS=,; echo "${reasons[*]}" | sed 's/,/, /g')"
    failed=$((failed + 1))
  fi
  units_table+=$(printf "$row_format" "$unit" "$cells" "$area" "$utilization" "${worst_slack[@]}" \
    "$crossings" "$unrouted" "$drc" "$minutes" "$memory" "$result")$'\n'
done

# Print both tables
printf "$row_format\n" unit cells "core um2" "util %" "setup WC" "setup BC" "hold WC" "hold BC" \
  "cdc WC" unrouted DRC minutes "peak GB" result
printf '%s' "$units_table"
echo
printf '%-14s %-10s %10s %10s %10s %10s\n' unit clock "setup WC" "setup BC" "hold WC" "hold BC"
printf '%s' "$clocks_table"
echo
echo "$passed passed, $failed failed"
((failed == 0))
