#!/usr/bin/env bash
# eqcheck_unit.sh UNIT_DIR TOP BUDGET_S synth|routed
# proves the synthesized or the routed netlist of one unit against the
# reference of tools/layout_synth.tcl; the checker refuses inputs in its
# working folder, so it runs in UNIT_DIR with every input one folder below
set -u
unit_dir=$1
top=$2
budget=$3
kind=$4
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

cd "$(realpath "$unit_dir")" || exit 5
test -f synth/ref/$top.v -a -d synth/stages || { echo "$top: no reference"; exit 5; }

case $kind in
  synth)
    netlist=synth/net/$top.v
    hints="'synth/stages'"
    ;;
  routed)
    final=flow/results/asap7/$top/base/6_final.v
    test -f $final || { echo "$top: no routed netlist"; exit 5; }
    # The router's netlist holds tap, fill and decap cells, which have no
    # logic and no Liberty function, so a copy without them is proven.
    mkdir -p routed
    netlist=routed/$top.v
    awk '
      /^ *(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]* / { skip = 1 }
      !skip { print }
      skip && /;[ \t]*$/ { skip = 0 }
    ' $final > $netlist
    hints="'synth/stages', 'synth/net/$top.v'"
    ;;
  *)
    echo "$top: unknown netlist kind $kind"
    exit 5
    ;;
esac
test -f $netlist || { echo "$top: no $kind netlist"; exit 5; }

# an x in the reference is a don't-care only where the reference writes one
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' synth/ref/findings.txt; then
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

cat > eqcheck_$kind.yaml <<JOB
input_paths:
  - ['synth/ref/$top.v', 'synth/ref/$top.v.boxes']
  - ['$netlist', 'synth/ref/$top.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: [$hints]
budget_wall_s: $budget
threads: ${EQCHECK_THREADS:-4}
report_json: 'eqcheck_$kind.json'
JOB

start=$(date +%s)
eqcheck --config eqcheck_$kind.yaml > eqcheck_$kind.log 2>&1
status=$?
tail -n 5 eqcheck_$kind.log
echo "$top: $kind netlist, eqcheck exit $status after $(( $(date +%s) - start )) s"
exit $status
