#!/usr/bin/env bash
# Draw one-line RTL faults into the mutant table
#
# Usage: mutants/draw.sh COUNT [TABLE] [SEED] [SINCE]
# Without SEED the draw uses shuf's own randomness; the committed table is the record of it.
# With SINCE, a git revision, only lines added or changed since that revision are drawn.
# Half of the rows come from control lines (if, case, state, valid, ready, enable).
# Rows are only ever appended; ids continue after the last row of the table.
set -euo pipefail

count=${1:?usage: draw.sh COUNT [TABLE] [SEED]}
table=${2:-mutants/table.tsv}
seed=${3:-}
since=${4:-}
root=$(git rev-parse --show-toplevel 2>/dev/null || pwd)
cd "$root"

units="common mem regs cmd dma gbuf wpath noc cluster psum post power"

# Test target of each unit: its own unit test where one exists, else the top-level 1x1 test
target_of() {
  case "$1" in
    common | mem) echo test-common ;;
    regs) echo test-regs ;;
    cmd) echo test-cmd ;;
    dma) echo test-dma ;;
    gbuf) echo test-gbuf ;;
    wpath | noc) echo test-noc ;;
    cluster) echo test-cluster-all ;;
    psum) echo test-psum ;;
    post) echo test-post ;;
    power) echo test-power ;;
    *) echo test-top-1x1 ;;
  esac
}

# Fixed operator list, tried in this order from a drawn starting point
operators=(
  '==#!='
  '!=#=='
  '&&#||'
  '||#&&'
  ' & # | '
  ' | # & '
  "1'b0#1'b1"
  "1'b1#1'b0"
  '+ 1#+ 0'
  '- 1#- 0'
  ' < # <= '
  ' > # >= '
  'if (#if (!'
)

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
shuffle=(shuf)
if [ -n "$seed" ]; then
  yes "$seed" | head -c 1048576 > "$work/random" || true
  shuffle=(shuf --random-source="$work/random")
fi

# Collect candidate lines: code, not comments, declarations or assertions
for unit in $units; do
  for file in rtl/"$unit"/*.sv; do
    [ -f "$file" ] || continue
    awk -v unit="$unit" -v file="$file" '
      {
        text = $0
        sub(/\/\/.*/, "", text)
        if (text ~ /^[ \t]*$/) next
        if (text ~ /^[ \t]*(module|endmodule|import|parameter|localparam|input|output|typedef|logic|assert|assume|cover|property|`)/) next
        if (text !~ /(==|!=|&&|\|\||[^&]&[^&]|[^|]\|[^|]|1.b[01]|\+ 1|- 1| < | > |if \()/) next
        control = (text ~ /(if|case|state|valid|ready|enable)/) ? "control" : "data"
        printf "%s\t%s\t%d\t%s\n", control, unit, NR, file
      }' "$file"
  done
done > "$work/candidates"

# Keep only the lines added or changed since the given revision
if [ -n "$since" ]; then
  git rev-parse --verify --quiet "$since^{commit}" > /dev/null || { echo "draw: unknown revision $since"; exit 1; }
  for unit in $units; do
    git diff -U0 "$since" -- "rtl/$unit" | awk '
      /^\+\+\+ / {file = substr($2, 3); next}
      /^@@ / {
        split($3, range, ",")
        start = substr(range[1], 2) + 0
        size = (range[2] == "") ? 1 : range[2] + 0
        for (offset = 0; offset < size; offset++) print file ":" start + offset
      }'
  done > "$work/changed"
  awk -F'\t' 'FILENAME == ARGV[1] {changed[$1] = 1; next} (($4 ":" $3) in changed)' "$work/changed" "$work/candidates" \
    > "$work/recent"
  mv "$work/recent" "$work/candidates"
fi

test -s "$work/candidates" || { echo "draw: no candidate lines under rtl/"; exit 1; }

# Skip lines already in the table
if [ -f "$table" ]; then
  tail -n +2 "$table" | awk -F'\t' '{print $3 ":" $4}' > "$work/taken"
else
  printf 'id\tunit\tfile\tline\told\tnew\ttarget\n' > "$table"
  : > "$work/taken"
fi
awk -F'\t' 'FILENAME == ARGV[1] {taken[$1] = 1; next} !(($4 ":" $3) in taken)' "$work/taken" "$work/candidates" \
  > "$work/fresh"

control_count=$(( (count + 1) / 2 ))
data_count=$(( count - control_count ))
{
  grep -P '^control\t' "$work/fresh" | "${shuffle[@]}" -n "$control_count" || true
  grep -P '^data\t' "$work/fresh" | "${shuffle[@]}" -n "$data_count" || true
} > "$work/drawn"

next_id=$(tail -n +2 "$table" | awk -F'\t' 'BEGIN {max = 0} {if ($1 + 0 > max) max = $1 + 0} END {print max + 1}')
drawn=0
while IFS=$'\t' read -r kind unit line file; do
  old=$(sed -n "${line}p" "$file")
  start=$("${shuffle[@]}" -i 0-$(( ${#operators[@]} - 1 )) -n 1)
  new=""
  for step in $(seq 0 $(( ${#operators[@]} - 1 ))); do
    pair=${operators[$(( (start + step) % ${#operators[@]} ))]}
    from=${pair%%#*}
    to=${pair#*#}
    if [[ "$old" == *"$from"* ]]; then
      new=${old/"$from"/"$to"}
      break
    fi
  done
  if [ -z "$new" ] || [ "$new" = "$old" ]; then
    echo "draw: no operator applies to $file:$line, skipped"
    continue
  fi
  printf '%d\t%s\t%s\t%d\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$old" "$new" "$(target_of "$unit")" >> "$table"
  echo "draw: row $next_id $kind $file:$line"
  next_id=$(( next_id + 1 ))
  drawn=$(( drawn + 1 ))
done < "$work/drawn"
echo "draw: $drawn rows added to $table"
