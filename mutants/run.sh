#!/usr/bin/env bash
# Apply mutant rows to copies of the repository and run their tests
#
# Usage: mutants/run.sh [--ci] [ID ...]
# --ci keeps only rows whose unit is listed in mutants/ci_units.txt.
# A row is killed when its test target fails after the design built; a build
# failure is reported as no-build, never as a kill.
set -euo pipefail

root=$(git rev-parse --show-toplevel 2>/dev/null || pwd)
cd "$root"
table=mutants/table.tsv
work=${MUTANT_WORK:-build/mutants}
limit=${MUTANT_TIMEOUT:-1800}
ci=0
ids=()
for argument in "$@"; do
  case "$argument" in
    --ci) ci=1 ;;
    *) ids+=("$argument") ;;
  esac
done

test -f "$table" || { echo "mutants: $table not found"; exit 1; }
mkdir -p "$work"
results="$work/results.tsv"
printf 'id\tunit\tresult\ttarget\n' > "$results"
killed=0
survived=0
unbuilt=0
gone=0

while IFS=$'\t' read -r id unit file line old new target; do
  [ "$id" = "id" ] && continue
  if [ ${#ids[@]} -gt 0 ] && [[ ! " ${ids[*]} " == *" $id "* ]]; then continue; fi
  if [ "$ci" -eq 1 ] && ! grep -qx "$unit" mutants/ci_units.txt 2>/dev/null; then continue; fi

  # Copy the tree without build output or git state
  copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  current=$(sed -n "${line}p" "$copy/$file" 2>/dev/null || true)
  if [ "$current" != "$old" ]; then
    echo "mutants: row $id: line $file:$line has changed, not run"
    printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "line-gone" "$target" >> "$results"
    gone=$((gone + 1))
    continue
  fi
  MUTANT_LINE="$line" MUTANT_NEW="$new" awk 'NR == ENVIRON["MUTANT_LINE"] {print ENVIRON["MUTANT_NEW"]; next} {print}' \
    "$copy/$file" > "$copy/$file.mutant"
  mv "$copy/$file.mutant" "$copy/$file"

  echo "mutants: row $id: $file:$line under $target"
  log="$work/$id.log"
  status=0
  # shellcheck disable=SC2086
  timeout "$limit" make -C "$copy" --no-print-directory $target > "$log" 2>&1 || status=$?
  if [ "$status" -eq 0 ]; then
    result=survived
    survived=$((survived + 1))
  elif grep -q "running seed" "$log"; then
    result=killed
    [ "$status" -eq 124 ] && result=killed-timeout
    killed=$((killed + 1))
  else
    result=no-build
    unbuilt=$((unbuilt + 1))
  fi
  echo "mutants: row $id: $result"
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$result" "$target" >> "$results"
  rm -rf "$copy/build"
done < "$table"

echo "mutants: $killed killed, $survived survived, $unbuilt did not build, $gone lines gone"
echo "$killed passed, $((survived + unbuilt)) failed"
test $((survived + unbuilt)) -eq 0
