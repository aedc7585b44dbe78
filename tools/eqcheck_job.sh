#!/bin/bash
# Job file for eqcheck: the routed netlist of one unit against its RTL
# Usage: tools/eqcheck_job.sh TOP LIB...
set -euo pipefail
top=$1
shift
libs=$(printf "'%s', " "$@")
cat <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: 1800
report_json: 'eqcheck.json'
JOB
