#!/bin/sh
# synth.sh TOP FILELIST SDC OUTDIR [extra synthesis flags...]
set -eu
top=$1
filelist=$2
sdc=$3
outdir=$4
shift 4

: "${FLOW_HOME:?FLOW_HOME must point to OpenROAD-flow-scripts}"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$outdir"

libs=""
for cell_set in SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs="$libs --lib $lib_dir/asap7sc7p5t_$cell_set"
done
for macro in fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64; do
  libs="$libs --lib $lib_dir/$macro.lib"
done

# shellcheck disable=SC2086
gatesyn --top "$top" $libs --sdc "$sdc" --same-polarity \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  -D EGB_RAM_MACROS -o "$outdir/$top.v" -f "$filelist" "$@" >"$outdir/$top.log" 2>&1 || {
  tail -20 "$outdir/$top.log"
  exit 1
}

grep -E 'FLOW-040|FLOW-042|ERROR' "$outdir/$top.log" || {
  echo "synthesis log holds no timing summary" >&2
  exit 1
}
if grep -q 'FLOW-042\|is missed' "$outdir/$top.log"; then
  echo "$top: clock missed" >&2
  exit 1
fi
