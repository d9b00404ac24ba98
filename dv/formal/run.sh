#!/usr/bin/env bash
# Run the formal proofs, each under a time limit
#
# Usage: dv/formal/run.sh [NAME ...]
# Without names every proof runs. A proof passes only when the prover reports PASS;
# a failure, an undecided result, an error or a time-out fails it.
set -euo pipefail

root=$(git rev-parse --show-toplevel 2>/dev/null || pwd)
cd "$root"
limit=${FORMAL_TIMEOUT:-600}
work=$(realpath -m "${FORMAL_WORK:-${BUILD_DIR:-build}/formal}")

# Name, job file and tasks of each proof; a proof with several tasks passes when every task passes
proofs=(
  "mesh_delivery mesh_delivery.sby r00,r01,r10,r11"
  "router_progress router_progress.sby r00,r01,r10,r11"
  "mesh_progress mesh_progress.sby invariants,bound"
  "pe_fill pe_fill.sby -"
  "scoreboard scoreboard.sby -"
  "dma_slots dma_slots.sby -"
  "psum_order psum_order.sby -"
  "gbuf_ecc gbuf_ecc.sby -"
)

command -v sby >/dev/null 2>&1 || { echo "formal: sby not found on PATH"; exit 1; }
mkdir -p "$work"

# Proofs listed in the known-failing file as formal-NAME are run and reported but do not fail
known_file=dv/known_failing.txt
test -f "$known_file" || { echo "formal: missing $known_file"; exit 1; }

passed=0
failed=0
known=0
start_all=$(date +%s)
for entry in "${proofs[@]}"; do
  read -r name job task <<< "$entry"
  if [ $# -gt 0 ] && [[ ! " $* " == *" $name "* ]]; then continue; fi
  test -f "dv/formal/$job" || { echo "formal: missing dv/formal/$job"; exit 1; }
  echo "formal: $name running, limit $limit s"
  start=$(date +%s)
  status=0
  rm -rf "$work/$name" "$work/$name.log"
  mkdir -p "$work/$name"
  if [ "$task" = "-" ]; then
    tasks=(-)
  else
    IFS=, read -r -a tasks <<< "$task"
  fi
  left=$limit
  for one in "${tasks[@]}"; do
    if [ "$left" -le 0 ]; then status=124; break; fi
    begun=$(date +%s)
    if [ "$one" = "-" ]; then
      (cd dv/formal && timeout "$left" sby -f "$job" -d "$work/$name/run") >> "$work/$name.log" 2>&1 || status=$?
    else
      echo "formal: $name task $one"
      (cd dv/formal && timeout "$left" sby -f "$job" -d "$work/$name/$one" "$one") >> "$work/$name.log" 2>&1 || status=$?
    fi
    left=$(( left - ($(date +%s) - begun) ))
    if [ "$status" -ne 0 ]; then break; fi
  done
  times > "$work/$name.times"
  spent=$(( $(date +%s) - start ))
  if [ "$status" -eq 0 ] && [ "$(grep -c "DONE (PASS" "$work/$name.log")" -eq "${#tasks[@]}" ]; then
    echo "formal: $name passed in $spent s"
    passed=$((passed + 1))
  else
    if [ "$status" -eq 124 ]; then
      echo "formal: $name FAILED, no result after $limit s"
    else
      grep -E "summary: +failed assertion|DONE" "$work/$name.log" | tail -n 2 || true
      echo "formal: $name FAILED (status $status), log in $work/$name.log"
    fi
    # Count only an undecided proof as known, and only when it is listed as undecided; an error or
    # a counterexample always fails
    reason=$(awk -F'\t' -v key="formal-$name" '$1 == key && $2 == "undecided" {print $3}' "$known_file")
    undecided=0
    if [ "$status" -eq 124 ] || grep -qE "DONE \((UNKNOWN|TIMEOUT)" "$work/$name.log"; then
      undecided=1
    fi
    if [ -n "$reason" ] && [ "$undecided" -eq 1 ]; then
      echo "formal: $name failed as a known issue: $reason"
      known=$((known + 1))
    else
      failed=$((failed + 1))
    fi
  fi
done

test $((passed + failed + known)) -gt 0 || { echo "formal: no proof selected"; exit 1; }
echo "formal: $(( $(date +%s) - start_all )) s in all proofs"
echo "formal: $passed passed, $failed failed, $known failed as known issues"
test "$failed" -eq 0
