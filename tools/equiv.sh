#!/bin/bash
# tools/equiv.sh FOLDER TOP GOLD_FILES GATE_FILES
# synthesizes the gate sources, writes the gold sources as the reference, and proves the two equal;
# SYNTH_LIBS, SYNTH_LEFS, SYNTH_MEMORY_MAX_BITS, EQUIV_THREADS and EQUIV_WALL come from tools/equiv.mk
set -u

folder=$(realpath "$1")
top=$2
gold_files=$(realpath "$3")
gate_files=$(realpath "$4")
mkdir -p "$folder/out"
cd "$folder" || exit 5

lib_args=()
for lib in $SYNTH_LIBS; do
  lib_args+=(--lib "$lib")
done
lef_args=()
for lef in $SYNTH_LEFS; do
  lef_args+=(--lef "$lef")
done

# the checker refuses inputs in its own folder, so they go one folder below
gatesyn --top "$top" "${lib_args[@]}" "${lef_args[@]}" --threads "$EQUIV_THREADS" --mem-max-bits "$SYNTH_MEMORY_MAX_BITS" --same-polarity \
  --stages out/st -o out/net.v -f "$gate_files" > synth.log 2>&1 || { tail -n 30 synth.log; exit 5; }
gatesyn ref --top "$top" "${lib_args[@]}" --threads "$EQUIV_THREADS" --findings out/ref.findings \
  -o out/ref.v -f "$gold_files" > ref.log 2>&1 || { tail -n 30 ref.log; exit 5; }

libraries=$(printf "'%s', " $SYNTH_LIBS)
cat > job.yaml <<JOB
input_paths:
  - ['out/ref.v', 'out/ref.v.boxes']
  - ['out/net.v', 'out/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libraries%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['out/st']
threads: $EQUIV_THREADS
budget_wall_s: $EQUIV_WALL
report_json: 'report.json'
JOB

eqcheck --config job.yaml > eqcheck.log 2>&1
status=$?
tail -n 20 eqcheck.log
exit $status
