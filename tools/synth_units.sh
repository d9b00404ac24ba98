#!/usr/bin/env bash
# Unit synthesis table
set -euo pipefail

out_dir=${1:-build/synth_units}
shift || true
table_only=0
if [ "${1:-}" = "--table" ]; then
  table_only=1
  shift
fi
threads=${SYNTH_UNIT_THREADS:-4}
min_free_gb=${SYNTH_UNIT_MIN_FREE_GB:-4}
mesh=${SYNTH_UNIT_MESH:-4}
paths=${SYNTH_UNIT_PATHS:-500}
make_cmd=${MAKE:-make}

clusters=$((mesh * mesh))
ports=$((4 + 6 * mesh))

# Name each unit: label, top, copies in the full build, parameters
units=(
  "regs hn_regs 1 MESH_DIM=$mesh"
  "cmd hn_cmd 1 MESH_DIM=$mesh"
  "dma hn_dma 1"
  "gbuf hn_gbuf 1 PORTS=$ports"
  "wpath hn_wpath 1"
  "feeders hn_feeders 1 MESH_DIM=$mesh"
  "act_mesh hn_mesh 1 MESH_DIM=$mesh LOCAL_PORTS=2"
  "weight_mesh hn_mesh 1 MESH_DIM=$mesh LOCAL_PORTS=1"
  "cluster hn_cluster $clusters"
  "psum hn_psum 1 MESH_DIM=$mesh"
  "post hn_post 1 MESH_DIM=$mesh"
  "power hn_power 1 MESH_DIM=$mesh"
)

# Keep only the units named on the command line
selected=("$@")
wanted() {
  [ ${#selected[@]} -eq 0 ] && return 0
  local name
  for name in "${selected[@]}"; do
    [ "$name" = "$1" ] && return 0
  done
  return 1
}

free_gb() {
  awk '$1 == "MemAvailable:" {printf "%d\n", $2 / 1048576}' /proc/meminfo
}

mkdir -p "$out_dir"

# Synthesize the units one at a time
for entry in "${units[@]}"; do
  read -r label top copies params <<< "$entry"
  [ "$table_only" -eq 0 ] || break
  wanted "$label" || continue
  available=$(free_gb)
  if [ "$available" -lt "$min_free_gb" ]; then
    echo "synth-units: stopped before $label, $available GB free, below $min_free_gb GB"
    exit 1
  fi
  echo "synth-units: $label ($top${params:+ $params}), $threads threads, $available GB free"
  start=$(date +%s)
  status=0
  "$make_cmd" --no-print-directory synth SYNTH_TOP="$top" SYNTH_PARAMS="${params:-}" \
    SYNTH_DIR="$out_dir/$label" SYNTH_THREADS="$threads" SYNTH_PATHS="$paths" \
    > "$out_dir/$label.make.log" 2>&1 || status=$?
  if [ ! -f "$out_dir/$label/summary.txt" ]; then
    echo "synth-units: $label failed (exit $status), log in $out_dir/$label/synth.log"
    tail -n 5 "$out_dir/$label.make.log"
    exit 1
  fi
  echo "synth-units: $label done in $(($(date +%s) - start)) s"
  printf '%s %s %s\n' "$label" "$top" "$copies" > "$out_dir/$label/unit.txt"
done

# Tabulate every unit that has a summary
table=$out_dir/table.txt
{
  printf '%-12s %-11s %6s %9s %10s %10s %12s %9s %8s\n' \
    unit top copies cells cells_all regs_all area_all_um2 slack_ps failing
  for entry in "${units[@]}"; do
    read -r label top copies params <<< "$entry"
    summary=$out_dir/$label/summary.txt
    [ -f "$summary" ] || continue
    awk -v label="$label" -v top="$top" -v copies="$copies" '
      $1 == "cells" {cells = $2}
      $1 == "registers" {regs = $2}
      $1 == "area_um2" {area = $2}
      $1 == "worst_setup_slack_ps" {slack = $2}
      $1 == "failing_endpoints" {failing = $2}
      END {
        printf "%-12s %-11s %6d %9d %10d %10d %12.1f %9s %8d\n", label, top, copies, cells,
          cells * copies, regs * copies, area * copies, slack, failing
      }' "$summary"
  done
} > "$table"
awk 'NR > 1 {cells += $5; regs += $6; area += $7}
  END {printf "%-12s %-11s %6s %9s %10d %10d %12.1f\n", "sum", "", "", "", cells, regs, area}' \
  "$table" >> "$table"
cat "$table"
