#!/usr/bin/env bash
# Synthesis with gatesyn at the ASAP7 slow corner.
#   synth.sh ROOT OUT TOP FILELIST [-G NAME=VALUE ..]
set -euo pipefail

root=$1
out=$2
top=$3
filelist=$4
shift 4

threads=${SYNTH_THREADS:-4}
path_count=${SYNTH_PATHS:-10}
memory_max_bits=${SYNTH_MEMORY_MAX_BITS:-4096}
keep_modules=${SYNTH_KEEP:-}
platform=${FLOW_HOME:?FLOW_HOME must name the layout flow}/platforms/asap7
libs=$platform/lib/NLDM
command -v gatesyn > /dev/null || { echo "synth: gatesyn is not on PATH" >&2; exit 1; }
[ -f "$filelist" ] || { echo "synth: $filelist does not exist" >&2; exit 1; }

# Top parameters
parameters=()
while [ $# -gt 0 ]; do
  case $1 in
    -G) parameters+=("$2"); shift 2 ;;
    -G*) parameters+=("${1#-G}"); shift ;;
    *) echo "synth: unknown option $1" >&2; exit 1 ;;
  esac
done

# Sources of a file list, with nested lists counted from their own folder
sources_of() {
  local list=$1 dir word path
  dir=$(cd "$(dirname "$list")" && pwd)
  while read -r word path _; do
    case $word in
      '' | //* | \#*) ;;
      -F) sources_of "$dir/$path" ;;
      -f) sources_of "$path" ;;
      -* | +*) echo "synth: $list: option $word is not handled" >&2; return 1 ;;
      *) echo "$dir/$word" ;;
    esac
  done < "$list"
}
mapfile -t sources < <(sources_of "$filelist")
[ ${#sources[@]} -gt 0 ] || { echo "synth: $filelist names no source" >&2; exit 1; }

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
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  [ -f "$lib" ] || { echo "synth: $lib does not exist" >&2; exit 1; }
done

mkdir -p "$out"
rm -f "$out/$top.v" "$out/$top.stat" "$out/$top.paths" "$out/$top.ends" "$out/$top.estimate"

# The run, as a gatesyn script
script=$out/synth.tcl
{
  echo "set_thread_count $threads"
  for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
    echo "read_liberty {$lib}"
  done
  echo "set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}"
  echo "set_design_rules -same_polarity"
  echo "set_memory_limit $memory_max_bits"
  if [ -n "$keep_modules" ]; then
    echo "set_keep_hierarchy {$keep_modules}"
  fi
  printf 'read_rtl -top %s' "$top"
  for parameter in "${parameters[@]}"; do
    printf ' -parameter %s' "$parameter"
  done
  printf ' {%s}' "${sources[@]}"
  echo
  echo "read_sdc {$root/syn/fnp_top.sdc}"
  echo "synthesize -stages {$out/stages}"
  echo "report_results"
  echo "report_cell_usage > {$out/$top.stat}"
  echo "report_estimate -path_count 4 > {$out/$top.estimate}"
  echo "report_checks -path_count $path_count > {$out/$top.paths}"
  echo "report_checks -path_count 1000 -format end > {$out/$top.ends}"
  echo "report_worst_slack -max"
  echo "write_netlist -flat {$out/$top.v}"
} > "$script"

status=0
FNP_UNPLACED=1 gatesyn "$script" > "$out/synth.log" 2>&1 || status=$?
grep -E '^(ERROR|Warning)|FLOW-04[0-2]|PROOF-001|worst slack' "$out/synth.log" || true
if [ "$status" -ne 0 ] || [ ! -s "$out/$top.v" ]; then
  echo "synth: $top FAILED (log $out/synth.log)" >&2
  exit 1
fi
cp "$root/syn/fnp_top.sdc" "$out/$top.sdc"
echo "synth: netlist $out/$top.v"
