#!/usr/bin/env bash
# Usage: eqcheck_unit.sh ROOT UNIT WORK_DIR WALL_SECONDS [ROUTED_NETLIST]
set -euo pipefail

root=$1
unit=$2
work=$3
wall=$4
routed=${5:-}
file_list=$root/rtl/${unit#cm_}.f
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs="$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
$lib_dir/fakeram7_2048x39.lib"

# eqcheck refuses inputs in its working folder, so they go one level below
rm -rf "$work"
mkdir -p "$work/in"
cd "$work"

# NETLIST WITH STAGES
start=$(date +%s)
gatesyn "$root/tools/synth_unit.tcl" "$unit" "$file_list" "$root/syn/unit.sdc" \
  "$work/in" "$work/in/stages" > synth.log 2>&1
cells=$(grep -o '\[FLOW-040\] [0-9]* cells' synth.log | grep -o '[0-9]* cells' || echo "? cells")

# A routed netlist is proved against the same reference, with the stages of
# synthesis as hints
candidate=in/$unit.v
if [ -n "$routed" ]; then
  cp "$routed" in/routed.v
  candidate=in/routed.v
  cells="$(grep -c '_ASAP7_75t_R ' in/routed.v) cells"
fi

# REFERENCE
gatesyn ref --top "$unit" --lib "$lib_dir/fakeram7_2048x39.lib" \
  --blackbox fakeram7_2048x39 -o in/ref.v --findings in/findings.txt \
  -F "$file_list" > ref.log 2>&1

# The reference holds x where a read can pass the end of an array and where a
# case has no default. The reads are behind range checks, so such an x may
# take any value.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' in/findings.txt; then
  golden_x=dont_care
fi

# JOB
lib_list=$(for lib in $libs; do printf "'%s', " "$lib"; done)
cat > job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['$candidate', 'in/ref.v.boxes']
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

# PROOF
# Only exit 0 is a pass. An open proof (2) counts as a failure.
proof_start=$(date +%s)
set +e
timeout $((wall + 120)) eqcheck --config job.yaml > eqcheck.out 2>&1
status=$?
set -e
end=$(date +%s)

case $status in
  0) verdict=equivalent ;;
  1) verdict=different ;;
  2) verdict=open ;;
  124) verdict=timeout ;;
  *) verdict="refused($status)" ;;
esac
printf '%-8s %-12s %6s cells  proof %5d s  total %5d s  golden_x %s\n' \
  "$unit" "$verdict" "${cells% cells}" $((end - proof_start)) $((end - start)) "$golden_x" | tee verdict.txt
[ "$status" -eq 0 ]
