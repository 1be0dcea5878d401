#!/usr/bin/env bash
# Job file of the equivalence checker, printed on stdout. Arguments: input
# folder (one below the checker's working folder, holding ref.v, the netlist
# TOP.v and the stages), top, clock, wall budget in seconds, threads, Liberty
# files.
set -euo pipefail
findings=$1/findings.txt
inputs=$(basename "$1")
top=$2
clock=$3
budget=$4
threads=$5
shift 5

# An x of the reference (findings x, undriven, full_case, parallel_case) lets
# any value of the netlist pass there, as the reference writer advises
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$findings"; then
  golden_x=dont_care
fi

libraries=""
for library in "$@"; do
  libraries+="${libraries:+, }'$(realpath "$library")'"
done

cat <<JOB
input_paths:
  - ['$inputs/ref.v', '$inputs/ref.v.boxes']
  - ['$inputs/$top.v', '$inputs/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['$clock']
hints: ['$inputs/stages']
report_json: 'report.json'
budget_wall_s: $budget
threads: $threads
JOB
