#!/usr/bin/env bash
# usage: tools/eqcheck_job.sh rtl|netlist TOP GOLDEN CANDIDATE STAGES LIBERTY.. > job.yaml
# Paths are relative to the folder that eqcheck runs in. Against the RTL reference the registers
# are free and the stages of synthesis guide the search; against a netlist they pair one to one.
set -euo pipefail

kind=$1
top=$2
golden=$3
candidate=$4
stages=$5
shift 5

libraries=$(printf "'%s', " "$@")

if [ "$kind" = rtl ]; then
  cat <<JOB
input_paths:
  - ['$golden', '$golden.boxes']
  - ['$candidate', '$golden.boxes']
mode: replace
golden_x: dont_care
coarse_cells: true
hints: ['$stages']
JOB
else
  cat <<JOB
input_paths:
  - ['$golden']
  - ['$candidate']
registers: paired
JOB
fi

cat <<JOB
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libraries%, }]
clock: ['clk_core', 'clk_host']
control_rule: off
budget_wall_s: ${EQCHECK_BUDGET_S:-3600}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB
