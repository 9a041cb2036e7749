#!/bin/bash
set -euo pipefail

top=$1
synth_dir=$2
netlist=$3
work=$4
wall=$5
shift 5

# eqcheck refuses links and inputs in its own folder, so the inputs go one folder below a real one.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$synth_dir/reference.v" "$synth_dir/reference.v.boxes" "$work/in/"
cp "$netlist" "$work/in/netlist.v"
cp -r "$synth_dir/stages" "$work/in/stages"

libs=$(printf "'%s', " "$@")
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $wall
EOF

cd "$work"
timeout $((wall + 60)) "${EQCHECK:-eqcheck}" --config job.yaml > eqcheck.log 2>&1
