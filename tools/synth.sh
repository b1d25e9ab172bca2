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
keep_apart=${SYNTH_KEEP_APART:-0}
units=${SYNTH_UNITS:-}
hier_netlist=${SYNTH_HIER_NETLIST:-0}
memory_cap_gb=${SYNTH_MEMORY_CAP_GB:-14}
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

# Report file of a unit instance pattern
unit_file() {
  printf '%s' "$1" | tr -c 'A-Za-z0-9_' '_'
}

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
rm -f "$out/$top.v" "$out/$top.hier.v" "$out/$top.stat" "$out/$top.paths" "$out/$top.ends" "$out/$top.estimate" \
  "$out/$top.units" "$out/$top.summary" "$out"/unit.*.end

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
  # Apart, each kept module is built once with the ports of the text. Kept
  # in place, repeated modules of a large design are built at every instance.
  if [ -n "$keep_modules" ] && [ "$keep_apart" = 1 ]; then
    echo "set_keep_hierarchy -ports {$keep_modules}"
  elif [ -n "$keep_modules" ]; then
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
  echo "write_netlist -flat {$out/$top.v}"
  if [ "$hier_netlist" = 1 ]; then
    echo "write_netlist {$out/$top.hier.v}"
  fi
  echo "report_cell_usage > {$out/$top.stat}"
  echo "report_estimate -path_count 4 > {$out/$top.estimate}"
  echo "report_checks -path_count $path_count > {$out/$top.paths}"
  echo "report_checks -path_count 1000 -format end > {$out/$top.ends}"
  echo "report_worst_slack -max"
  # Worst endpoint inside each unit instance, flattened (u.x) or kept (u/x).
  # A unit that the design lacks leaves an empty report.
  for unit in $units; do
    echo "catch {report_checks -path_count 1 -format end -to [list {$unit.*} {$unit/*}] > {$out/unit.$(unit_file "$unit").end}}"
  done
} > "$script"

# One large run at a time on a shared machine. The cap on virtual memory
# stops this run, not the neighbours' jobs, if it outgrows its share. Small
# runs of other blocks can follow one another for long, so after
# SYNTH_WAIT_S seconds the run starts anyway where SYNTH_START_GB of memory
# is free.
wait_limit=${SYNTH_WAIT_S:-600}
start_gb=${SYNTH_START_GB:-6}
waited=0
while pgrep -x gatesyn > /dev/null; do
  free_gb=$(awk '/^MemAvailable:/ { print int($2 / 1048576) }' /proc/meminfo)
  if [ "$waited" -ge "$wait_limit" ] && [ "$free_gb" -ge "$start_gb" ]; then
    echo "synth: starting beside another synthesis run, $free_gb GB free"
    break
  fi
  echo "synth: waiting for another synthesis run to end"
  sleep 60
  waited=$((waited + 60))
done

# The constraints take the port budgets of the design that FNP_UNIT names, so
# a unit synthesized alone is timed against the budgets of its own layout.
# gatesyn only warns of a constraint that fails (SDC-002), which would leave
# ports untimed, so such a warning from the constraints file fails the run.
# The same warning from the unit reports of the script itself is harmless.
status=0
start=$(date +%s)
(
  ulimit -v $((memory_cap_gb * 1024 * 1024))
  FNP_UNPLACED=1 FNP_UNIT=$top exec gatesyn "$script"
) > "$out/synth.log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
grep -E '^(ERROR|Warning)|FLOW-04[0-2]|PROOF-001|worst slack' "$out/synth.log" || true
if grep -Eq 'SDC-002\] [^ ]*\.sdc:' "$out/synth.log"; then
  echo "synth: a constraint of $top did not run" >&2
  status=1
fi
if [ "$status" -ne 0 ] || [ ! -s "$out/$top.v" ]; then
  echo "synth: $top FAILED with exit code $status after $seconds s (log $out/synth.log)" >&2
  exit 1
fi
cp "$root/syn/fnp_top.sdc" "$out/$top.sdc"

# Cells of each module with the kept modules below it, from the usage report
awk '
  /^=== .* ===$/ { module = $2; next }
  module != "" && $3 == "cells" && !(module in own) { own[module] = $1; next }
  module != "" && NF == 3 && $2 == "-" && $3 ~ /^fnp_/ { sub_count[module, $3] = $1; subs[module] = subs[module] " " $3 }
  function total(name,    list, count, i, result) {
    result = own[name]
    count = split(subs[name], list, " ")
    for (i = 1; i <= count; i++) result += sub_count[name, list[i]] * total(list[i])
    return result
  }
  END { for (name in own) if (name != "design") printf "%-24s %12d\n", name, total(name) }
' "$out/$top.stat" | sort > "$out/$top.units"

{
  echo "top $top, $seconds s wall time"
  grep -E '^(cells|registers|area|worst slack|cpu|peak memory) ' "$out/synth.log" | sort -u
  echo
  echo "cells by module, with the kept modules below it"
  cat "$out/$top.units"
  if [ -n "$units" ]; then
    echo
    echo "worst setup slack by unit instance"
    # Where the query named no path, the 1,000 worst endpoints of the design
    # give the figure, or a bound below it
    last=$(sed -n 's/^Endpoint .*, slack \([-0-9.]*\),.*/\1/p' "$out/$top.ends" | tail -1)
    for unit in $units; do
      slack=$(sed -n 's/^Endpoint .*, slack \([-0-9.]*\),.*/\1/p' "$out/unit.$(unit_file "$unit").end" 2> /dev/null | head -1 || true)
      if [ -z "$slack" ]; then
        slack=$(grep -F "Endpoint ${unit%%\**}" "$out/$top.ends" | head -1 | sed -n 's/.*, slack \([-0-9.]*\),.*/\1/p' || true)
      fi
      if [ -z "$slack" ] && grep -q "${unit%%\**}" "$out/$top.v"; then
        slack="> $last"
      fi
      printf '%-24s %12s\n' "$unit" "${slack:-none}"
    done
  fi
} > "$out/$top.summary"
cat "$out/$top.summary"
echo "synth: netlist $out/$top.v"
