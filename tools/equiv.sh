#!/bin/sh
# equiv.sh TOP FILELIST NETLIST STAGES WORKDIR [parameter=value...]
set -eu
top=$1
filelist=$(realpath "$2")
netlist=$(realpath "$3")
stages=$(realpath "$4")
workdir=$5
shift 5

: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
: "${EQUIV_WALL_S:=1800}"
: "${EQUIV_THREADS:=4}"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

rm -rf "$workdir"
mkdir -p "$workdir/in"
workdir=$(cd "$workdir" && pwd -P)

# the netlist was built from the slow-corner cells and the RAM macros
libs=""
lib_list=""
for cell_set in SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs="$libs --lib $lib_dir/asap7sc7p5t_$cell_set"
  lib_list="$lib_list'$lib_dir/asap7sc7p5t_$cell_set', "
done
for macro in fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64; do
  libs="$libs --lib $lib_dir/$macro.lib"
  lib_list="$lib_list'$lib_dir/$macro.lib', "
done
params=""
for param in "$@"; do
  params="$params -G $param"
done

# reference from the RTL, netlist and stages one folder below the working folder
# shellcheck disable=SC2086
gatesyn ref --top "$top" $libs $params -D EGB_RAM_MACROS --findings "$workdir/in/ref.findings" \
  -o "$workdir/in/ref.v" -f "$filelist" >"$workdir/ref.log" 2>&1 || {
  tail -20 "$workdir/ref.log"
  exit 1
}
# An x of the reference would be proved only under golden_x dont_care, which lets any value pass
# there, so such a finding ends the check unproved.
test -f "$workdir/in/ref.findings" || {
  echo "$top: the reference run wrote no findings"
  exit 6
}
x_findings=$(grep -E '^(x|z|undriven|full_case|parallel_case) ' "$workdir/in/ref.findings" || true)
if [ -n "$x_findings" ]; then
  echo "$top: the reference holds x:"
  echo "$x_findings"
  echo "$top: equivalence not checked, the reference holds x"
  exit 6
fi
cp "$netlist" "$workdir/in/net.v"
cp -r "$stages" "$workdir/in/st"

cat >"$workdir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/st']
threads: $EQUIV_THREADS
budget_wall_s: $EQUIV_WALL_S
report_json: 'report.json'
JOB

# only exit 0 is a proof; 1 is a difference, 2 no answer, 3 to 5 a refusal, 6 an x in the reference
status=0
(cd "$workdir" && eqcheck --config job.yaml >eqcheck.log 2>&1) || status=$?
tail -5 "$workdir/eqcheck.log"
echo "$top: equivalence exit $status, golden_x free"
exit $status
