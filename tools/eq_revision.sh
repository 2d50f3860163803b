#!/usr/bin/env bash
# Proves one unit at a new revision (the work tree unless --new-rev names
# one) equal to the same unit at an old revision. The unit of one tree is
# synthesized alone by gatesyn with the settings of the trial block
# (tools/pnr_synth.tcl), and eqcheck proves the RTL of the other tree
# against that netlist with the job settings of pnr_eq.sh. By default the
# netlist is the old revision's and the reference the new RTL; --netlist-of
# new swaps them.
set -euo pipefail

fail() {
  echo "eq_revision.sh: $*" >&2
  exit 1
}

# OPTIONS
unit=""
rev=""
new_rev=""
out=""
netlist_of=old
budget=1200
threads=2
params=()
boxes=()
while [[ $# -gt 0 ]]; do
  case $1 in
    --unit) unit=$2; shift 2 ;;
    --rev) rev=$2; shift 2 ;;
    --new-rev) new_rev=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --netlist-of) netlist_of=$2; shift 2 ;;
    --budget) budget=$2; shift 2 ;;
    --threads) threads=$2; shift 2 ;;
    --param) params+=("$2"); shift 2 ;;
    --box) boxes+=("$2"); shift 2 ;;
    *) fail "unknown option $1" ;;
  esac
done
[[ -n $unit && -n $rev && -n $out ]] ||
  fail "usage: $0 --unit MODULE --rev REV --out DIR [--new-rev REV] [--netlist-of old|new] [--param NAME=VALUE].. [--box MODULE].. [--budget S] [--threads N]"
[[ $netlist_of == old || $netlist_of == new ]] || fail "--netlist-of is old or new, not $netlist_of"
[[ -n ${FLOW_HOME:-} ]] || fail "FLOW_HOME is not set"
repo=$(git rev-parse --show-toplevel)
cd "$repo"
for name in "$rev" ${new_rev:+"$new_rev"}; do
  git rev-parse --verify --quiet "$name^{commit}" > /dev/null || fail "no revision $name"
done
mkdir -p "$out"
out=$(cd "$out" && pwd)

# TREES
# The rtl folder of a revision is taken from git.
old_tree=$out/old
rm -rf "$old_tree"
mkdir -p "$old_tree"
git archive "$rev" rtl | tar -x -C "$old_tree"
new_tree=$repo
if [[ -n $new_rev ]]; then
  new_tree=$out/new
  rm -rf "$new_tree"
  mkdir -p "$new_tree"
  git archive "$new_rev" rtl | tar -x -C "$new_tree"
fi
if [[ $netlist_of == old ]]; then
  net_tree=$old_tree
  ref_tree=$new_tree
else
  net_tree=$new_tree
  ref_tree=$old_tree
fi

