#!/usr/bin/env bash
# Cells per unit of a flat netlist
set -euo pipefail

netlist=${1:?usage: tools/unit_cells.sh NETLIST_WITH_PATHS}
test -f "$netlist" || { echo "unit-cells: $netlist not found"; exit 1; }
echo "unit-cells: counting $netlist"

# Group each cell by its top-level instance, with generate indices folded into one row
awk '
  /^[ \t]+[A-Za-z0-9_]+_ASAP7_[A-Za-z0-9_]+ / || /^[ \t]+fake(ram|regfile)[A-Za-z0-9_]+ / {
    type = $1
    name = $2
    sub(/^\\/, "", name)
    if (index(name, ".") == 0) {
      unit = "top"
      copy = ""
    } else {
      unit = substr(name, 1, index(name, ".") - 1)
      copy = unit
      gsub(/\[[0-9]+\]/, "[]", unit)
    }
    cells[unit]++
    if (type ~ /^DFF|^SDF|^ASYNC_DFF/) flops[unit]++
    if (copy != "" && !((unit, copy) in seen)) {
      seen[unit, copy] = 1
      copies[unit]++
    }
    total++
    total_flops += (type ~ /^DFF|^SDF|^ASYNC_DFF/)
  }
  END {
    if (total == 0) {
      print "unit-cells: no cells found"
      exit 1
    }
    printf "%-22s %7s %10s %10s %7s\n", "instance", "copies", "cells", "flops", "share"
    for (unit in cells) {
      printf "%-22s %7d %10d %10d %6.1f%%\n", unit, (unit in copies) ? copies[unit] : 1,
        cells[unit], flops[unit], 100 * cells[unit] / total | "sort -k3 -n -r"
    }
    close("sort -k3 -n -r")
    printf "%-22s %7s %10d %10d\n", "total", "", total, total_flops
  }' "$netlist"
