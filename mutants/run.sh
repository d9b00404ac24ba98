#!/usr/bin/env bash
# Apply mutant rows to copies of the repository and run their tests
#
# Usage: mutants/run.sh [--ci] [ID ...]
# --ci keeps only rows whose unit is listed in mutants/ci_units.txt.
# MUTANT_JOBS rows run at once, each in its own copy of the tree. By default that is the core
# count, lowered so that every running row has MUTANT_ROW_MB of free memory and of free disk.
# A row is killed when its test target fails after the design built; a build
# failure is reported as no-build, never as a kill. A row whose target is a formal
# proof (formal-*) is settled when the proof passes and fails the run otherwise.
set -euo pipefail

root=$(git rev-parse --show-toplevel 2>/dev/null || pwd)
cd "$root"
table=mutants/table.tsv
work=${MUTANT_WORK:-build/mutants}
limit=${MUTANT_TIMEOUT:-3600}
jobs=${MUTANT_JOBS:-$(nproc)}
row_mb=${MUTANT_ROW_MB:-1000}
ci=0
ids=()
for argument in "$@"; do
  case "$argument" in
    --ci) ci=1 ;;
    *) ids+=("$argument") ;;
  esac
done

test -f "$table" || { echo "mutants: $table not found"; exit 1; }

# Share the compiler cache of this tree, so each row recompiles only what its fault changed
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
rm -rf "$work"
mkdir -p "$work"

# Fit the rows to the free memory and disk, because a row that runs out of either
# fails to build or leaves no result
memory_mb=$(awk '/^MemAvailable:/ {printf "%d\n", $2 / 1024}' /proc/meminfo)
disk_mb=$(df -Pm "$work" | awk 'NR == 2 {print $4}')
test -n "$memory_mb" -a -n "$disk_mb" || { echo "mutants: free memory or disk could not be read"; exit 1; }
for room in "$memory_mb" "$disk_mb"; do
  if [ $((room / row_mb)) -lt "$jobs" ]; then jobs=$((room / row_mb)); fi
done
if [ "$jobs" -lt 1 ]; then
  echo "mutants: ${memory_mb} MB of memory and ${disk_mb} MB of disk free, one row needs ${row_mb} MB of each"
  exit 1
fi

# Share the cores between the rows
row_nproc=$(( $(nproc) / jobs ))
if [ "$row_nproc" -lt 1 ]; then row_nproc=1; fi
echo "mutants: $jobs rows at a time, ${memory_mb} MB of memory and ${disk_mb} MB of disk free"

# Run one row in its own copy and write its result line
run_row() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 target=$7
  local copy="$work/$id" log="$work/$id.log" result status current cpu=0
  mkdir -p "$copy"

  # Copy the tree; a failed copy is written down as a row that did not build
  if ! { git ls-files -z | tar --null -T - -cf - | tar -C "$copy" -xf -; } > "$log" 2>&1; then
    echo "mutants: row $id: the copy of the tree failed"
    cat "$log"
    printf '%s\t%s\t%s\t%s\t0\n' "$id" "$unit" "no-build" "$target" > "$work/$id.result"
    rm -rf "$copy"
    return
  fi

  # Follow a line that moved: the old text must stand exactly once in the file
  current=$(sed -n "${line}p" "$copy/$file" 2>/dev/null || true)
  if [ "$current" != "$old" ]; then
    local places
    places=$(MUTANT_OLD="$old" awk '$0 == ENVIRON["MUTANT_OLD"] {print NR}' "$copy/$file" 2>/dev/null || true)
    if [ -n "$places" ] && [ "$(echo "$places" | wc -l)" -eq 1 ]; then
      echo "mutants: row $id: line $file:$line moved to line $places"
      line=$places
    else
      echo "mutants: row $id: line $file:$line is gone, not run"
      printf '%s\t%s\t%s\t%s\t0\n' "$id" "$unit" "line-gone" "$target" > "$work/$id.result"
      rm -rf "$copy"
      return
    fi
  fi
  MUTANT_LINE="$line" MUTANT_NEW="$new" awk 'NR == ENVIRON["MUTANT_LINE"] {print ENVIRON["MUTANT_NEW"]; next} {print}' \
    "$copy/$file" > "$copy/$file.mutant"
  mv "$copy/$file.mutant" "$copy/$file"

  echo "mutants: row $id: $file:$line under $target"
  status=0
  # shellcheck disable=SC2086
  timeout "$limit" make -C "$copy" --no-print-directory $target NPROC="$row_nproc" MUTANT_REFERENCE="$root" > "$log" 2>&1 \
    || status=$?

  # Row 27 also needs the reset miter of the PE, which proves the mutated PE equal to the original
  if [ "$id" = 27 ] && [ "$status" -eq 0 ]; then
    (cd "$copy" && EQUIV_TIMEOUT=${FORMAL_TIMEOUT:-240} EQUIV_WORK=build/formal/equiv_pe \
      timeout "$limit" bash dv/formal/equiv.sh pe "$root") >> "$log" 2>&1 || status=$?
  fi
  times > "$work/$id.times"
  cpu=$(awk 'NR == 2 {total = 0; for (field = 1; field <= 2; field++) {split($field, part, /[ms]/);
    total += part[1] * 60 + part[2]} printf "%d\n", total + 0.5}' "$work/$id.times")
  if [[ "$target" == formal-* ]]; then
    # A proof row passes only on a finished proof; a failure, an error or a time-out fails it
    if [ "$status" -eq 0 ]; then
      result=proved
    else
      result=not-proved
      tail -n 5 "$log"
    fi
  elif [ "$status" -eq 0 ]; then
    result=survived
    if awk -F'\t' -v id="$id" '$1 == id {found = 1} END {exit !found}' mutants/waived.tsv 2>/dev/null; then
      result=survived-waived
    fi
  elif [ "$status" -eq 124 ]; then
    # A wall-clock time-out is no kill; only the testbench's own cycle watchdog counts
    result=timed-out
  elif grep -q "running seed" "$log"; then
    result=killed
  else
    result=no-build
  fi
  echo "mutants: row $id: $result, $cpu s CPU"
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$result" "$target" "$cpu" > "$work/$id.result"
  rm -rf "$copy"
}