# LIBRARIES
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=("$lib_dir"/asap7sc7p5t_{AO_RVT_SS_nldm_211120.lib.gz,INVBUF_RVT_SS_nldm_220122.lib.gz,OA_RVT_SS_nldm_211120.lib.gz,SEQ_RVT_SS_nldm_220123.lib,SIMPLE_RVT_SS_nldm_211120.lib.gz})
while read -r model; do
  [[ -z $model || $model == \#* ]] && continue
  libs+=("$lib_dir/$(basename "$model" .sv).lib")
done < rtl/macros/macros.f
for lib in "${libs[@]}"; do
  [[ -f $lib ]] || fail "library $lib not found"
done

sources_of() {
  grep -v -E '^[[:space:]]*($|#|//|[-+])' "$1/rtl/ia_llc.f" | grep -v '^rtl/macros/' | sed "s#^#$1/#"
}

# SYNTHESIS
synth_dir=$out/synth
rm -rf "$synth_dir"
mkdir -p "$synth_dir"
sources_of "$net_tree" > "$synth_dir/sources.txt"
args=(-top "$unit" -out "$synth_dir" -sdc "$repo/syn/ia_llc.sdc" -sources "$synth_dir/sources.txt"
      -effort medium -threads "$threads" -include "$net_tree/rtl/common" -reset rst_ni)
for lib in "${libs[@]}"; do args+=(-lib "$lib"); done
for param in "${params[@]}"; do args+=(-param "$param"); done
for box in "${boxes[@]}"; do args+=(-keep "$box"); done
for cell in '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'; do args+=(-dont_use "$cell"); done
echo "synthesis of $unit from the $netlist_of tree into $synth_dir"
PNR_STAGES=$synth_dir/stages gatesyn tools/pnr_synth.tcl "${args[@]}" > "$synth_dir/synth.log" 2>&1 ||
  fail "synthesis failed, see $synth_dir/synth.log"
[[ -s $synth_dir/netlist.v ]] || fail "synthesis wrote no netlist"

# WRAPPERS
# Both designs sit under a top eq_unit with the ports of the netlist module,
# which in the reference holds the RTL module with the given parameters.
job=$out/job
rm -rf "$job"
mkdir -p "$job/in"
param_text=""
if [[ ${#params[@]} -gt 0 ]]; then
  param_text="#($(printf '.%s, ' "${params[@]}" | sed -E 's/\.([A-Za-z_0-9]+)=([^,]*)/.\1(\2)/g; s/, $//')) "
fi
python3 - "$synth_dir/netlist.v" "$unit" "$param_text" "$job" <<'EOF'
import os
import sys

sys.path.insert(0, "tools")
from eq_boxes import base_name, read_hierarchy  # noqa: E402
from eq_wrap import port_lines, wrapper  # noqa: E402

netlist, unit, params, job = sys.argv[1:5]
modules, children = read_hierarchy(netlist)
tops = [m for m in modules if base_name(m) == unit]
if len(tops) != 1:
    sys.exit(f"eq_revision: expected one module {unit} in {netlist}, found {tops}")
header, ports = port_lines(netlist, tops[0])
with open(os.path.join(job, "wrapper_ref.sv"), "w") as out:
    out.write(wrapper("eq_unit", header, ports, unit, params))
with open(netlist) as text, open(os.path.join(job, "wrapped_net.v"), "w") as out:
    out.write(text.read())
    out.write("\n")
    out.write(wrapper("eq_unit", header, ports, tops[0], ""))
EOF

# REFERENCE
box_args=()
for box in "${boxes[@]}"; do box_args+=(--blackbox "$box"); done
# shellcheck disable=SC2046
gatesyn ref --top eq_unit "${box_args[@]}" $(printf -- '--lib %s ' "${libs[@]}") --threads "$threads" \
  --findings "$job/findings.txt" -o "$job/in/ref.v" -I "$ref_tree/rtl/common" \
  $(sources_of "$ref_tree") "$job/wrapper_ref.sv" > "$job/ref.log" 2>&1 ||
  fail "no reference, see $job/ref.log"
if [[ ${#boxes[@]} -gt 0 ]]; then
  python3 tools/eq_boxes.py --netlist "$job/wrapped_net.v" --top eq_unit --reference "$job/in/ref.v" \
    --output "$job/in/net.v" "${boxes[@]}" > "$job/boxes.txt" 2>&1 ||
    fail "the boxes do not pair, see $job/boxes.txt"
else
  cp "$job/wrapped_net.v" "$job/in/net.v"
  # The stages lead from the netlist's own RTL to the netlist. They guide
  # the search only, and eqcheck leaves them out beside a box.
  cp -r "$synth_dir/stages" "$job/in/stages"
fi
rm -f "$job/wrapped_net.v"

# JOB
# The settings of the trial block's unit jobs (pnr_eq.sh).
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$job/findings.txt"; then
  golden_x=dont_care
fi
{
  echo "input_paths:"
  if [[ -f $job/in/ref.v.boxes ]]; then
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  else
    echo "  - 'in/ref.v'"
  fi
  echo "  - 'in/net.v'"
  echo "verilog_design1_top: 'eq_unit'"
  echo "verilog_design2_top: 'eq_unit'"
  printf 'liberty_files: [%s]\n' "$(printf "'%s', " "${libs[@]}" | sed 's/, $//')"
  echo "mode: replace"
  echo "reset: {rst_ni: 0}"
  echo "reset_cycles: 3"
  echo "coarse_cells: true"
  echo "control_rule: off"
  echo "golden_x: $golden_x"
  echo "clock: ['clk_i']"
  [[ -d $job/in/stages ]] && echo "hints: ['in/stages']"
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
  echo "trace_vcd: 'difference.vcd'"
} > "$job/job.yaml"

start=$SECONDS
status=0
(cd "$job" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
verdict=$(python3 - "$job/report.json" <<'EOF'
import json
import sys
try:
    report = json.load(open(sys.argv[1]))
except (OSError, ValueError):
    print("no report")
    sys.exit()
resources = report.get("resources", {})
line = f"{report.get('verdict', '?')}, {resources.get('peak_rss_mb', '?')} MB"
differences = report.get("comparison", {}).get("differences", [])
if differences:
    line += ", first difference: " + json.dumps(differences[0])[:300]
print(line)
EOF
)
x_note=""
[[ $golden_x == dont_care ]] && x_note=", golden_x dont_care"
echo "equivalence of $unit, $rev against ${new_rev:-the work tree}, netlist of the $netlist_of: exit $status after $((SECONDS - start)) s, $verdict$x_note" |
  tee "$out/result.txt"
exit "$status"
