#!/usr/bin/env bash
# Equivalence of a netlist to its RTL
#
# Usage: tools/eqcheck.sh WORK_DIR TOP NETLIST STAGES_DIR -- REFERENCE_OPTIONS..
# The reference options name the libraries, parameters, defines and file lists.

set -euo pipefail

if [[ $# -lt 5 || $5 != "--" ]]; then
  echo "eqcheck: usage: $0 WORK_DIR TOP NETLIST STAGES_DIR -- REFERENCE_OPTIONS.."
  exit 1
fi
work_dir=$1
top=$2
netlist=$3
stages=$4
shift 5
reference_options=("$@")

gatesyn=${GATESYN:-gatesyn}
eqcheck=${EQCHECK:-eqcheck}
budget_s=${EQCHECK_BUDGET_S:-3600}

for tool in "$gatesyn" "$eqcheck"; do
  command -v "$tool" >/dev/null 2>&1 || { echo "eqcheck: $tool not found on PATH"; exit 1; }
done
test -f "$netlist" || { echo "eqcheck: missing netlist $netlist"; exit 1; }
test -d "$stages" || { echo "eqcheck: missing synthesis stages $stages"; exit 1; }

# Collect the libraries for the job from the reference options
libraries=()
for ((index = 0; index < ${#reference_options[@]}; index++)); do
  if [[ ${reference_options[index]} == "--lib" ]]; then
    libraries+=("${reference_options[index + 1]}")
  fi
done
test ${#libraries[@]} -gt 0 || { echo "eqcheck: no --lib among the reference options"; exit 1; }

# Lay out the inputs one folder below the real work folder
repo_dir=$(pwd -P)
mkdir -p "$work_dir"
work_dir=$(cd "$work_dir" && pwd -P)
rm -rf "$work_dir/in"
mkdir -p "$work_dir/in"
cp "$netlist" "$work_dir/in/net.v"
cp -r "$stages" "$work_dir/in/stages"

# Write the reference from the RTL
echo "eqcheck: reference of $top"
"$gatesyn" ref --top "$top" -o "$work_dir/in/ref.v" --findings "$work_dir/in/ref.findings" \
  "${reference_options[@]}" > "$work_dir/ref.log" 2>&1 \
  || { tail -n 40 "$work_dir/ref.log"; echo "eqcheck: the reference could not be written"; exit 1; }

# Hold every x of the reference to the RTL's meaning: the netlist must agree whatever value the x
# takes. A caller that needs x as a don't-care sets EQCHECK_GOLDEN_X=dont_care and gives its reason.
golden_x=${EQCHECK_GOLDEN_X:-free}
case $golden_x in
  free | dont_care) ;;
  *) echo "eqcheck: EQCHECK_GOLDEN_X must be free or dont_care, not $golden_x"; exit 1 ;;
esac
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$work_dir/in/ref.findings"; then
  echo "eqcheck: the reference holds x, undriven or case findings, checked with golden_x $golden_x"
  grep -E '^(x|undriven|full_case|parallel_case)\b' "$work_dir/in/ref.findings" | head -n 20
fi

# Write the job
library_list=""
for library in "${libraries[@]}"; do
  case $library in
    /*) path=$library ;;
    *) path=$repo_dir/$library ;;
  esac
  library_list+="${library_list:+, }'$path'"
done
cat > "$work_dir/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$library_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: $budget_s
EOF

# Prove; only exit 0 is a pass
echo "eqcheck: $top netlist $netlist"
status=0
(cd "$work_dir" && "$eqcheck" --config job.yaml) > "$work_dir/run.log" 2>&1 || status=$?
tail -n 20 "$work_dir/run.log"
case $status in
  0) echo "eqcheck: $top equivalent" ;;
  1) echo "eqcheck: $top NOT equivalent, see $work_dir/run.log" ;;
  2) echo "eqcheck: $top gave no answer within the budget" ;;
  *) echo "eqcheck: $top could not be checked (exit $status)" ;;
esac
exit $((status == 0 ? 0 : 1))
