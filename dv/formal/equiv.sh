#!/usr/bin/env bash
# Prove a mutated unit equal to the original from reset
#
# Usage: dv/formal/equiv.sh NAME REFERENCE
# NAME is router. REFERENCE is the root of the unmutated tree; the mutated
# files are taken from the current tree. Exits 0 only when the proof passes.
set -euo pipefail

name=${1:?usage: equiv.sh NAME REFERENCE}
reference=${2:?usage: equiv.sh NAME REFERENCE}
limit=${EQUIV_TIMEOUT:-600}
root=$(pwd)
work=${EQUIV_WORK:-build/formal/equiv_$name}

case "$name" in
  router)
    shared=(rtl/hn_pkg.sv rtl/noc/hn_noc_fifo.sv)
    renamed=(rtl/noc/hn_router.sv)
    modules=(hn_router)
    ;;
  *)
    echo "equiv: unknown unit $name"
    exit 1
    ;;
esac

for file in "${shared[@]}" "${renamed[@]}"; do
  test -f "$reference/$file" || { echo "equiv: missing $reference/$file"; exit 1; }
  test -f "$root/$file" || { echo "equiv: missing $root/$file"; exit 1; }
done

rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"

# Take the original files from the reference tree and the mutated ones, renamed, from here
for file in "${shared[@]}" "${renamed[@]}"; do
  cp "$reference/$file" "$work/gold/"
done
rename_script=""
for module in "${modules[@]}"; do
  rename_script+="s/\\b${module}\\b/${module}_mutant/g;"
done
for file in "${renamed[@]}"; do
  sed -e "$rename_script" "$root/$file" > "$work/gate/$(basename "$file" .sv)_mutant.sv"
done

# Write the proof job
{
  echo "[options]"
  echo "mode prove"
  echo ""
  echo "[engines]"
  echo "abc pdr"
  echo ""
  echo "[script]"
  printf 'read_slang --top hn_formal_miter_%s' "$name"
  for file in "${shared[@]}" "${renamed[@]}"; do printf ' %s' "$(basename "$file")"; done
  for file in "${renamed[@]}"; do printf ' %s' "$(basename "$file" .sv)_mutant.sv"; done
  echo " hn_formal_miter_$name.sv"
  echo "prep -top hn_formal_miter_$name"
  echo "memory_map"
  echo "opt_clean"
  echo "setundef -zero -init"
  echo ""
  echo "[files]"
  for file in "${shared[@]}" "${renamed[@]}"; do echo "gold/$(basename "$file")"; done
  for file in "${renamed[@]}"; do echo "gate/$(basename "$file" .sv)_mutant.sv"; done
  echo "$root/dv/formal/hn_formal_miter_$name.sv"
} > "$work/equiv.sby"

echo "equiv: $name, mutated ${renamed[*]} against $reference"
status=0
(cd "$work" && timeout "$limit" sby -f equiv.sby > sby.log 2>&1) || status=$?
grep -E "summary|DONE" "$work/sby.log" | tail -n 6 || true
if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$work/sby.log"; then
  echo "equiv: $name proved equal from reset"
  exit 0
fi
test "$status" -ne 124 || echo "equiv: $name stopped after $limit s"
echo "equiv: $name not proved (status $status), log in $work/sby.log"
exit 1
