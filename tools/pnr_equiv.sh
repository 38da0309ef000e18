#!/bin/bash
# Equivalence of a routed netlist and its RTL
# Words: checker command, work folder, top, synthesis folder, routed netlist, threads, wall budget in s, Liberty files

set -u
checker=$1
work=$2
top=$3
synth=$4
netlist=$5
threads=$6
wall=$7
shift 7

# Lay out the inputs one folder below the real work folder, which eqcheck asks for
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$synth/ref.v" "$synth/ref.v.boxes" "$work/in/" || exit 5
cp "$netlist" "$work/in/net.v" || exit 5
cp -r "$synth/stages" "$work/in/stages" || exit 5

# Let an x of the RTL take any value only where the reference says it holds one
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$synth/ref.found"; then
  golden_x=dont_care
fi

libs=$(printf "'%s', " "$@")
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
threads: $threads
budget_wall_s: $wall
EOF

# Run the check; only exit 0 is a pass
echo "equivalence: $top, golden_x $golden_x"
cd "$work" || exit 5
/usr/bin/time -v $checker --config job.yaml > run.log 2>&1
status=$?
grep -h "Verdict:" run.log | sed 's/^.*Verdict: /verdict: /' | cut -c1-300
grep -h "Maximum resident\|Elapsed (wall" run.log
exit $status
