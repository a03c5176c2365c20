#!/usr/bin/env bash
# Count cells per unit from the full-size synthesis reports
set -euo pipefail

reports=$1
endpoints=$2

# Cells of one instance and every instance below it, from a report that kept the hierarchy.
# Yosys lists the top with everything below it and every other instance alone.
cells_below() {
  awk -v path="$2" '
    /=== design hierarchy ===/ { inside = 1; next }
    inside && /Count including submodules/ && listed { exit }
    inside && NF == 3 && $1 ~ /^[0-9]+$/ && $3 !~ /^(wires|cells)$/ {
      listed = 1
      name = $3
      sub(/^[^$]*\$/, "", name)
      if (name == path && $3 !~ /\$/) { total = $1; exit }
      if (name == path || index(name, path ".") == 1) total += $1
    }
    END { print total + 0 }' "$reports/ctm_full_$1_parts/base/synth_stat.txt"
}

# Cells of a flat netlist
cells_flat() {
  awk '$NF == "cells" && $1 ~ /^[0-9]+$/ { print $1; exit }' "$reports/ctm_full_$1/base/synth_stat.txt"
}

row() {
  printf '%-34s %10s\n' "$1" "$2"
}

echo "Checking the reports in $reports" >&2
endpoint=$(cells_flat endpoint)
fabric=$(cells_flat fabric)
root=$(cells_flat root)

# Blackboxed endpoints and fabric count one cell each in the root
root=$((root - endpoints - 1))

row "unit (kept hierarchy)" cells
row "endpoint" "$(cells_below endpoint ctm_endpoint)"
row "  slicer" "$(cells_below endpoint ctm_endpoint.u_slicer)"
row "  network side" "$(cells_below endpoint ctm_endpoint.u_net)"
row "  response" "$(cells_below endpoint ctm_endpoint.u_rsp)"
row "  command queue" "$(cells_below endpoint ctm_endpoint.u_cmd_fifo)"
row "  response queue" "$(cells_below endpoint ctm_endpoint.u_rsp_fifo)"
row "  core side" "$(cells_below endpoint ctm_endpoint.u_core)"
row "    shift" "$(cells_below endpoint ctm_endpoint.u_core.u_shift)"
row "    compare" "$(cells_below endpoint ctm_endpoint.u_core.u_compare)"
row "    cfg" "$(cells_below endpoint ctm_endpoint.u_core.u_cfg)"
row "    wrapper control" "$(cells_below endpoint ctm_endpoint.u_core.u_wrap)"
row "fabric" "$(cells_below fabric ctm_fabric)"
row "  hop" "$(cells_below fabric 'ctm_fabric.g_branch[0].g_hop[0].u_hop')"
row "  last hop" "$(cells_below fabric 'ctm_fabric.g_branch[0].g_hop[16].u_hop')"
row "  fabric root" "$(cells_below fabric ctm_fabric.u_root)"
row "root" "$(($(cells_below root ctm_top_pin) - endpoints - 1))"
row "  TAP" "$(cells_below root ctm_top_pin.u_tap)"
row "  ingress" "$(cells_below root ctm_top_pin.u_tp_ingress)"
row "  framer" "$(cells_below root ctm_top_pin.u_core.u_framer)"
row "  run-length decoder" "$(cells_below root ctm_top_pin.u_core.u_rl_decode)"
row "  sequencer" "$(cells_below root ctm_top_pin.u_core.u_sequencer)"
row "  broadcast root" "$(cells_below root ctm_top_pin.u_core.u_bcast_root)"
row "  egress" "$(cells_below root ctm_top_pin.u_core.u_egress)"
row "  tester egress" "$(cells_below root ctm_top_pin.u_tp_egress)"
echo
row "unit (flat, as timed)" cells
row "endpoint" "$endpoint"
row "fabric" "$fabric"
row "root" "$root"
row "full size ($endpoints endpoints)" "$((endpoints * endpoint + fabric + root))"
