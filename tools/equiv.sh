#!/usr/bin/env bash
# equivalence of a routed unit netlist to its RTL:
#   tools/equiv.sh UNIT FILE_LIST NETLIST STAGES_DIR WORK_DIR BUDGET_S LIBERTY...
set -euo pipefail
unit=$1 file_list=$2 netlist=$3 stages=$4 work=$5 budget=$6
shift 6
libs=("$@")

# eqcheck refuses paths through links and inputs in its working folder
mkdir -p "$work"
work=$(realpath "$work")
rm -rf "$work/in" && mkdir -p "$work/in"

sources=()
includes=()
while read -r line; do
  case $line in
    ''|'#'*|'//'*) ;;
    +incdir+*) includes+=(-I "${line#+incdir+}") ;;
    *fakeram*|*fakeregfile*) ;;
    *) sources+=("$line") ;;
  esac
done < "$file_list"

lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done

# the reference takes the defines that the unit's synthesis took
define_args=()
for word in ${VERILOG_DEFINES:-}; do
  case $word in
    -D) ;;
    -D*) define_args+=(-D "${word#-D}") ;;
    *) define_args+=(-D "$word") ;;
  esac
done
gatesyn ref --top "$unit" "${lib_args[@]}" "${includes[@]}" "${define_args[@]}" \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" "${sources[@]}"

cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/st"

quoted_libs=$(printf "'%s', " "${libs[@]}")
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/st']
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$work"
status=0
eqcheck --config job.yaml > result.txt 2>&1 || status=$?
tail -5 result.txt
case $status in
  0) echo "$unit equivalence PASS" ;;
  1) echo "$unit equivalence FAIL: not equivalent" ;;
  2) echo "$unit equivalence FAIL: no answer within ${budget} s" ;;
  *) echo "$unit equivalence FAIL: eqcheck exit $status" ;;
esac
exit $status
