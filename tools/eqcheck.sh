#!/bin/bash
# make equiv: one routed netlist against its RTL
# eqcheck.sh TOP FILE_LIST NETLIST STAGES WORK BUDGET_S LIB..
set -euo pipefail
if [ $# -lt 7 ]; then
  echo "eqcheck.sh: expected TOP FILE_LIST NETLIST STAGES WORK BUDGET_S LIB.." >&2
  exit 2
fi
top=$1
file_list=$2
netlist=$3
stages=$4
work=$5
budget=$6
shift 6

# eqcheck refuses symbolic links in a path and inputs in its own folder, so
# it runs in the real work folder with every input one folder below.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

lib_options=()
lib_list=""
for lib in "$@"; do
  lib_options+=(--lib "$lib")
  lib_list+="${lib_list:+, }'$lib'"
done
gatesyn ref --top "$top" "${lib_options[@]}" -f "$file_list" \
  -o "$work/in/ref.v" --findings "$work/in/ref.findings"

# Values the RTL leaves open (x, undriven nets, full_case, parallel_case) may
# take any value in the netlist, but only where each is listed with its
# reason in equiv_open_values.txt. Anything else is held to the RTL.
open_list="$(dirname "$0")/equiv_open_values.txt"
grep -E '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.findings" > "$work/open_values.txt" || true
golden_x=free
if [ -s "$work/open_values.txt" ]; then
  unlisted=0
  while IFS= read -r finding; do
    if ! awk -F' [|] ' -v unit="$top" -v finding="$finding" \
        '$1 == unit && $2 == finding && $3 != "" { found = 1 } END { exit !found }' "$open_list"; then
      echo "eqcheck.sh: $top leaves '$finding' open, and equiv_open_values.txt gives no reason" >&2
      unlisted=1
    fi
  done < "$work/open_values.txt"
  if [ "$unlisted" -ne 0 ]; then
    exit 1
  fi
  golden_x=dont_care
  echo "eqcheck.sh: $top leaves $(wc -l < "$work/open_values.txt") listed values open, golden_x: dont_care" >&2
fi

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$work"
eqcheck --config job.yaml