# Start every selected row, at most MUTANT_JOBS at once
selected=0
while IFS=$'\t' read -r id unit file line old new target; do
  [ "$id" = "id" ] && continue
  if [ ${#ids[@]} -gt 0 ] && [[ ! " ${ids[*]} " == *" $id "* ]]; then continue; fi
  if [ "$ci" -eq 1 ] && ! grep -qx "$unit" mutants/ci_units.txt 2>/dev/null; then continue; fi
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
  run_row "$id" "$unit" "$file" "$line" "$old" "$new" "$target" &
  selected=$((selected + 1))
done < "$table"
wait

# Collect the results
results="$work/results.tsv"
printf 'id\tunit\tresult\ttarget\tcpu_s\n' > "$results"
killed=0
survived=0
unbuilt=0
gone=0
waived=0
missing=0
timedout=0
proved=0
unproved=0
while IFS=$'\t' read -r id unit file line old new target; do
  [ "$id" = "id" ] && continue
  if [ ${#ids[@]} -gt 0 ] && [[ ! " ${ids[*]} " == *" $id "* ]]; then continue; fi
  if [ "$ci" -eq 1 ] && ! grep -qx "$unit" mutants/ci_units.txt 2>/dev/null; then continue; fi
  if [ ! -f "$work/$id.result" ]; then
    echo "mutants: row $id left no result"
    missing=$((missing + 1))
    continue
  fi
  cat "$work/$id.result" >> "$results"
  case "$(cut -f3 "$work/$id.result")" in
    killed) killed=$((killed + 1)) ;;
    proved) proved=$((proved + 1)) ;;
    not-proved) unproved=$((unproved + 1)) ;;
    timed-out) timedout=$((timedout + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    survived-waived) waived=$((waived + 1)) ;;
    no-build) unbuilt=$((unbuilt + 1)) ;;
    line-gone) gone=$((gone + 1)) ;;
  esac
done < "$table"

test "$selected" -gt 0 || { echo "mutants: no row selected"; exit 1; }
echo "mutants: $(awk -F'\t' 'NR > 1 {total += $5} END {print total + 0}' "$results") s CPU in all rows"
echo "mutants: $killed killed, $proved proved equivalent, $unproved not proved, $survived survived, $waived survived and waived, $timedout timed out, $unbuilt did not build, $gone lines gone, $missing without result"
echo "mutants: $((killed + proved + waived)) passed, $((unproved + survived + timedout + unbuilt + gone + missing)) failed"
test $((unproved + survived + timedout + unbuilt + gone + missing)) -eq 0
