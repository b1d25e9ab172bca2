#!/usr/bin/env bash
# Equivalence of a synthesized or routed netlist with its RTL, by eqcheck.
#   eqcheck.sh ROOT WORK TOP FILELIST NETLIST STAGES [-G NAME=VALUE ..]
set -euo pipefail

root=$1
work=$2
top=$3
filelist=$4
netlist=$5
stages=$6
shift 6

budget_wall_s=${EQCHECK_WALL_S:-3600}
budget_rss_gb=${EQCHECK_RSS_GB:-10}
threads=${EQCHECK_THREADS:-4}
clocks=${EQCHECK_CLOCKS:-i_clk}
platform=${FLOW_HOME:?FLOW_HOME must name the layout flow}/platforms/asap7
libs=$(realpath "$platform/lib/NLDM")
for tool in gatesyn eqcheck; do
  command -v $tool > /dev/null || { echo "eqcheck: $tool is not on PATH" >&2; exit 1; }
done
for input in "$filelist" "$netlist"; do
  [ -f "$input" ] || { echo "eqcheck: $input does not exist" >&2; exit 1; }
done
[ -d "$stages" ] || { echo "eqcheck: $stages does not exist" >&2; exit 1; }

parameters=()
while [ $# -gt 0 ]; do
  case $1 in
    -G) parameters+=("-G" "$2"); shift 2 ;;
    -G*) parameters+=("-G" "${1#-G}"); shift ;;
    *) echo "eqcheck: unknown option $1" >&2; exit 1 ;;
  esac
done

# Libraries as in synthesis, standard cells first
lib_files=(
  "$libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
for macro in $(sed -e 's/\.sv$//' "$root/rtl/common/models/models.f"); do
  lib_files+=("$libs/$macro.lib")
done
lib_options=()
for lib in "${lib_files[@]}"; do
  [ -f "$lib" ] || { echo "eqcheck: $lib does not exist" >&2; exit 1; }
  lib_options+=(--lib "$lib")
done

# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below a real working folder.
mkdir -p "$work"
work=$(realpath "$work")
rm -rf "$work/in" "$work/report.json" "$work/eqcheck.log" "$work/job.yaml"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

start=$(date +%s)
if ! gatesyn ref --top "$top" "${parameters[@]}" "${lib_options[@]}" \
    --findings "$work/in/ref.findings" -o "$work/in/ref.v" -F "$(realpath "$filelist")" \
    > "$work/ref.log" 2>&1; then
  echo "eqcheck: the reference of $top was not written (log $work/ref.log)" >&2
  exit 1
fi

# Under golden_x: free an x of the reference is no licence: the netlist must
# agree whatever value it takes, so such findings are only listed here.
grep -E '^(x|z|undriven|full_case|parallel_case)\b' "$work/in/ref.findings" | sed -e 's/^/eqcheck: reference finding: /' || true

quoted_libs=$(printf "'%s', " "${lib_files[@]}")
quoted_clocks=$(printf "'%s', " $clocks)
cat > "$work/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: [${quoted_clocks%, }]
hints: ['in/stages']
budget_wall_s: $budget_wall_s
budget_rss_gb: $budget_rss_gb
threads: $threads
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

status=0
(cd "$work" && timeout $((budget_wall_s + 300)) eqcheck --config job.yaml) > "$work/eqcheck.out" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
tail -5 "$work/eqcheck.out"
case $status in
  0) echo "eqcheck: $top PASSED, equivalent, in $seconds s" ;;
  1) echo "eqcheck: $top FAILED, not equivalent, in $seconds s (log $work/eqcheck.log)" ;;
  2) echo "eqcheck: $top FAILED, no answer within the budget, in $seconds s (log $work/eqcheck.log)" ;;
  124) echo "eqcheck: $top FAILED, stopped after $seconds s" ;;
  *) echo "eqcheck: $top FAILED, exit code $status after $seconds s (log $work/eqcheck.out)" ;;
esac
exit $status
