#!/bin/bash
# tools/eqcheck_job.sh TOP SYNTH_DIR NETLIST WORK_DIR LIBERTY..
# eqcheck refuses inputs in its working folder and paths through links, so the inputs are copied one
# folder below a real working folder
set -euo pipefail
top=$1 synth=$2 netlist=$3 work=$4
shift 4

rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$synth/ref.v" "$synth/ref.v.boxes" "$work/in/"
cp "$netlist" "$work/in/netlist.v"
cp -r "$synth/stages" "$work/in/stages"

# x in the reference may take any value, as synthesis chose one
golden_x=free
grep -qE '^(x|undriven|full_case|parallel_case) ' "$synth/ref.findings" && golden_x=dont_care

libraries=$(printf "'%s', " "$@")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libraries%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: ${EQCHECK_WALL:-3600}
${EQCHECK_RSS_GB:+budget_rss_gb: $EQCHECK_RSS_GB}
threads: ${EQCHECK_THREADS:-4}
report_json: 'report.json'
log_file: 'eqcheck.log'
${EQCHECK_KEYS:-}
JOB

cd "$work"
status=0
"${EQCHECK:-eqcheck}" --config job.yaml > run.log 2>&1 || status=$?
tail -3 run.log
exit $status
