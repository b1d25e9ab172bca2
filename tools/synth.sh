#!/usr/bin/env bash
# Synthesis with gatesyn at the ASAP7 slow corner.
#   synth.sh ROOT OUT TOP FILELIST [-G NAME=VALUE ..]
set -euo pipefail

root=$1
out=$2
top=$3
filelist=$4
shift 4

platform=${FLOW_HOME:?FLOW_HOME must name the layout flow}/platforms/asap7
libs=$platform/lib/NLDM
for tool in gatesyn; do
  command -v "$tool" > /dev/null || { echo "synth: $tool is not on PATH" >&2; exit 1; }
done
[ -f "$filelist" ] || { echo "synth: $filelist does not exist" >&2; exit 1; }

# Standard cells (RVT, slow corner) first, since the first library sets the
# time unit, then the macros behind the RAM wrappers.
cell_libs=(
  "$libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macro_libs=()
for macro in $(sed -e 's/\.sv$//' "$root/rtl/common/models/models.f"); do
  macro_libs+=("$libs/$macro.lib")
done

lib_args=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  [ -f "$lib" ] || { echo "synth: $lib does not exist" >&2; exit 1; }
  lib_args+=(--lib "$lib")
done

mkdir -p "$out"
gatesyn --top "$top" "$@" "${lib_args[@]}" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$root/syn/fnp_top.sdc" --same-polarity --threads "$(nproc)" \
  --stat "$out/$top.stat" --stages "$out/stages" -o "$out/$top.v" \
  -F "$filelist" 2>&1 | tee "$out/synth.log"
status=${PIPESTATUS[0]}
if [ "$status" -ne 0 ] || [ ! -s "$out/$top.v" ]; then
  echo "synth: FAILED (log $out/synth.log)" >&2
  exit 1
fi
cp "$root/syn/fnp_top.sdc" "$out/$top.sdc"
echo "synth: netlist $out/$top.v"
