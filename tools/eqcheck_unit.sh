#!/usr/bin/env bash
# eqcheck_unit.sh SYNTH_DIR TOP BUDGET_S
# proves the netlist of tools/layout_synth.tcl against its reference; the
# checker refuses inputs in its working folder, so it runs in SYNTH_DIR with
# ref/, net/ and stages/ one folder below
set -u
synth_dir=$1
top=$2
budget=$3
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

cd "$(realpath "$synth_dir")" || exit 5
test -f ref/$top.v -a -f net/$top.v -a -d stages || { echo "$top: no netlist or reference"; exit 5; }

# an x in the reference is a don't-care only where the reference writes one
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' ref/findings.txt; then
  golden_x=dont_care
fi

libs=""
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs="$libs'$lib_dir/asap7sc7p5t_$group', "
done

# macros are boxes, compared at their pins
for macro in fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46; do
  libs="$libs'$lib_dir/$macro.lib', "
done

cat > eqcheck.yaml <<JOB
input_paths:
  - ['ref/$top.v', 'ref/$top.v.boxes']
  - ['net/$top.v', 'ref/$top.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['stages']
budget_wall_s: $budget
threads: ${EQCHECK_THREADS:-4}
report_json: 'eqcheck.json'
JOB

eqcheck --config eqcheck.yaml > eqcheck.log 2>&1
status=$?
tail -n 5 eqcheck.log
echo "$top: eqcheck exit $status"
exit $status
