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
units=${EQCHECK_UNITS:-}
only=${EQCHECK_ONLY:-}
parallel=${EQCHECK_PARALLEL:-1}
# Units proved from a reset (i_rst_n low for two cycles) rather than from any
# power-up state, a weaker claim that the pass line states
reset_units=" ${EQCHECK_RESET_UNITS:-} "
# The synthesized netlist that a routed one was made from, for the reset units
synth_netlist=${EQCHECK_SYNTH_NETLIST:-}
platform=${FLOW_HOME:?FLOW_HOME must name the layout flow}/platforms/asap7
libs=$(realpath "$platform/lib/NLDM")
for tool in gatesyn eqcheck; do
  command -v $tool > /dev/null || { echo "eqcheck: $tool is not on PATH" >&2; exit 1; }
done
for input in "$filelist" "$netlist" $synth_netlist; do
  [ -f "$input" ] || { echo "eqcheck: $input does not exist" >&2; exit 1; }
done
[ -d "$stages" ] || { echo "eqcheck: $stages does not exist" >&2; exit 1; }
filelist=$(realpath "$filelist")
netlist=$(realpath "$netlist")
stages=$(realpath "$stages")
[ -z "$synth_netlist" ] || synth_netlist=$(realpath "$synth_netlist")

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

mkdir -p "$work"
work=$(realpath "$work")
summary=$work/summary.txt
rm -rf "$work"/job_* "$summary"

# Reference of one module: reference JOB_FOLDER TOP [gatesyn ref options]
reference() {
  local folder=$1 module=$2
  shift 2
  if ! gatesyn ref --top "$module" "$@" "${lib_options[@]}" --findings "$folder/in/ref.findings" \
      -o "$folder/in/ref.v" -F "$filelist" > "$folder/ref.log" 2>&1; then
    echo "eqcheck: the reference of $module was not written (log $folder/ref.log)" >&2
    return 1
  fi
  # Under golden_x: free an x of the reference is no licence: the netlist must
  # agree whatever value it takes, so such findings are only listed here.
  grep -E '^(x|z|undriven|full_case|parallel_case)\b' "$folder/in/ref.findings" \
    | sed -e "s/^/eqcheck: $module reference finding: /" || true
}

# Job files. eqcheck refuses inputs in its working folder and paths through
# links, so the inputs lie one folder below a real working folder, and the
# stages are hard links.
quoted_libs=$(printf "'%s', " "${lib_files[@]}")
quoted_clocks=$(printf "'%s', " $clocks)

# RTL job: rtl_job JOB_FOLDER REF_TOP NET_TOP [KEY: VALUE ..]
rtl_job() {
  local folder=$1 ref_top=$2 net_top=$3
  shift 3
  {
    cat << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$ref_top'
verilog_design2_top: '$net_top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: [${quoted_clocks%, }]
hints: ['in/stages']
EOF
    [ $# -eq 0 ] || printf '%s\n' "$@"
    budgets
  } > "$folder/job.yaml"
}

# Layout job: the routed module against the synthesized one, register by
# register from any power-up state
layout_job() {
  local folder=$1 module=$2
  {
    cat << EOF
input_paths:
  - ['in/golden.v']
  - ['in/net.v']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files: [${quoted_libs%, }]
registers: paired
clock: [${quoted_clocks%, }]
EOF
    budgets
  } > "$folder/job.yaml"
}

budgets() {
  cat << EOF
budget_wall_s: $budget_wall_s
budget_rss_gb: $budget_rss_gb
threads: $threads
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF
}

# run_job JOB_FOLDER sets status and seconds
run_job() {
  local folder=$1 start
  status=0
  start=$(date +%s)
  (cd "$folder" && timeout $((budget_wall_s + 300)) eqcheck --config job.yaml) > "$folder/eqcheck.out" 2>&1 || status=$?
  seconds=$(($(date +%s) - start))
  rm -rf "$folder/in/stages"
}

failure() {
  case $1 in
    1) echo "FAILED, not equivalent" ;;
    2) echo "FAILED, no answer within the budget" ;;
    124) echo "FAILED, stopped" ;;
    *) echo "FAILED, exit code $1" ;;
  esac
}

# record NAME STATUS SECONDS VERDICT LOG
record() {
  echo "eqcheck: $1 $4, in $3 s (log $5)"
  printf '%-40s %-6s %6d s  %s\n' "$1" "$([ "$2" -eq 0 ] && echo PASS || echo FAIL)" "$3" "$4" >> "$summary"
}

# One job from any power-up state: prove JOB_FOLDER NAME REF_TOP NET_TOP
prove() {
  local folder=$1 name=$2 ref_top=$3 net_top=$4 status seconds verdict
  cp -rl "$stages" "$folder/in/stages"
  rtl_job "$folder" "$ref_top" "$net_top"
  run_job "$folder"
  verdict="PASSED, equivalent under mode replace"
  [ $status -eq 0 ] || verdict=$(failure $status)
  record "$name" $status $seconds "$verdict" "$folder/eqcheck.out"
  return $status
}

# A reset unit: prove_from_reset JOB_FOLDER NAME UNIT MODULE [-G NAME=VALUE ..]
# The stages of the whole design have the top's ports, so eqcheck leaves them
# out of a unit's job. We synthesize the unit alone for stages of its own,
# which guide the search and are not believed. A routed module is proved
# through the synthesized one, because the job from the reset found no
# relation between the RTL and the routed registers within its budget.
prove_from_reset() {
  local folder=$1 name=$2 unit=$3 module=$4 status seconds verdict total
  shift 4
  if ! SYNTH_THREADS=$threads bash "$root/tools/synth.sh" "$root" "$folder/unit" "$unit" "$filelist" "$@" \
      > "$folder/unit.log" 2>&1; then
    record "$name" 1 0 "FAILED, no stages from the unit alone" "$folder/unit.log"
    return 1
  fi
  cp -rl "$folder/unit/stages" "$folder/in/stages"
  rtl_job "$folder" "$unit" "$module" "reset: {i_rst_n: 0}" "reset_cycles: 2"
  run_job "$folder"
  verdict="PASSED, equivalent from a reset of 2 cycles, under mode replace, reset and reset_cycles"
  [ $status -eq 0 ] || verdict=$(failure $status)
  if [ -z "$synth_netlist" ] || [ $status -ne 0 ]; then
    record "$name" $status $seconds "$verdict" "$folder/eqcheck.out"
    return $status
  fi
  total=$seconds
  layout_job "$folder/layout" "$module"
  run_job "$folder/layout"
  total=$((total + seconds))
  if [ $status -eq 0 ]; then
    verdict="$verdict, for the synthesized netlist, and the routed one equal to it register by register"
  else
    verdict="$(failure $status) against the synthesized netlist"
  fi
  record "$name" $status $total "$verdict" "$folder/layout/eqcheck.out"
  return $status
}

# Whole design in one job
if [ -z "$units" ]; then
  folder=$work/job_$top
  mkdir -p "$folder/in"
  cp "$netlist" "$folder/in/net.v"
  reference "$folder" "$top" "${parameters[@]}"
  status=0
  prove "$folder" "$top" "$top" "$top" || status=$?
  exit $status
fi

# Unit by unit. The top's own logic is proved with every unit as a black box,
# whose parameters the reference lists (--boxes-by-parameters). Each unit is
# then proved alone against a reference with those parameters, and a module
# that the netlist holds in several places is proved once.
glue=$work/job_${top}_top
mkdir -p "$glue/in"
boxes=()
for unit in $units; do
  boxes+=(--blackbox "$unit")
done
reference "$glue" "$top" "${parameters[@]}" "${boxes[@]}" --boxes-by-parameters

# The netlist's top with its unit instances renamed to the reference's boxes,
# and each unit module with the modules below it in a file of its own
python3 - "$netlist" "$top" "$glue/in/ref.v" "$work" "$synth_netlist" "$reset_units" << 'EOF'
import os
import re
import sys

netlist_path, top, reference_path, work, synth_path, reset_units = sys.argv[1:]
boxes_path = reference_path + ".boxes"
instance_line = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)


def modules_of(text):
    found = {}
    for match in re.finditer(r"^module\s+(\\\S+|[\w$]+)\s*\(", text, re.M):
        end = text.index("endmodule", match.end()) + len("endmodule")
        found[match.group(1)] = (match.start(), end)
    return found


def plain(name):
    return name.lstrip("\\").strip()


def value(text):
    match = re.fullmatch(r"(\d*)'s?([hdbo])([0-9a-fA-F_xz]+)", text)
    if not match:
        return text
    base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
    return str(int(match.group(3).replace("_", ""), base))


# Box variants and their parameters
with open(boxes_path) as handle:
    boxes_text = handle.read()
box_names = set(re.findall(r"^module\s+([\w$]+)\s*\(", boxes_text, re.M))
box_units = {name: (name, []) for name in box_names}
for name, module, settings in re.findall(r"^//\s*([\w$]+):\s*([\w$]+)\s*#\((.*)\)\s*$", boxes_text, re.M):
    pairs = re.findall(r"\.(\w+)\(([^)]*)\)", settings)
    box_units[name] = (module, [f"{key}={value(number.strip())}" for key, number in pairs])

with open(reference_path) as handle:
    reference_text = handle.read()
reference_box = {}
for kind, instance in instance_line.findall(reference_text):
    if kind in box_names:
        reference_box[plain(instance)] = kind

with open(netlist_path) as handle:
    text = handle.read()
modules = modules_of(text)
if top not in modules:
    sys.exit(f"eqcheck: the netlist has no module {top}")


def instances(name):
    start, end = modules[name]
    return [(kind, instance) for kind, instance in instance_line.findall(text, start, end) if kind in modules]


def below(name, seen):
    below_in(text, modules, name, seen)


def below_in(source, found, name, seen):
    if name in seen:
        return
    seen.append(name)
    start, end = found[name]
    for kind, _ in instance_line.findall(source, start, end):
        if kind in found:
            below_in(source, found, kind, seen)


# Top: every boxed instance of the reference must be a module instance here
start, end = modules[top]
top_text = text[start:end]
net_module = {}
for kind, instance in instances(top):
    net_module[plain(instance)] = kind
missing = sorted(set(reference_box) - set(net_module))
if missing:
    sys.exit("eqcheck: units flattened in the netlist: " + " ".join(missing))


def rename(match):
    kind, instance = match.group(1), match.group(2)
    box = reference_box.get(plain(instance))
    if box is None or kind not in modules:
        return match.group(0)
    return match.group(0).replace(kind, box, 1)


# The top's own cells may stand in a module of their own (laid out apart),
# which goes into the top's job with the modules below it
unit_modules = {net_module[instance] for instance in reference_box}
own = []
for kind, instance in instances(top):
    if kind not in unit_modules:
        below(kind, own)

with open(os.path.join(work, f"job_{top}_top", "in", "net.v"), "w") as handle:
    handle.write(instance_line.sub(rename, top_text) + "\n")
    for name in own:
        start, end = modules[name]
        handle.write(text[start:end] + "\n")

# One job for each unit module of the netlist, with its reference's module
# and parameters. A reset unit of a routed netlist takes the synthesized
# module into its RTL job and the routed one into its layout job.
synthesized = []
jobs = {}
for instance, box in sorted(reference_box.items()):
    jobs.setdefault(net_module[instance], set()).add(box)
with open(os.path.join(work, "units.txt"), "w") as listing:
    for module, variants in sorted(jobs.items()):
        if len(variants) != 1:
            sys.exit(f"eqcheck: {module} stands for several parameter sets: {' '.join(sorted(variants))}")
        unit, settings = box_units[variants.pop()]
        folder = os.path.join(work, "job_" + re.sub(r"[^\w]", "_", module))
        os.makedirs(os.path.join(folder, "in"), exist_ok=True)
        order = []
        below(module, order)
        units_text = "".join(text[modules[name][0]:modules[name][1]] + "\n" for name in order)
        if synth_path and module in reset_units.split():
            if not synthesized:
                with open(synth_path) as handle:
                    synthesized.append(handle.read())
            synth_text = synthesized[0]
            synth_modules = modules_of(synth_text)
            if module not in synth_modules:
                sys.exit(f"eqcheck: the synthesized netlist has no module {module}")
            synth_order = []
            below_in(synth_text, synth_modules, module, synth_order)
            os.makedirs(os.path.join(folder, "layout", "in"), exist_ok=True)
            with open(os.path.join(folder, "layout", "in", "net.v"), "w") as handle:
                handle.write(units_text)
            units_text = "".join(synth_text[synth_modules[name][0]:synth_modules[name][1]] + "\n"
                                 for name in synth_order)
            with open(os.path.join(folder, "layout", "in", "golden.v"), "w") as handle:
                handle.write(units_text)
        with open(os.path.join(folder, "in", "net.v"), "w") as handle:
            handle.write(units_text)
        listing.write(" ".join([folder, module, unit] + settings) + "\n")
EOF

# Unit jobs, EQCHECK_PARALLEL at a time. Every job leaves one line in the
# summary, and a job that leaves none counts as failed.
prove_unit() {
  local folder=$1 module=$2 unit=$3 settings=$4 setting
  local unit_parameters=()
  for setting in $settings; do
    unit_parameters+=(-G "$setting")
  done
  if ! reference "$folder" "$unit" "${unit_parameters[@]}"; then
    printf '%-40s %-6s %6d s  %s\n' "$unit ($module)" FAIL 0 "no reference" >> "$summary"
  elif [[ $reset_units == *" $module "* ]]; then
    prove_from_reset "$folder" "$unit ($module)" "$unit" "$module" "${unit_parameters[@]}" || true
  else
    prove "$folder" "$unit ($module)" "$unit" "$module" || true
  fi
}

# EQCHECK_ONLY names the unit modules to prove, and the top's name for the
# top level, so that a unit laid out again can be proved alone
if [ -n "$only" ]; then
  expected=0
  for module in $only; do
    [ "$module" = "$top" ] && continue
    grep -q " $module " "$work/units.txt" || { echo "eqcheck: the netlist has no unit module $module" >&2; exit 1; }
  done
  awk -v only=" $only " 'index(only, " " $2 " ")' "$work/units.txt" > "$work/jobs.txt"
  if [[ " $only " == *" $top "* ]]; then
    expected=1
    prove "$glue" "$top (top level, units as boxes)" "$top" "$top" || true
  fi
  expected=$((expected + $(wc -l < "$work/jobs.txt")))
else
  cp "$work/units.txt" "$work/jobs.txt"
  expected=$(($(wc -l < "$work/units.txt") + 1))
  prove "$glue" "$top (top level, units as boxes)" "$top" "$top" || true
fi
while read -r folder module unit settings; do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n || true
  done
  prove_unit "$folder" "$module" "$unit" "$settings" &
done < "$work/jobs.txt"
wait

echo
cat "$summary"
passed=$(grep -c ' PASS ' "$summary" || true)
echo "eqcheck: $passed of $expected jobs passed"
[ "$passed" -eq "$expected" ]
