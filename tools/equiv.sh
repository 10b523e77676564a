#!/bin/bash
# eqcheck refuses a symbolic link on a path and inputs in its working folder,
# so the netlist, reference and stages are copied one folder below DIR.
set -euo pipefail
unit=$1 netlist=$2 stages=$3 dir=$4 file_list=$5 wall=$6
libs=($7)
parameters=($8)
blackboxes=(${9:-})

rm -rf "$dir"
mkdir -p "$dir/in"
cp "$netlist" "$dir/in/net.v"
cp -r "$stages" "$dir/in/stages"

ref_options=()
for lib in "${libs[@]}"; do ref_options+=(--lib "$lib"); done
for parameter in "${parameters[@]}"; do ref_options+=(-G "$parameter"); done
# The same names as synth.tcl gives a black box, one for each set of parameters.
for blackbox in "${blackboxes[@]}"; do ref_options+=(--blackbox "$blackbox"); done
if [ ${#blackboxes[@]} -gt 0 ]; then ref_options+=(--boxes-by-parameters); fi
gatesyn ref --top "$unit" "${ref_options[@]}" --findings "$dir/in/findings.txt" \
  -o "$dir/in/ref.v" -f "$file_list"

# Where the reference holds an x (a read past the end of an array, say), an x
# must be free to take the value the netlist chose, or no proof can pass.
# golden_x: dont_care allows that, and eqcheck names it in the verdict.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$dir/in/findings.txt"; then
  golden_x=dont_care
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $wall
report_json: report.json
log_file: eqcheck.log
JOB

cd "$dir"
eqcheck --config job.yaml
